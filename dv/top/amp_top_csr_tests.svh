// ---------------------------------------------------------------------------
// DISPATCH
// ---------------------------------------------------------------------------
function bit is_register_test(string name);
  return name inside {"lane_counters", "live_instrument"};
endfunction

task run_register_test(string name);
  case (name)
    "lane_counters": test_lane_counters();
    "live_instrument": test_live_instrument();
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
