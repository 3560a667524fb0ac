TESTS += store_fields
store_fields_TOP  := amp_order_store_tb
store_fields_F    := dv/store/store_tb.f
store_fields_ARGS := +seed=1 +test=fields

TESTS += store_sessions
store_sessions_TOP  := amp_order_store_tb
store_sessions_F    := dv/store/store_tb.f
store_sessions_ARGS := +seed=2 +test=sessions

TESTS += store_free
store_free_TOP  := amp_order_store_tb
store_free_F    := dv/store/store_tb.f
store_free_ARGS := +seed=3 +test=free

TESTS += store_reset
store_reset_TOP  := amp_order_store_tb
store_reset_F    := dv/store/store_tb.f
store_reset_ARGS := +seed=4 +test=reset

TESTS += store_pnr_size
store_pnr_size_TOP  := amp_order_store_tb
store_pnr_size_F    := dv/store/store_tb_pnr.f
store_pnr_size_ARGS := +seed=5 +test=all

TESTS += store_proof_size
store_proof_size_TOP  := amp_order_store_tb
store_proof_size_F    := dv/store/store_tb_proof.f
store_proof_size_ARGS := +seed=6 +test=all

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

TESTS += ladder_hazards
ladder_hazards_TOP  := amp_price_ladder_tb
ladder_hazards_F    := dv/store/ladder_tb.f
ladder_hazards_ARGS := +seed=6 +test=hazards
