-f rtl/amp_proof.f
dv/core/amp_defer_tb.sv
