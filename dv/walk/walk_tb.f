+incdir+dv/store
rtl/amp_pkg.sv
rtl/amp_core_pkg.sv
rtl/amp_ladder_encode.sv
rtl/amp_core_walk.sv
rtl/amp_core_walk_sva.sv
dv/walk/amp_core_walk_tb.sv
