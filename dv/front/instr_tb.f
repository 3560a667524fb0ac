rtl/amp_pkg.sv
rtl/amp_instr_pkg.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_dir_hash.sv
rtl/amp_instr_recip.sv
rtl/amp_instr_table.sv
rtl/amp_instr_validate.sv
rtl/amp_instr_admin.sv
rtl/amp_instrument_ctrl.sv
rtl/amp_instrument_ctrl_sva.sv
+incdir+dv/front
dv/front/amp_instrument_ctrl_tb.sv
