rtl/amp_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_dir_hash.sv
rtl/amp_dir_cam.sv
rtl/amp_order_directory.sv
rtl/amp_order_directory_sva.sv
+incdir+dv/front
dv/front/amp_order_directory_tb.sv
