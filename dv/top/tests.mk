# Event numbers are checked by order only (+any_event_seq) except in top_event_numbers and in the
# two-pass comparison of top_dr13, which hold them to the model.

TESTS += top_smoke
top_smoke_TOP  := amp_top_tb
top_smoke_F    := dv/top/top_tb.f
top_smoke_ARGS := +seed=1 +test=smoke

TESTS += top_event_numbers
top_event_numbers_TOP  := amp_top_tb
top_event_numbers_F    := dv/top/top_tb.f
top_event_numbers_ARGS := +seed=1 +test=smoke

TESTS += top_lane_rejects
top_lane_rejects_TOP  := amp_top_tb
top_lane_rejects_F    := dv/top/top_tb.f
top_lane_rejects_ARGS := +seed=1 +test=lane_rejects

TESTS += top_engine_rejects
top_engine_rejects_TOP  := amp_top_tb
top_engine_rejects_F    := dv/top/top_tb.f
top_engine_rejects_ARGS := +seed=1 +test=engine_rejects

TESTS += top_order_types
top_order_types_TOP  := amp_top_tb
top_order_types_F    := dv/top/top_tb.f
top_order_types_ARGS := +seed=1 +test=order_types

TESTS += top_replace
top_replace_TOP  := amp_top_tb
top_replace_F    := dv/top/top_tb.f
top_replace_ARGS := +seed=1 +test=replace

TESTS += top_mrt_dwell
top_mrt_dwell_TOP  := amp_top_tb
top_mrt_dwell_F    := dv/top/top_tb.f
top_mrt_dwell_ARGS := +seed=1 +test=mrt_dwell

TESTS += top_admin_status
top_admin_status_TOP  := amp_top_tb
top_admin_status_F    := dv/top/top_tb.f
top_admin_status_ARGS := +seed=1 +test=admin_status

TESTS += top_ties
top_ties_TOP  := amp_top_tb
top_ties_F    := dv/top/top_tb.f
top_ties_ARGS := +seed=1 +test=ties

TESTS += top_directory_full
top_directory_full_TOP  := amp_top_tb
top_directory_full_F    := dv/top/top_tb.f
top_directory_full_ARGS := +seed=1 +test=directory_full

TESTS += top_store_full
top_store_full_TOP  := amp_top_tb
top_store_full_F    := dv/top/top_tb_pnr.f
top_store_full_ARGS := +seed=1 +test=store_full

TESTS += top_dr4
top_dr4_TOP  := amp_top_tb
top_dr4_F    := dv/top/top_tb.f
top_dr4_ARGS := +seed=1 +test=dr4

TESTS += top_dr4_backpressure
top_dr4_backpressure_TOP  := amp_top_tb
top_dr4_backpressure_F    := dv/top/top_tb.f
top_dr4_backpressure_ARGS := +seed=1 +test=dr4_backpressure

TESTS += top_dr13
top_dr13_TOP  := amp_top_tb
top_dr13_F    := dv/top/top_tb.f
top_dr13_ARGS := +seed=1 +test=dr13

TESTS += top_random
top_random_TOP  := amp_top_tb
top_random_F    := dv/top/top_tb.f
top_random_ARGS := +seed=1 +test=random

TESTS += top_random_seed2
top_random_seed2_TOP  := amp_top_tb
top_random_seed2_F    := dv/top/top_tb.f
top_random_seed2_ARGS := +seed=2 +test=random

TESTS += top_random_pnr
top_random_pnr_TOP  := amp_top_tb
top_random_pnr_F    := dv/top/top_tb_pnr.f
top_random_pnr_ARGS := +seed=3 +test=random

TESTS += top_reset_mid
top_reset_mid_TOP  := amp_top_tb
top_reset_mid_F    := dv/top/top_tb.f
top_reset_mid_ARGS := +seed=1 +test=reset_mid

TESTS += top_first_access
top_first_access_TOP  := amp_top_tb
top_first_access_F    := dv/top/top_tb.f
top_first_access_ARGS := +seed=1 +test=first_access

