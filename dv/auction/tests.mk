TESTS += auction_scan_narrow
auction_scan_narrow_TOP  := amp_auction_scan_tb
auction_scan_narrow_F    := dv/auction/scan_tb.f
auction_scan_narrow_ARGS := +seed=1 +test=narrow

TESTS += auction_scan_wide
auction_scan_wide_TOP  := amp_auction_scan_tb
auction_scan_wide_F    := dv/auction/scan_tb.f
auction_scan_wide_ARGS := +seed=2 +test=wide

TESTS += auction_scan_rules
auction_scan_rules_TOP  := amp_auction_scan_tb
auction_scan_rules_F    := dv/auction/scan_tb.f
auction_scan_rules_ARGS := +seed=3 +test=rules

TESTS += auction_scan_empty
auction_scan_empty_TOP  := amp_auction_scan_tb
auction_scan_empty_F    := dv/auction/scan_tb.f
auction_scan_empty_ARGS := +seed=4 +test=empty

TESTS += auction_scan_reset
auction_scan_reset_TOP  := amp_auction_scan_tb
auction_scan_reset_F    := dv/auction/scan_tb.f
auction_scan_reset_ARGS := +seed=5 +test=reset

TESTS += auction_exec_random
auction_exec_random_TOP  := amp_auction_exec_tb
auction_exec_random_F    := dv/auction/exec_tb.f
auction_exec_random_ARGS := +seed=62 +test=random

TESTS += auction_exec_stp
auction_exec_stp_TOP  := amp_auction_exec_tb
auction_exec_stp_F    := dv/auction/exec_tb.f
auction_exec_stp_ARGS := +seed=20 +test=stp

TESTS += auction_exec_dr5
auction_exec_dr5_TOP  := amp_auction_exec_tb
auction_exec_dr5_F    := dv/auction/exec_tb.f
auction_exec_dr5_ARGS := +seed=72 +test=dr5

TESTS += auction_exec_backpressure
auction_exec_backpressure_TOP  := amp_auction_exec_tb
auction_exec_backpressure_F    := dv/auction/exec_tb.f
auction_exec_backpressure_ARGS := +seed=16 +test=backpressure

TESTS += auction_exec_reset
auction_exec_reset_TOP  := amp_auction_exec_tb
auction_exec_reset_F    := dv/auction/exec_tb.f
auction_exec_reset_ARGS := +seed=48 +test=reset

TESTS += auction_exec_rate
auction_exec_rate_TOP  := amp_auction_exec_tb
auction_exec_rate_F    := dv/auction/exec_tb.f
auction_exec_rate_ARGS := +seed=50 +test=rate

TESTS += auction_exec_random_seed101
auction_exec_random_seed101_TOP  := amp_auction_exec_tb
auction_exec_random_seed101_F    := dv/auction/exec_tb.f
auction_exec_random_seed101_ARGS := +seed=101 +test=random
