TESTS += common_fifo
common_fifo_TOP  := amp_common_tb
common_fifo_F    := dv/common/common_tb.f
common_fifo_ARGS := +seed=1 +test=fifo

TESTS += common_ram_sp
common_ram_sp_TOP  := amp_common_tb
common_ram_sp_F    := dv/common/common_tb.f
common_ram_sp_ARGS := +seed=2 +test=ram_sp

TESTS += common_ram_1r1w
common_ram_1r1w_TOP  := amp_common_tb
common_ram_1r1w_F    := dv/common/common_tb.f
common_ram_1r1w_ARGS := +seed=3 +test=ram_1r1w
