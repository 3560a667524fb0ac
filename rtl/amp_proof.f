+define+AMP_CFG_PROOF
rtl/amp_pkg.sv
rtl/amp_instr_pkg.sv
rtl/amp_core_pkg.sv
rtl/amp_auction_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ladder_pkg.sv
rtl/amp_csr_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_reset_sync.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_lane_crc.sv
rtl/amp_lane_session_table.sv
rtl/amp_lane_checker.sv
rtl/amp_lane_checker_sva.sv
rtl/amp_seq_lane_buffer.sv
rtl/amp_seq_liveness.sv
rtl/amp_seq_select.sv
rtl/amp_seq_time_point.sv
rtl/amp_sequencer.sv
rtl/amp_seq_stream_check.sv
rtl/amp_sequencer_sva.sv
rtl/amp_dir_hash.sv
rtl/amp_instr_recip.sv
rtl/amp_instr_table.sv
rtl/amp_instr_validate.sv
rtl/amp_instr_admin.sv
rtl/amp_instrument_ctrl.sv
rtl/amp_instrument_ctrl_sva.sv
rtl/amp_dir_cam.sv
rtl/amp_order_directory.sv
rtl/amp_order_directory_sva.sv
rtl/amp_store_free_list.sv
rtl/amp_store_session.sv
rtl/amp_order_store.sv
rtl/amp_order_store_sva.sv
rtl/amp_ladder_encode.sv
rtl/amp_ladder_best.sv
rtl/amp_ladder_occupancy.sv
rtl/amp_ladder_search.sv
rtl/amp_price_ladder.sv
rtl/amp_price_ladder_sva.sv
rtl/amp_mrt.sv
rtl/amp_mrt_wheel.sv
rtl/amp_mrt_wheel_sva.sv
rtl/amp_core_issue.sv
rtl/amp_core_stage_lookup.sv
rtl/amp_core_update_items.sv
rtl/amp_core_update_retire.sv
rtl/amp_core_stage_update.sv
rtl/amp_core_stp.sv
rtl/amp_core_fill_lookahead.sv
rtl/amp_core_fill.sv
rtl/amp_auction.sv
rtl/amp_auction_side.sv
rtl/amp_auction_exec.sv
rtl/amp_auction_uncross.sv
rtl/amp_core_report.sv
rtl/amp_core_queues.sv
rtl/amp_core_hc.sv
rtl/amp_core_walk.sv
rtl/amp_core_walk_sva.sv
rtl/amp_core_schedule.sv
rtl/amp_core_status.sv
rtl/amp_match_core.sv
rtl/amp_match_core_sva.sv
rtl/amp_core_hc_sva.sv
rtl/amp_engine.sv
rtl/amp_publisher_seq.sv
rtl/amp_publisher_beats.sv
rtl/amp_publisher_merge.sv
rtl/amp_publisher.sv
rtl/amp_publisher_sva.sv
rtl/amp_csr_counters.sv
rtl/amp_csr_write.sv
rtl/amp_csr.sv
rtl/amp_csr_sva.sv
rtl/amp_top.sv
