// Tests of the top-level testbench, methods of its environment class, chosen by +test=NAME.

// ---------------------------------------------------------------------------
// SMOKE
// ---------------------------------------------------------------------------
task test_smoke();
  start_run();
  open_session(0, 1, 11);
  open_session(1, 2, 22);
  open_instrument(0, default_config());
  post(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'hA1, 150, 20));
  post(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hB1, 150, 10));
  post(0, cancel_order(SIDE_SELL, 0, 1, 'hA1));
  drain();
  if (model.fills_done != 1) tb_error("smoke: no fill");
endtask

// ---------------------------------------------------------------------------
// LANE CHECKS
// ---------------------------------------------------------------------------
task test_lane_rejects();
  amp_frame frame;
  msg_fields_t order;
  start_run();
  lane_session(2, 5, 1, 25);
  lane_session(3, 5, 1, 35);
  order = new_order(ORD_LIMIT, SIDE_BUY, 0, 5, 'h77, 120, 10);

  // framing: every short length, then long frames
  for (int keep = 1; keep < MessageBeats; keep++) begin
    frame = send(2, order);
    frame.corrupt = CORRUPT_TRUNCATE;
  end
  for (int i = 0; i < 4; i++) begin
    frame = send(2, order);
    frame.corrupt = CORRUPT_OVERLONG;
  end

  // content: every corruption on every message type
  for (int kind = MSG_NEW; kind <= MSG_HEARTBEAT; kind++) begin
    msg_fields_t fields = order;
    fields.kind = byte'(kind);
    if (kind != MSG_NEW) fields.order_type = 0;
    if (kind == MSG_CANCEL || kind == MSG_MASS_CANCEL || kind == MSG_HEARTBEAT) begin
      fields.price = 0;
      fields.qty   = 0;
    end
    if (kind == MSG_MASS_CANCEL || kind == MSG_HEARTBEAT) fields.coid = 0;
    if (kind == MSG_HEARTBEAT) begin
      fields.side = 0;
      fields.instrument = 0;
      fields.session = 0;
    end
    for (int c = CORRUPT_BIT_FLIP; c <= CORRUPT_FUTURE; c++) begin
      frame = send(2, fields);
      frame.corrupt = corrupt_e'(c);
      frame.gap_before = 3;
    end
  end

  // lane session table: session 6 is not enabled, and lane 3's table is separate
  post(2, new_order(ORD_LIMIT, SIDE_BUY, 0, 6, 'h78, 120, 10));
  post(3, new_order(ORD_LIMIT, SIDE_BUY, 0, 6, 'h79, 120, 10));
  lane_session(2, 6, 1, 26);
  post(2, new_order(ORD_LIMIT, SIDE_BUY, 0, 6, 'h7A, 120, 10));

  // the future bound, one ns over it and exactly on it
  wait_lanes_idle();
  heartbeat_enable[2] = 0;
  repeat (32) @(posedge vif.clk);
  frame = send(2, cancel_order(SIDE_BUY, 0, 5, 'h7B));
  frame.stamp = STAMP_SKEW_EDGE;
  frame.skew_delta = 1;
  wait_frame(frame);
  if (frame.done_tod + skew_ns + 1 != frame.ts)
    tb_error($sformatf("future edge missed: ts %0d tod %0d", frame.ts, frame.done_tod));
  frame = send(2, cancel_order(SIDE_BUY, 0, 5, 'h7C));
  frame.stamp = STAMP_SKEW_EDGE;
  wait_frame(frame);
  if (frame.done_tod + skew_ns != frame.ts) tb_error("future bound missed");
  if (!frame.result.accepted) tb_error("a message on the future bound was rejected by the model");
  heartbeat_enable[2] = 1;

  // invalid mass cancels
  for (int i = 0; i < 4; i++) begin
    frame = send(3, msg_fields(MSG_MASS_CANCEL, 0, 2, 255, 5, 0, 0, 0, 0));
    frame.corrupt = CORRUPT_FIELD;
  end
  drain();
  for (int reason = RSN_TRUNCATED; reason <= RSN_TS_FUTURE; reason++)
    expect_reason(reason, "lane rejects");
  check_registers("lane rejects");
endtask

// ---------------------------------------------------------------------------
// ENGINE REJECTS
// ---------------------------------------------------------------------------
task test_engine_rejects();
  instr_cfg_t mrt = instrument_config(5, 10, 100, 200, 1000, 15_000, MRT_REJECT);
  start_run();
  open_session(0, 1, 11);
  open_session(1, 2, 22);
  lane_session(1, 3, 1, 33);  // enabled on the lane, closed in the engine
  open_instrument(0, default_config());
  open_instrument(1, mrt);
  shadow_write(2, default_config());
  admin(ADM_COMMIT, 2);  // committed and left halted

  post(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 3, 'h10, 120, 10));  // SESSION_CLOSED
  post(1, cancel_order(SIDE_BUY, 0, 3, 'h10));
  post(1, replace_order(SIDE_BUY, 0, 3, 'h10, 120, 10));
  post(1, msg_fields(MSG_MASS_CANCEL, 0, 2, 255, 3, 0, 0, 0, 0));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 2, 1, 'h11, 120, 10));  // STATE
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 3, 1, 'h11, 120, 10));  // never committed
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h12, 120, 0));  // QTY_ZERO
  post(0, new_order(ORD_MARKET, SIDE_BUY, 0, 1, 'h12, 120, 0));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h13, 120, 1010));  // QTY_MAX
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h13, 120, 32'hFFFF_FFF0));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h14, 95, 10));  // PRICE_BAND
  post(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'h14, 205, 10));
  post(0, new_order(ORD_IOC, SIDE_SELL, 0, 1, 'h14, -150, 10));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h15, 121, 10));  // TICK
  post(0, new_order(ORD_FOK, SIDE_BUY, 0, 1, 'h15, 199, 10));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h16, 120, 15));  // LOT
  post(0, new_order(ORD_MARKET, SIDE_BUY, 0, 1, 'h16, 7, 15));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h17, 120, 10));
  post(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'h17, 180, 10));  // DUPLICATE_ID
  post(0, new_order(ORD_IOC, SIDE_SELL, 1, 1, 'h17, 180, 10));  // other instrument, same key
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h17, 180, 10));  // other session: fine
  post(0, cancel_order(SIDE_BUY, 0, 1, 'h18));  // UNKNOWN_ID
  post(0, replace_order(SIDE_BUY, 0, 1, 'h18, 120, 10));
  post(1, cancel_order(SIDE_BUY, 0, 2, 'h17));  // MISMATCH side
  post(0, cancel_order(SIDE_BUY, 1, 1, 'h17));  // MISMATCH instrument
  post(0, replace_order(SIDE_SELL, 0, 1, 'h17, 120, 10));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 1, 1, 'h19, 120, 10));  // MRT
  post(0, cancel_order(SIDE_BUY, 1, 1, 'h19));
  post(0, replace_order(SIDE_BUY, 1, 1, 'h19, 125, 10));
  post(0, replace_order(SIDE_BUY, 1, 1, 'h19, 120, 0));  // QTY_ZERO before the lookup
  admin(ADM_SESSION_DOWN, 0, 0, 1, 2);
  post(1, cancel_order(SIDE_SELL, 0, 2, 'h17));
  drain();
  expect_reason(RSN_SESSION_CLOSED, "engine");
  expect_reason(RSN_STATE, "engine");
  expect_reason(RSN_QTY_ZERO, "engine");
  expect_reason(RSN_QTY_MAX, "engine");
  expect_reason(RSN_PRICE_BAND, "engine");
  expect_reason(RSN_TICK, "engine");
  expect_reason(RSN_LOT, "engine");
  expect_reason(RSN_DUPLICATE_ID, "engine");
  expect_reason(RSN_UNKNOWN_ID, "engine");
  expect_reason(RSN_MISMATCH, "engine");
  expect_reason(RSN_MRT, "engine");
  check_registers("engine rejects");
endtask

// ---------------------------------------------------------------------------
// ORDER TYPES
// ---------------------------------------------------------------------------
task test_order_types();
  start_run();
  open_session(0, 1, 11);
  open_session(1, 2, 22);
  open_instrument(0, default_config());

  // market and IOC against an empty book
  post(0, new_order(ORD_MARKET, SIDE_BUY, 0, 1, 'h20, 0, 50));
  post(0, new_order(ORD_IOC, SIDE_SELL, 0, 1, 'h21, 150, 50));
  post(0, new_order(ORD_FOK, SIDE_SELL, 0, 1, 'h22, 150, 50));

  // asks at three levels, two orders on the middle one
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h30, 150, 20));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h31, 155, 30));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h32, 155, 10));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h33, 165, 40));

  // limit that crosses two levels and rests the remainder
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h40, 155, 70));
  // FOK short of the crossing volume, then FOK that fits
  post(0, new_order(ORD_FOK, SIDE_BUY, 0, 1, 'h41, 165, 50));
  post(0, new_order(ORD_FOK, SIDE_BUY, 0, 1, 'h42, 165, 40));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h34, 160, 20));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h35, 170, 20));
  // IOC that takes one level and cancels the rest
  post(0, new_order(ORD_IOC, SIDE_BUY, 0, 1, 'h43, 160, 50));
  // market buy through every level, then a market sell into the resting bid
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h36, 200, 10));
  post(0, new_order(ORD_MARKET, SIDE_BUY, 0, 1, 'h44, 123, 100));
  post(1, new_order(ORD_MARKET, SIDE_SELL, 0, 2, 'h37, 0, 20));
  // sell limit at the resting bid's price exactly
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h45, 130, 30));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h38, 130, 10));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h39, 135, 10));
  // an ID that filled completely may be used again
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h38, 140, 10));
  post(0, cancel_order(SIDE_BUY, 0, 1, 'h45));
  post(1, cancel_order(SIDE_SELL, 0, 2, 'h38));
  post(1, cancel_order(SIDE_SELL, 0, 2, 'h39));
  drain();
  expect_reason(RSN_IOC_REMAINDER, "order types");
  expect_reason(RSN_FOK_KILL, "order types");
  expect_reason(RSN_MARKET_REMAIN, "order types");
  if (model.resting_count() != 0) tb_error("order types: book not empty at the end");
endtask

// ---------------------------------------------------------------------------
// REPLACE
// ---------------------------------------------------------------------------
task test_replace();
  start_run();
  open_session(0, 1, 11);
  open_session(1, 2, 22);
  open_instrument(0, default_config());

  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h50, 130, 50));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h51, 130, 20));
  post(0, replace_order(SIDE_BUY, 0, 1, 'h50, 130, 40));  // keeps its place
  post(1, new_order(ORD_IOC, SIDE_SELL, 0, 2, 'h60, 130, 10));  // fills 'h50
  post(0, replace_order(SIDE_BUY, 0, 1, 'h50, 130, 60));  // more: to the tail
  post(1, new_order(ORD_IOC, SIDE_SELL, 0, 2, 'h61, 130, 10));  // fills 'h51
  post(0, replace_order(SIDE_BUY, 0, 1, 'h50, 130, 60));  // the same: to the tail
  post(0, replace_order(SIDE_BUY, 0, 1, 'h50, 125, 60));  // new price
  post(0, replace_order(SIDE_BUY, 0, 1, 'h50, 125, 10));  // exactly the filled quantity
  post(0, cancel_order(SIDE_BUY, 0, 1, 'h50));  // gone
  post(0, replace_order(SIDE_BUY, 0, 1, 'h51, 130, 5));  // below what filled
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h52, 120, 30));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h62, 140, 20));
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h63, 145, 20));
  post(0, replace_order(SIDE_BUY, 0, 1, 'h52, 145, 30));  // moves through one level and rests
  post(0, replace_order(SIDE_BUY, 0, 1, 'h52, 150, 60));  // moves and fills the rest of the asks
  post(1, new_order(ORD_LIMIT, SIDE_SELL, 0, 2, 'h64, 150, 50));  // trades with 'h52
  post(1, replace_order(SIDE_SELL, 0, 2, 'h64, 135, 60));  // sell moves down, rests
  post(1, replace_order(SIDE_SELL, 0, 2, 'h64, 135, 30));  // reduce in place
  post(1, replace_order(SIDE_SELL, 0, 2, 'h64, 136, 30));  // off tick
  post(1, replace_order(SIDE_SELL, 0, 2, 'h64, 210, 30));  // out of band
  post(1, replace_order(SIDE_SELL, 0, 2, 'h64, 135, 35));  // off lot
  post(1, replace_order(SIDE_SELL, 0, 2, 'h64, 135, 2000));  // over the maximum
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h53, 130, 10));
  post(1, replace_order(SIDE_SELL, 0, 2, 'h64, 125, 30));  // moves and fills completely
  post(0, cancel_order(SIDE_BUY, 0, 1, 'h53));
  drain();
  expect_reason(RSN_REPLACE_FILLED, "replace");
endtask

// ---------------------------------------------------------------------------
// MINIMUM RESTING TIME
// ---------------------------------------------------------------------------
task test_mrt_dwell();
  localparam int Dwell = 1000;
  amp_frame frame;
  longint unsigned entry;
  start_run(HoldWindowMin, 4000);
  open_session(0, 1, 11);
  open_instrument(0, instrument_config(5, 10, 100, 200, 1000, Dwell, MRT_REJECT));
  open_instrument(1, instrument_config(5, 10, 100, 200, 1000, Dwell, MRT_OFF));

  // cancel one ns before the dwell and exactly at it
  entry = fresh_time(200);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h70, 120, 10), entry));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'h70), entry + Dwell - 1));
  frame = send_at(0, cancel_order(SIDE_BUY, 0, 1, 'h70), entry + Dwell);
  wait_frame(frame);

  // replace the same way; a priority-losing replace restarts the clock
  wait_released();
  entry = fresh_time(200);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h71, 120, 30), entry));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'h71, 120, 20), entry + Dwell - 1));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'h71, 125, 20), entry + Dwell));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'h71), entry + 2 * Dwell - 1));
  frame = send_at(0, cancel_order(SIDE_BUY, 0, 1, 'h71), entry + 2 * Dwell);
  wait_frame(frame);

  // a reduction in place keeps the entry time
  wait_released();
  entry = fresh_time(200);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h72, 120, 30), entry));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'h72, 120, 20), entry + Dwell));
  frame = send_at(0, cancel_order(SIDE_BUY, 0, 1, 'h72), entry + Dwell + 1);
  wait_frame(frame);

  // MRT off: cancel at once; and fills are never blocked
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 1, 1, 'h73, 120, 10));
  post(0, cancel_order(SIDE_BUY, 1, 1, 'h73));
  open_session(1, 2, 22);
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h74, 120, 10));
  post(1, new_order(ORD_IOC, SIDE_SELL, 0, 2, 'h75, 120, 10));
  drain();
  expect_reason(RSN_MRT, "mrt");
  if (model.resting_count() != 0) tb_error("mrt: book not empty at the end");
endtask

// ---------------------------------------------------------------------------
// ADMIN STATUS CODES
// ---------------------------------------------------------------------------
task test_admin_status();
  start_run();
  open_session(0, 1, 11);
  admin(ADM_STATE, 0, TS_CONTINUOUS);  // BAD_TICK
  admin(ADM_STATE, NumInstruments, TS_HALTED);  // BAD_INSTRUMENT
  admin(ADM_STATE, 0, TS_AUCTION);  // BAD_TICK
  admin(ADM_STATE, 0, 3);
  admin(ADM_STATE, 0, TS_HALTED);  // OK, already halted
  shadow_write(0, instrument_config(0, 10, 100, 200, 1000, 0, MRT_OFF));
  admin(ADM_COMMIT, 0);  // BAD_TICK
  shadow_write(0, instrument_config(-5, 10, 100, 200, 1000, 0, MRT_OFF));
  admin(ADM_COMMIT, 0);
  shadow_write(0, instrument_config(5, 0, 100, 200, 1000, 0, MRT_OFF));
  admin(ADM_COMMIT, 0);  // BAD_LOT
  shadow_write(0, instrument_config(7, 10, 100, 200, 1000, 0, MRT_OFF));
  admin(ADM_COMMIT, 0);  // BAD_BAND
  shadow_write(0, instrument_config(5, 10, 200, 100, 1000, 0, MRT_OFF));
  admin(ADM_COMMIT, 0);
  shadow_write(0, instrument_config(1, 10, -256, 256, 1000, 0, MRT_OFF));
  admin(ADM_COMMIT, 0);  // BAND_TOO_WIDE
  shadow_write(0, instrument_config(1, 10, -256, 255, 1000, 15 * 1024 + 1, MRT_REJECT));
  admin(ADM_COMMIT, 0);  // DWELL_TOO_LONG
  admin(ADM_COMMIT, 200);  // BAD_INSTRUMENT
  shadow_write(0, instrument_config(1, 10, -256, 255, 1000, 15 * 1024, MRT_REJECT));
  admin(ADM_COMMIT, 0);  // OK
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 5);  // BAD_SHIFT
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 21);
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 9);  // DWELL_TOO_LONG
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 11);  // OK
  admin(ADM_STATE, 0, TS_CONTINUOUS);
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h80, 0, 10));
  admin(ADM_STATE, 0, TS_CONTINUOUS);  // NOT_HALTED for a commit next
  admin(ADM_COMMIT, 0);
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 10);  // BOOK_NOT_EMPTY
  admin(ADM_STATE, 0, TS_HALTED);
  shadow_write(0, instrument_config(2, 10, -256, 256, 1000, 0, MRT_OFF));
  admin(ADM_COMMIT, 0);  // BOOK_NOT_EMPTY
  shadow_write(0, instrument_config(1, 20, -256, 255, 500, 0, MRT_OFF));
  admin(ADM_COMMIT, 0);  // OK: lot, maximum and dwell may change with orders resting
  post(0, cancel_order(SIDE_BUY, 0, 1, 'h80));
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 20);
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 6);
  admin(ADM_SESSION_DOWN, 0, 0, 0, 1);
  admin(ADM_SESSION_UP, 0, 0, 7, 1023);
  drain();
  check_registers("admin status");
endtask

// ---------------------------------------------------------------------------
// EQUAL TIMESTAMPS
// ---------------------------------------------------------------------------
// Resting orders that never cross, so the acknowledgement order is the release order.
task test_ties();
  longint unsigned base;
  amp_frame frame;
  start_run(256, 8000);
  for (int l = 0; l < NumLanes; l++) open_session(l, 1, l);
  open_instrument(0, default_config());
  base = fresh_time(300);

  // two lanes tie again and again, a lone message now and then
  for (int t = 0; t < 6; t++) begin
    void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h100 + t, 120, 10), base + 100 * t));
    void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h100 + t, 120, 10), base + 100 * t));
    if (t % 2 == 1)
      void'(send_at(
          5, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h100 + t, 120, 10), base + 100 * t + 50
      ));
  end
  wait_lanes_idle();

  // all eight lanes tie
  wait_released();
  base = fresh_time(300);
  for (int t = 0; t < 4; t++)
    for (int l = 0; l < NumLanes; l++)
      void'(send_at(l, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'h200 + t, 180, 10), base + 100 * t));
  wait_lanes_idle();

  // lanes 2, 6 and 7 tie, and lanes 3 and 6
  wait_released();
  base = fresh_time(300);
  void'(send_at(2, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h300, 110, 10), base));
  void'(send_at(6, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h300, 110, 10), base));
  void'(send_at(7, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h300, 110, 10), base));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h301, 110, 10), base + 7));
  frame = send_at(6, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h301, 110, 10), base + 7);
  wait_frame(frame);
  drain();
endtask

// ---------------------------------------------------------------------------
// DIRECTORY AND STORE CAPACITY
// ---------------------------------------------------------------------------
task test_directory_full();
  int set0 = 77;
  int set1 = 1234 % DirSetsPerBank;
  start_run();
  open_session(3, 4, 1);
  open_session(4, 4, 2);
  open_instrument(0, instrument_config(1, 1, 0, 100, 1000, 0, MRT_OFF));

  // eight ways of both sets, lane 3's overflow entry, then full
  for (int n = 0; n < 10; n++)
    post(3, new_order(ORD_LIMIT, SIDE_BUY, 0, 4, coid_for_sets(3, 4, set0, set1, n), 10 + n, 1));
  // lane 4 still has its own overflow entry
  post(4, new_order(ORD_LIMIT, SIDE_BUY, 0, 4, coid_for_sets(4, 4, set0, set1, 0), 10, 1));
  post(4, new_order(ORD_LIMIT, SIDE_BUY, 0, 4, coid_for_sets(4, 4, set0, set1, 1), 10, 1));
  // a sell with a key elsewhere fills the newest way's order, which frees that way
  post(4, new_order(ORD_LIMIT, SIDE_SELL, 0, 4, 'h999, 17, 1));
  post(4, new_order(ORD_LIMIT, SIDE_BUY, 0, 4, coid_for_sets(4, 4, set0, set1, 1), 10, 1));
  post(4, new_order(ORD_LIMIT, SIDE_BUY, 0, 4, coid_for_sets(4, 4, set0, set1, 3), 10, 1));
  // a cancel of the overflow entry frees it for its lane only
  post(3, cancel_order(SIDE_BUY, 0, 4, coid_for_sets(3, 4, set0, set1, 8)));
  post(4, new_order(ORD_LIMIT, SIDE_BUY, 0, 4, coid_for_sets(4, 4, set0, set1, 4), 10, 1));
  post(3, new_order(ORD_LIMIT, SIDE_BUY, 0, 4, coid_for_sets(3, 4, set0, set1, 11), 10, 1));
  // the check comes before matching, so even an order that would never rest is refused
  post(3, new_order(ORD_IOC, SIDE_SELL, 0, 4, coid_for_sets(3, 4, set0, set1, 12), 10, 1));
  // cancels by ID of every way still find their orders
  for (int n = 0; n < 8; n++)
    post(3, cancel_order(SIDE_BUY, 0, 4, coid_for_sets(3, 4, set0, set1, n)));
  drain();
  expect_reason(RSN_DIRECTORY_FULL, "directory");
  check_registers("directory");
endtask

task test_store_full();
  amp_quote_flow flows[NumLanes];
  amp_frame frame;
  int sent = 0;
  start_run();
  for (int l = 0; l < NumLanes; l++) begin
    open_session(l, 0, l);
    flows[l] = new(seed * 31 + l, l, 0);
    flows[l].add_percent = 100;
    flows[l].max_live = NumOrders;
    flows[l].instruments = (NumInstruments < 4) ? NumInstruments : 4;
  end
  for (int i = 0; i < flows[0].instruments; i++) open_instrument(i, default_config());

  // every handle in use, then one more on each lane
  while (sent < NumOrders + NumLanes) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (gw_queue[l].size() < 2 && sent < NumOrders + NumLanes) begin
        gw_queue[l].push_back(flows[l].next());
        sent++;
      end
    end
    @(posedge vif.clk);
  end
  drain(500_000);
  $display("store full: %0d resting, %0d store-full rejects", model.resting_count(),
           model.reason_count.exists(RSN_STORE_FULL) ? model.reason_count[RSN_STORE_FULL] : 0);
  if (model.resting_count() + 0 < NumOrders && model.reason_count.exists(RSN_DIRECTORY_FULL))
    tb_error("directory full before the store");
  expect_reason(RSN_STORE_FULL, "store");

  // the check comes before matching, so even an order that would trade is refused
  post(1, new_order(ORD_IOC, SIDE_SELL, 0, 0, 'h5_0002, 100, 10));

  // a cancel frees one handle
  frame = send(0, cancel_order(flows[0].live[0].side, flows[0].live[0].instrument, 0,
                               flows[0].live[0].coid));
  wait_frame(frame);
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 0, 'h5_0000, 100, 10));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 0, 'h5_0001, 100, 10));
  drain();
endtask

// ---------------------------------------------------------------------------
// ADMIN AFTER AN ADD (DESIGN REVIEW CASE 4)
// ---------------------------------------------------------------------------
// An add is followed at once by a halt and a commit that changes the tick. The commit
// must see the order resting, whatever the report backpressure.
task test_dr4(bit backpressure);
  amp_frame frame;
  start_run();
  open_session(0, 1, 11);
  open_instrument(0, default_config());
  shadow_write(0, instrument_config(10, 10, 100, 200, 1000, 0, MRT_OFF));
  if (backpressure) rpt_bp_mode = 3;

  frame = send(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hD4, 120, 10));
  wait_frame(frame);
  while (!model.all_released()) @(posedge vif.clk);
  while (vif.tod < frame.ts + hold_ns) @(posedge vif.clk);
  repeat (16 + 4) @(posedge vif.clk);
  push_admin(admin_cmd(ADM_STATE, 0, TS_HALTED, 0, 0, 0));
  push_admin(admin_cmd(ADM_COMMIT, 0, 0, 0, 0, 0));
  if (backpressure) begin
    repeat (2000) @(posedge vif.clk);
    rpt_bp_mode = 1;
    rpt_bp_percent = 30;
  end
  drain();
  if (model.live[0].cfg.tick != 5) tb_error("dr4: the model took the commit");
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hD4));
  admin(ADM_COMMIT, 0);
  drain();
endtask

// ---------------------------------------------------------------------------
// NUMBERING UNDER BACKPRESSURE (DESIGN REVIEW CASE 13)
// ---------------------------------------------------------------------------
typedef struct {
  int              lane;
  msg_fields_t     fields;
  longint unsigned offset;
  corrupt_e        corrupt;
} replay_item_t;

task dr13_pass(replay_item_t items[$], int mode, output rpt_rec_t reports[$],
               output longint unsigned base);
  amp_frame frame;
  start_run(HoldWindowMin, 4000);
  for (int l = 0; l < 4; l++) begin
    open_session(l, 1, l);
    open_session(l, 2, l + 8);
  end
  open_instrument(0, default_config());
  open_instrument(1, default_config());
  recorded.delete();
  record_reports = 1;
  rpt_bp_mode = mode;
  rpt_bp_percent = 40;
  md_bp_mode = mode;
  md_bp_percent = 60;
  base = vif.tod + 500;
  foreach (items[i]) begin
    frame = send_at(items[i].lane, items[i].fields, base + items[i].offset);
    frame.corrupt = items[i].corrupt;
  end
  drain();
  record_reports = 0;
  rpt_bp_mode = 0;
  md_bp_mode = 0;
  reports = recorded;
  $display("dr13: pattern %0d gave %0d engine reports and %0d lane rejects", mode, reports.size(),
           lane_rejects_seen);
endtask

task test_dr13();
  amp_random_flow flow = new(seed * 77);
  amp_rng rng = new(seed * 99);
  replay_item_t items[$];
  rpt_rec_t first[$];
  rpt_rec_t second[$];
  longint unsigned first_base;
  longint unsigned second_base;
  longint unsigned offset[4] = '{0, 0, 0, 0};

  flow.instruments = 2;
  for (int l = 0; l < 4; l++) flow.sessions[l] = {1, 2};
  for (int i = 0; i < 240; i++) begin
    replay_item_t item;
    amp_frame frame;
    item.lane = rng.below(4);
    frame = flow.next(item.lane);
    item.fields = frame.fields;
    offset[item.lane] += 20 * rng.range(1, 3);
    item.offset  = offset[item.lane];
    item.corrupt = CORRUPT_NONE;
    if (rng.chance(15)) item.corrupt = corrupt_e'(rng.range(CORRUPT_BIT_FLIP, CORRUPT_FIELD));
    items.push_back(item);
  end

  dr13_pass(items, 1, first, first_base);
  dr13_pass(items, 2, second, second_base);
  if (first.size() != second.size())
    tb_error($sformatf("dr13: %0d reports against %0d", first.size(), second.size()));
  foreach (first[i]) begin
    rpt_rec_t a;
    rpt_rec_t b;
    if (i >= second.size()) break;
    a = first[i];
    b = second[i];
    a.ts -= first_base;
    b.ts -= second_base;
    if (rpt_diff(a, b, 1, 0) != "") begin
      tb_error($sformatf(
               "dr13: report %0d differs:%s\n  first  %s\n  second %s",
               i,
               rpt_diff(
                   a, b, 1, 0
               ),
               rpt_string(
                   a
               ),
               rpt_string(
                   b
               )
               ));
      break;
    end
  end
endtask

// ---------------------------------------------------------------------------
// RANDOM TRAFFIC
// ---------------------------------------------------------------------------
// With +wide the instruments span the whole ladder (tick 1, lot 1, levels 0 to 511) and
// orders spread over most of it, so that fills sweep many levels and occupancy words.
task random_setup(amp_random_flow flow);
  instr_cfg_t normal = default_config();
  instr_cfg_t mrt = instrument_config(5, 10, 100, 200, 1000, 300, MRT_REJECT);
  if ($test$plusargs("wide")) begin
    normal = instrument_config(1, 1, 0, NumLevels - 1, 1000, 0, MRT_OFF);
    mrt = instrument_config(1, 1, 0, NumLevels - 1, 1000, 300, MRT_REJECT);
    flow.tick = 1;
    flow.lot = 1;
    flow.band_low = 0;
    flow.levels = NumLevels;
    flow.spread = 200;
  end
  for (int l = 0; l < NumLanes; l++) begin
    open_session(l, 1, 100 + l);
    open_session(l, 2, 200 + l);
    lane_session(l, 3, 1, 300 + l);  // closed in the engine
    flow.sessions[l] = {1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 3, 4};
  end
  open_instrument(0, normal);
  open_instrument(1, mrt);
  open_instrument(2, normal);
  shadow_write(3, normal);
  admin(ADM_COMMIT, 3);  // halted
  flow.instruments = 4;
endtask

task random_traffic(amp_random_flow flow, int frames, amp_rng rng);
  int sent = 0;
  while (sent < frames) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (gw_queue[l].size() < 3 && sent < frames && !traffic_paused[l]) begin
        amp_frame frame = flow.next(l);
        frame.gap_before = rng.chance(50) ? 0 : rng.range(1, 40);
        gw_queue[l].push_back(frame);
        sent++;
      end
    end
    @(posedge vif.clk);
  end
endtask

task test_random();
  amp_random_flow flow = new(seed * 5);
  amp_rng rng = new(seed * 3);
  int frames = 4000;
  void'($value$plusargs("frames=%d", frames));
  start_run(HoldWindowMin + rng.below(200), 3000);
  random_setup(flow);
  flow.corrupt_percent = 8;
  foreach (beat_gap_percent[l]) beat_gap_percent[l] = 10;
  rpt_bp_mode = 1;
  rpt_bp_percent = 60;
  md_bp_mode = 2;
  md_bp_percent = 90;
  random_traffic(flow, frames, rng);
  drain(1_000_000);
  $display("random: %0d events, %0d fills, %0d lane rejects, %0d engine reports",
           model.events_done, model.fills_done, lane_rejects_seen, engine_reports_seen);
  if (model.fills_done == 0) tb_error("random: no fills");
  check_registers("random");
endtask

// Report stalls far longer than the lane timeout while every lane is busy (design review
// case 1): no lane may be declared dead, so no late reject appears and the reports match.
task test_dr1();
  amp_random_flow flow = new(seed * 19);
  amp_rng rng = new(seed * 23);
  start_run(HoldWindowMin, 3000);
  configure_sequencer(HoldWindowMin, 3000, 1500);
  random_setup(flow);
  rpt_bp_mode = 2;
  rpt_bp_percent = 99;
  stall_max = 8000;
  random_traffic(flow, 4000, rng);
  rpt_bp_mode = 0;
  drain(1_000_000);
  $display("dr1: %0d events, %0d lane rejects", model.events_done, lane_rejects_seen);
  check_registers("dr1");
endtask

// ---------------------------------------------------------------------------
// RESET
// ---------------------------------------------------------------------------
task test_reset_mid();
  amp_random_flow flow = new(seed * 11);
  amp_rng rng = new(seed * 13);
  start_run();
  random_setup(flow);
  flow.corrupt_percent = 5;
  rpt_bp_mode = 1;
  rpt_bp_percent = 50;
  // the inner fork keeps disable fork away from the bus models
  fork
    begin
      fork
        random_traffic(flow, 100_000, rng);
        repeat (3000 + rng.below(500)) @(posedge vif.clk);
      join_any
      disable fork;
    end
  join
  $display("reset in traffic: %0d engine reports, %0d market data so far", engine_reports_seen,
           md_seen);
  apply_reset(3 + rng.below(20));
  rpt_bp_mode = 0;
  wait_init();
  @(posedge vif.clk);

  // the same run again from scratch
  flow = new(seed * 17);
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
  configure_sequencer(HoldWindowMin, 2000, 32'hFFFF_FFFF);
  random_setup(flow);
  random_traffic(flow, 600, rng);
  drain();
  test_smoke_traffic();
endtask

task test_smoke_traffic();
  post(0, new_order(ORD_LIMIT, SIDE_SELL, 2, 1, 'hAA1, 150, 20));
  post(1, new_order(ORD_LIMIT, SIDE_BUY, 2, 1, 'hBB1, 150, 10));
  post(0, cancel_order(SIDE_SELL, 2, 1, 'hAA1));
  drain();
endtask

// A register access and a lane frame wait at the ports through reset and initialization,
// and must be taken no later than the cycle after the first cycle with init_done high.
task first_access_case(bit read, int lane);
  logic [1:0] resp;
  logic [31:0] data;
  longint unsigned taken;
  amp_frame frame;
  apply_reset(8 + lane);
  frame = amp_frame::heartbeat();
  gw_queue[lane].push_back(frame);
  if (read) axil_read(RegId, data, resp);
  else axil_write(RegHoldWindow, 200, resp);
  wait_frame(frame);
  taken = read ? axil_ar_cycle : axil_aw_cycle;
  $display("first access: init_done from cycle %0d, register %s taken at +%0d, lane %0d at +%0d",
           init_done_cycle, read ? "read" : "write", taken - init_done_cycle, lane,
           gw_first_transfer_cycle[lane] - init_done_cycle);
  if (taken > init_done_cycle + 1) tb_error("register access taken late after init_done");
  if (gw_first_transfer_cycle[lane] > init_done_cycle + 1)
    tb_error("lane frame taken late after init_done");
  if (resp != 2'b00) tb_error("first register access not OKAY");
  if (read && data != IdValue) tb_error($sformatf("ID reads %08h", data));
  if (!frame.result.accepted) tb_error("first heartbeat rejected by the model");
  if (!read) begin
    hold_ns = 200;
    reg_read(RegHoldWindow, data);
    if (data != 200) tb_error($sformatf("hold window reads %0d after the first write", data));
  end
endtask

task test_first_access();
  logic [31:0] data;
  first_access_case(0, 4);
  first_access_case(1, 6);

  // reset values, then ordinary traffic
  reg_read(RegSkewBound, data);
  if (data != 32'(SkewBoundReset)) tb_error($sformatf("skew bound resets to %0d", data));
  reg_read(RegLaneTimeout, data);
  if (data != 32'(LaneTimeoutReset)) tb_error($sformatf("lane timeout resets to %0d", data));
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
  configure_sequencer(HoldWindowMin, 2000, 32'hFFFF_FFFF);
  open_session(0, 1, 11);
  open_session(1, 1, 12);
  open_instrument(2, default_config());
  test_smoke_traffic();
  check_registers("first access");
endtask

// ---------------------------------------------------------------------------
// MEASUREMENTS
// ---------------------------------------------------------------------------
// Non-crossing adds, cancels and replaces at line rate on every lane. The rate is taken
// at the report port between two event counts, with both consumers always ready. The flows
// use the first +instruments=N instruments, all of them by default, and the targets hold
// for every instrument.
task test_perf_throughput(int corrupt_percent);
  amp_quote_flow flows[NumLanes];
  longint unsigned start_cycle = 0;
  longint unsigned start_events = 0;
  longint unsigned end_cycle = 0;
  longint unsigned end_events = 0;
  real rate;
  real target;
  int warmup = 300;
  int window = 3000;
  int instruments = NumInstruments;
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("instruments=%d", instruments));
  if (instruments < 1 || instruments > NumInstruments)
    tb_error($sformatf("+instruments=%0d outside 1 to %0d", instruments, NumInstruments));
  start_run(HoldWindowMin, 4000);
  for (int l = 0; l < NumLanes; l++) begin
    open_session(l, 0, l);
    flows[l] = new(seed * 1000 + l, l, 0);
    flows[l].corrupt_percent = corrupt_percent;
    flows[l].instruments = instruments;
  end
  for (int i = 0; i < NumInstruments; i++) open_instrument(i, default_config());

  start_events = events_seen + warmup;
  while (end_cycle == 0) begin
    for (int l = 0; l < NumLanes; l++)
    if (gw_queue[l].size() < 2) gw_queue[l].push_back(flows[l].next());
    @(posedge vif.clk);
    if (start_cycle == 0 && events_seen >= start_events) begin
      start_cycle  = last_event_cycle;
      start_events = events_seen;
    end else if (start_cycle != 0 && events_seen >= start_events + window) begin
      end_cycle  = last_event_cycle;
      end_events = events_seen;
    end
  end
  drain(500_000);

  rate   = real'(end_events - start_events) / real'(end_cycle - start_cycle);
  target = (corrupt_percent == 0) ? 50.0e6 / 400.0e6 : 45.0e6 / 400.0e6;
  if (instruments == NumInstruments) begin
    $display(
        "MEASURE throughput (%0d%% corrupted ingress): %0d events in %0d cycles = %.4f per cycle = %.1f M events/s (target %.1f M/s)",
        corrupt_percent, end_events - start_events, end_cycle - start_cycle, rate, rate * 400.0,
        target * 400.0);
    if (rate < target) tb_error($sformatf("throughput %.1f M events/s under target", rate * 400.0));
  end else begin
    $display(
        "MEASURE throughput (%0d%% corrupted ingress, %0d instrument%s): %0d events in %0d cycles = %.4f per cycle = %.1f M events/s (no target)",
        corrupt_percent, instruments, (instruments == 1) ? "" : "s", end_events - start_events, end_cycle - start_cycle, rate,
        rate * 400.0);
  end
endtask

// First report beat of an order filling one resting order, and the spacing of further fills
// across level boundaries. Release itself is not visible at the ports, so the latency is
// counted from the first cycle at which tod reaches the message time plus the hold window,
// with every other lane's watermark already past it; the figure includes the sequencer's
// own release delay.
task perf_aggressor(int lane, msg_fields_t fields, output longint unsigned hold_cycle,
                    output longint unsigned ts);
  amp_frame frame;
  amp_frame beats [NumLanes];
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 0;
  wait_released();
  frame = send(lane, fields);
  for (int l = 0; l < NumLanes; l++)
    if (l != lane) begin
      beats[l] = amp_frame::heartbeat();
      gw_queue[l].push_back(beats[l]);
    end
  wait_frame(frame);
  ts = frame.ts;
  for (int l = 0; l < NumLanes; l++) if (l != lane) wait_frame(beats[l]);
  while (vif.tod < ts + hold_ns) @(posedge vif.clk);
  hold_cycle = vif.cycle;
  if (vif.tod - (ts + hold_ns) > 3) tb_error("latency: watermarks passed after the hold window");
endtask

task test_perf_latency();
  localparam int Levels = 8;
  longint unsigned hold_cycle;
  longint unsigned ts;
  longint unsigned first_beat;
  longint unsigned fill_cycles[$];
  real per_fill;
  longint unsigned latency;

  start_run(HoldWindowMin, 2000);
  open_session(0, 1, 11);
  open_session(1, 2, 22);
  open_instrument(0, default_config());

  // one resting order, one aggressor
  post(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'hE0, 150, 10));
  drain();
  recorded.delete();
  report_cycles.delete();
  record_reports = 1;
  perf_aggressor(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hE1, 150, 10), hold_cycle, ts);
  drain();
  record_reports = 0;
  first_beat = report_cycles[0];
  latency = first_beat - hold_cycle;
  $display(
      "MEASURE latency to first report beat, one fill: %0d cycles after tod reached message time + hold window (target 48, includes the release delay)",
      latency);
  if (recorded[0].rtype != RPT_ACK_NEW || recorded.size() != 3)
    tb_error("latency: unexpected reports");
  if (latency > 48) tb_error($sformatf("latency %0d cycles over 48", latency));

  // one order on each of eight levels, one aggressor through all of them
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
  for (int i = 0; i < Levels; i++)
    post(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'hE10 + i, 150 + 5 * i, 10));
  drain();
  recorded.delete();
  report_cycles.delete();
  record_reports = 1;
  perf_aggressor(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hE2, 150 + 5 * (Levels - 1), 10 * Levels),
                 hold_cycle, ts);
  drain();
  record_reports = 0;
  foreach (recorded[i])
    if (recorded[i].rtype == RPT_FILL && recorded[i].coid == 'hE2)
      fill_cycles.push_back(report_cycles[i]);
  if (fill_cycles.size() != Levels) tb_error("latency: fills missing");
  else begin
    longint unsigned widest = 0;
    per_fill = real'(fill_cycles[Levels-1] - fill_cycles[0]) / real'(Levels - 1);
    for (int i = 1; i < Levels; i++)
    if (fill_cycles[i] - fill_cycles[i-1] > widest) widest = fill_cycles[i] - fill_cycles[i-1];
    $display(
        "MEASURE first report beat %0d cycles, further fills across levels %.2f cycles each (widest %0d, target 6)",
        report_cycles[0] - hold_cycle, per_fill, widest);
    if (per_fill > 6.0) tb_error($sformatf("%.2f cycles per further fill", per_fill));
  end
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
endtask

// Release after the watermark passes. The window-bound case gives the engine's own path
// (release delay plus acknowledgement) from the cycle tod reaches the message time plus the
// hold window. A watermark that passes with the message must come out within the hold
// window plus the specification's 16 cycles of that path, and a watermark that passes
// late within 16 cycles of it, counted from the last heartbeat's last beat.
task watermark_case(bit late, output longint unsigned path);
  amp_frame frame;
  amp_frame beats[NumLanes];
  longint unsigned mark_cycle = 0;
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 0;
  wait_released();
  recorded.delete();
  report_cycles.delete();
  record_reports = 1;
  frame = send(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, late ? 'hF2 : 'hF1, 120, 10));
  if (late) begin
    wait_frame(frame);
    while (vif.tod < frame.ts + hold_ns + 400) @(posedge vif.clk);
  end
  for (int l = 1; l < NumLanes; l++) begin
    beats[l] = amp_frame::heartbeat();
    gw_queue[l].push_back(beats[l]);
  end
  for (int l = 1; l < NumLanes; l++) begin
    wait_frame(beats[l]);
    if (beats[l].done_cycle > mark_cycle) mark_cycle = beats[l].done_cycle;
  end
  wait_frame(frame);
  drain();
  record_reports = 0;
  path = report_cycles[0] - mark_cycle;
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
endtask

task test_perf_release();
  longint unsigned hold_cycle;
  longint unsigned ts;
  longint window_path;
  longint early_path;
  longint late_path;
  longint hold_cycles;

  start_run(400, 2000);
  open_session(0, 1, 11);
  open_instrument(0, default_config());
  hold_cycles = (hold_ns * 2 + 4) / 5;

  recorded.delete();
  report_cycles.delete();
  record_reports = 1;
  perf_aggressor(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hF0, 120, 10), hold_cycle, ts);
  drain();
  record_reports = 0;
  window_path = report_cycles[0] - hold_cycle;
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;

  watermark_case(0, early_path);
  watermark_case(1, late_path);
  $display(
      "MEASURE release: engine path %0d cycles; watermark with the message: %0d cycles = hold window %0d + %0d; late watermark: %0d cycles = %0d over the engine path (target 16)",
      window_path, early_path, hold_cycles, early_path - hold_cycles - window_path, late_path,
      late_path - window_path);
  if (early_path - hold_cycles - window_path > 16)
    tb_error("release later than hold window + 16 cycles after the watermark");
  if (late_path - window_path > 16) tb_error("release later than 16 cycles after a late watermark");
endtask

// ---------------------------------------------------------------------------
// DEFERRED CANCELS
// ---------------------------------------------------------------------------
function instr_cfg_t defer_config(int unsigned dwell);
  return instrument_config(5, 10, 100, 200, 1000, dwell, MRT_DEFER);
endfunction

function instr_cfg_t stp_config(int mrt_mode, int unsigned dwell, stp_mode_e mode);
  instr_cfg_t cfg = instrument_config(5, 10, 100, 200, 1000, dwell, mrt_mode);
  cfg.stp_mode = mode;
  return cfg;
endfunction

// Lanes 0 and 2 trade under account 11 and lane 1 under 22. The skew bound lets tests stamp
// messages well ahead of the time bus.
task feature_start();
  start_run(HoldWindowMin, 100_000);
  open_session(0, 1, 11);
  open_session(1, 2, 22);
  open_session(2, 3, 11);
endtask

function longint unsigned bucket_size();
  return longint'(1) << model.bucket_shift;
endfunction

// a bucket boundary at least margin ns after tod and every lane's last timestamp
function longint unsigned fresh_boundary(int margin);
  longint unsigned t = fresh_time(margin);
  return (t + bucket_size() - 1) / bucket_size() * bucket_size();
endfunction

task test_defer_late();
  longint unsigned t;
  feature_start();
  open_instrument(0, defer_config(2000));
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 120, 20), t));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA2, 115, 30), t + 10));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), t + 100));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA2), t + 110));
  // A1 fills completely and A2 in part while their cancels wait, then A1's ID comes back
  void'(send_at(1, new_order(ORD_IOC, SIDE_SELL, 0, 2, 'hB1, 115, 30), t + 200));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 110, 10), t + 300));
  drain_wheel();
  expect_seen(RPT_DEFER_LATE, 0, "defer late");
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "defer late");
  if (model.dir_find(0, 1, 'hA1) == null) tb_error("defer late: the new A1 did not stay");
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA1));
  drain_wheel();
  check_registers("defer late");
endtask

// Every handle but one is in use when A takes the last. A replace that needs no handle fills
// A completely, so the next order must take A's handle while A's cancel still waits.
task test_defer_reuse();
  amp_quote_flow flows[NumLanes];
  amp_frame frame;
  longint unsigned t;
  int round = 0;
  feature_start();
  for (int l = 3; l < NumLanes; l++) begin
    open_session(l, 0, l);
    flows[l] = new(seed * 41 + l, l, 0);
    flows[l].add_percent = 100;
    flows[l].max_live = NumOrders;
    flows[l].instruments = 2;
  end
  open_instrument(0, default_config());
  open_instrument(1, default_config());
  open_instrument(2, default_config());
  open_instrument(3, defer_config(4000));
  frame = send(1, new_order(ORD_LIMIT, SIDE_SELL, 3, 2, 'hB1, 190, 30));
  wait_frame(frame);
  wait_released();

  while (model.resting_count() < NumOrders - 1) begin
    int missing = NumOrders - 1 - model.resting_count();
    for (int n = 0; n < missing; n++) begin
      int lane = 3 + n % (NumLanes - 3);
      gw_queue[lane].push_back(flows[lane].next());
    end
    drain(500_000);
    if (++round > 20) begin
      tb_error("defer reuse: the store never filled");
      return;
    end
  end
  while (vif.tod < frame.ts + 4000) @(posedge vif.clk);
  wait_released();
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 3, 1, 'hA1, 120, 10), t));
  void'(send_at(0, cancel_order(SIDE_BUY, 3, 1, 'hA1), t + 100));
  void'(send_at(1, replace_order(SIDE_SELL, 3, 2, 'hB1, 120, 30), t + 200));
  void'(send_at(2, new_order(ORD_LIMIT, SIDE_BUY, 2, 3, 'hC1, 105, 10), t + 300));
  drain_wheel();
  expect_seen(RPT_DEFER_LATE, 0, "defer reuse");
  if (model.resting_count() != NumOrders) tb_error("defer reuse: the new order did not stay");
  post(2, cancel_order(SIDE_BUY, 2, 3, 'hC1));
  drain();
  check_registers("defer reuse");
endtask

task test_defer_dwell_edge();
  localparam int Dwell = 2000;
  longint unsigned t;
  feature_start();
  open_instrument(0, defer_config(Dwell));
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 120, 10), t));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA2, 120, 10), t + 10));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA3, 125, 30), t + 20));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), t + Dwell - 1));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA2), t + 10 + Dwell));
  // an ineligible replace is refused in defer mode too
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA3, 125, 20), t + 20 + Dwell - 1));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA3, 125, 20), t + 20 + Dwell));
  drain_wheel();
  expect_seen(RPT_DEFERRED, 0, "dwell edge");
  expect_seen(RPT_ACK_CANCEL, 0, "dwell edge");
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "dwell edge");
  expect_reason(RSN_MRT, "dwell edge");
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA3));
  drain_wheel();
  check_registers("dwell edge");
endtask

// A 15-bucket dwell. Orders entered exactly on a boundary fall due 15 buckets on, and those
// entered just after one 16 buckets on, which is the slot of the bucket they were deferred
// in. Deferrals over 20 buckets take the wheel round more than once.
task test_defer_wheel_turn();
  longint unsigned base;
  feature_start();
  open_instrument(0, defer_config(15 * 1024));
  base = fresh_boundary(600);
  for (int i = 0; i < 20; i++) begin
    longint unsigned entry = base + 1024 * i + ((i % 2 == 0) ? 0 : 1 + 37 * i);
    void'(send_at(
        0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA00 + i, 100 + 5 * (i % 8), 10), entry
    ));
    void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA00 + i), entry + 20));
    if (i % 5 == 3)
      void'(send_at(1, new_order(ORD_IOC, SIDE_SELL, 0, 2, 'hB00 + i, 100, 10), entry + 40));
  end
  drain_wheel();
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "wheel turn");
  expect_seen(RPT_DEFER_LATE, 0, "wheel turn");
  if (model.resting_count() != 0) tb_error("wheel turn: orders left");
  check_registers("wheel turn");
