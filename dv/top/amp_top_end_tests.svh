function bit is_end_test(string name);
  return name == "mrt_end";
endfunction

task run_end_test(string name);
  case (name)
    "mrt_end": test_mrt_end();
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
