function bit is_end_test(string name);
  return name inside {"mrt_end", "release_end", "defer_end_time", "time_event_end"};
endfunction

task run_end_test(string name);
  case (name)
    "mrt_end": test_mrt_end();
    "release_end": test_release_end();
    "defer_end_time": test_defer_end_time(HoldWindowMax);
    "time_event_end": test_defer_end_time(HoldWindowMin);
    default: tb_error($sformatf("no end-of-time test named %s", name));
  endcase
endtask

// ---------------------------------------------------------------------------
// MINIMUM RESTING TIME AT THE END OF 64-BIT TIME
// ---------------------------------------------------------------------------
// The time bus starts 200 us before the last bucket of 64-bit time, which starts at last.
// Instrument 0 defers and instrument 1 rejects, both with a dwell of 3,000 ns. Lane 0 sends
// single cancels and lane 1 a mass cancel of its session. A1 and D1 enter exactly the dwell
// before last, A2 and D2 one ns later, and A3 and D3 so late that entry plus dwell passes
// 2^64. E1 and D4 are old.
//
// Lanes 0 and 1 stamp their frames up to 90 us ahead of the time bus, so their own
// heartbeats are off: a heartbeat there would take the last stamp plus one and run past the
// later frames. Every heartbeat stops before the second phase, because the time bus stops
// at 2^64 - 1 and a heartbeat stamped from it could only go back in time.
task test_mrt_end();
  localparam int Dwell = 3000;
  longint unsigned last;
  amp_frame frame;
  feature_start();
  open_instrument(0, defer_config(Dwell));
  open_instrument(1, instrument_config(5, 10, 100, 200, 1000, Dwell, MRT_REJECT));
  last = 64'hFFFF_FFFF_FFFF_FFFF - (bucket_size() - 1);
  if (vif.tod + 90_000 > last) begin
    tb_error($sformatf("mrt end: the time bus is at %0d, set +tod_start lower", vif.tod));
    return;
  end
  while (vif.tod + 90_000 < last) @(posedge vif.clk);
  heartbeat_enable[0] = 0;
  heartbeat_enable[1] = 0;
  while (gw_current[0] != null || gw_current[1] != null) @(posedge vif.clk);

  // before the last bucket
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hE1, 100, 10), last - 50_000));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 110, 10), last - Dwell));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA2, 120, 10), last - Dwell + 1));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 1, 1, 'hB1, 110, 10), last - Dwell + 2));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA3, 130, 10), last - 100));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), last - 60));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA2), last - 59));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA3), last - 58));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hE1), last - 57));
  void'(send_at(0, cancel_order(SIDE_BUY, 1, 1, 'hB1), last - 56));
  void'(send_at(0, heartbeat_fields(), last - 45));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hD4, 105, 10), last - 50_000));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hD1, 115, 10), last - Dwell));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hD2, 125, 10), last - Dwell + 1));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hD3, 135, 10), last - 100));
  void'(send_at(1, mass_cancel(SIDE_BOTH, 0, 2), last - 50));
  void'(send_at(1, heartbeat_fields(), last - 45));
  wait_released();
  if (model.wheel.size() != 2 || model.tally(RPT_DEFERRED, 0) != 1 ||
      model.tally(RPT_DEFERRED, RSN_MASS_CANCEL) != 1 || model.tally(RPT_REJECT, RSN_MRT) != 3)
    tb_error($sformatf("mrt end: the model has %0d cancels waiting and %0d MRT rejects",
                       model.wheel.size(), model.tally(RPT_REJECT, RSN_MRT)));

  // in the last bucket both fire, D2 comes of age and nothing can be deferred
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 0;
  while (!lanes_quiet()) @(posedge vif.clk);
  void'(send_at(1, cancel_order(SIDE_BUY, 0, 2, 'hD2), last + 1));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hF1, 140, 10), last + 2));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hF1), last + 3));
  void'(send_at(1, mass_cancel(SIDE_BOTH, 0, 2), last + 4));
  frame = send_at(0, heartbeat_fields(), last + 5);
  wait_frame(frame);
  drain_wheel();

  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "mrt end");
  if (model.tally(RPT_CANCELLED, RSN_DEFERRED) != 2 || model.tally(RPT_REJECT, RSN_MRT) != 4 ||
      model.resting_count() != 5)
    tb_error($sformatf("mrt end: the model fired %0d, rejected %0d with MRT and keeps %0d orders",
                       model.tally(RPT_CANCELLED, RSN_DEFERRED), model.tally(RPT_REJECT, RSN_MRT),
                       model.resting_count()));
  check_wheel_registers("mrt end");
  expect_no_lane_rejects("mrt end");
  check_registers("mrt end");
endtask

// ---------------------------------------------------------------------------
// RELEASE AT THE END OF 64-BIT TIME
// ---------------------------------------------------------------------------
localparam longint unsigned TimeEnd = 64'hFFFF_FFFF_FFFF_FFFF;

// The time bus jumps to value and stands there until the next call.
task hold_time(longint unsigned value);
  if (value < vif.tod)
    tb_error($sformatf("time bus at %0d, which is past %0d already", vif.tod, value));
  @(negedge vif.clk);
  vif.tod_hold = 1;
  vif.tod = value;
endtask

function int released_messages();
  int count = 0;
  foreach (model.released[i]) if (model.released[i].kind == EV_MESSAGE) count++;
  return count;
endfunction

