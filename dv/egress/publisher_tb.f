rtl/amp_pkg.sv
dv/egress/amp_egress_tb_pkg.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_publisher_seq.sv
rtl/amp_publisher_beats.sv
rtl/amp_publisher_merge.sv
rtl/amp_publisher.sv
rtl/amp_publisher_sva.sv
dv/egress/amp_publisher_tb.sv
