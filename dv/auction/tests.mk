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
