-f rtl/amp_proof.f
dv/formal/amp_book_check.sv
dv/formal/amp_book_mrt_check.sv
dv/formal/amp_book_formal.sv