TESTS += top_perf_throughput
top_perf_throughput_TOP  := amp_top_tb
top_perf_throughput_F    := dv/top/top_tb.f
top_perf_throughput_ARGS := +seed=1 +test=perf_throughput

TESTS += top_perf_corrupt
top_perf_corrupt_TOP  := amp_top_tb
top_perf_corrupt_F    := dv/top/top_tb.f
top_perf_corrupt_ARGS := +seed=1 +test=perf_corrupt

TESTS += top_perf_latency
top_perf_latency_TOP  := amp_top_tb
top_perf_latency_F    := dv/top/top_tb.f
top_perf_latency_ARGS := +seed=1 +test=perf_latency

TESTS += top_perf_release
top_perf_release_TOP  := amp_top_tb
top_perf_release_F    := dv/top/top_tb.f
top_perf_release_ARGS := +seed=1 +test=perf_release

TESTS += top_dr1
top_dr1_TOP  := amp_top_tb
top_dr1_F    := dv/top/top_tb.f
top_dr1_ARGS := +seed=1 +test=dr1

TESTS += top_random_wide
top_random_wide_TOP  := amp_top_tb
top_random_wide_F    := dv/top/top_tb.f
top_random_wide_ARGS := +seed=4 +test=random +wide

TESTS += top_random_wide_pnr
top_random_wide_pnr_TOP  := amp_top_tb
top_random_wide_pnr_F    := dv/top/top_tb_pnr.f
top_random_wide_pnr_ARGS := +seed=5 +test=random +wide

TESTS += top_lane_counters
top_lane_counters_TOP  := amp_top_tb
top_lane_counters_F    := dv/top/top_tb.f
top_lane_counters_ARGS := +seed=1 +test=lane_counters

TESTS += top_live_instrument
top_live_instrument_TOP  := amp_top_tb
top_live_instrument_F    := dv/top/top_tb.f
top_live_instrument_ARGS := +seed=1 +test=live_instrument
TESTS += top_defer_late
top_defer_late_TOP  := amp_top_tb
top_defer_late_F    := dv/top/top_tb.f
top_defer_late_ARGS := +seed=1 +test=defer_late

TESTS += top_defer_reuse
top_defer_reuse_TOP  := amp_top_tb
top_defer_reuse_F    := dv/top/top_tb_pnr.f
top_defer_reuse_ARGS := +seed=1 +test=defer_reuse

TESTS += top_defer_dwell_edge
top_defer_dwell_edge_TOP  := amp_top_tb
top_defer_dwell_edge_F    := dv/top/top_tb.f
top_defer_dwell_edge_ARGS := +seed=1 +test=defer_dwell_edge

TESTS += top_defer_wheel_turn
top_defer_wheel_turn_TOP  := amp_top_tb
top_defer_wheel_turn_F    := dv/top/top_tb.f
top_defer_wheel_turn_ARGS := +seed=1 +test=defer_wheel_turn

TESTS += top_defer_jump
top_defer_jump_TOP  := amp_top_tb
top_defer_jump_F    := dv/top/top_tb.f
top_defer_jump_ARGS := +seed=1 +test=defer_jump

TESTS += top_defer_time_event
top_defer_time_event_TOP  := amp_top_tb
top_defer_time_event_F    := dv/top/top_tb.f
top_defer_time_event_ARGS := +seed=1 +test=defer_time_event

TESTS += top_cancel_pending
top_cancel_pending_TOP  := amp_top_tb
top_cancel_pending_F    := dv/top/top_tb.f
top_cancel_pending_ARGS := +seed=1 +test=cancel_pending

TESTS += top_shift_wheel
top_shift_wheel_TOP  := amp_top_tb
top_shift_wheel_F    := dv/top/top_tb.f
top_shift_wheel_ARGS := +seed=1 +test=shift_wheel

