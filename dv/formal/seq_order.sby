[tasks]
backpressure
timeouts
cover

[options]
backpressure: mode bmc
backpressure: depth 16
timeouts: mode bmc
timeouts: depth 17
cover: mode cover
cover: depth 14

[engines]
backpressure: abc bmc3
timeouts: abc bmc3
cover: smtbmc yices

[script]
backpressure: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Timeouts=0 --top amp_seq_formal -F seq_formal.f
timeouts: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Timeouts=1 --top amp_seq_formal -F seq_formal.f
cover: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Timeouts=0 --top amp_seq_formal -F seq_formal.f
prep -top amp_seq_formal
async2sync
dffunmap

[files]
seq_formal.f
../../rtl/amp_pkg.sv
../../rtl/amp_ram_pkg.sv
../../rtl/amp_ram_flops.sv
../../rtl/amp_ram_tile_macro.sv
../../rtl/amp_ram_array.sv
../../rtl/amp_ram_sp.sv
../../rtl/amp_ram_1r1w.sv
../../rtl/amp_fifo.sv
../../rtl/amp_seq_lane_buffer.sv
../../rtl/amp_seq_liveness.sv
../../rtl/amp_seq_select.sv
../../rtl/amp_seq_time_point.sv
../../rtl/amp_sequencer.sv
../../rtl/amp_seq_stream_check.sv
amp_seq_formal.sv
