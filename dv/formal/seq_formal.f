amp_pkg.sv
amp_ram_pkg.sv
amp_ram_flops.sv
amp_ram_tile_macro.sv
amp_ram_array.sv
amp_ram_sp.sv
amp_ram_1r1w.sv
amp_fifo.sv
amp_seq_lane_buffer.sv
amp_seq_liveness.sv
amp_seq_select.sv
amp_seq_time_point.sv
amp_sequencer.sv
amp_seq_stream_check.sv
amp_seq_formal.sv
