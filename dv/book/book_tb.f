+incdir+dv/book
-f rtl/amp_full.f
-f dv/formal/book_sva.f
dv/model/amp_ref_model.sv
dv/book/amp_book_if.sv
dv/book/amp_book_cover.sv
dv/book/amp_book_pkg.sv
dv/book/amp_book_core_pkg.sv
dv/book/amp_book_tb.sv
