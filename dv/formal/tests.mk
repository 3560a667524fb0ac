TESTS += book_checks_small
book_checks_small_TOP  := amp_engine_tb
book_checks_small_F    := dv/core/core_tb_proof.f
book_checks_small_ARGS := +seed=7 +test=random +backpressure=0

TESTS += book_checks_small_mrt
book_checks_small_mrt_TOP  := amp_engine_tb
book_checks_small_mrt_F    := dv/core/core_tb_proof.f
book_checks_small_mrt_ARGS := +seed=8 +test=random +backpressure=30 +dwell=3

TESTS += book_checks_mrt
book_checks_mrt_TOP  := amp_engine_tb
book_checks_mrt_F    := dv/core/core_tb.f
book_checks_mrt_ARGS := +seed=9 +test=random +backpressure=30 +dwell=3
