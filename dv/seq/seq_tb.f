+incdir+dv/seq
rtl/amp_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_seq_lane_buffer.sv
rtl/amp_seq_liveness.sv
rtl/amp_seq_select.sv
rtl/amp_seq_time_point.sv
rtl/amp_sequencer.sv
rtl/amp_seq_stream_check.sv
rtl/amp_sequencer_sva.sv
dv/seq/amp_sequencer_tb.sv
