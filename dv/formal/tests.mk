TESTS += book_checks_small
book_checks_small_TOP  := amp_book_tb
book_checks_small_F    := dv/book/book_tb_proof.f
book_checks_small_ARGS := +seed=7 +test=core_random +events=3000 +ready=100 +gap=0

TESTS += book_checks_small_mrt
book_checks_small_mrt_TOP  := amp_book_tb
book_checks_small_mrt_F    := dv/book/book_tb_proof.f
book_checks_small_mrt_ARGS := +seed=8 +test=core_random +events=3000 +ready=70 +gap=0 +dwell=3

TESTS += book_checks_mrt
book_checks_mrt_TOP  := amp_book_tb
book_checks_mrt_F    := dv/book/book_tb.f
book_checks_mrt_ARGS := +seed=9 +test=core_random +events=3000 +ready=70 +gap=0 +dwell=3
