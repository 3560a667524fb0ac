// ---------------------------------------------------------------------------
// DISPATCH
// ---------------------------------------------------------------------------
function bit is_cover_test(string name);
  return name inside {"cover_lanes"};
endfunction

task run_cover_test(string name);
  case (name)
    "cover_lanes": test_cover_lanes();
    default: tb_error($sformatf("no cover test named %s", name));
  endcase
endtask

// ---------------------------------------------------------------------------
// EVERY LANE
// ---------------------------------------------------------------------------
// Each lane sends a regressed and a future timestamp, then times out and rejoins on its
// heartbeats.
task test_cover_lanes();
  amp_frame frame;
  start_run();
  for (int l = 0; l < NumLanes; l++) lane_session(l, 7, 1, 70 + l);

  for (int l = 0; l < NumLanes; l++) begin
    frame = send(l, new_order(ORD_LIMIT, SIDE_BUY, 0, 7, 'h700 + l, 120, 10));
    frame.corrupt = CORRUPT_REGRESSION;
    frame.gap_before = 3;
    frame = send(l, new_order(ORD_LIMIT, SIDE_BUY, 0, 7, 'h780 + l, 120, 10));
    frame.corrupt = CORRUPT_FUTURE;
    frame.gap_before = 3;
  end
  drain();
  expect_reason(RSN_TS_REGRESSION, "lane rejects on every lane");
  expect_reason(RSN_TS_FUTURE, "lane rejects on every lane");

  reg_write(RegLaneTimeout, 2000);
  for (int l = 0; l < NumLanes; l++) begin
    int waited = 0;
    kill_lane(l, 0);
    heartbeat_enable[l] = 1;
    while (!model.lane_live[l] && waited < 20_000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!model.lane_live[l]) tb_error($sformatf("lane %0d never rejoined", l));
  end
  reg_write(RegLaneTimeout, 32'hFFFF_FFFF);
  drain();
  check_registers("timeout and rejoin on every lane");
endtask
