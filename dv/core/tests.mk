TESTS += core_defer
core_defer_TOP  := amp_defer_tb
core_defer_F    := dv/core/defer_tb.f
core_defer_ARGS := +seed=1 +test=defer

TESTS += core_walk
core_walk_TOP  := amp_defer_tb
core_walk_F    := dv/core/defer_tb.f
core_walk_ARGS := +seed=2 +test=walk

TESTS += core_dwell_cycle
core_dwell_cycle_TOP  := amp_defer_tb
core_dwell_cycle_F    := dv/core/defer_tb.f
core_dwell_cycle_ARGS := +seed=5 +test=dwell_cycle

TESTS += core_hc_stream
core_hc_stream_TOP  := amp_defer_tb
core_hc_stream_F    := dv/core/defer_tb.f
core_hc_stream_ARGS := +seed=3 +test=stream

TESTS += core_wheel_full
core_wheel_full_TOP  := amp_defer_tb
core_wheel_full_F    := dv/core/defer_tb_proof.f
core_wheel_full_ARGS := +seed=4 +test=full