endtask

// With every lane silent no time event can go out, so one message several buckets later
// makes four deferred cancels due at once: A and B of bucket k+2 in deferral order, then C
// of k+3 and D of k+4, although D and C were deferred first.
task test_defer_jump();
  longint unsigned base;
  longint unsigned jump;
  amp_frame frame;
  feature_start();
  open_instrument(0, defer_config(2000));
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 0;
  while (!lanes_quiet()) @(posedge vif.clk);
  base = fresh_boundary(600);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 120, 10), base + 10));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hB1, 120, 10), base + 20));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hC1, 115, 10), base + 600));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hD1, 110, 10), base + 1100));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hD1), base + 1110));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hC1), base + 1120));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), base + 1130));
  frame = send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hB1), base + 1140);
  for (int l = 1; l < NumLanes; l++) void'(send_at(l, heartbeat_fields(), base + 1150));
  wait_frame(frame);
  while (vif.tod < base + 5 * 1024 + 2000) @(posedge vif.clk);
  if (model.wheel.size() != 4) tb_error("jump: the cancels fell due before the jump");

  jump = base + 5 * 1024 + 7;
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hE1, 105, 10), jump));
  for (int l = 1; l < NumLanes; l++) void'(send_at(l, heartbeat_fields(), jump + 1));
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
  drain_wheel();
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hE1));
  drain_wheel();
  check_registers("jump");
