rtl/amp_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_auction.sv
+incdir+dv/front
+incdir+dv/auction
dv/auction/amp_auction_scan_tb.sv