task end_start(int hold);
  reset_and_init();
  configure_sequencer(hold, SkewBoundReset, 32'hFFFF_FFFF);
  for (int l = 0; l < NumLanes; l++) open_session(l, l + 1, 11 * (l + 1));
endtask

task wait_accepted(amp_frame frames[$], string label);
  foreach (frames[i]) begin
    wait_frame(frames[i]);
    if (!frames[i].result.accepted)
      tb_error($sformatf("%s: frame %0d stamped %0d rejected with reason %0d", label, i,
                         frames[i].ts, frames[i].result.reason));
  end
endtask

// The sum of a timestamp and the hold window saturates at 2^64 - 1, so a candidate within
// the hold window of 2^64 goes when the time bus reaches 2^64 - 1 and not before. The wait
// for it has no limit of its own, so a candidate never released ends the run at the watchdog.
task test_release_end();
  amp_frame frames[$];
  longint unsigned seen;
  end_start(HoldWindowMin);
  open_instrument(0, default_config());
  if (vif.tod >= TimeEnd - 5000) begin
    tb_error($sformatf("release end: the time bus is at %0d after set-up", vif.tod));
    return;
  end
  hold_time(TimeEnd - 5000);

  // a candidate at 2^64 - 31 with every watermark above it
  frames.push_back(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA0, 120, 10), TimeEnd - 30));
  for (int l = 1; l < NumLanes; l++) frames.push_back(send_at(l, heartbeat_fields(), TimeEnd - 29));
  wait_accepted(frames, "release end");
  seen = engine_reports_seen;
  repeat (200) @(posedge vif.clk);
  if (engine_reports_seen != seen)
    tb_error("release end: a report came out while the time bus stood at 2^64 - 5,000");

  hold_time(TimeEnd);
  while (!expectations_empty()) @(posedge vif.clk);

  // ties at 2^64 - 21, 2^64 - 6 and 2^64 - 1, and a fill of the first order
  frames.delete();
  frames.push_back(send_at(2, new_order(ORD_LIMIT, SIDE_BUY, 0, 3, 'hB2, 115, 10), TimeEnd - 25));
  frames.push_back(send_at(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, 'hB0, 190, 10), TimeEnd - 20));
  frames.push_back(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, 'hB1, 110, 10), TimeEnd - 20));
  frames.push_back(send_at(7, new_order(ORD_LIMIT, SIDE_SELL, 0, 8, 'hB7, 120, 10), TimeEnd - 10));
  frames.push_back(send_at(6, new_order(ORD_LIMIT, SIDE_BUY, 0, 7, 'hB6, 130, 10), TimeEnd - 5));
  frames.push_back(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hC0, 125, 10), TimeEnd - 5));
  frames.push_back(send_at(5, new_order(ORD_LIMIT, SIDE_BUY, 0, 6, 'hB5, 105, 10), TimeEnd - 1));
  frames.push_back(send_at(4, new_order(ORD_LIMIT, SIDE_SELL, 0, 5, 'hB4, 180, 10), TimeEnd));
  frames.push_back(send_at(3, new_order(ORD_LIMIT, SIDE_SELL, 0, 4, 'hB3, 185, 10), TimeEnd));
  foreach (heartbeat_enable[l])
    if (l != 3 && l != 4) frames.push_back(send_at(l, heartbeat_fields(), TimeEnd));
  wait_accepted(frames, "release end");
  while (!expectations_empty()) @(posedge vif.clk);
  drain();

  if (model.fills_done != 1 || released_messages() != 10)
    tb_error($sformatf("release end: the model released %0d messages with %0d fills",
                       released_messages(), model.fills_done));
  expect_no_lane_rejects("release end");
  check_registers("release end");
endtask

// ---------------------------------------------------------------------------
// TIME EVENTS AT THE END OF 64-BIT TIME
// ---------------------------------------------------------------------------
// A cancel deferred into the last bucket, which starts at 2^64 - 1,024 ns, takes effect by a
// time event once every watermark and the time bus stand at 2^64 - 1. With a hold window of
// 16,384 ns only the saturating time test brings the releasable point into that bucket. After
// it no later bucket exists, so the engine must stay idle.
task test_defer_end_time(int hold);
  localparam int Dwell = 3000;
  amp_frame frames[$];
  longint unsigned last;
  logic [31:0] first_count;
  logic [31:0] second_count;
  end_start(hold);
  open_instrument(0, defer_config(Dwell));
  last = TimeEnd - (bucket_size() - 1);
  if (vif.tod >= last - 50_000) begin
    tb_error($sformatf("defer end time: the time bus is at %0d after set-up", vif.tod));
    return;
  end
  hold_time(last - 50_000);

  frames.push_back(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA1, 110, 10), last - Dwell));
  frames.push_back(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), last - 2000));
  foreach (heartbeat_enable[l]) frames.push_back(send_at(l, heartbeat_fields(), TimeEnd));
  wait_accepted(frames, "defer end time");
  hold_time(TimeEnd);
  drain_wheel(20_000);
  if (model.tally(RPT_DEFERRED, 0) != 1 || model.tally(RPT_CANCELLED, RSN_DEFERRED) != 1)
    tb_error("defer end time: the model did not defer and fire the cancel");

  // idle at the top of time
  reg_read(RegEventCountLow, first_count);
  repeat (2000) @(posedge vif.clk);
  reg_read(RegEventCountLow, second_count);
  if (second_count != first_count)
    tb_error($sformatf("defer end time: %0d events executed with every lane idle at 2^64 - 1",
                       second_count - first_count));

  // every lane stands at 2^64 - 1, so a further heartbeat is a regression
  void'(send_at(1, heartbeat_fields(), TimeEnd));
  drain();
  if (!model.reject_count.exists(RSN_TS_REGRESSION) || model.reject_count[RSN_TS_REGRESSION] != 1)
    tb_error("defer end time: the model did not reject the last heartbeat");
  check_wheel_registers("defer end time");
  check_registers("defer end time");
endtask