endtask

function msg_fields_t heartbeat_fields();
  return msg_fields(MSG_HEARTBEAT, 0, 0, 0, 0, 0, 0, 0, 0);
endfunction

// Only heartbeats follow the deferral, so time events alone make it due.
task test_defer_time_event();
  longint unsigned t;
  longint unsigned earlier;
  feature_start();
  open_instrument(0, defer_config(3000));
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 120, 10), t));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'hA2, 180, 10), t + 1500));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), t + 1600));
  void'(send_at(0, cancel_order(SIDE_SELL, 0, 1, 'hA2), t + 1610));
  wait_released();
  earlier = model.time_events_done;
  drain_wheel();
  if (model.time_events_done == earlier) tb_error("time event: no time event made them due");
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "time event");
  check_registers("time event");
endtask

task test_cancel_pending();
  longint unsigned t;
  feature_start();
  open_instrument(0, defer_config(3000));
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 120, 30), t));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), t + 100));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), t + 110));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA1, 120, 20), t + 120));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA1, 125, 40), t + 130));
  // checks ahead of CANCEL_PENDING still win
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA1, 120, 0), t + 140));
  void'(send_at(0, cancel_order(SIDE_SELL, 0, 1, 'hA1), t + 150));
  // still pending once eligible, until the cancel falls due
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), t + 3010));
  drain_wheel();
  expect_reason(RSN_CANCEL_PENDING, "cancel pending");
  expect_reason(RSN_QTY_ZERO, "cancel pending");
  expect_reason(RSN_MISMATCH, "cancel pending");
  check_registers("cancel pending");
