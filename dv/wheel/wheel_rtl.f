rtl/amp_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_mrt_wheel.sv
rtl/amp_mrt_wheel_sva.sv
