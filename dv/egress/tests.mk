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

TESTS += csr_registers
csr_registers_TOP  := amp_csr_tb
csr_registers_F    := dv/egress/csr_tb.f
csr_registers_ARGS := +seed=11 +test=registers

TESTS += csr_doorbells
csr_doorbells_TOP  := amp_csr_tb
csr_doorbells_F    := dv/egress/csr_tb.f
csr_doorbells_ARGS := +seed=12 +test=doorbells

TESTS += csr_counters
csr_counters_TOP  := amp_csr_tb
csr_counters_F    := dv/egress/csr_tb.f
csr_counters_ARGS := +seed=13 +test=counters

TESTS += csr_reset
csr_reset_TOP  := amp_csr_tb
csr_reset_F    := dv/egress/csr_tb.f
csr_reset_ARGS := +seed=14 +test=reset

TESTS += csr_saturation
csr_saturation_TOP  := amp_csr_saturation_tb
csr_saturation_F    := dv/egress/csr_tb.f
csr_saturation_ARGS := +seed=15 +test=saturation
