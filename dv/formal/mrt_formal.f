-f rtl/amp_proof.f
dv/formal/amp_mrt_due_formal.sv