TESTS += top_stp_modes
top_stp_modes_TOP  := amp_top_tb
top_stp_modes_F    := dv/top/top_tb.f
top_stp_modes_ARGS := +seed=1 +test=stp_modes

TESTS += top_stp_replace
top_stp_replace_TOP  := amp_top_tb
top_stp_replace_F    := dv/top/top_tb.f
top_stp_replace_ARGS := +seed=1 +test=stp_replace

TESTS += top_stp_fok
top_stp_fok_TOP  := amp_top_tb
top_stp_fok_F    := dv/top/top_tb.f
top_stp_fok_ARGS := +seed=1 +test=stp_fok

TESTS += top_stp_mrt
top_stp_mrt_TOP  := amp_top_tb
top_stp_mrt_F    := dv/top/top_tb.f
top_stp_mrt_ARGS := +seed=1 +test=stp_mrt

TESTS += top_mass_mixed
top_mass_mixed_TOP  := amp_top_tb
top_mass_mixed_F    := dv/top/top_tb.f
top_mass_mixed_ARGS := +seed=1 +test=mass_mixed

TESTS += top_mass_pending
top_mass_pending_TOP  := amp_top_tb
top_mass_pending_F    := dv/top/top_tb.f
top_mass_pending_ARGS := +seed=1 +test=mass_pending

TESTS += top_lane_down
top_lane_down_TOP  := amp_top_tb
top_lane_down_F    := dv/top/top_tb.f
top_lane_down_ARGS := +seed=1 +test=lane_down

TESTS += top_session_down_cancel
top_session_down_cancel_TOP  := amp_top_tb
top_session_down_cancel_F    := dv/top/top_tb.f
top_session_down_cancel_ARGS := +seed=1 +test=session_down_cancel

TESTS += top_purge_mid
top_purge_mid_TOP  := amp_top_tb
top_purge_mid_F    := dv/top/top_tb.f
top_purge_mid_ARGS := +seed=1 +test=purge_mid

TESTS += top_random_defer
top_random_defer_TOP  := amp_top_tb
top_random_defer_F    := dv/top/top_tb.f
top_random_defer_ARGS := +seed=1 +test=random_defer

TESTS += top_wheel_full
top_wheel_full_TOP  := amp_top_tb
top_wheel_full_F    := dv/top/top_tb.f
top_wheel_full_ARGS := +seed=1 +test=wheel_full

TESTS += top_random_defer_seed2
top_random_defer_seed2_TOP  := amp_top_tb
top_random_defer_seed2_F    := dv/top/top_tb.f
top_random_defer_seed2_ARGS := +seed=2 +test=random_defer

TESTS += top_auction_mixed
top_auction_mixed_TOP  := amp_top_tb
top_auction_mixed_F    := dv/top/top_tb.f
top_auction_mixed_ARGS := +seed=1 +test=auction_mixed

TESTS += top_auction_states
top_auction_states_TOP  := amp_top_tb
top_auction_states_F    := dv/top/top_tb.f
top_auction_states_ARGS := +seed=1 +test=auction_states

TESTS += top_auction_reset
top_auction_reset_TOP  := amp_top_tb
top_auction_reset_F    := dv/top/top_tb.f
top_auction_reset_ARGS := +seed=1 +test=auction_reset

TESTS += top_auction_random
top_auction_random_TOP  := amp_top_tb
top_auction_random_F    := dv/top/top_tb.f
top_auction_random_ARGS := +seed=1 +test=auction_random

TESTS += top_auction_random_seed2
top_auction_random_seed2_TOP  := amp_top_tb
top_auction_random_seed2_F    := dv/top/top_tb.f
top_auction_random_seed2_ARGS := +seed=2 +test=auction_random

TESTS += top_mrt_bucket_edges
top_mrt_bucket_edges_TOP  := amp_top_tb
top_mrt_bucket_edges_F    := dv/top/top_tb.f
top_mrt_bucket_edges_ARGS := +seed=1 +test=mrt_bucket_edges

