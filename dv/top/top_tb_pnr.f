+incdir+dv/top
-f rtl/amp_pnr.f
-f dv/formal/book_sva.f
dv/model/amp_ref_model.sv
dv/top/amp_tb_pkg.sv
dv/top/amp_top_if.sv
dv/top/amp_top_env.sv
dv/top/amp_top_cover.sv
dv/top/amp_top_tb.sv
dv/top/amp_top_port_check.sv
