// Bound checks of instrument control: handshakes, credits and quiet-point updates.
`ifndef SYNTHESIS
module amp_instrument_ctrl_sva
  import amp_pkg::*;
  import amp_instr_pkg::*;
#(
    parameter int unsigned OutputDepth = ValidateStages + 2,
    localparam int unsigned OccupancyWidth = $clog2(OutputDepth + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                ev_valid,
    input logic                                ev_ready,
    input event_t                              ev,
    input logic                                vev_valid,
    input logic                                vev_ready,
    input vevent_t                             vev,
    input bucket_shift_t                       bucket_shift,
    input logic                                accept,
    input logic           [OccupancyWidth-1:0] occupancy_q,
    input logic           [ValidateStages-1:0] stage_valid,
    input logic           [OccupancyWidth-1:0] queue_count,
    input logic                                result_valid,
    input logic                                result_ready,
    input logic                                admin_hold,
    input trading_state_e                      entry_state,
    input price_t                              entry_tick,
    input qty_t                                entry_lot,
    input price_t                              entry_band_low,
    input price_t                              entry_band_high,
    input logic                                commit_wr_en,
    input logic                                state_wr_en,
    input logic                                clear_wr_en
);

  logic held_admin;
  logic vev_priced;

  assign held_admin = ev.kind == EV_ADMIN
      && (ev.admin.op == ADM_STATE || ev.admin.op == ADM_COMMIT
          || ev.admin.op == ADM_BUCKET_SHIFT);

  assign vev_priced = vev.ev.kind == EV_MESSAGE
      && (vev.ev.msg.kind == MSG_REPLACE
          || (vev.ev.msg.kind == MSG_NEW && vev.ev.msg.order_type != ORD_MARKET));

  // HANDSHAKES
  a_ev_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev
  ));

  a_vev_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      vev_valid && !vev_ready |=> vev_valid && $stable(
      vev
  ));

  // CREDITS
  a_queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_ready);

  a_occupancy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_q) == $countones(
      stage_valid
  ) + 32'(queue_count));

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_q) <= OutputDepth);

  // QUIET POINT
  a_admin_alone :
  assert property (@(posedge clk) disable iff (!rst_n) accept && held_admin |-> occupancy_q == '0);

  a_table_writes_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_wr_en || state_wr_en || clear_wr_en |-> occupancy_q == '0 && admin_hold);

  a_bucket_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bucket_shift >= BucketShiftMin && bucket_shift <= BucketShiftMax);

  // LIVE ENTRY
  a_trading_entry_sane :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && entry_state != TS_HALTED
      |-> entry_tick >= price_t'(1) && entry_lot != '0 && entry_band_low <= entry_band_high);

  // VALIDATED EVENT
  a_level_price :
  assert property (@(posedge clk) disable iff (!rst_n)
      vev_valid && vev_priced && vev.reject == RSN_NONE
      |-> 64'(signed'(vev.cfg.band_low)) + 64'(vev.level) * 64'(signed'(vev.cfg.tick))
          == 64'(signed'(vev.ev.msg.price)) && vev.level <= vev.cfg.top_level);

  a_status_only_for_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vev_valid && vev.admin_status != CMT_OK
      |-> vev.ev.kind == EV_ADMIN
          && (vev.ev.admin.op == ADM_STATE || vev.ev.admin.op == ADM_COMMIT
              || vev.ev.admin.op == ADM_BUCKET_SHIFT));

  a_reject_only_orders :
  assert property (@(posedge clk) disable iff (!rst_n)
      vev_valid && vev.reject != RSN_NONE
      |-> vev.ev.kind == EV_MESSAGE
          && (vev.ev.msg.kind == MSG_NEW || vev.ev.msg.kind == MSG_REPLACE));

endmodule

bind amp_instrument_ctrl amp_instrument_ctrl_sva #(
    .OutputDepth(OutputDepth)
) u_amp_instrument_ctrl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ev_valid(ev_valid),
    .ev_ready(ev_ready),
    .ev(ev),
    .vev_valid(vev_valid),
    .vev_ready(vev_ready),
    .vev(vev),
    .bucket_shift(bucket_shift),
    .accept(accept),
    .occupancy_q(occupancy_q),
    .stage_valid(stage_valid),
    .queue_count(queue_count),
    .result_valid(result_valid),
    .result_ready(result_ready),
    .admin_hold(admin_hold),
    .entry_state(event_entry.state),
    .entry_tick(event_entry.cfg.tick),
    .entry_lot(event_entry.cfg.lot),
    .entry_band_low(event_entry.cfg.band_low),
    .entry_band_high(event_entry.cfg.band_high),
    .commit_wr_en(commit_wr_en),
    .state_wr_en(state_wr_en),
    .clear_wr_en(clear_wr_en)
);
`endif
