amp_pkg.sv
amp_ram_pkg.sv
amp_ram_flops.sv
amp_ram_tile_macro.sv
amp_ram_array.sv
amp_ram_sp.sv
amp_fifo.sv
amp_mrt_wheel.sv
amp_wheel_formal.sv
