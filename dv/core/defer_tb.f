-f rtl/amp_full.f
dv/core/amp_defer_tb.sv
