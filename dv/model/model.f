rtl/amp_pkg.sv
dv/model/amp_ref_model.sv
dv/model/model_selftest.sv
