TESTS += instr_validate
instr_validate_TOP  := amp_instrument_ctrl_tb
instr_validate_F    := dv/front/instr_tb.f
instr_validate_ARGS := +seed=1 +test=validate

TESTS += instr_level
instr_level_TOP  := amp_instrument_ctrl_tb
instr_level_F    := dv/front/instr_tb.f
instr_level_ARGS := +seed=2 +test=level

TESTS += instr_commit
instr_commit_TOP  := amp_instrument_ctrl_tb
instr_commit_F    := dv/front/instr_tb.f
instr_commit_ARGS := +seed=3 +test=commit

TESTS += instr_ordering
instr_ordering_TOP  := amp_instrument_ctrl_tb
instr_ordering_F    := dv/front/instr_tb.f
instr_ordering_ARGS := +seed=4 +test=ordering

TESTS += instr_throughput
instr_throughput_TOP  := amp_instrument_ctrl_tb
instr_throughput_F    := dv/front/instr_tb.f
instr_throughput_ARGS := +seed=5 +test=throughput

TESTS += instr_reset
instr_reset_TOP  := amp_instrument_ctrl_tb
instr_reset_F    := dv/front/instr_tb.f
instr_reset_ARGS := +seed=6 +test=reset

TESTS += dir_random
dir_random_TOP  := amp_order_directory_tb
dir_random_F    := dv/front/dir_tb.f
dir_random_ARGS := +seed=1 +test=random

TESTS += dir_collide
dir_collide_TOP  := amp_order_directory_tb
dir_collide_F    := dv/front/dir_tb.f
dir_collide_ARGS := +seed=2 +test=collide

TESTS += dir_capacity
dir_capacity_TOP  := amp_order_directory_tb
dir_capacity_F    := dv/front/dir_tb.f
dir_capacity_ARGS := +seed=3 +test=capacity

TESTS += dir_delete
dir_delete_TOP  := amp_order_directory_tb
dir_delete_F    := dv/front/dir_tb.f
dir_delete_ARGS := +seed=4 +test=delete

TESTS += dir_forward
dir_forward_TOP  := amp_order_directory_tb
dir_forward_F    := dv/front/dir_tb.f
dir_forward_ARGS := +seed=5 +test=forward

TESTS += dir_reset
dir_reset_TOP  := amp_order_directory_tb
dir_reset_F    := dv/front/dir_tb.f
dir_reset_ARGS := +seed=6 +test=reset

TESTS += dir_relocate
dir_relocate_TOP  := amp_order_directory_tb
dir_relocate_F    := dv/front/dir_tb.f
dir_relocate_ARGS := +seed=7 +test=relocate

TESTS += dir_churn
dir_churn_TOP  := amp_order_directory_tb
dir_churn_F    := dv/front/dir_tb.f
dir_churn_ARGS := +seed=8 +test=churn

TESTS += instr_states
instr_states_TOP  := amp_instrument_ctrl_tb
instr_states_F    := dv/front/instr_tb.f
instr_states_ARGS := +seed=7 +test=states

TESTS += instr_commit_refused
instr_commit_refused_TOP  := amp_instrument_ctrl_tb
instr_commit_refused_F    := dv/front/instr_tb.f
instr_commit_refused_ARGS := +seed=8 +test=commit_refused
