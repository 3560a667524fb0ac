// Directed call auction scenarios of the engine testbench, with the uncross outcome written out by hand.

// ---------------------------------------------------------------------------
// SCRIPT HELPERS
// ---------------------------------------------------------------------------
int uncross_pulses;

always @(posedge clk) begin
  if (rst_n && count.uncross) uncross_pulses++;
end

task automatic want_admin(admin_op_e op, int instrument, commit_status_e status);
  report_t r;
  r            = '0;
  r.rtype      = RPT_ADMIN;
  r.instrument = 8'(instrument);
  r.aux        = {status, 4'b0000, op, 16'(next_seq)};
  script.reports.push_back(r);
endtask

task automatic want_state(int instrument, trading_state_e state);
  md_t m;
  m            = '0;
  m.mtype      = MD_STATE;
  m.instrument = 8'(instrument);
  m.state      = state;
  script.mds.push_back(m);
endtask

task automatic want_side_trade(int instrument, int side, int price, int qty, int match_id);
  want_trade(instrument, price, qty, match_id);
  script.mds[$].side = side[0];
endtask

// a state command whose reports are the script's, stamped like admin() stamps them
task automatic send_scripted_state(int instrument, trading_state_e state);
  event_t e;
  drain();
  script.seq = next_seq;
  foreach (script.reports[n]) begin
    script.reports[n].event_seq = next_seq;
    script.reports[n].ts        = last_ts;
  end
  foreach (script.mds[n]) script.mds[n].event_seq = next_seq;
  e                  = '0;
  e.kind             = EV_ADMIN;
  e.admin.op         = ADM_STATE;
  e.admin.tag        = 16'(next_seq);
  e.admin.instrument = 8'(instrument);
  e.admin.state      = state;
  send(e, last_ts);
  if (expected.size() != 1)
    fail($sformatf("seq %0d: %0d events waiting", script.seq, expected.size()));
  else expected[0] = script;
  script = new();
endtask

// The model does not uncross, so the orders the uncross took are taken out of it by hand.
task automatic model_take(int lane, coid_t coid, int qty);
  int id;
  id = model.by_key[model.order_key(lane, 0, coid)];
  model.orders[id].filled += qty_t'(qty);
  if (model.orders[id].filled == model.orders[id].qty) begin
    model.unqueue(id);
    model.retire(id);
  end
endtask

task automatic model_cancel(int lane, coid_t coid);
  int id;
  id = model.by_key[model.order_key(lane, 0, coid)];
  model.unqueue(id);
  model.retire(id);
endtask

