+define+AMP_CFG_PNR
-f dv/book/book_tb.f