TESTS += top_defer_commit
top_defer_commit_TOP  := amp_top_tb
top_defer_commit_F    := dv/top/top_tb.f
top_defer_commit_ARGS := +seed=1 +test=defer_commit

TESTS += top_defer_quiet
top_defer_quiet_TOP  := amp_top_tb
top_defer_quiet_F    := dv/top/top_tb.f
top_defer_quiet_ARGS := +seed=1 +test=defer_quiet

TESTS += top_mass_wheel_edge
top_mass_wheel_edge_TOP  := amp_top_tb
top_mass_wheel_edge_F    := dv/top/top_tb.f
top_mass_wheel_edge_ARGS := +seed=1 +test=mass_wheel_edge

TESTS += top_stp_replace_edge
top_stp_replace_edge_TOP  := amp_top_tb
top_stp_replace_edge_F    := dv/top/top_tb.f
top_stp_replace_edge_ARGS := +seed=1 +test=stp_replace_edge

TESTS += top_random_defer_long
top_random_defer_long_TOP  := amp_top_tb
top_random_defer_long_F    := dv/top/top_tb.f
top_random_defer_long_ARGS := +seed=1 +test=random_defer_long

TESTS += top_random_defer_long_seed2
top_random_defer_long_seed2_TOP  := amp_top_tb
top_random_defer_long_seed2_F    := dv/top/top_tb.f
top_random_defer_long_seed2_ARGS := +seed=2 +test=random_defer_long

TESTS += top_random_defer_long_seed3
top_random_defer_long_seed3_TOP  := amp_top_tb
top_random_defer_long_seed3_F    := dv/top/top_tb.f
top_random_defer_long_seed3_ARGS := +seed=3 +test=random_defer_long

TESTS += top_defer_jump_wrap
top_defer_jump_wrap_TOP  := amp_top_tb
top_defer_jump_wrap_F    := dv/top/top_tb.f
top_defer_jump_wrap_ARGS := +seed=1 +test=defer_jump_wrap

TESTS += top_random_defer_long_wrap
top_random_defer_long_wrap_TOP  := amp_top_tb
top_random_defer_long_wrap_F    := dv/top/top_tb.f
top_random_defer_long_wrap_ARGS := +seed=4 +test=random_defer_long +tod_start=fffe7960

TESTS += top_mrt_bucket_edges_wrap
top_mrt_bucket_edges_wrap_TOP  := amp_top_tb
top_mrt_bucket_edges_wrap_F    := dv/top/top_tb.f
top_mrt_bucket_edges_wrap_ARGS := +seed=1 +test=mrt_bucket_edges +tod_start=fffcf2c0

TESTS += top_mrt_idle_levels
top_mrt_idle_levels_TOP  := amp_top_tb
top_mrt_idle_levels_F    := dv/top/top_tb.f
top_mrt_idle_levels_ARGS := +seed=1 +test=mrt_idle_levels

TESTS += top_stp_uncross_edge
top_stp_uncross_edge_TOP  := amp_top_tb
top_stp_uncross_edge_F    := dv/top/top_tb.f
top_stp_uncross_edge_ARGS := +seed=1 +test=stp_uncross_edge

TESTS += top_defer_replace
top_defer_replace_TOP  := amp_top_tb
top_defer_replace_F    := dv/top/top_tb.f
top_defer_replace_ARGS := +seed=1 +test=defer_replace

TESTS += top_defer_reset
top_defer_reset_TOP  := amp_top_tb
top_defer_reset_F    := dv/top/top_tb.f
top_defer_reset_ARGS := +seed=1 +test=defer_reset

TESTS += top_random_defer_long_pnr
top_random_defer_long_pnr_TOP  := amp_top_tb
top_random_defer_long_pnr_F    := dv/top/top_tb_pnr.f
top_random_defer_long_pnr_ARGS := +seed=5 +test=random_defer_long +frames=12000