// ---------------------------------------------------------------------------
// SCENARIOS
// ---------------------------------------------------------------------------
// Bids 1105 x 10 and 1101 x 5 (moved there by a crossing replace) against asks 1100 x 8 and
// 1104 x 6, reference 0. Volume 10 at 1104 and 1105 with imbalance 4 at both, so 1104 is
// nearest the reference. The later-entered asks are the aggressors of both fills.
task automatic auction_two_fills(int instrument);
  ts_t t;
  int  base;
  admin(ADM_STATE, instrument, TS_AUCTION, 0, 0, 0);
  t = last_ts + 100;
  add(0, 0, 64'hA1, instrument, 0, ORD_LIMIT, 1105, 10, t + 1);
  add(0, 0, 64'hA2, instrument, 0, ORD_LIMIT, 1103, 5, t + 2);
  add(1, 0, 64'hB1, instrument, 1, ORD_LIMIT, 1100, 8, t + 3);
  add(1, 0, 64'hB2, instrument, 1, ORD_LIMIT, 1104, 6, t + 4);
  add(1, 0, 64'hB3, instrument, 1, ORD_IOC, 1100, 1, t + 5);
  replace(0, 0, 64'hA2, instrument, 0, 1101, 5, t + 6);

  base = int'(model.match_id);
  want_report(RPT_FILL, RSN_NONE, 1, ORD_LIMIT, instrument, 1, 64'hB1, 1104, 8, 0, 8, base + 1);
  want_report(RPT_FILL, RSN_NONE, 0, ORD_LIMIT, instrument, 0, 64'hA1, 1104, 8, 2, 8, base + 1);
  want_report(RPT_FILL, RSN_NONE, 1, ORD_LIMIT, instrument, 1, 64'hB2, 1104, 2, 4, 2, base + 2);
  want_report(RPT_FILL, RSN_NONE, 0, ORD_LIMIT, instrument, 0, 64'hA1, 1104, 2, 0, 10, base + 2);
  want_admin(ADM_STATE, instrument, CMT_OK);
  want_side_trade(instrument, 1, 1104, 8, base + 1);
  want_level(1, instrument, 1100, 0, 0);
  want_side_trade(instrument, 1, 1104, 2, base + 2);
  want_level(0, instrument, 1105, 0, 0);
  want_level(1, instrument, 1104, 4, 1);
  want_state(instrument, TS_CONTINUOUS);
  send_scripted_state(instrument, TS_CONTINUOUS);
  model_take(1, 64'hB1, 8);
  model_take(0, 64'hA1, 10);
  model_take(1, 64'hB2, 2);
  model.match_id += 2;

  // the book left behind trades on in continuous
  t = last_ts;
  add(0, 0, 64'hA3, instrument, 0, ORD_LIMIT, 1104, 4, t + 10);
  cancel(0, 0, 64'hA2, instrument, 0, t + 20);
endtask

// Both orders of one account, STP cancel both, dwell 1000. A time event moves the admin stamp
// past the dwell, but MRT is judged at the last message, so neither order can go and the book
// stays crossed. After one more message both are eligible and both are cancelled.
task automatic auction_mrt_stamp(int instrument, int other);
  ts_t t;
  admin(ADM_STATE, instrument, TS_AUCTION, 0, 0, 0);
  t = last_ts + 100;
  add(0, 0, 64'hC1, instrument, 0, ORD_LIMIT, 1105, 5, t + 1);
  add(0, 0, 64'hC2, instrument, 1, ORD_LIMIT, 1100, 5, t + 2);
  time_event(t + 5000);

  stp_pulses = 0;
  want_admin(ADM_STATE, instrument, CMT_BOOK_CROSSED);
  send_scripted_state(instrument, TS_CONTINUOUS);
  model.state[instrument] = TS_AUCTION;

  add(1, 0, 64'hD1, other, 0, ORD_LIMIT, 1100, 1, t + 5001);
  want_report(RPT_CANCELLED, RSN_STP, 0, ORD_LIMIT, instrument, 0, 64'hC1, 1105, 5, 0, 0);
  want_report(RPT_CANCELLED, RSN_STP, 1, ORD_LIMIT, instrument, 0, 64'hC2, 1100, 5, 0, 0);
  want_admin(ADM_STATE, instrument, CMT_OK);
  want_level(0, instrument, 1105, 0, 0);
  want_level(1, instrument, 1100, 0, 0);
  want_state(instrument, TS_CONTINUOUS);
  send_scripted_state(instrument, TS_CONTINUOUS);
  model_cancel(0, 64'hC1);
  model_cancel(0, 64'hC2);
  drain();
  if (stp_pulses != 2) fail($sformatf("%0d self-trade cancel pulses, want 2", stp_pulses));
endtask

task automatic test_auction();
  setup_books(3);
  set_stp(1, STP_BOTH, MRT_REJECT, 1000);
  drain();
  uncross_pulses = 0;
  auction_two_fills(0);
  auction_mrt_stamp(1, 2);

  // from halted into continuous with nothing crossed: no uncross output
  admin(ADM_STATE, 0, TS_HALTED, 0, 0, 0);
  admin(ADM_STATE, 0, TS_CONTINUOUS, 0, 0, 0);
  drain();
  if (uncross_pulses != 4) fail($sformatf("%0d uncross pulses, want 4", uncross_pulses));
endtask

// Reset while an uncross of 200 orders runs, then the same engine trades and uncrosses again.
task automatic test_auction_reset();
  ts_t t;
  event_t e;
  int waited;
  setup_books(1);
  admin(ADM_STATE, 0, TS_AUCTION, 0, 0, 0);
  t = last_ts + 100;
  for (int k = 0; k < 100; k++) begin
    add(0, 0, 64'h1000 + k, 0, 0, ORD_LIMIT, 1100 + k % 20, 5, t + 2 * k + 1);
    add(1, 0, 64'h2000 + k, 0, 1, ORD_LIMIT, 1090 + k % 20, 5, t + 2 * k + 2);
  end
  drain();

  // the state command's reports are never checked, since the reset drops them
  e                  = '0;
  e.kind             = EV_ADMIN;
  e.admin.op         = ADM_STATE;
  e.admin.instrument = 8'd0;
  e.admin.state      = TS_CONTINUOUS;
  send(e, last_ts);
  waited = 0;
  while (!dut.u_match_core.uncross_busy && waited < 10000) begin
    @(posedge clk);
    waited++;
  end
  if (!dut.u_match_core.uncross_busy) fail("the uncross never started");
  repeat (150) @(posedge clk);
  if (!dut.u_match_core.uncross_busy) fail("the uncross ended before the reset");
  @(negedge clk);
  rst_n = 1'b0;
  #0.1;
  if (dut.u_match_core.uncross_busy || dut.u_match_core.uncross_done ||
      dut.u_match_core.u_issue.held_valid || dut.u_match_core.match_id_q != '0 ||
      dut.u_instrument_ctrl.uncross_wait || count != '0)
    fail("uncross state survives the reset");
  restart();
  if (dut.u_match_core.uncross_busy || dut.u_instrument_ctrl.uncross_wait)
    fail("uncross state after the reset");

  setup_books(1);
  drain();
  uncross_pulses = 0;
  auction_two_fills(0);
  drain();
  if (uncross_pulses != 1) fail($sformatf("%0d uncross pulses, want 1", uncross_pulses));
endtask
