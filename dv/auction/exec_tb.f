rtl/amp_pkg.sv
rtl/amp_core_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_auction_pkg.sv
rtl/amp_auction.sv
rtl/amp_auction_side.sv
rtl/amp_auction_exec.sv
rtl/amp_auction_uncross.sv
+incdir+dv/front
+incdir+dv/auction
dv/auction/amp_auction_exec_tb.sv
