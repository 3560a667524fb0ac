TESTS += pub_basic
pub_basic_TOP  := amp_publisher_tb
pub_basic_F    := dv/egress/publisher_tb.f
pub_basic_ARGS := +seed=1 +test=basic

TESTS += pub_backpressure
pub_backpressure_TOP  := amp_publisher_tb
pub_backpressure_F    := dv/egress/publisher_tb.f
pub_backpressure_ARGS := +seed=2 +test=backpressure

TESTS += pub_reset
pub_reset_TOP  := amp_publisher_tb
pub_reset_F    := dv/egress/publisher_tb.f
pub_reset_ARGS := +seed=3 +test=reset