endtask

task test_shift_wheel();
  longint unsigned t;
  feature_start();
  open_instrument(0, defer_config(3000));
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 120, 10), t));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), t + 100));
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 9);  // BOOK_NOT_EMPTY comes first
  post(1, new_order(ORD_IOC, SIDE_SELL, 0, 2, 'hB1, 120, 10));
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 9);  // WHEEL_NOT_EMPTY
  if (model.wheel.size() == 0) tb_error("shift: the wheel emptied before the command");
  drain_wheel();
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 9);

  // deferrals in 512 ns buckets
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA2, 120, 10), t));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA3, 120, 10), t + 700));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA2), t + 710));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA3), t + 720));
  drain_wheel();
  check_registers("shift");
endtask

// ---------------------------------------------------------------------------
// SELF-TRADE PREVENTION
// ---------------------------------------------------------------------------
// Instruments 0 to 3 cancel resting, cancel aggressor, cancel both, and trade as usual.
task stp_start(int mrt_mode = MRT_OFF, int unsigned dwell = 0);
  feature_start();
  open_instrument(0, stp_config(mrt_mode, dwell, STP_RESTING));
  open_instrument(1, stp_config(mrt_mode, dwell, STP_AGGRESSOR));
  open_instrument(2, stp_config(mrt_mode, dwell, STP_BOTH));
  open_instrument(3, stp_config(mrt_mode, dwell, STP_OFF));
