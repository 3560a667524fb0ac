+define+AMP_CFG_PROOF
rtl/amp_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_instr_pkg.sv
rtl/amp_ladder_pkg.sv
rtl/amp_core_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_instr_recip.sv
rtl/amp_instr_table.sv
rtl/amp_instr_validate.sv
rtl/amp_instr_admin.sv
rtl/amp_instrument_ctrl.sv
rtl/amp_instrument_ctrl_sva.sv
rtl/amp_dir_hash.sv
rtl/amp_dir_cam.sv
rtl/amp_order_directory.sv
rtl/amp_order_directory_sva.sv
rtl/amp_store_free_list.sv
rtl/amp_store_session.sv
rtl/amp_order_store.sv
rtl/amp_order_store_sva.sv
rtl/amp_ladder_encode.sv
rtl/amp_ladder_occupancy.sv
rtl/amp_ladder_search.sv
rtl/amp_ladder_best.sv
rtl/amp_price_ladder.sv
rtl/amp_price_ladder_sva.sv
rtl/amp_mrt.sv
rtl/amp_core_issue.sv
rtl/amp_core_stage_lookup.sv
rtl/amp_core_stage_update.sv
rtl/amp_core_fill.sv
rtl/amp_core_report.sv
rtl/amp_core_queues.sv
rtl/amp_match_core.sv
rtl/amp_match_core_sva.sv
rtl/amp_engine.sv
-f dv/formal/book_sva.f
+incdir+dv/core
dv/core/amp_core_model.sv
dv/core/amp_engine_tb.sv
