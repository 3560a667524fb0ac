dv/formal/amp_book_mrt_check.sv
dv/formal/amp_book_sva.sv
