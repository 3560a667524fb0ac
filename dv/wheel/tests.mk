TESTS += wheel_random
wheel_random_TOP  := amp_mrt_wheel_tb
wheel_random_F    := dv/wheel/wheel_tb.f
wheel_random_ARGS := +seed=1 +test=random

TESTS += wheel_alias
wheel_alias_TOP  := amp_mrt_wheel_tb
wheel_alias_F    := dv/wheel/wheel_tb.f
wheel_alias_ARGS := +seed=2 +test=alias

TESTS += wheel_multi
wheel_multi_TOP  := amp_mrt_wheel_tb
wheel_multi_F    := dv/wheel/wheel_tb.f
wheel_multi_ARGS := +seed=3 +test=multi

TESTS += wheel_full
wheel_full_TOP  := amp_mrt_wheel_tb
wheel_full_F    := dv/wheel/wheel_tb.f
wheel_full_ARGS := +seed=4 +test=full

TESTS += wheel_large
wheel_large_TOP  := amp_mrt_wheel_tb
wheel_large_F    := dv/wheel/wheel_tb.f
wheel_large_ARGS := +seed=5 +test=large

TESTS += wheel_backpressure
wheel_backpressure_TOP  := amp_mrt_wheel_tb
wheel_backpressure_F    := dv/wheel/wheel_tb.f
wheel_backpressure_ARGS := +seed=6 +test=backpressure

TESTS += wheel_back_to_back
wheel_back_to_back_TOP  := amp_mrt_wheel_tb
wheel_back_to_back_F    := dv/wheel/wheel_tb.f
wheel_back_to_back_ARGS := +seed=7 +test=back_to_back

TESTS += wheel_reset
wheel_reset_TOP  := amp_mrt_wheel_tb
wheel_reset_F    := dv/wheel/wheel_tb.f
wheel_reset_ARGS := +seed=8 +test=reset

TESTS += wheel_proof_size
wheel_proof_size_TOP  := amp_mrt_wheel_tb
wheel_proof_size_F    := dv/wheel/wheel_tb_proof.f
wheel_proof_size_ARGS := +seed=9 +test=all
