TESTS += book_types
book_types_TOP  := amp_book_tb
book_types_F    := dv/book/book_tb.f
book_types_ARGS := +seed=1 +test=types

TESTS += book_rejects
book_rejects_TOP  := amp_book_tb
book_rejects_F    := dv/book/book_tb.f
book_rejects_ARGS := +seed=2 +test=rejects

TESTS += book_admin
book_admin_TOP  := amp_book_tb
book_admin_F    := dv/book/book_tb.f
book_admin_ARGS := +seed=3 +test=admin

TESTS += book_replace
book_replace_TOP  := amp_book_tb
book_replace_F    := dv/book/book_tb.f
book_replace_ARGS := +seed=4 +test=replace

TESTS += book_dwell
book_dwell_TOP  := amp_book_tb
book_dwell_F    := dv/book/book_tb.f
book_dwell_ARGS := +seed=5 +test=dwell

TESTS += book_wrap
book_wrap_TOP  := amp_book_tb
book_wrap_F    := dv/book/book_tb.f
book_wrap_ARGS := +seed=6 +test=wrap

TESTS += book_dirfull
book_dirfull_TOP  := amp_book_tb
book_dirfull_F    := dv/book/book_tb.f
book_dirfull_ARGS := +seed=7 +test=dirfull

TESTS += book_capacity
book_capacity_TOP  := amp_book_tb
book_capacity_F    := dv/book/book_tb.f
book_capacity_ARGS := +seed=8 +test=capacity +max_cycles=20000000

TESTS += book_deletes
book_deletes_TOP  := amp_book_tb
book_deletes_F    := dv/book/book_tb.f
book_deletes_ARGS := +seed=9 +test=deletes

TESTS += book_sessions
book_sessions_TOP  := amp_book_tb
book_sessions_F    := dv/book/book_tb.f
book_sessions_ARGS := +seed=10 +test=sessions

TESTS += book_random1
book_random1_TOP  := amp_book_tb
book_random1_F    := dv/book/book_tb.f
book_random1_ARGS := +seed=1 +test=random

TESTS += book_random2
book_random2_TOP  := amp_book_tb
book_random2_F    := dv/book/book_tb.f
book_random2_ARGS := +seed=2 +test=random

TESTS += book_random3
book_random3_TOP  := amp_book_tb
book_random3_F    := dv/book/book_tb.f
book_random3_ARGS := +seed=3 +test=random +ts_base=f000000000000000 +seq_base=800000000000

TESTS += book_random_fast4
book_random_fast4_TOP  := amp_book_tb
book_random_fast4_F    := dv/book/book_tb.f
book_random_fast4_ARGS := +seed=4 +test=random_fast

TESTS += book_random_hot5
book_random_hot5_TOP  := amp_book_tb
book_random_hot5_F    := dv/book/book_tb.f
book_random_hot5_ARGS := +seed=5 +test=random_hot

TESTS += book_random_hot6
book_random_hot6_TOP  := amp_book_tb
book_random_hot6_F    := dv/book/book_tb.f
book_random_hot6_ARGS := +seed=6 +test=random_hot

TESTS += book_reset
book_reset_TOP  := amp_book_tb
book_reset_F    := dv/book/book_tb.f
book_reset_ARGS := +seed=11 +test=reset

TESTS += book_throughput
book_throughput_TOP  := amp_book_tb
book_throughput_F    := dv/book/book_tb.f
book_throughput_ARGS := +seed=12 +test=throughput

TESTS += book_fill_rate
book_fill_rate_TOP  := amp_book_tb
book_fill_rate_F    := dv/book/book_tb.f
book_fill_rate_ARGS := +seed=13 +test=fill_rate

TESTS += book_pnr_random21
book_pnr_random21_TOP  := amp_book_tb
book_pnr_random21_F    := dv/book/book_tb_pnr.f
book_pnr_random21_ARGS := +seed=21 +test=random

TESTS += book_pnr_dirfull
book_pnr_dirfull_TOP  := amp_book_tb
book_pnr_dirfull_F    := dv/book/book_tb_pnr.f
book_pnr_dirfull_ARGS := +seed=22 +test=dirfull

TESTS += book_pnr_capacity
book_pnr_capacity_TOP  := amp_book_tb
book_pnr_capacity_F    := dv/book/book_tb_pnr.f
book_pnr_capacity_ARGS := +seed=23 +test=capacity

TESTS += book_hazards
book_hazards_TOP  := amp_book_tb
book_hazards_F    := dv/book/book_tb.f
book_hazards_ARGS := +seed=14 +test=hazards

TESTS += book_defer
book_defer_TOP  := amp_book_tb
book_defer_F    := dv/book/book_tb.f
book_defer_ARGS := +seed=31 +test=defer

