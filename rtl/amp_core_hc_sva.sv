// Bound checker of cancels by handle and deferrals, and of the walker's port slots.
`ifndef SYNTHESIS
module amp_core_hc_sva
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decision of stage 5
    input logic     decided_valid,
    input book_ev_t decided_event,

    // ladder and level-next port requests
    input logic lookup_level_rd_en,
    input logic update_level_wr_en,
    input logic fill_level_rd_en,
    input logic fill_level_wr_en,
    input logic walk_level_rd_en,
    input logic walk_level_rd_gnt,
    input logic lookup_order_rd_en,
    input logic update_lnext_wr_en,
    input logic fill_lnext_rd_en,
    input logic walk_lnext_rd_en,
    input logic walk_lnext_rd_gnt,
    input logic fill_search_valid,
    input logic walk_search_valid,

    // wheel
    input logic push_valid,
    input logic adv_busy
);

  // ---------------------------------------------------------------------------
  // DECISIONS
  // ---------------------------------------------------------------------------
  book_ev_t e;
  logic     cancels;
  logic     forced;
  ts_t      age;

  assign e       = decided_event;
  assign cancels = e.action == ACT_CANCEL || e.action == ACT_REPLACE_FILLED;
  assign forced  = e.op == OP_HCANCEL && e.hc_kind == HC_FORCE;
  assign age     = e.vev.ev.ts - e.rec.entry_ts;

  logic unused_fields;

  assign unused_fields = ^e;

  a_fire_same_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    decided_valid && e.op == OP_HCANCEL && e.hc_kind == HC_FIRE && e.action == ACT_CANCEL |->
    e.rec.entry_seq == e.hc_entry_seq);

  a_defer_ineligible :
  assert property (@(posedge clk) disable iff (!rst_n)
    decided_valid && e.action == ACT_DEFER |->
    e.vev.cfg.mrt_mode == MRT_DEFER && !e.eligible && age < ts_t'(e.vev.cfg.dwell));

  // The age is taken at the decision from the event time and the stored entry time. A firing
  // is held to the dwell in force when its cancel was deferred, which a later commit may have
  // changed, so the deferral's dwell is kept by the order's entry sequence number.
  logic   fires;
  dwell_t deferral_dwell[seq_t];

  assign fires = e.op == OP_HCANCEL && e.hc_kind == HC_FIRE;

  always @(posedge clk) begin
    if (rst_n && decided_valid && e.action == ACT_DEFER) begin
      deferral_dwell[e.rec.entry_seq] = e.vev.cfg.dwell;
    end
  end

  // The assertion reads the deferral through these signals, because Verilator copies every
  // array that an assertion names at each time step, and this one grows with every deferral.
  logic   deferral_known;
  dwell_t deferral_held;

  assign deferral_known = deferral_dwell.exists(e.rec.entry_seq);

  /* verilator coverage_off */
  always_comb begin
    deferral_held = '0;
    if (deferral_known) begin
      deferral_held = deferral_dwell[e.rec.entry_seq];
    end
  end
  /* verilator coverage_on */

  a_cancel_old_enough :
  assert property (@(posedge clk) disable iff (!rst_n)
    decided_valid && cancels && !forced && !fires && e.vev.cfg.mrt_mode != MRT_OFF |->
    e.vev.ev.ts >= e.rec.entry_ts && age >= ts_t'(e.vev.cfg.dwell));

  a_fire_old_enough :
  assert property (@(posedge clk) disable iff (!rst_n)
    decided_valid && cancels && fires |->
    deferral_known && e.vev.ev.ts >= e.rec.entry_ts && age >= ts_t'(deferral_held));

  // ---------------------------------------------------------------------------
  // PORT SLOTS
  // ---------------------------------------------------------------------------
  a_level_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lookup_level_rd_en, update_level_wr_en, fill_level_rd_en, fill_level_wr_en, walk_level_rd_en}
  ));

  a_next_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lookup_order_rd_en, update_lnext_wr_en, fill_lnext_rd_en, walk_lnext_rd_en}
  ));

  a_walk_level_slot :
  assert property (@(posedge clk) disable iff (!rst_n) walk_level_rd_en |-> walk_level_rd_gnt);

  a_walk_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n) walk_lnext_rd_en |-> walk_lnext_rd_gnt);

  a_search_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_search_valid && walk_search_valid));

  a_push_outside_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_valid && adv_busy));

endmodule

bind amp_match_core amp_core_hc_sva u_amp_core_hc_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .decided_valid     (decided_valid),
    .decided_event     (decided_event),
    .lookup_level_rd_en(lookup_level_rd_en),
    .update_level_wr_en(update_level_wr_en),
    .fill_level_rd_en  (fill_level_rd_en),
    .fill_level_wr_en  (fill_level_wr_en),
    .walk_level_rd_en  (walk_level_rd_en),
    .walk_level_rd_gnt (walk_level_rd_gnt),
    .lookup_order_rd_en(lookup_order_rd_en),
    .update_lnext_wr_en(update_lnext_wr_en),
    .fill_lnext_rd_en  (fill_lnext_rd_en),
    .walk_lnext_rd_en  (walk_lnext_rd_en),
    .walk_lnext_rd_gnt (walk_lnext_rd_gnt),
    .fill_search_valid (fill_search_valid),
    .walk_search_valid (walk_search_valid),
    .push_valid        (push_valid),
    .adv_busy          (adv_busy)
);
`endif
