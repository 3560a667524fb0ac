TESTS += ladder_directed
ladder_directed_TOP  := amp_price_ladder_tb
ladder_directed_F    := dv/store/ladder_tb.f
ladder_directed_ARGS := +seed=1 +test=directed

TESTS += ladder_random
ladder_random_TOP  := amp_price_ladder_tb
ladder_random_F    := dv/store/ladder_tb.f
ladder_random_ARGS := +seed=2 +test=random

TESTS += ladder_reset
ladder_reset_TOP  := amp_price_ladder_tb
ladder_reset_F    := dv/store/ladder_tb.f
ladder_reset_ARGS := +seed=3 +test=reset

TESTS += ladder_pnr_size
ladder_pnr_size_TOP  := amp_price_ladder_tb
ladder_pnr_size_F    := dv/store/ladder_tb_pnr.f
ladder_pnr_size_ARGS := +seed=4 +test=all

TESTS += ladder_proof_size
ladder_proof_size_TOP  := amp_price_ladder_tb
ladder_proof_size_F    := dv/store/ladder_tb_proof.f
ladder_proof_size_ARGS := +seed=5 +test=all