endtask

task cancel_each(int lane, int session, int instrument, int side, longint unsigned coids[$]);
  foreach (coids[i]) post(lane, cancel_order(side, instrument, session, coids[i]));
endtask

task test_stp_modes();
  stp_start();
  for (int i = 0; i < 4; i++) begin
    longint unsigned base = 'h1000 * (i + 1);
    // one level: same account, other account, same account
    post(0, new_order(ORD_LIMIT, SIDE_SELL, i, 1, base + 1, 150, 20));
    post(1, new_order(ORD_LIMIT, SIDE_SELL, i, 2, base + 2, 150, 20));
    post(0, new_order(ORD_LIMIT, SIDE_SELL, i, 1, base + 3, 150, 10));
    post(2, new_order(ORD_LIMIT, SIDE_BUY, i, 3, base + 4, 150, 40));
    cancel_each(0, 1, i, SIDE_SELL, {base + 1, base + 3});
    cancel_each(1, 2, i, SIDE_SELL, {base + 2});
    cancel_each(2, 3, i, SIDE_BUY, {base + 4});

    // across levels: other, same, other and same account, an IOC down to the third level,
    // then a market order
    post(1, new_order(ORD_LIMIT, SIDE_BUY, i, 2, base + 5, 145, 10));
    post(0, new_order(ORD_LIMIT, SIDE_BUY, i, 1, base + 6, 140, 10));
    post(1, new_order(ORD_LIMIT, SIDE_BUY, i, 2, base + 7, 135, 10));
    post(0, new_order(ORD_LIMIT, SIDE_BUY, i, 1, base + 10, 130, 10));
    post(2, new_order(ORD_IOC, SIDE_SELL, i, 3, base + 8, 135, 40));
    post(2, new_order(ORD_MARKET, SIDE_SELL, i, 3, base + 9, 0, 30));
    cancel_each(0, 1, i, SIDE_BUY, {base + 6, base + 10});
    cancel_each(1, 2, i, SIDE_BUY, {base + 5, base + 7});
  end
  drain();
  expect_reason(RSN_STP, "stp modes");
  if (model.resting_count() != 0) tb_error("stp modes: orders left");
  check_registers("stp modes");