TESTS += book_defer_wrap
book_defer_wrap_TOP  := amp_book_tb
book_defer_wrap_F    := dv/book/book_tb.f
book_defer_wrap_ARGS := +seed=32 +test=defer_wrap

TESTS += book_defer_wrap_high
book_defer_wrap_high_TOP  := amp_book_tb
book_defer_wrap_high_F    := dv/book/book_tb.f
book_defer_wrap_high_ARGS := +seed=33 +test=defer_wrap +ts_base=f000000000000000 +seq_base=800000000000

TESTS += book_defer_reuse
book_defer_reuse_TOP  := amp_book_tb
book_defer_reuse_F    := dv/book/book_tb.f
book_defer_reuse_ARGS := +seed=34 +test=defer_reuse +max_cycles=20000000

TESTS += book_wheel_full
book_wheel_full_TOP  := amp_book_tb
book_wheel_full_F    := dv/book/book_tb.f
book_wheel_full_ARGS := +seed=35 +test=wheel_full

TESTS += book_stp
book_stp_TOP  := amp_book_tb
book_stp_F    := dv/book/book_tb.f
book_stp_ARGS := +seed=36 +test=stp

TESTS += book_stp_rate
book_stp_rate_TOP  := amp_book_tb
book_stp_rate_F    := dv/book/book_tb.f
book_stp_rate_ARGS := +seed=37 +test=stp_rate

TESTS += book_walks
book_walks_TOP  := amp_book_tb
book_walks_F    := dv/book/book_tb.f
book_walks_ARGS := +seed=38 +test=walks

TESTS += book_walk_keys
book_walk_keys_TOP  := amp_book_tb
book_walk_keys_F    := dv/book/book_tb.f
book_walk_keys_ARGS := +seed=46 +test=walk_keys

TESTS += book_dr12
book_dr12_TOP  := amp_book_tb
book_dr12_F    := dv/book/book_tb.f
book_dr12_ARGS := +seed=39 +test=dr12 +max_cycles=20000000

TESTS += book_random_walks40
book_random_walks40_TOP  := amp_book_tb
book_random_walks40_F    := dv/book/book_tb.f
book_random_walks40_ARGS := +seed=40 +test=random_walks +events=6000

TESTS += book_random_walks41
book_random_walks41_TOP  := amp_book_tb
book_random_walks41_F    := dv/book/book_tb.f
book_random_walks41_ARGS := +seed=41 +test=random_walks

TESTS += book_random_walks_fast42
book_random_walks_fast42_TOP  := amp_book_tb
book_random_walks_fast42_F    := dv/book/book_tb.f
book_random_walks_fast42_ARGS := +seed=42 +test=random_walks_fast
TESTS += book_turnover
book_turnover_TOP  := amp_book_tb
book_turnover_F    := dv/book/book_tb.f
book_turnover_ARGS := +seed=15 +test=turnover +max_cycles=40000000

TESTS += book_relocate
book_relocate_TOP  := amp_book_tb
book_relocate_F    := dv/book/book_tb.f
book_relocate_ARGS := +seed=16 +test=relocate

# Review cases, each also under output backpressure
define book_review_test
TESTS += book_review_$(1) book_review_$(1)_bp
book_review_$(1)_TOP     := amp_book_tb
book_review_$(1)_F       := dv/book/book_tb.f
book_review_$(1)_ARGS    := +seed=$(2) +test=review_$(1)
book_review_$(1)_bp_TOP  := amp_book_tb
book_review_$(1)_bp_F    := dv/book/book_tb.f
book_review_$(1)_bp_ARGS := +seed=$(3) +test=review_$(1) +pressure
endef

$(eval $(call book_review_test,bucket,51,52))
$(eval $(call book_review_test,bucket_full,53,54))
$(eval $(call book_review_test,reuse,55,56))
$(eval $(call book_review_test,admin_walk,57,58))
$(eval $(call book_review_test,dwell,59,60))
$(eval $(call book_review_test,level,61,62))
# Directed match-core cases, with an always-ready consumer and no gaps between events
BOOK_CORE_TESTS := basic fills types replace mrt wrap dr3 dr7 sets cross_after stp

define book_core_test
TESTS += book_core_$(1)
book_core_$(1)_TOP  := amp_book_tb
book_core_$(1)_F    := dv/book/book_tb.f
book_core_$(1)_ARGS := +seed=1 +test=core_$(1) +ready=100 +gap=0
endef

$(foreach name,$(BOOK_CORE_TESTS),$(eval $(call book_core_test,$(name))))

TESTS += book_core_random
book_core_random_TOP  := amp_book_tb
book_core_random_F    := dv/book/book_tb.f
book_core_random_ARGS := +seed=1 +test=core_random +events=3000 +ready=70 +gap=0

