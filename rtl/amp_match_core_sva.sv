// Bound checker of the match core: handshakes, port schedule, occupancy in flight and level bitmap.
`ifndef SYNTHESIS
module amp_match_core_sva
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      vev_valid,
    input logic      vev_ready,
    input vevent_t   vev,
    input logic      out_valid,
    input logic      out_ready,
    input book_out_t out,
    input logic      advance,
    input logic      dir_hold,
    input logic      fill_active,

    // port requests of the stages and the fill loop
    input logic lookup_dir_valid,
    input logic update_dir_valid,
    input logic fill_dir_valid,
    input logic dir_resp_valid,
    input logic lookup_level_rd_en,
    input logic update_level_wr_en,
    input logic fill_level_rd_en,
    input logic fill_level_wr_en,
    input logic lookup_order_rd_en,
    input logic fill_order_rd_en,
    input logic update_rec_wr_en,
    input logic update_qty_wr_en,
    input logic fill_qty_wr_en,
    input logic fill_lnext_rd_en,
    input logic update_lnext_wr_en,
    input logic update_lprev_wr_en,
    input logic fill_lprev_wr_en,
    input logic update_item_valid,
    input logic fill_item_valid,
    input logic update_sess_push,
    input logic fill_sess_push,
    input logic sess_in_ready,
    input logic update_free_push,
    input logic fill_free_push,
    input logic free_in_ready,
    input logic update_occ_push,
    input logic fill_occ_push,
    input logic occ_in_ready,
    input logic report_in_ready,

    // port requests of the uncross
    input logic uncross_busy,
    input logic stages_empty,
    input logic uncross_dir_valid,
    input logic uncross_level_rd_en,
    input logic uncross_level_wr_en,
    input logic uncross_order_rd_en,
    input logic uncross_qty_wr_en,
    input logic uncross_lnext_rd_en,
    input logic uncross_lnext_wr_en,
    input logic uncross_lprev_wr_en,
    input logic uncross_item_valid,
    input logic uncross_sess_push,
    input logic uncross_free_push,
    input logic uncross_occ_push,

    // occupancy in flight and the uncross start
    input logic [NumInstruments-1:0] best_busy,
    input logic [NumInstruments-1:0] occ_pending,
    input logic                      uncross_start,
    input logic                      uncross_settled,

    // order and level writes for the bitmap shadow
    input logic        rec_en,
    input logic        rec_we,
    input handle_t     rec_addr,
    input order_rec_t  rec_wdata,
    input logic        free_valid,
    input logic        free_ready,
    input handle_t     free_handle,
    input logic        mrt_en,
    input logic        mrt_we,
    input level_addr_t mrt_addr,
    input level_mrt_t  mrt_wdata,
    input book_ev_t    level_wr_event,

    // level bitmap of a mass cancel's order, checked in stage 6
    input logic     decided_valid,
    input book_ev_t decided_event,
    input logic     mrt_mass_clear,

    // self-trade cancels of the fill loop
    input logic       prime_valid,
    input book_ev_t   prime_event,
    input book_out_t  fill_item,
    input handle_t    fill_free_handle,
    input handle_t    fill_qty_wr_addr,
    input order_qty_t fill_qty_wdata
);

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  a_vev_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    vev_valid && !vev_ready |=> vev_valid && $stable(
      vev
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out
  ));

  // ---------------------------------------------------------------------------
  // PORT SCHEDULE
  // ---------------------------------------------------------------------------
  a_directory_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lookup_dir_valid, update_dir_valid, fill_dir_valid, uncross_dir_valid}
  ));

  a_directory_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_dir_valid |-> ##3 (dir_resp_valid || dir_hold));

  a_level_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        lookup_level_rd_en,
        update_level_wr_en,
        fill_level_rd_en,
        fill_level_wr_en,
        uncross_level_rd_en,
        uncross_level_wr_en
      }
  ));

  a_record_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lookup_order_rd_en, fill_order_rd_en, update_rec_wr_en, uncross_order_rd_en}
  ));

  a_quantity_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        lookup_order_rd_en,
        fill_order_rd_en,
        update_qty_wr_en,
        fill_qty_wr_en,
        uncross_order_rd_en,
        uncross_qty_wr_en
      }
  ));

  a_next_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        lookup_order_rd_en,
        fill_lnext_rd_en,
        update_lnext_wr_en,
        uncross_lnext_rd_en,
        uncross_lnext_wr_en
      }
  ));

  a_prev_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lookup_order_rd_en, update_lprev_wr_en, fill_lprev_wr_en, uncross_lprev_wr_en}
  ));

  a_item_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {update_item_valid, fill_item_valid, uncross_item_valid}
  ));

  a_uncross_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      uncross_busy |-> stages_empty && !fill_active);

  a_freeze_only_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |-> fill_active);

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  // Issue reserves room for every event in flight, so no push ever waits.
  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (update_item_valid || fill_item_valid || uncross_item_valid) |-> report_in_ready);

  a_session_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (update_sess_push || fill_sess_push || uncross_sess_push) |-> sess_in_ready && $onehot(
      {update_sess_push, fill_sess_push, uncross_sess_push}
  ));

  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (update_free_push || fill_free_push || uncross_free_push) |-> free_in_ready && $onehot(
      {update_free_push, fill_free_push, uncross_free_push}
  ));

  a_occupancy_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (update_occ_push || fill_occ_push || uncross_occ_push) |-> occ_in_ready && $onehot(
      {update_occ_push, fill_occ_push, uncross_occ_push}
  ));

  // ---------------------------------------------------------------------------
  // OCCUPANCY IN FLIGHT
  // ---------------------------------------------------------------------------
  // An instrument stays pending until a cycle after the best-price search of
  // its last request, and the uncross starts only with nothing pending, so its
  // first check always finds the book settled.
  a_best_search_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (best_busy & ~occ_pending) == '0);

  a_uncross_starts_settled :
  assert property (@(posedge clk) disable iff (!rst_n) uncross_start |=> uncross_settled);

  // ---------------------------------------------------------------------------
  // LEVEL BITMAP
  // ---------------------------------------------------------------------------
  // A shadow keeps the entry time and level of every order from its record
  // writes. Whenever a level bitmap under the live dwell mask is clear, when
  // it is written and when a mass cancel reads it, every order still on the
  // level must be eligible at the time of that event.
  ts_t                          shadow_entry_ts[NumOrders];
  level_addr_t                  shadow_level   [NumOrders];
  logic                         shadow_live    [NumOrders];
  book_ev_t                     writer;
  logic        [MrtBuckets-1:0] writer_mask;
  logic                         writer_clear;

  assign writer = level_wr_event;
  assign writer_mask = mrt_read_mask(writer.vev.cfg.mrt_clear_from);
  assign writer_clear = mrt_en && mrt_we && writer.vev.cfg.mrt_mode != MRT_OFF &&
      (mrt_wdata.bitmap & writer_mask) == '0;

  // event in stage 6
  logic     reader_valid_q;
  book_ev_t reader_q;
  logic     reader_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_valid_q <= 1'b0;
    end else if (advance) begin
      reader_valid_q <= decided_valid && !dir_hold;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      reader_q <= decided_event;
    end
  end

  assign reader_clear = reader_valid_q && mrt_mass_clear && reader_q.op == OP_HCANCEL &&
      reader_q.hc_kind == HC_MASS && reader_q.vev.cfg.mrt_mode != MRT_OFF;

  function automatic void check_level(input level_addr_t level, input ts_t ts, input dwell_t dwell,
                                      input string what);
    for (int h = 0; h < NumOrders; h++) begin
      if (shadow_live[h] && shadow_level[h] == level && ts - shadow_entry_ts[h] < ts_t'(dwell)) begin
        $error("level %0h %s with a clear bitmap at %0d holds handle %0d entered at %0d", level,
               what, ts, h, shadow_entry_ts[h]);
      end
    end
  endfunction

  logic unused_fields;

  assign unused_fields = ^{rec_wdata, mrt_wdata, writer, prime_event, fill_item, reader_q};

  // ---------------------------------------------------------------------------
  // SELF-TRADE PREVENTION
  // ---------------------------------------------------------------------------
  // The crossing order's time, settings and account are held from stage 0.
  // A replace brings its stored account, which is not known there.
  logic      cross_new_q;
  ts_t       cross_ts_q;
  stp_mode_e cross_stp_q;
  mrt_mode_e cross_mrt_q;
  dwell_t    cross_dwell_q;
  account_t  cross_account_q;
  account_t  shadow_account  [NumOrders];
  logic      stp_cancel;

  always @(posedge clk) begin
    if (prime_valid) begin
      cross_new_q     <= prime_event.op == OP_NEW;
      cross_ts_q      <= prime_event.vev.ev.ts;
      cross_stp_q     <= prime_event.vev.cfg.stp_mode;
      cross_mrt_q     <= prime_event.vev.cfg.mrt_mode;
      cross_dwell_q   <= prime_event.vev.cfg.dwell;
      cross_account_q <= prime_event.vev.ev.msg.account;
    end
  end

  assign stp_cancel = fill_item_valid && !fill_item.is_md && fill_item.report.rtype == RPT_CANCELLED;

  a_stp_cancel_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    stp_cancel |-> fill_item.report.reason == RSN_STP && fill_free_push &&
                   (cross_stp_q == STP_RESTING || cross_stp_q == STP_BOTH));

  // a deferred cancel that fires later must find the removed order gone
  a_removed_quantity_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_free_push |-> fill_qty_wr_en && fill_qty_wr_addr == fill_free_handle &&
                       (fill_qty_wdata.filled == fill_qty_wdata.qty || !fill_qty_wdata.cancel_pending));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NumOrders; h++) begin
        shadow_live[h] <= 1'b0;
      end
    end else begin
      if (stp_cancel && (!shadow_live[fill_free_handle] ||
                         (cross_new_q && shadow_account[fill_free_handle] != cross_account_q))) begin
        $error("self-trade cancel of handle %0d, not resting or of another account",
               fill_free_handle);
      end
      if (stp_cancel && cross_mrt_q != MRT_OFF &&
          cross_ts_q - shadow_entry_ts[fill_free_handle] < ts_t'(cross_dwell_q)) begin
        $error("self-trade cancel at %0d of handle %0d entered at %0d, inside the dwell",
               cross_ts_q, fill_free_handle, shadow_entry_ts[fill_free_handle]);
      end
      if (writer_clear) begin
        check_level(mrt_addr, writer.vev.ev.ts, writer.vev.cfg.dwell, "written");
      end
      if (reader_clear) begin
        check_level(level_address(reader_q.rec.instrument, reader_q.rec.side, reader_q.rec.level),
                    reader_q.vev.ev.ts, reader_q.vev.cfg.dwell, "read by a mass cancel");
      end
      if (free_valid && free_ready) begin
        shadow_live[free_handle] <= 1'b0;
      end
      if (rec_en && rec_we) begin
        shadow_live[rec_addr] <= 1'b1;
        shadow_entry_ts[rec_addr] <= rec_wdata.entry_ts;
        shadow_account[rec_addr] <= rec_wdata.account;
        shadow_level[rec_addr] <= level_address(
            rec_wdata.instrument, rec_wdata.side, rec_wdata.level
        );
      end
    end
  end

endmodule

bind amp_match_core amp_match_core_sva u_amp_match_core_sva (
    .clk(clk),
    .rst_n(rst_n),
    .vev_valid(vev_valid),
    .vev_ready(vev_ready),
    .vev(vev),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out(out),
    .advance(advance),
    .dir_hold(dir_hold),
    .fill_active(fill_active),
    .lookup_dir_valid(lookup_dir_valid),
    .update_dir_valid(update_dir_valid),
    .fill_dir_valid(fill_dir_valid),
    .dir_resp_valid(dir_resp_valid),
    .lookup_level_rd_en(lookup_level_rd_en),
    .update_level_wr_en(update_level_wr_en),
    .fill_level_rd_en(fill_level_rd_en),
    .fill_level_wr_en(fill_level_wr_en),
    .lookup_order_rd_en(lookup_order_rd_en),
    .fill_order_rd_en(fill_order_rd_en),
    .update_rec_wr_en(update_rec_wr_en),
    .update_qty_wr_en(update_qty_wr_en),
    .fill_qty_wr_en(fill_qty_wr_en),
    .fill_lnext_rd_en(fill_lnext_rd_en),
    .update_lnext_wr_en(update_lnext_wr_en),
    .update_lprev_wr_en(update_lprev_wr_en),
    .fill_lprev_wr_en(fill_lprev_wr_en),
    .update_item_valid(update_item_valid),
    .fill_item_valid(fill_item_valid),
    .update_sess_push(update_sess_push),
    .fill_sess_push(fill_sess_push),
    .sess_in_ready(sess_in_ready),
    .update_free_push(update_free_push),
    .fill_free_push(fill_free_push),
    .free_in_ready(free_in_ready),
    .update_occ_push(update_occ_push),
    .fill_occ_push(fill_occ_push),
    .occ_in_ready(occ_in_ready),
    .report_in_ready(report_in_ready),
    .uncross_busy(uncross_busy),
    .stages_empty(stage_count == '0),
    .uncross_dir_valid(uncross_dir_valid),
    .uncross_level_rd_en(uncross_level_rd_en),
    .uncross_level_wr_en(uncross_level_wr_en),
    .uncross_order_rd_en(uncross_order_rd_en),
    .uncross_qty_wr_en(uncross_qty_wr_en),
    .uncross_lnext_rd_en(uncross_lnext_rd_en),
    .uncross_lnext_wr_en(uncross_lnext_wr_en),
    .uncross_lprev_wr_en(uncross_lprev_wr_en),
    .uncross_item_valid(uncross_item_valid),
    .uncross_sess_push(uncross_sess_push),
    .uncross_free_push(uncross_free_push),
    .uncross_occ_push(uncross_occ_push),
    .best_busy(best_busy),
    .occ_pending(occ_pending),
    .uncross_start(uncross_start),
    .uncross_settled(uncross_settled_q),
    .rec_en(rec_en),
    .rec_we(rec_we),
    .rec_addr(rec_addr),
    .rec_wdata(rec_wdata),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .free_handle(free_handle),
    .mrt_en(mrt_en),
    .mrt_we(mrt_we),
    .mrt_addr(mrt_addr),
    .mrt_wdata(mrt_wdata),
    .level_wr_event(update_level_wr_event),
    .prime_valid(prime_valid),
    .prime_event(prime_event),
    .fill_item(fill_item),
    .fill_free_handle(fill_free_handle),
    .fill_qty_wr_addr(fill_qty_wr_addr),
    .fill_qty_wdata(fill_qty_wdata),
    .decided_valid(decided_valid),
    .decided_event(decided_event),
    .mrt_mass_clear(mrt_mass_clear)
);
`endif