endtask

// The replace re-enters with the account stored with the order, not the one its session
// has by then.
task test_stp_replace();
  stp_start();
  for (int i = 0; i < 4; i++) begin
    longint unsigned base = 'h1000 * (i + 1);
    lane_session(2, 3, 1, 11);
    post(2, new_order(ORD_LIMIT, SIDE_BUY, i, 3, base + 1, 130, 20));
    lane_session(2, 3, 1, 33);
    post(0, new_order(ORD_LIMIT, SIDE_SELL, i, 1, base + 2, 150, 10));
    post(1, new_order(ORD_LIMIT, SIDE_SELL, i, 2, base + 3, 150, 10));
    post(2, replace_order(SIDE_BUY, i, 3, base + 1, 150, 20));
    // a new order of the session now trades under account 33
    post(2, new_order(ORD_LIMIT, SIDE_BUY, i, 3, base + 4, 150, 10));
    cancel_each(0, 1, i, SIDE_SELL, {base + 2});
    cancel_each(1, 2, i, SIDE_SELL, {base + 3});
    cancel_each(2, 3, i, SIDE_BUY, {base + 1, base + 4});
  end
  lane_session(2, 3, 1, 11);
  drain();
  if (model.resting_count() != 0) tb_error("stp replace: orders left");
  check_registers("stp replace");
endtask

task test_stp_fok();
  stp_start();
  for (int i = 0; i < 4; i++) begin
    longint unsigned base = 'h1000 * (i + 1);
    post(1, new_order(ORD_LIMIT, SIDE_SELL, i, 2, base + 1, 145, 10));
    post(0, new_order(ORD_LIMIT, SIDE_SELL, i, 1, base + 2, 150, 20));
    post(1, new_order(ORD_LIMIT, SIDE_SELL, i, 2, base + 3, 150, 10));
    post(2, new_order(ORD_FOK, SIDE_BUY, i, 3, base + 4, 150, 40));
    post(2, new_order(ORD_FOK, SIDE_BUY, i, 3, base + 5, 150, 20));
    post(2, new_order(ORD_FOK, SIDE_BUY, i, 3, base + 6, 150, 10));
    cancel_each(0, 1, i, SIDE_SELL, {base + 2});
    cancel_each(1, 2, i, SIDE_SELL, {base + 1, base + 3});
  end
  drain();
  expect_reason(RSN_FOK_KILL, "stp fok");
  if (model.resting_count() != 0) tb_error("stp fok: orders left");
  check_registers("stp fok");
endtask

// Young resting orders of the same account are protected by MRT, in reject and defer mode.
task test_stp_mrt();
  localparam int Dwell = 3000;
  longint unsigned t;
  stp_start(MRT_REJECT, Dwell);
  shadow_write(4, stp_config(MRT_DEFER, Dwell, STP_RESTING));
  admin(ADM_COMMIT, 4);
  admin(ADM_STATE, 4, TS_CONTINUOUS);
  t = fresh_time(300);

  // an old and a young order of account 11 behind one of account 22, then a FOK and a limit
  // of account 11 while the young one is protected, and one more once it is not
  for (int i = 0; i < 5; i++) begin
    void'(send_at(
        1, new_order(ORD_LIMIT, SIDE_SELL, i, 2, 'h1000 * (i + 1) + 1, 150, 10), t + 10 * i
    ));
    void'(send_at(
        0, new_order(ORD_LIMIT, SIDE_SELL, i, 1, 'h1000 * (i + 1) + 2, 150, 10), t + 10 * i + 5
    ));
  end
  for (int i = 0; i < 5; i++)
    void'(send_at(
        0, new_order(ORD_LIMIT, SIDE_SELL, i, 1, 'h1000 * (i + 1) + 3, 150, 10), t + Dwell + 10 * i
    ));
  for (int i = 0; i < 5; i++)
    void'(send_at(
        2,
        new_order(
            ORD_FOK, SIDE_BUY, i, 3, 'h1000 * (i + 1) + 4, 150, 30
        ),
        t + Dwell + 100 + 10 * i
    ));
  for (int i = 0; i < 5; i++)
    void'(send_at(
        2,
        new_order(
            ORD_LIMIT, SIDE_BUY, i, 3, 'h1000 * (i + 1) + 5, 150, 30
        ),
        t + Dwell + 200 + 10 * i
    ));
  for (int i = 0; i < 5; i++)
    void'(send_at(
        2,
        new_order(
            ORD_LIMIT, SIDE_BUY, i, 3, 'h1000 * (i + 1) + 6, 150, 10
        ),
        t + 2 * Dwell + 10 * i
    ));
  drain();
  for (int i = 0; i < 5; i++) begin
    longint unsigned base = 'h1000 * (i + 1);
    cancel_each(0, 1, i, SIDE_SELL, {base + 2, base + 3});
    cancel_each(2, 3, i, SIDE_BUY, {base + 5, base + 6});
  end
  drain_wheel();
  expect_reason(RSN_STP, "stp mrt");
  check_registers("stp mrt");
endtask

// ---------------------------------------------------------------------------
// MASS CANCEL, DISCONNECT AND PURGE
// ---------------------------------------------------------------------------
function msg_fields_t mass_cancel(int side, int instrument, int session);
  return msg_fields(MSG_MASS_CANCEL, 0, side, instrument, session, 0, 0, 0, 0);
endfunction

