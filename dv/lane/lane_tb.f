rtl/amp_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_lane_crc.sv
rtl/amp_lane_session_table.sv
rtl/amp_lane_checker.sv
rtl/amp_lane_checker_sva.sv
dv/lane/amp_lane_checker_tb.sv
