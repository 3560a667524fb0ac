SEQ_TESTS := basic merge_random merge_backpressure ties2 ties8 dr10 dr1 stall_timeout slow_lane \
  time_events idle dr11 rate latency admin refill rank_next dead_lane rejoin_time rejoin_due down_order \
  rejoin_snapshot reset random_timeouts timeout_off timeout_lower time_top

define seq_test
TESTS += seq_$(1)
seq_$(1)_TOP  := amp_sequencer_tb
seq_$(1)_F    := dv/seq/seq_tb.f
seq_$(1)_ARGS := +seed=1 +test=$(1)
endef

$(foreach name,$(SEQ_TESTS),$(eval $(call seq_test,$(name))))

TESTS += seq_merge_random_seed2
seq_merge_random_seed2_TOP  := amp_sequencer_tb
seq_merge_random_seed2_F    := dv/seq/seq_tb.f
seq_merge_random_seed2_ARGS := +seed=2 +test=merge_random

TESTS += seq_random_timeouts_seed2
seq_random_timeouts_seed2_TOP  := amp_sequencer_tb
seq_random_timeouts_seed2_F    := dv/seq/seq_tb.f
seq_random_timeouts_seed2_ARGS := +seed=2 +test=random_timeouts

TESTS += seq_random_timeouts_seed113
seq_random_timeouts_seed113_TOP  := amp_sequencer_tb
seq_random_timeouts_seed113_F    := dv/seq/seq_tb.f
seq_random_timeouts_seed113_ARGS := +seed=113 +test=random_timeouts
TESTS += seq_lane_enable
seq_lane_enable_TOP  := amp_sequencer_tb
seq_lane_enable_F    := dv/seq/seq_tb.f
seq_lane_enable_ARGS := +seed=1 +test=lane_enable
