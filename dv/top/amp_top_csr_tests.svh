// ---------------------------------------------------------------------------
// DISPATCH
// ---------------------------------------------------------------------------
function bit is_register_test(string name);
  return name inside {"lane_counters", "live_instrument", "lane_timeout_off", "lane_timeout_cut",
                      "commit_status_instrument"};
endfunction

task run_register_test(string name);
  case (name)
    "lane_counters": test_lane_counters();
    "live_instrument": test_live_instrument();
    "lane_timeout_off": test_lane_timeout_off();
    "lane_timeout_cut": test_lane_timeout_cut();
    "commit_status_instrument": test_commit_status_instrument();
    default: tb_error($sformatf("no register test named %s", name));
  endcase
endtask

// ---------------------------------------------------------------------------
// LANE TIMEOUT AND REJOIN COUNTERS
// ---------------------------------------------------------------------------
task check_lane_counters(string label, int timeouts[NumLanes], int rejoins[NumLanes]);
  logic [31:0] value;
  for (int l = 0; l < NumLanes; l++) begin
    reg_read(lane_timeout_register(l), value);
    if (value != 32'(timeouts[l]))
      tb_error($sformatf(
               "%s: LANE_TIMEOUT_COUNT[%0d] %0d, expected %0d", label, l, value, timeouts[l]));
    reg_read(lane_rejoin_register(l), value);
    if (value != 32'(rejoins[l]))
      tb_error($sformatf("%s: LANE_REJOIN_COUNT[%0d] %0d, expected %0d", label, l, value, rejoins[l]
               ));
  end
endtask

// polls LANE_STATUS until the live bit reads as wanted
task wait_lane_live(int lane, bit live, string label);
  logic [31:0] value;
  for (int poll = 0; poll < 200; poll++) begin
    reg_read(RegLaneHealthBase + AxilAddrWidth'(16 * lane), value);
    if (value[0] == live) return;
    repeat (20) @(posedge vif.clk);
  end
  tb_error($sformatf("%s: lane %0d never became %s", label, lane, live ? "live" : "dead"));
endtask

// Heartbeats of one lane stop until the sequencer declares it dead, then start again.
task lane_outage(int lane, string label);
  heartbeat_enable[lane] = 0;
  wait_lane_live(lane, 0, label);
  heartbeat_enable[lane] = 1;
  wait_lane_live(lane, 1, label);
endtask

// The expected counts follow from the outages the test makes, one death and one rejoin each.
task test_lane_counters();
  localparam int Timeout = 300;  // cycles, many heartbeat intervals
  int timeouts[NumLanes];
  int rejoins [NumLanes];
  start_run();
  foreach (timeouts[l]) begin
    timeouts[l] = 0;
    rejoins[l]  = 0;
  end
  check_lane_counters("after reset", timeouts, rejoins);

  configure_sequencer(HoldWindowMin, 2000, Timeout);
  repeat (4 * Timeout) @(posedge vif.clk);
  check_lane_counters("heartbeats on every lane", timeouts, rejoins);

  lane_outage(3, "first outage");
  timeouts[3]++;
  rejoins[3]++;
  lane_outage(5, "second outage");
  timeouts[5]++;
  rejoins[5]++;
  lane_outage(3, "third outage");
  timeouts[3]++;
  rejoins[3]++;
  check_lane_counters("outages", timeouts, rejoins);

  // a disabled lane goes down without a timeout and counts a rejoin when enabled again
  reg_write(RegLaneEnable, ((1 << NumLanes) - 1) & ~(1 << 6));
  wait_lane_live(6, 0, "lane disabled");
  reg_write(RegLaneEnable, (1 << NumLanes) - 1);
  wait_lane_live(6, 1, "lane enabled");
  rejoins[6]++;
  check_lane_counters("lane enable", timeouts, rejoins);

  configure_sequencer(HoldWindowMin, 2000, 32'hFFFF_FFFF);
  check_registers("lane counters");

  reg_write(RegCounterClear, 1);
  foreach (timeouts[l]) begin
    timeouts[l] = 0;
    rejoins[l]  = 0;
  end
  check_lane_counters("after a clear", timeouts, rejoins);
endtask

// ---------------------------------------------------------------------------
// LIVE INSTRUMENT WORDS
// ---------------------------------------------------------------------------
function automatic logic [31:0] cfg_word(instr_cfg_t cfg, int word);
  case (word)
    0: return cfg.tick;
    1: return cfg.lot;
    2: return cfg.band_low;
    3: return cfg.band_high;
    4: return cfg.max_qty;
    5: return cfg.ref_price;
    6: return cfg.dwell;
    default: return shadow_modes(cfg);
  endcase
endfunction

// live words of one instrument against the model's live entry
task check_live(string label, int instrument);
  logic [31:0] value;
  reg_write(RegInstrSelect, instrument);
  for (int word = 0; word < 8; word++) begin
    reg_read(live_register(word), value);
    if (value != cfg_word(model.live[instrument].cfg, word))
      tb_error($sformatf(
               "%s: live word %0d of instrument %0d reads %08h, expected %08h",
               label,
               word,
               instrument,
               value,
               cfg_word(
                   model.live[instrument].cfg, word
               )
               ));
  end
endtask

task test_live_instrument();
  instr_cfg_t first = instrument_config(5, 10, 100, 200, 1000, 2000, MRT_REJECT);
  instr_cfg_t second = instrument_config(2, 5, 60, 300, 400, 500, MRT_DEFER);
  instr_cfg_t bad = first;
  first.ref_price = 150;
  first.stp_mode = STP_RESTING;
  second.stp_mode = STP_BOTH;
  bad.tick = 0;
  start_run();
  check_live("after reset", 2);

  // a shadow write alone leaves the live entry
  shadow_write(2, first);
  check_live("shadow written", 2);
  admin(ADM_COMMIT, 2);
  check_live("first commit", 2);
  check_live("other instrument", 3);

  // refused commits leave it too
  shadow_write(2, bad);
  admin(ADM_COMMIT, 2);
  check_live("bad tick", 2);
  shadow_write(2, second);
  admin(ADM_STATE, 2, TS_CONTINUOUS);
  admin(ADM_COMMIT, 2);
  check_live("not halted", 2);
  admin(ADM_STATE, 2, TS_HALTED);
  admin(ADM_COMMIT, 2);
  check_live("second commit", 2);

  shadow_write(3, second);
  admin(ADM_COMMIT, 3);
  check_live("third commit", 3);
  check_live("after the third commit", 2);
  check_registers("live instrument");
endtask

// ---------------------------------------------------------------------------
// LANE TIMEOUT WRITES
// ---------------------------------------------------------------------------
// one read of every lane's live bit, no polling
task check_lanes_live(string label, bit live);
  logic [31:0] value;
  for (int l = 0; l < NumLanes; l++) begin
    reg_read(RegLaneHealthBase + AxilAddrWidth'(16 * l), value);
    if (value[0] != live)
      tb_error($sformatf("%s: lane %0d reads %s", label, l, value[0] ? "live" : "dead"));
  end
endtask

// Orders with fills on four lanes, and heartbeats on every lane
task timeout_traffic(string label, longint unsigned coid);
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
  post(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, coid + 1, 150, 20));
  post(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, coid + 2, 150, 10));
  post(2, new_order(ORD_LIMIT, SIDE_BUY, 0, 3, coid + 3, 140, 30));
  post(3, new_order(ORD_IOC, SIDE_SELL, 0, 4, coid + 4, 135, 50));
  post(0, cancel_order(SIDE_SELL, 0, 1, coid + 1));
  post(1, new_order(ORD_LIMIT, SIDE_BUY, 0, 2, coid + 5, 120, 10));
  drain();
  if (model.fills_done == 0) tb_error($sformatf("%s: no fill", label));
endtask

task timeout_sessions();
  for (int l = 0; l < 4; l++) open_session(l, l + 1, 11 * (l + 1));
  open_instrument(0, default_config());
endtask

// Every lane is silent from reset under the reset timeout of 4,000 cycles. A write of 0 a few
// hundred cycles in turns both counters off, so no lane dies over three times that timeout.
task test_lane_timeout_off();
  int timeouts[NumLanes];
  int rejoins [NumLanes];
  foreach (timeouts[l]) begin
    timeouts[l] = 0;
    rejoins[l]  = 0;
  end
  reset_and_init();
  configure_sequencer(HoldWindowMin, SkewBoundReset, LaneTimeoutReset);
  repeat (300) @(posedge vif.clk);
  check_lanes_live("before the write", 1);
  reg_write(RegLaneTimeout, 0);
  repeat (3 * LaneTimeoutReset) @(posedge vif.clk);
  check_lanes_live("timeout off", 1);
  check_lane_counters("timeout off", timeouts, rejoins);

  timeout_sessions();
  timeout_traffic("timeout off", 'h100);
  check_lanes_live("traffic", 1);
  check_lane_counters("traffic", timeouts, rejoins);
  check_registers("timeout off");
endtask

// Every lane is silent for 1,000 cycles under the largest timeout, which a write of 400 then
// cuts short. Each lane dies, at once or when its counter passes 400, and rejoins when it
// sends again.
task test_lane_timeout_cut();
  localparam int Timeout = 400;
  int timeouts[NumLanes];
  int rejoins [NumLanes];
  foreach (timeouts[l]) begin
    timeouts[l] = 0;
    rejoins[l]  = 0;
  end
  reset_and_init();
  configure_sequencer(HoldWindowMin, SkewBoundReset, 32'hFFFF_FFFF);
  repeat (1000) @(posedge vif.clk);
  check_lanes_live("largest timeout", 1);
  reg_write(RegLaneTimeout, Timeout);
  repeat (Timeout + 40) @(posedge vif.clk);
  check_lanes_live("timeout cut", 0);
  foreach (timeouts[l]) timeouts[l] = 1;
  check_lane_counters("timeout cut", timeouts, rejoins);
  for (int l = 0; l < NumLanes; l++) model.lane_dead(l, 0);

  // a message alone is released while the other lanes stay dead
  timeout_sessions();
  post(2, new_order(ORD_LIMIT, SIDE_BUY, 0, 3, 'h200, 110, 10));
  heartbeat_enable[2] = 1;
  drain();
  wait_lane_live(2, 1, "first message");
  rejoins[2] = 1;
  check_lane_counters("first message", timeouts, rejoins);

  foreach (rejoins[l]) rejoins[l] = 1;
  timeout_traffic("rejoined", 'h300);
  check_lanes_live("rejoined", 1);
  check_lane_counters("rejoined", timeouts, rejoins);

  // heartbeats pause while the registers are read
  reg_write(RegLaneTimeout, 32'hFFFF_FFFF);
  check_registers("timeout cut");
endtask

// ---------------------------------------------------------------------------
// COMMIT STATUS
// ---------------------------------------------------------------------------
// COMMIT_STATUS after each commit, every bit of it against the model
task commit_and_check(int instrument, int status);
  logic [31:0] value;
  logic [31:0] expected;
  admin(ADM_COMMIT, instrument);
  if (model.last_commit_status != status || model.last_commit_instrument != instrument)
    tb_error($sformatf("commit status: the model gives status %0d of instrument %0d, expected %0d of %0d",
                       model.last_commit_status, model.last_commit_instrument, status, instrument));
  expected = {16'b0, 8'(model.last_commit_instrument), 8'(model.last_commit_status)};
  reg_read(RegCommitStatus, value);
  if (value != expected)
    tb_error($sformatf("commit status: COMMIT_STATUS %08h after COMMIT of instrument %0d, expected %08h",
                       value, instrument, expected));
endtask

// Instruments from 64 to 255 fit the 8-bit target field, and the engine refuses them.
task test_commit_status_instrument();
  instr_cfg_t bad = default_config();
  bad.tick = 0;
  start_run();
  commit_and_check(NumInstruments, CMT_BAD_INSTRUMENT);
  commit_and_check(200, CMT_BAD_INSTRUMENT);
  commit_and_check(255, CMT_BAD_INSTRUMENT);
  commit_and_check(128, CMT_BAD_INSTRUMENT);
  shadow_write(NumInstruments - 1, default_config());
  commit_and_check(NumInstruments - 1, CMT_OK);
  shadow_write(5, bad);
  commit_and_check(5, CMT_BAD_TICK);
  commit_and_check(NumInstruments, CMT_BAD_INSTRUMENT);
  commit_and_check(0, CMT_BAD_TICK);
  check_live("after the commits", NumInstruments - 1);
  check_registers("commit status");
endtask