TESTS += top_mass_walk_choice
top_mass_walk_choice_TOP  := amp_top_tb
top_mass_walk_choice_F    := dv/top/top_tb.f
top_mass_walk_choice_ARGS := +seed=1 +test=mass_walk_choice

# The non-crossing mix of top_perf_throughput over fewer instruments
define top_perf_throughput_test
TESTS += top_perf_throughput_$(1)
top_perf_throughput_$(1)_TOP  := amp_top_tb
top_perf_throughput_$(1)_F    := dv/top/top_tb.f
top_perf_throughput_$(1)_ARGS := +seed=1 +test=perf_throughput +instruments=$(1)
endef

$(foreach count,1 2 4,$(eval $(call top_perf_throughput_test,$(count))))

TESTS += top_mrt_end
top_mrt_end_TOP  := amp_top_tb
top_mrt_end_F    := dv/top/top_tb.f
top_mrt_end_ARGS := +seed=1 +test=mrt_end +tod_start=fffffffffffceec0
TESTS += top_cover_lanes
top_cover_lanes_TOP  := amp_top_tb
top_cover_lanes_F    := dv/top/top_tb.f
top_cover_lanes_ARGS := +seed=1 +test=cover_lanes
# Seeds from the sweep of the random kinds, picked for their deferred cancels and uncrosses
TESTS += top_random_defer_long_wrap_seed103
top_random_defer_long_wrap_seed103_TOP  := amp_top_tb
top_random_defer_long_wrap_seed103_F    := dv/top/top_tb.f
top_random_defer_long_wrap_seed103_ARGS := +seed=103 +test=random_defer_long +tod_start=fffe7960

TESTS += top_random_defer_long_pnr_seed103
top_random_defer_long_pnr_seed103_TOP  := amp_top_tb
top_random_defer_long_pnr_seed103_F    := dv/top/top_tb_pnr.f
top_random_defer_long_pnr_seed103_ARGS := +seed=103 +test=random_defer_long +frames=12000

TESTS += top_auction_random_pnr_seed105
top_auction_random_pnr_seed105_TOP  := amp_top_tb
top_auction_random_pnr_seed105_F    := dv/top/top_tb_pnr.f
top_auction_random_pnr_seed105_ARGS := +seed=105 +test=auction_random

TESTS += top_random_defer_long_pnr_shift12
top_random_defer_long_pnr_shift12_TOP  := amp_top_tb
top_random_defer_long_pnr_shift12_F    := dv/top/top_tb_pnr.f
top_random_defer_long_pnr_shift12_ARGS := +seed=209 +test=random_defer_long +frames=12000 +shift=12

TESTS += top_lane_timeout_off
top_lane_timeout_off_TOP  := amp_top_tb
top_lane_timeout_off_F    := dv/top/top_tb.f
top_lane_timeout_off_ARGS := +seed=1 +test=lane_timeout_off

TESTS += top_lane_timeout_cut
top_lane_timeout_cut_TOP  := amp_top_tb
top_lane_timeout_cut_F    := dv/top/top_tb.f
top_lane_timeout_cut_ARGS := +seed=1 +test=lane_timeout_cut

TESTS += top_commit_status_instrument
top_commit_status_instrument_TOP  := amp_top_tb
top_commit_status_instrument_F    := dv/top/top_tb.f
top_commit_status_instrument_ARGS := +seed=1 +test=commit_status_instrument

TESTS += top_release_end
top_release_end_TOP  := amp_top_tb
top_release_end_F    := dv/top/top_tb.f
top_release_end_ARGS := +seed=1 +test=release_end +watchdog=30000

TESTS += top_defer_end_time
top_defer_end_time_TOP  := amp_top_tb
top_defer_end_time_F    := dv/top/top_tb.f
top_defer_end_time_ARGS := +seed=1 +test=defer_end_time +watchdog=30000

TESTS += top_time_event_end
top_time_event_end_TOP  := amp_top_tb
top_time_event_end_F    := dv/top/top_tb.f
top_time_event_end_ARGS := +seed=1 +test=time_event_end +watchdog=30000
