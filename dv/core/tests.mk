TESTS += core_basic
core_basic_TOP  := amp_engine_tb
core_basic_F    := dv/core/core_tb.f
core_basic_ARGS := +seed=1 +test=basic

TESTS += core_fills
core_fills_TOP  := amp_engine_tb
core_fills_F    := dv/core/core_tb.f
core_fills_ARGS := +seed=1 +test=fills

TESTS += core_types
core_types_TOP  := amp_engine_tb
core_types_F    := dv/core/core_tb.f
core_types_ARGS := +seed=1 +test=types

TESTS += core_replace
core_replace_TOP  := amp_engine_tb
core_replace_F    := dv/core/core_tb.f
core_replace_ARGS := +seed=1 +test=replace

TESTS += core_mrt
core_mrt_TOP  := amp_engine_tb
core_mrt_F    := dv/core/core_tb.f
core_mrt_ARGS := +seed=1 +test=mrt

TESTS += core_wrap
core_wrap_TOP  := amp_engine_tb
core_wrap_F    := dv/core/core_tb.f
core_wrap_ARGS := +seed=1 +test=wrap

TESTS += core_dr3
core_dr3_TOP  := amp_engine_tb
core_dr3_F    := dv/core/core_tb.f
core_dr3_ARGS := +seed=1 +test=dr3

TESTS += core_dr7
core_dr7_TOP  := amp_engine_tb
core_dr7_F    := dv/core/core_tb.f
core_dr7_ARGS := +seed=1 +test=dr7

TESTS += core_random
core_random_TOP  := amp_engine_tb
core_random_F    := dv/core/core_tb.f
core_random_ARGS := +seed=1 +test=random +backpressure=30

TESTS += core_random_small
core_random_small_TOP  := amp_engine_tb
core_random_small_F    := dv/core/core_tb_proof.f
core_random_small_ARGS := +seed=2 +test=random +backpressure=30

TESTS += core_throughput
core_throughput_TOP  := amp_engine_tb
core_throughput_F    := dv/core/core_tb.f
core_throughput_ARGS := +seed=1 +test=throughput

TESTS += core_latency
core_latency_TOP  := amp_engine_tb
core_latency_F    := dv/core/core_tb.f
core_latency_ARGS := +seed=1 +test=latency

TESTS += core_sets
core_sets_TOP  := amp_engine_tb
core_sets_F    := dv/core/core_tb.f
core_sets_ARGS := +seed=1 +test=sets

TESTS += core_reset
core_reset_TOP  := amp_engine_tb
core_reset_F    := dv/core/core_tb.f
core_reset_ARGS := +seed=3 +test=reset +backpressure=20

TESTS += core_cross_after
core_cross_after_TOP  := amp_engine_tb
core_cross_after_F    := dv/core/core_tb.f
core_cross_after_ARGS := +seed=1 +test=cross_after

TESTS += core_defer
core_defer_TOP  := amp_defer_tb
core_defer_F    := dv/core/defer_tb.f
core_defer_ARGS := +seed=1 +test=defer

TESTS += core_walk
core_walk_TOP  := amp_defer_tb
core_walk_F    := dv/core/defer_tb.f
core_walk_ARGS := +seed=2 +test=walk

TESTS += core_stp
core_stp_TOP  := amp_engine_tb
core_stp_F    := dv/core/core_tb.f
core_stp_ARGS := +seed=1 +test=stp

TESTS += core_stp_rate
core_stp_rate_TOP  := amp_engine_tb
core_stp_rate_F    := dv/core/core_tb.f
core_stp_rate_ARGS := +seed=1 +test=stp_rate

TESTS += core_hc_stream
core_hc_stream_TOP  := amp_defer_tb
core_hc_stream_F    := dv/core/defer_tb.f
core_hc_stream_ARGS := +seed=3 +test=stream

TESTS += core_wheel_full
core_wheel_full_TOP  := amp_defer_tb
core_wheel_full_F    := dv/core/defer_tb_proof.f
core_wheel_full_ARGS := +seed=4 +test=full

TESTS += core_auction
core_auction_TOP  := amp_engine_tb
core_auction_F    := dv/core/core_tb.f
core_auction_ARGS := +seed=1 +test=auction

TESTS += core_auction_reset
core_auction_reset_TOP  := amp_engine_tb
core_auction_reset_F    := dv/core/core_tb.f
core_auction_reset_ARGS := +seed=1 +test=auction_reset
