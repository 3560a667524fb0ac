+incdir+dv/store
rtl/amp_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ladder_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_ladder_encode.sv
rtl/amp_ladder_best.sv
rtl/amp_ladder_occupancy.sv
rtl/amp_ladder_search.sv
rtl/amp_price_ladder.sv
rtl/amp_price_ladder_sva.sv
dv/store/amp_price_ladder_tb.sv
