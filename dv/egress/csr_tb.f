rtl/amp_pkg.sv
rtl/amp_csr_pkg.sv
dv/egress/amp_egress_tb_pkg.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_csr_counters.sv
rtl/amp_csr_write.sv
rtl/amp_csr.sv
rtl/amp_csr_sva.sv
dv/egress/amp_csr_tb.sv
dv/egress/amp_csr_saturation_tb.sv