// Instrument 0 rejects, 1 defers and 2 has MRT off, with a 3,000 ns dwell. The first mass
// cancel walks instrument 0's bids, which are fewer than the session's orders, the second
// the session's list, and the third every instrument once the young order of instrument 0
// is eligible and that of instrument 1 still has its cancel waiting.
task test_mass_mixed();
  localparam int Dwell = 3000;
  longint unsigned t;
  feature_start();
  open_instrument(0, instrument_config(5, 10, 100, 200, 1000, Dwell, MRT_REJECT));
  open_instrument(1, defer_config(Dwell));
  open_instrument(2, default_config());
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h10, 120, 10), t));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 1, 1, 'h11, 120, 10), t + 10));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'h20, 120, 10), t + 20));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 1, 2, 'h21, 120, 10), t + 30));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 1, 2, 'h22, 115, 10), t + 40));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 1, 2, 'h23, 110, 10), t + 50));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_SELL, 1, 2, 'h24, 180, 10), t + 60));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h12, 120, 10), t + 2500));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 1, 1, 'h13, 120, 10), t + 2510));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 2, 1, 'h14, 130, 10), t + 2520));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'h15, 190, 10), t + 2530));
  void'(send_at(0, mass_cancel(SIDE_BUY, 0, 1), t + Dwell + 5));
  void'(send_at(0, mass_cancel(SIDE_BOTH, 1, 1), t + Dwell + 15));
  void'(send_at(0, mass_cancel(SIDE_BOTH, 255, 1), t + 2500 + Dwell + 5));
  drain_wheel();
  expect_seen(RPT_MASS_SUMMARY, RSN_MASS_CANCEL, "mass mixed");
  expect_seen(RPT_DEFERRED, RSN_MASS_CANCEL, "mass mixed");
  expect_seen(RPT_CANCELLED, RSN_MASS_CANCEL, "mass mixed");
  check_registers("mass mixed");
endtask

task test_mass_pending();
  longint unsigned t;
  feature_start();
  open_instrument(0, defer_config(3000));
  open_instrument(1, default_config());
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 120, 10), t));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_SELL, 1, 1, 'hA2, 180, 10), t + 10));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), t + 100));
  void'(send_at(0, mass_cancel(SIDE_BOTH, 255, 1), t + 200));
  void'(send_at(0, mass_cancel(SIDE_BUY, 0, 1), t + 210));
  drain_wheel();
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "mass pending");
  check_registers("mass pending");
endtask