TESTS += book_core_random_small
book_core_random_small_TOP  := amp_book_tb
book_core_random_small_F    := dv/book/book_tb_proof.f
book_core_random_small_ARGS := +seed=2 +test=core_random +events=3000 +ready=70 +gap=0

TESTS += book_core_reset
book_core_reset_TOP  := amp_book_tb
book_core_reset_F    := dv/book/book_tb.f
book_core_reset_ARGS := +seed=3 +test=core_reset +ready=80 +gap=0

TESTS += book_core_throughput
book_core_throughput_TOP  := amp_book_tb
book_core_throughput_F    := dv/book/book_tb.f
book_core_throughput_ARGS := +seed=1 +test=core_throughput +events=4000

TESTS += book_core_latency
book_core_latency_TOP  := amp_book_tb
book_core_latency_F    := dv/book/book_tb.f
book_core_latency_ARGS := +seed=1 +test=core_latency

TESTS += book_core_stp_rate
book_core_stp_rate_TOP  := amp_book_tb
book_core_stp_rate_F    := dv/book/book_tb.f
book_core_stp_rate_ARGS := +seed=1 +test=core_stp_rate
TESTS += book_auction_dr5
book_auction_dr5_TOP  := amp_book_tb
book_auction_dr5_F    := dv/book/book_tb.f
book_auction_dr5_ARGS := +seed=43 +test=auction_dr5

TESTS += book_auction_rules
book_auction_rules_TOP  := amp_book_tb
book_auction_rules_F    := dv/book/book_tb.f
book_auction_rules_ARGS := +seed=44 +test=auction_rules

TESTS += book_auction_time
book_auction_time_TOP  := amp_book_tb
book_auction_time_F    := dv/book/book_tb.f
book_auction_time_ARGS := +seed=45 +test=auction_time

TESTS += book_auction_settle
book_auction_settle_TOP  := amp_book_tb
book_auction_settle_F    := dv/book/book_tb.f
book_auction_settle_ARGS := +seed=49 +test=auction_settle

# The non-crossing mix of book_throughput over fewer instruments
define book_throughput_test
TESTS += book_throughput_$(1)
book_throughput_$(1)_TOP  := amp_book_tb
book_throughput_$(1)_F    := dv/book/book_tb.f
book_throughput_$(1)_ARGS := +seed=12 +test=throughput +instruments=$(1)
endef

$(foreach count,1 2 4,$(eval $(call book_throughput_test,$(count))))

TESTS += book_mrt_end
book_mrt_end_TOP  := amp_book_tb
book_mrt_end_F    := dv/book/book_tb.f
book_mrt_end_ARGS := +seed=47 +test=mrt_end

TESTS += book_mrt_end_full
book_mrt_end_full_TOP  := amp_book_tb
book_mrt_end_full_F    := dv/book/book_tb.f
book_mrt_end_full_ARGS := +seed=48 +test=mrt_end_full
TESTS += book_cover_points
book_cover_points_TOP  := amp_book_tb
book_cover_points_F    := dv/book/book_tb.f
book_cover_points_ARGS := +seed=1 +test=cover_points
# Seeds from the sweep of the random kinds, picked for their walks, deferrals and fills
TESTS += book_random120
book_random120_TOP  := amp_book_tb
book_random120_F    := dv/book/book_tb.f
book_random120_ARGS := +seed=120 +test=random

TESTS += book_random_hot117
book_random_hot117_TOP  := amp_book_tb
book_random_hot117_F    := dv/book/book_tb.f
book_random_hot117_ARGS := +seed=117 +test=random_hot

TESTS += book_random_walks111
book_random_walks111_TOP  := amp_book_tb
book_random_walks111_F    := dv/book/book_tb.f
book_random_walks111_ARGS := +seed=111 +test=random_walks

TESTS += book_random_walks_fast104
book_random_walks_fast104_TOP  := amp_book_tb
book_random_walks_fast104_F    := dv/book/book_tb.f
book_random_walks_fast104_ARGS := +seed=104 +test=random_walks_fast

TESTS += book_pnr_random_hot117
book_pnr_random_hot117_TOP  := amp_book_tb
book_pnr_random_hot117_F    := dv/book/book_tb_pnr.f
book_pnr_random_hot117_ARGS := +seed=117 +test=random_hot

TESTS += book_core_random_mrt109
book_core_random_mrt109_TOP  := amp_book_tb
book_core_random_mrt109_F    := dv/book/book_tb.f
book_core_random_mrt109_ARGS := +seed=109 +test=core_random +events=3000 +ready=70 +gap=0 +dwell=3
