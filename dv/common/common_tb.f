rtl/amp_ram_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_reset_sync.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
dv/common/amp_common_ram_check.sv
dv/common/amp_common_tb.sv