// Lane 3 dies with cancel-on-disconnect: session 9 entered first but session 4 goes first.
// Lane 6 dies without it and keeps its orders.
task test_lane_down();
  longint unsigned t;
  feature_start();
  open_session(3, 4, 40);
  open_session(3, 9, 90);
  open_session(6, 2, 60);
  open_session(5, 4, 50);
  open_instrument(0, defer_config(3000));
  open_instrument(2, default_config());
  t = fresh_time(300);
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 2, 9, 'h91, 120, 10), t));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_SELL, 0, 9, 'h92, 180, 10), t + 10));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 0, 4, 'h41, 125, 10), t + 20));
  void'(send_at(3, cancel_order(SIDE_BUY, 0, 4, 'h41), t + 30));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 2, 4, 'h42, 120, 10), t + 40));
  void'(send_at(5, new_order(ORD_LIMIT, SIDE_BUY, 2, 4, 'h51, 120, 10), t + 50));
  void'(send_at(6, new_order(ORD_LIMIT, SIDE_SELL, 2, 2, 'h61, 170, 10), t + 60));
  drain();

  reg_write(RegCancelOnDisconnect, 32'h08);
  reg_write(RegLaneTimeout, 2000);
  kill_lane(3, 1);
  kill_lane(6, 0);
  reg_write(RegLaneTimeout, 32'hFFFF_FFFF);
  drain();
  expect_seen(RPT_MASS_SUMMARY, RSN_DISCONNECT, "lane down");
  if (model.resting_count() != 2) tb_error("lane down: lanes 5 and 6 should keep their orders");

  // both lanes come back, and their sessions still trade
  heartbeat_enable[3] = 1;
  heartbeat_enable[6] = 1;
  repeat (200) @(posedge vif.clk);
  post(3, new_order(ORD_LIMIT, SIDE_BUY, 2, 4, 'h43, 170, 10));
  post(5, cancel_order(SIDE_BUY, 2, 4, 'h51));
  drain_wheel();
  expect_seen(RPT_DEFER_LATE, 0, "lane down");
  check_registers("lane down");
endtask

task test_session_down_cancel();
  longint unsigned t;
  feature_start();
  open_instrument(0, defer_config(3000));
  open_instrument(2, default_config());
  t = fresh_time(300);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 2, 1, 'hA1, 120, 10), t));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'hA2, 180, 10), t + 10));
  void'(send_at(0, cancel_order(SIDE_SELL, 0, 1, 'hA2), t + 20));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA3, 115, 10), t + 30));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 2, 2, 'hB1, 110, 10), t + 40));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hB2, 105, 10), t + 50));
  admin(ADM_SESSION_DOWN, 0, 0, 0, 1, 0, 1);
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 2, 1, 'hA4, 120, 10));  // SESSION_CLOSED

  // without the flag the orders stay and still trade, then the flag cancels the rest
  admin(ADM_SESSION_DOWN, 0, 0, 1, 2);
  post(2, new_order(ORD_IOC, SIDE_SELL, 2, 3, 'hC1, 110, 10));
  admin(ADM_SESSION_DOWN, 0, 0, 1, 2, 0, 1);
  admin(ADM_SESSION_UP, 0, 0, 0, 1);
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 2, 1, 'hA4, 120, 10));
  post(0, cancel_order(SIDE_BUY, 2, 1, 'hA4));
  drain_wheel();
  expect_seen(RPT_CANCELLED, RSN_DISCONNECT, "session down");
  expect_seen(RPT_DEFER_LATE, 0, "session down");
  if (model.resting_count() != 0) tb_error("session down: orders left");
  check_registers("session down");
endtask

// Halts with purge while random traffic runs on every lane; the halted instrument rejects
// new orders until it is continuous again.
task test_purge_mid();
  amp_random_flow flow = new(seed * 29);
  amp_rng rng = new(seed * 31);
  start_run(HoldWindowMin, 3000);
  random_setup(flow);
  flow.corrupt_percent = 4;
  rpt_bp_mode = 1;
  rpt_bp_percent = 70;
  fork
    random_traffic(flow, 3000, rng);
    begin
      repeat (3000) @(posedge vif.clk);
      admin_in_traffic(admin_cmd(ADM_STATE, 0, TS_HALTED, 0, 0, 0, 0, 1));
      repeat (1500) @(posedge vif.clk);
      admin_in_traffic(admin_cmd(ADM_STATE, 1, TS_HALTED, 0, 0, 0, 0, 1));
      admin_in_traffic(admin_cmd(ADM_STATE, 2, TS_HALTED, 0, 0, 0));
      repeat (1500) @(posedge vif.clk);
      admin_in_traffic(admin_cmd(ADM_STATE, 0, TS_CONTINUOUS, 0, 0, 0));
      admin_in_traffic(admin_cmd(ADM_STATE, 2, TS_CONTINUOUS, 0, 0, 0));
      repeat (1000) @(posedge vif.clk);
      admin_in_traffic(admin_cmd(ADM_STATE, 2, TS_HALTED, 0, 0, 0, 0, 1));
    end
  join
  drain(1_000_000);
  $display("purge in traffic: %0d events, %0d fills, %0d purge cancels", model.events_done,
           model.fills_done, model.reason_count.exists(RSN_PURGE
           ) ? model.reason_count[RSN_PURGE] : 0);
  expect_reason(RSN_PURGE, "purge");
  check_registers("purge");
endtask

// Defer mode and self-trade prevention on three of four instruments, sessions that share
// accounts across lanes, and a share of mass cancels, with 256 ns buckets.
task test_random_defer();
  amp_random_flow flow = new(seed * 37);
  amp_rng rng = new(seed * 43);
  int frames = 4000;
  int deferred;
  void'($value$plusargs("frames=%d", frames));
  start_run(HoldWindowMin + rng.below(200), 3000);
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 8);
  for (int l = 0; l < NumLanes; l++) begin
    open_session(l, 1, 100 + l % 3);
    open_session(l, 2, 100 + (l + 1) % 4);
    lane_session(l, 3, 1, 300 + l);  // closed in the engine
    flow.sessions[l] = {1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 3};
  end
  open_instrument(0, default_config());
  open_instrument(1, stp_config(MRT_DEFER, 300, STP_RESTING));
  open_instrument(2, stp_config(MRT_REJECT, 300, STP_BOTH));
  open_instrument(3, stp_config(MRT_DEFER, 700, STP_AGGRESSOR));
  flow.instruments = 4;
  flow.mass_percent = 3;
  flow.corrupt_percent = 6;
  foreach (beat_gap_percent[l]) beat_gap_percent[l] = 10;
  rpt_bp_mode = 1;
  rpt_bp_percent = 60;
  md_bp_mode = 2;
  md_bp_percent = 90;
  random_traffic(flow, frames, rng);
  drain_wheel();
  deferred = report_kinds.exists(RPT_DEFERRED * 256) ? report_kinds[RPT_DEFERRED*256] : 0;
  $display("random defer: %0d events, %0d fills, %0d engine reports, %0d deferred",
           model.events_done, model.fills_done, engine_reports_seen, deferred);
  expect_seen(RPT_DEFERRED, 0, "random defer");
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "random defer");
  expect_seen(RPT_MASS_SUMMARY, RSN_MASS_CANCEL, "random defer");
  expect_reason(RSN_STP, "random defer");
  check_registers("random defer");
endtask

// 4,096 deferred cancels fill the wheel in 65,536 ns buckets, the next is refused and a mass
// cancel keeps its young order. The test then waits out the 15-bucket dwell.
task test_wheel_full();
  localparam int Shift = 16;
  int per_lane = WheelEntries / NumLanes;
  start_run(HoldWindowMin, 100_000);
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, Shift);
  for (int l = 0; l < NumLanes; l++) open_session(l, 1, l);
  open_instrument(0, defer_config(15 << Shift));
  for (int l = 0; l < NumLanes; l++)
    for (int n = 0; n < per_lane; n++)
      void'(send(
          l, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h10000 * (l + 1) + n, 100 + 5 * (n % 16), 10)
      ));
  void'(send(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'hFFFF, 200, 10)));
  for (int l = 0; l < NumLanes; l++)
    for (int n = 0; n < per_lane; n++)
      void'(send(l, cancel_order(SIDE_BUY, 0, 1, 'h10000 * (l + 1) + n)));
  post(0, cancel_order(SIDE_SELL, 0, 1, 'hFFFF));
  post(0, mass_cancel(SIDE_BOTH, 255, 1));
  drain(1_000_000);
  expect_reason(RSN_WHEEL_FULL, "wheel full");
  if (model.wheel.size() != WheelEntries) tb_error("wheel full: the wheel is not full");
  admin(ADM_STATE, 0, TS_HALTED, 0, 0, 0, 0, 1);
  drain_wheel(10_000_000);
  expect_seen(RPT_DEFER_LATE, 0, "wheel full");
  check_registers("wheel full");
endtask

// ---------------------------------------------------------------------------
// CALL AUCTION
// ---------------------------------------------------------------------------
// Random traffic with self-trade prevention on two instruments and sessions of different
// lanes sharing accounts: instrument 1 cancels both with a 300 ns dwell, 2 cancels resting.
task auction_setup(amp_random_flow flow);
  instr_cfg_t both = instrument_config(5, 10, 100, 200, 1000, 300, MRT_REJECT);
  instr_cfg_t resting = default_config();
  both.stp_mode = STP_BOTH;
  resting.stp_mode = STP_RESTING;
  random_setup(flow);
  for (int l = 1; l < NumLanes; l += 2) lane_session(l, 1, 1, 100 + l - 1);
  admin(ADM_STATE, 1, TS_HALTED);
  admin(ADM_STATE, 2, TS_HALTED);
  shadow_write(1, both);
  admin(ADM_COMMIT, 1);
  shadow_write(2, resting);
  admin(ADM_COMMIT, 2);
  admin(ADM_STATE, 1, TS_CONTINUOUS);
  admin(ADM_STATE, 2, TS_CONTINUOUS);
  flow.corrupt_percent = 4;
  foreach (beat_gap_percent[l]) beat_gap_percent[l] = 10;
  rpt_bp_mode = 1;
  rpt_bp_percent = 60;
  md_bp_mode = 2;
  md_bp_percent = 90;
endtask

// A state command pushed in traffic; gives the fills it made.
task state_in_traffic(int instrument, int state, bit purge, output longint unsigned fills);
  admin_in_traffic(admin_cmd(ADM_STATE, instrument, state, 0, 0, 0, 0, purge));
  fills = admin_fills;
  $display("state %0d of instrument %0d%s at cycle %0d: %0d fills, state %0d, %0d orders rest",
           state, instrument, purge ? " with purge" : "", vif.cycle, fills,
           model.live[instrument].state, model.resting_count());
endtask

function void expect_true_top(bit condition, string label);
  if (!condition) tb_error($sformatf("test expectation failed: %s", label));
endfunction

task report_auction(string label);
  $display("%s: %0d events, %0d fills, %0d lane rejects, %0d engine reports", label,
           model.events_done, model.fills_done, lane_rejects_seen, engine_reports_seen);
  foreach (model.reason_count[reason])
    $display("  reason %0d: %0d", reason, model.reason_count[reason]);
endtask

// Instrument 2 collects orders in call auction while 0 and 1 trade, then uncrosses.
task test_auction_mixed();
  amp_random_flow flow = new(seed * 47);
  amp_rng rng = new(seed * 53);
  longint unsigned fills;
  longint unsigned continuous_fills;
  start_run(HoldWindowMin, 3000);
  auction_setup(flow);
  flow.instruments = 3;
  fork
    random_traffic(flow, 4000, rng);
    begin
      repeat (300) @(posedge vif.clk);
      state_in_traffic(2, TS_AUCTION, 0, fills);
      continuous_fills = model.fills_done;
      repeat (5000) @(posedge vif.clk);
      continuous_fills = model.fills_done - continuous_fills;
      expect_true_top(model.crossed(2), "instrument 2 crosses in the auction");
      state_in_traffic(2, TS_CONTINUOUS, 0, fills);
      if (fills == 0) tb_error("the uncross of instrument 2 made no fills");
      if (continuous_fills == 0) tb_error("no fills on the other instruments during the auction");
    end
  join
  drain(1_000_000);
  report_auction("auction beside continuous trading");
  check_live("after the uncross", 2);
  check_registers("auction beside continuous trading");
endtask

// Every transition between halted, continuous and call auction, first without the purge flag
// and then with it, on two instruments while traffic runs. Both start halted, and each walks
// the six transitions from its own point in the cycle.
task test_auction_states();
  amp_random_flow flow = new(seed * 59);
  amp_rng rng = new(seed * 61);
  int cycle_states[6] = '{
      TS_CONTINUOUS,
      TS_AUCTION,
      TS_HALTED,
      TS_AUCTION,
      TS_CONTINUOUS,
      TS_HALTED
  };
  longint unsigned fills;
  start_run(HoldWindowMin, 3000);
  auction_setup(flow);
  flow.instruments = 3;
  admin(ADM_STATE, 0, TS_HALTED);
  admin(ADM_STATE, 2, TS_HALTED);
  fork
    random_traffic(flow, 8000, rng);
    for (int purge = 0; purge < 2; purge++) begin
      foreach (cycle_states[k]) begin
        repeat (300 + rng.below(300)) @(posedge vif.clk);
        state_in_traffic(0, cycle_states[k], purge, fills);
        repeat (rng.below(200)) @(posedge vif.clk);
        state_in_traffic(2, cycle_states[(k+3)%6], purge, fills);
      end
    end
  join
  drain(1_000_000);
  report_auction("state transitions");
  expect_reason(RSN_PURGE, "purge");
  expect_reason(RSN_STATE, "orders refused while halted or in call auction");
  check_registers("state transitions");
endtask

// A reset while a wide uncross runs, then a register access in the first cycle after
// initialization, and an uncross again from a fresh start.
task test_auction_reset();
  instr_cfg_t wide = instrument_config(1, 1, 0, NumLevels - 1, 1000, 0, MRT_OFF);
  amp_rng rng = new(seed * 67);
  start_run();
  open_session(0, 1, 11);
  open_session(1, 1, 12);
  shadow_write(0, wide);
  admin(ADM_COMMIT, 0);
  admin(ADM_STATE, 0, TS_AUCTION);
  for (int k = 0; k < 60; k++) begin
    send(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'h100 + k, rng.range(0, 255), rng.range(1, 50)));
    send(1, new_order(
         ORD_LIMIT, SIDE_BUY, 0, 1, 'h200 + k, rng.range(256, NumLevels - 1), rng.range(1, 50)));
  end
  drain();
  rpt_bp_mode = 1;
  rpt_bp_percent = 30;
  push_admin(admin_cmd(ADM_STATE, 0, TS_CONTINUOUS, 0, 0, 0));
  repeat (50 + rng.below(100)) @(posedge vif.clk);
  $display("reset in the uncross after %0d of %0d reports", engine_reports_seen, model.rpt_seq);
  if (model.exp_rpt.size() == 0) tb_error("the uncross ended before the reset");
  rpt_bp_mode = 0;
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 0;
  first_access_case(1, 3);

  // the same book again from scratch
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
  configure_sequencer(HoldWindowMin, 2000, 32'hFFFF_FFFF);
  open_session(0, 1, 11);
  open_session(1, 1, 12);
  shadow_write(0, wide);
  admin(ADM_COMMIT, 0);
  admin(ADM_STATE, 0, TS_AUCTION);
  post(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'h300, 200, 30));
  post(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'h301, 300, 20));
  admin(ADM_STATE, 0, TS_CONTINUOUS);
  if (model.fills_done != 1) tb_error("the uncross after the reset made no fill");
  check_live("after the reset", 0);
  check_registers("auction reset");
endtask

// Instruments 0 to 2 go through call auction and back while random traffic runs.
task test_auction_random();
  amp_random_flow flow = new(seed * 71);
  amp_rng rng = new(seed * 73);
  int frames = 6000;
  int uncrosses = 0;
  longint unsigned fills;
  longint unsigned auction_fills = 0;
  bit done = 0;
  void'($value$plusargs("frames=%d", frames));
  start_run(HoldWindowMin + rng.below(200), 3000);
  auction_setup(flow);
  flow.instruments  = 4;
  flow.mass_percent = 3;
  fork
    begin
      random_traffic(flow, frames, rng);
      done = 1;
    end
    while (!done) begin
      int instrument = rng.below(3);
      repeat (200 + rng.below(1500)) @(posedge vif.clk);
      if (model.live[instrument].state == TS_CONTINUOUS) begin
        state_in_traffic(instrument, rng.chance(80) ? TS_AUCTION : TS_HALTED, rng.chance(20),
                         fills);
      end else begin
        state_in_traffic(instrument, rng.chance(85) ? TS_CONTINUOUS : TS_HALTED, 0, fills);
        uncrosses++;
        auction_fills += fills;
      end
    end
  join
  for (int i = 0; i < 3; i++)
    if (model.live[i].state != TS_CONTINUOUS) begin
      state_in_traffic(i, TS_CONTINUOUS, 0, fills);
      auction_fills += fills;
    end
  drain(1_000_000);
  report_auction("random with call auctions");
  $display("%0d state commands out of halted or call auction, %0d fills in uncrosses", uncrosses,
           auction_fills);
  if (auction_fills == 0) tb_error("no uncross filled");
  check_registers("random with call auctions");
endtask

// ---------------------------------------------------------------------------
// DISPATCH
// ---------------------------------------------------------------------------
task run_test(string name);
  case (name)
    "smoke": test_smoke();
    "lane_rejects": test_lane_rejects();
    "engine_rejects": test_engine_rejects();
    "order_types": test_order_types();
    "replace": test_replace();
    "mrt_dwell": test_mrt_dwell();
    "admin_status": test_admin_status();
    "ties": test_ties();
    "directory_full": test_directory_full();
    "store_full": test_store_full();
    "dr4": test_dr4(0);
    "dr4_backpressure": test_dr4(1);
    "dr13": test_dr13();
    "dr1": test_dr1();
    "random": test_random();
    "reset_mid": test_reset_mid();
    "first_access": test_first_access();
    "perf_throughput": test_perf_throughput(0);
    "perf_corrupt": test_perf_throughput(25);
    "perf_latency": test_perf_latency();
    "perf_release": test_perf_release();
    "defer_late": test_defer_late();
    "defer_reuse": test_defer_reuse();
    "defer_dwell_edge": test_defer_dwell_edge();
    "defer_wheel_turn": test_defer_wheel_turn();
    "defer_jump": test_defer_jump();
    "defer_time_event": test_defer_time_event();
    "cancel_pending": test_cancel_pending();
    "shift_wheel": test_shift_wheel();
    "stp_modes": test_stp_modes();
    "stp_replace": test_stp_replace();
    "stp_fok": test_stp_fok();
    "stp_mrt": test_stp_mrt();
    "mass_mixed": test_mass_mixed();
    "mass_pending": test_mass_pending();
    "lane_down": test_lane_down();
    "session_down_cancel": test_session_down_cancel();
    "purge_mid": test_purge_mid();
    "random_defer": test_random_defer();
    "wheel_full": test_wheel_full();
    "auction_mixed": test_auction_mixed();
    "auction_states": test_auction_states();
    "auction_reset": test_auction_reset();
    "auction_random": test_auction_random();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
