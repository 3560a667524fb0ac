function bit is_mrt_test(string name);
  string names[] = '{
      "mrt_bucket_edges",
      "mrt_idle_levels",
      "defer_commit",
      "defer_quiet",
      "defer_jump_wrap",
      "defer_replace",
      "defer_reset",
      "mass_wheel_edge",
      "mass_walk_choice",
      "stp_replace_edge",
      "stp_uncross_edge",
      "random_defer_long"
  };
  return name inside {names};
endfunction

task run_mrt_test(string name);
  case (name)
    "mrt_bucket_edges": test_mrt_bucket_edges();
    "mrt_idle_levels": test_mrt_idle_levels();
    "defer_commit": test_defer_commit();
    "defer_quiet": test_defer_quiet();
    "defer_jump_wrap": test_defer_jump_wrap();
    "defer_replace": test_defer_replace();
    "defer_reset": test_defer_reset();
    "mass_wheel_edge": test_mass_wheel_edge();
    "mass_walk_choice": test_mass_walk_choice();
    "stp_replace_edge": test_stp_replace_edge();
    "stp_uncross_edge": test_stp_uncross_edge();
    "random_defer_long": test_random_defer_long();
    default: tb_error($sformatf("no MRT test named %s", name));
  endcase
endtask

// ---------------------------------------------------------------------------
// WHEEL REGISTERS
// ---------------------------------------------------------------------------
// Read only while no deferred cancel can fall due, since the model counts by events. The
// reports of every event come out first. The cancel counters are held to the reports the
// model gave.
task check_wheel_registers(string label);
  logic [31:0] value;
  int waiting;
  longint unsigned deferred;
  longint unsigned fired;
  longint unsigned late;
  longint unsigned stp;
  longint unsigned mass;
  while (!expectations_empty()) @(posedge vif.clk);
  repeat (16) @(posedge vif.clk);

  waiting = model.wheel.size();
  reg_read(RegWheelStatus, value);
  if (value[15:0] != 16'(waiting))
    tb_error($sformatf("%s: WHEEL_STATUS %0d, expected %0d", label, value[15:0], waiting));
  reg_read(RegWheelHighWater, value);
  if (value[15:0] != 16'(model.wheel_peak))
    tb_error($sformatf(
             "%s: WHEEL_HIGH_WATER %0d, expected %0d", label, value[15:0], model.wheel_peak));

  deferred = model.tally(RPT_DEFERRED, 0) + model.tally(RPT_DEFERRED, RSN_MASS_CANCEL);
  fired = model.tally(RPT_CANCELLED, RSN_DEFERRED);
  late = model.tally(RPT_DEFER_LATE, 0);
  stp = model.tally(RPT_CANCELLED, RSN_STP);
  mass = model.tally(RPT_MASS_SUMMARY, RSN_MASS_CANCEL);
  check_counter(label, "DEFERRED_COUNT", RegDeferredCountLow, deferred);
  check_counter(label, "FIRED_COUNT", RegFiredCountLow, fired);
  check_counter(label, "FIRE_LATE_COUNT", RegFireLateCountLow, late);
  check_counter(label, "STP_CANCEL_COUNT", RegStpCancelCountLow, stp);
  check_counter(label, "MASS_CANCEL_COUNT", RegMassCancelCountLow, mass);
endtask

task check_counter(string label, string name, logic [AxilAddrWidth-1:0] low_address,
                   longint unsigned expected);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(low_address, low);
  reg_read(low_address + 4, high);
  if ({high, low} != expected)
    tb_error($sformatf("%s: %s %0d, expected %0d", label, name, {high, low}, expected));
endtask

// a cancel of every order the model has resting, by its own lane
task cancel_resting();
  amp_order list[$];
  foreach (model.orders[h]) list.push_back(model.orders[h]);
  foreach (list[i])
    void'(send(
        list[i].lane, cancel_order(list[i].side, list[i].instrument, list[i].session, list[i].coid)
    ));
  drain();
endtask

// Directed tests keep every lane's timestamps rising, so a lane reject means a broken case.
function void expect_no_lane_rejects(string label);
  if (lane_rejects_seen != 0) tb_error($sformatf("%s: %0d lane rejects", label, lane_rejects_seen));
endfunction

// ---------------------------------------------------------------------------
// DWELL AT BUCKET EDGES
// ---------------------------------------------------------------------------
localparam int EdgeInstruments = 6;

// Instruments 0 to 2 defer with two buckets, one ns under and one ns over, 3 rejects with
// two buckets, 4 defers with one bucket and 5 with fifteen.
function int unsigned edge_dwell(int instrument);
  int unsigned size = int'(bucket_size());
  case (instrument)
    0, 3: return 2 * size;
    1: return 2 * size - 1;
    2: return 2 * size + 1;
    4: return size;
    default: return 15 * size;
  endcase
endfunction

function instr_cfg_t edge_config(int instrument);
  return instrument_config(5, 10, 100, 200, 1000, edge_dwell(instrument),
                           (instrument == 3) ? MRT_REJECT : MRT_DEFER);
endfunction

// Three orders and a sell entered together at offset ns past a boundary. The cancels and
// replaces come one ns before the dwell, at it and one ns after, and unknown IDs probe the
// last ns before the first cancel's due bucket and its first ns.
task edge_group(int instrument, int offset, longint unsigned coid);
  int unsigned dwell = edge_dwell(instrument);
  longint unsigned entry;
  longint unsigned due;
  wait_released();
  entry = fresh_boundary(600) + offset;
  due   = (entry + dwell + bucket_size() - 1) / bucket_size() * bucket_size();

  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, instrument, 1, coid, 120, 10), entry));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, instrument, 2, coid + 1, 125, 10), entry));
  void'(send_at(2, new_order(ORD_LIMIT, SIDE_BUY, instrument, 3, coid + 2, 130, 10), entry));
  void'(send_at(5, new_order(ORD_LIMIT, SIDE_SELL, instrument, 1, coid + 3, 180, 30), entry));

  void'(send_at(0, cancel_order(SIDE_BUY, instrument, 1, coid), entry + dwell - 1));
  void'(send_at(0, cancel_order(SIDE_BUY, instrument, 1, coid), entry + dwell));
  void'(send_at(1, cancel_order(SIDE_BUY, instrument, 2, coid + 1), entry + dwell));
  void'(send_at(2, cancel_order(SIDE_BUY, instrument, 3, coid + 2), entry + dwell + 1));
  void'(send_at(5, replace_order(SIDE_SELL, instrument, 1, coid + 3, 180, 20), entry + dwell - 1));
  void'(send_at(5, replace_order(SIDE_SELL, instrument, 1, coid + 3, 180, 20), entry + dwell));
  void'(send_at(5, cancel_order(SIDE_SELL, instrument, 1, coid + 3), entry + dwell + 1));

  void'(send_at(3, cancel_order(SIDE_BUY, instrument, 1, coid + 8), due - 1));
  void'(send_at(4, cancel_order(SIDE_BUY, instrument, 1, coid + 9), due));
endtask

task edge_round(int shift, ref longint unsigned coid);
  int size;
  int offsets[4];

  // a dwell too long for smaller buckets refuses the shift until it is committed shorter
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, shift);
  if (model.bucket_shift != shift) begin
    for (int i = 0; i < EdgeInstruments; i++) begin
      shadow_write(i, defer_config(0));
      admin(ADM_COMMIT, i);
    end
    admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, shift);
  end
  if (model.bucket_shift != shift) tb_error($sformatf("bucket edges: shift %0d refused", shift));
  size = int'(bucket_size());
  for (int i = 0; i < EdgeInstruments; i++) open_instrument(i, edge_config(i));

  offsets = '{0, 1, size / 2, size - 1};
  foreach (offsets[k])
    for (int i = 0; i < EdgeInstruments; i++) begin
      edge_group(i, offsets[k], coid);
      coid += 16;
    end
  drain_wheel();

  // a deferral whose order has filled still refuses a shift
  if (size > 2 * BucketGuardNs) begin
    post(0, new_order(ORD_LIMIT, SIDE_BUY, 5, 1, coid, 120, 10));
    post(0, cancel_order(SIDE_BUY, 5, 1, coid));
    post(1, new_order(ORD_IOC, SIDE_SELL, 5, 2, coid + 1, 120, 10));
    coid += 16;
    admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 6);
    if (model.wheel.size() == 0) tb_error("bucket edges: the wheel emptied before the shift");
    drain_wheel();
  end
  check_wheel_registers($sformatf("bucket edges at shift %0d", shift));
  for (int i = 0; i < EdgeInstruments; i++) admin(ADM_STATE, i, TS_HALTED);
endtask

task test_mrt_bucket_edges();
  int shifts[5] = '{10, 12, 8, 6, 9};
  longint unsigned coid = 'h1000;
  feature_start();
  open_session(3, 1, 33);
  open_session(4, 1, 44);
  open_session(5, 1, 11);
  foreach (shifts[k]) edge_round(shifts[k], coid);
  expect_reason(RSN_MRT, "bucket edges");
  expect_reason(RSN_CANCEL_PENDING, "bucket edges");
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "bucket edges");
  expect_seen(RPT_DEFER_LATE, 0, "bucket edges");
  if (model.resting_count() != 0) tb_error("bucket edges: orders left");
  expect_no_lane_rejects("bucket edges");
  check_registers("bucket edges");
endtask

// ---------------------------------------------------------------------------
// LEVELS LEFT ALONE FOR MANY BUCKETS
// ---------------------------------------------------------------------------
localparam int IdleGaps = 12;

// Instrument i (STP cancel resting, MRT defer, two-bucket dwell) rests X (account 11), W
// (account 11) and V (account 22) and sees nothing more for gap buckets. Instruments from
// IdleGaps up also take an order of lane 3 (account 22) on X's level one bucket before the
// end of the gap. Then an IOC of account 11 meets X, W is cancelled and V reduced.
task idle_round(int shift, ref longint unsigned coid);
  int gaps[IdleGaps] = '{1, 2, 3, 14, 15, 16, 17, 18, 31, 32, 33, 48};
  longint unsigned size;
  longint unsigned t;
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, shift);
  size = bucket_size();
  for (int i = 0; i < 2 * IdleGaps; i++)
    open_instrument(i, stp_config(MRT_DEFER, 2 * int'(size), STP_RESTING));
  t = fresh_boundary(600) + size / 2;
  for (int i = 0; i < 2 * IdleGaps; i++) begin
    void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, i, 1, coid + 16 * i, 120, 10), t + i));
    void'(send_at(2, new_order(ORD_LIMIT, SIDE_BUY, i, 3, coid + 16 * i + 1, 115, 10), t + i));
    void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, i, 2, coid + 16 * i + 2, 110, 20), t + i));
  end
  for (int g = 1; g <= gaps[IdleGaps-1]; g++) begin
    for (int i = IdleGaps; i < 2 * IdleGaps; i++) begin
      longint unsigned own = coid + 16 * i;
      longint unsigned at = t + (g - 1) * size + i;
      if (gaps[i%IdleGaps] == g)
        void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, i, 1, own + 3, 120, 10), at));
    end
    for (int i = 0; i < 2 * IdleGaps; i++) begin
      longint unsigned own = coid + 16 * i;
      longint unsigned at = t + g * size + i;
      if (gaps[i%IdleGaps] == g)
        void'(send_at(2, new_order(ORD_IOC, SIDE_SELL, i, 3, own + 4, 120, 10), at));
    end
    for (int i = 0; i < 2 * IdleGaps; i++) begin
      longint unsigned own = coid + 16 * i;
      longint unsigned at = t + g * size + 2 * IdleGaps + i;
      if (gaps[i%IdleGaps] == g) begin
        void'(send_at(2, cancel_order(SIDE_BUY, i, 3, own + 1), at));
        void'(send_at(1, replace_order(SIDE_BUY, i, 2, own + 2, 110, 10), at));
      end
    end
  end
  coid += 16 * 2 * IdleGaps;
  drain_wheel();
  for (int i = 0; i < 2 * IdleGaps; i++) admin(ADM_STATE, i, TS_HALTED, 0, 0, 0, 0, 1);
endtask

task test_mrt_idle_levels();
  longint unsigned coid = 'h1000;
  feature_start();
  open_session(3, 1, 22);
  idle_round(10, coid);
  idle_round(6, coid);
  idle_round(8, coid);
  expect_reason(RSN_STP, "idle levels");
  expect_seen(RPT_DEFERRED, 0, "idle levels");
  check_wheel_registers("idle levels");
  expect_no_lane_rejects("idle levels");
  check_registers("idle levels");
endtask

// ---------------------------------------------------------------------------
// COMMITS WHILE CANCELS WAIT
// ---------------------------------------------------------------------------
task commit_live(int instrument, instr_cfg_t cfg);
  admin(ADM_STATE, instrument, TS_HALTED);
  shadow_write(instrument, cfg);
  admin(ADM_COMMIT, instrument);
  admin(ADM_STATE, instrument, TS_CONTINUOUS);
endtask

// Dwells of 12 buckets of 4,096 ns at first. The cancels deferred under a dwell fall due by
// it, whatever dwell is committed while they wait, so a cancel deferred later under a
// shorter dwell takes effect first.
task test_defer_commit();
  longint unsigned base;
  longint unsigned t;
  int size;
  feature_start();
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 12);
  size = int'(bucket_size());
  open_instrument(0, defer_config(12 * size));
  open_instrument(1, defer_config(12 * size));

  base = fresh_boundary(600) + 100;
  for (int k = 0; k < 8; k++)
    void'(send_at(
        0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA0 + k, 100 + 5 * k, 10), base + 10 * k
    ));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 1, 2, 'hB0, 120, 10), base + 100));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 1, 2, 'hB1, 125, 10), base + 110));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 1, 2, 'hB2, 130, 10), base + 120));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA0), base + 1000));
  void'(send_at(1, cancel_order(SIDE_BUY, 1, 2, 'hB0), base + 1010));
  wait_released();

  // a halted instrument still defers a young cancel
  admin(ADM_STATE, 0, TS_HALTED);
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA1));

  // three buckets: A2 is young and falls due before A0, A3 is eligible exactly at its cancel
  shadow_write(0, defer_config(3 * size));
  admin(ADM_COMMIT, 0);
  admin(ADM_STATE, 0, TS_CONTINUOUS);
  t = fresh_time(300);
  if (t >= base + 20 + 3 * size) tb_error("defer commit: the commits took longer than A2's dwell");
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA2), t));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA3), base + 30 + 3 * size));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA0), base + 30 + 3 * size + 1));
  wait_released();

  // fifteen buckets: A4 defers past A0 and A1
  commit_live(0, defer_config(15 * size));
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA4));

  // MRT off leaves the waiting cancels in place and still refuses a second cancel
  commit_live(0, instrument_config(5, 10, 100, 200, 1000, 0, MRT_OFF));
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA5));
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA4));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA8, 150, 10));
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA8));

  // reject mode with fifteen buckets
  commit_live(0, instrument_config(5, 10, 100, 200, 1000, 15 * size, MRT_REJECT));
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA6));
  post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA9, 150, 10));
  post(0, cancel_order(SIDE_BUY, 0, 1, 'hA9));

  // a mass cancel judges each order by the dwell live at its event: B1 and B2 are eligible
  // under two buckets, B3 defers by them and B0 is skipped
  commit_live(1, defer_config(2 * size));
  t = fresh_time(300);
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_BUY, 1, 2, 'hB3, 135, 10), t));
  if (t + 10 < base + 110 + 2 * size) t = base + 110 + 2 * size - 10;
  void'(send_at(1, mass_cancel(SIDE_BOTH, 255, 2), t + 10));
  drain_wheel();
  check_wheel_registers("defer commit");

  // what is left goes once eligible
  commit_live(0, defer_config(0));
  commit_live(1, defer_config(0));
  cancel_resting();
  drain_wheel();
  if (model.resting_count() != 0) tb_error("defer commit: orders left");
  expect_reason(RSN_CANCEL_PENDING, "defer commit");
  expect_seen(RPT_DEFERRED, RSN_MASS_CANCEL, "defer commit");
  expect_no_lane_rejects("defer commit");
  check_registers("defer commit");
endtask

// ---------------------------------------------------------------------------
// DRAINS WITHOUT MESSAGES
// ---------------------------------------------------------------------------
// Deferrals of instruments 0 to 2 (1,023, 1,024 and 1,025 ns) and 3 (fifteen buckets)
// entered by lanes 0 and 7.
task quiet_deferrals(longint unsigned coid, output longint unsigned last);
  longint unsigned t = fresh_boundary(600) + 40;
  for (int i = 0; i < 4; i++) begin
    void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, i, 1, coid + i, 120, 10), t + 10 * i));
    void'(send_at(7, new_order(ORD_LIMIT, SIDE_BUY, i, 1, coid + 8 + i, 125, 10), t + 10 * i + 5));
  end
  for (int i = 0; i < 4; i++) begin
    void'(send_at(0, cancel_order(SIDE_BUY, i, 1, coid + i), t + 100 + 10 * i));
    last = t + 100 + 10 * i + 5;
    void'(send_at(7, cancel_order(SIDE_BUY, i, 1, coid + 8 + i), last));
  end
endtask

task wait_ns(longint unsigned ns);
  longint unsigned end_tod = vif.tod + ns;
  while (vif.tod < end_tod) @(posedge vif.clk);
endtask

task test_defer_quiet();
  longint unsigned last;
  longint unsigned earlier;
  longint unsigned silent_point;
  int waiting;
  feature_start();
  open_session(7, 1, 70);
  open_instrument(0, defer_config(1023));
  open_instrument(1, defer_config(1024));
  open_instrument(2, defer_config(1025));
  open_instrument(3, defer_config(15 * 1024));

  // heartbeats alone: time events make every cancel due, the long one last
  quiet_deferrals('h100, last);
  wait_released();
  earlier = model.time_events_done;
  while (model.wheel.size() > 2 || !expectations_empty()) @(posedge vif.clk);
  repeat (40) @(posedge vif.clk);
  if (model.wheel.size() == 2) check_wheel_registers("quiet, the long deferrals wait");
  drain_wheel();
  if (model.time_events_done == earlier) tb_error("quiet: no time event");
  check_wheel_registers("quiet, drained by time events");

  // every lane silent at a point in the middle of the deferrals' bucket: nothing falls due
  // until the heartbeats come back, and an admin event in between changes nothing
  quiet_deferrals('h200, last);
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 0;
  silent_point = (last >> 10 << 10) + 512;
  for (int l = 0; l < NumLanes; l++) void'(send_at(l, heartbeat_fields(), silent_point));
  wait_released();
  waiting = model.wheel.size();
  wait_ns(4 * 1024);
  admin(ADM_SESSION_UP, 0, 0, 6, 1);
  wait_ns(2 * 1024);
  if (model.wheel.size() != waiting) tb_error("quiet: cancels fell due with every lane silent");
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
  drain_wheel();

  // lane 7 alone is silent and holds the point back. When it dies with cancel-on-disconnect,
  // its lane-down event cancels its orders before the time event that lets the cancels fall
  // due, so its own deferrals give DEFER_LATE.
  quiet_deferrals('h300, last);
  heartbeat_enable[7] = 0;
  silent_point = (last >> 10 << 10) + 512;
  void'(send_at(7, heartbeat_fields(), silent_point));
  wait_released();
  waiting = model.wheel.size();
  wait_ns(3 * 1024);
  admin(ADM_SESSION_UP, 0, 0, 6, 2);
  if (model.wheel.size() != waiting) tb_error("quiet: cancels fell due behind a silent lane");
  reg_write(RegCancelOnDisconnect, 32'h80);
  reg_write(RegLaneTimeout, 2000);
  kill_lane(7, 1);
  reg_write(RegLaneTimeout, 32'hFFFF_FFFF);
  drain_wheel();
  expect_seen(RPT_MASS_SUMMARY, RSN_DISCONNECT, "quiet");
  heartbeat_enable[7] = 1;
  repeat (200) @(posedge vif.clk);

  // a purge and a session down with cancel while cancels wait
  quiet_deferrals('h400, last);
  wait_released();
  admin(ADM_STATE, 3, TS_HALTED, 0, 0, 0, 0, 1);
  admin(ADM_SESSION_DOWN, 0, 0, 7, 1, 0, 1);
  admin(ADM_SESSION_UP, 0, 0, 7, 1);
  admin(ADM_STATE, 3, TS_CONTINUOUS);
  drain_wheel();
  expect_seen(RPT_DEFER_LATE, 0, "quiet");
  expect_reason(RSN_PURGE, "quiet");
  if (model.resting_count() != 0) tb_error("quiet: orders left");
  check_wheel_registers("quiet");
  expect_no_lane_rejects("quiet");
  check_registers("quiet");
endtask

// ---------------------------------------------------------------------------
// JUMPS ACROSS A WHEEL TURN
// ---------------------------------------------------------------------------
// A message on lane 0 with a heartbeat of the same time on every other lane, so that with
// the lanes otherwise silent no time event can run ahead of it.
task send_stepped(msg_fields_t fields, longint unsigned ts);
  void'(send_at(0, fields, ts));
  for (int l = 1; l < NumLanes; l++) void'(send_at(l, heartbeat_fields(), ts));
endtask

// Five cancels deferred in bucket k+1 fall due in buckets k+3 (E), k+6 (B), k+16 (D then C)
// and k+17 (A, in the slot of the bucket it was deferred in). One message then jumps to
// bucket far (more than k+17) or to k+16 and on to k+17 one ns at a time around its start.
task jump_round(longint unsigned far, longint unsigned coid);
  longint unsigned size = bucket_size();
  longint unsigned k;
  longint unsigned start;
  wait_released();
  k = fresh_boundary(600) / size;
  start = (k + 1) * size;
  send_stepped(new_order(ORD_LIMIT, SIDE_BUY, 0, 1, coid + 3, 110, 10), k * size + 900);
  send_stepped(new_order(ORD_LIMIT, SIDE_BUY, 0, 1, coid, 120, 10), start + 5);
  send_stepped(new_order(ORD_LIMIT, SIDE_BUY, 1, 1, coid + 1, 120, 10), start + 20);
  send_stepped(new_order(ORD_LIMIT, SIDE_BUY, 2, 1, coid + 2, 120, 10), start + 30);
  send_stepped(new_order(ORD_LIMIT, SIDE_BUY, 3, 1, coid + 4, 120, 10), start + 50);
  send_stepped(cancel_order(SIDE_BUY, 0, 1, coid + 3), start + 100);
  send_stepped(cancel_order(SIDE_BUY, 0, 1, coid), start + 110);
  send_stepped(cancel_order(SIDE_BUY, 1, 1, coid + 1), start + 120);
  send_stepped(cancel_order(SIDE_BUY, 2, 1, coid + 2), start + 130);
  send_stepped(cancel_order(SIDE_BUY, 3, 1, coid + 4), start + 140);
  wait_released();
  if (model.wheel.size() != 5) tb_error("jump wrap: the cancels were not all deferred");
  if (far != 0) send_stepped(cancel_order(SIDE_BUY, 0, 1, coid + 9), (k + far) * size + 7);
  else begin
    send_stepped(cancel_order(SIDE_BUY, 0, 1, coid + 9), (k + 16) * size + 7);
    send_stepped(cancel_order(SIDE_BUY, 0, 1, coid + 10), (k + 17) * size - 1);
    send_stepped(cancel_order(SIDE_BUY, 0, 1, coid + 11), (k + 17) * size);
  end
  wait_released();
endtask

task test_defer_jump_wrap();
  longint unsigned far[4] = '{0, 17, 18, 40};
  feature_start();
  open_instrument(0, defer_config(15 * 1024));
  open_instrument(1, defer_config(4 * 1024));
  open_instrument(2, defer_config(15 * 1024 - 600));
  open_instrument(3, defer_config(1024));
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 0;
  while (!lanes_quiet()) @(posedge vif.clk);
  foreach (far[r]) jump_round(far[r], 'h100 * (r + 1));
  foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
  drain_wheel();
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "jump wrap");
  if (model.resting_count() != 0) tb_error("jump wrap: orders left");
  check_wheel_registers("jump wrap");
  expect_no_lane_rejects("jump wrap");
  check_registers("jump wrap");
endtask

// ---------------------------------------------------------------------------
// REPLACES AND THE ENTRY TIME
// ---------------------------------------------------------------------------
// Lane 0 enters A0 to A6 on instrument 0 (defer) and A7 on instrument 1 (reject), all with a
// dwell of 2,000 ns and STP cancel resting. One dwell later A0 moves price, A1 is reduced in
// place, A2 grows and A3 is replaced unchanged, so A0, A2 and A3 restart their dwell and A1
// keeps it. Cancels and crossing orders of account 11 then test each order's age at and one
// ns around both dwells. B0 to B3 are replaced the same way before a mass cancel and a
// session down, whose walk keeps the order of the new-order messages.
task test_defer_replace();
  localparam int Dwell = 2000;
  longint unsigned t;
  longint unsigned again;
  feature_start();
  open_instrument(0, stp_config(MRT_DEFER, Dwell, STP_RESTING));
  open_instrument(1, stp_config(MRT_REJECT, Dwell, STP_RESTING));
  t = fresh_boundary(600) + 300;
  again = t + Dwell;
  for (int k = 0; k < 7; k++)
    void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, 'hA0 + k, 120 - 5 * (k % 3), 20), t + k));
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, 1, 1, 'hA7, 120, 20), t + 7));

  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA0, 105, 20), again));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA1, 115, 10), again + 1));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA2, 110, 30), again + 2));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA3, 120, 20), again + 3));
  void'(send_at(0, replace_order(SIDE_BUY, 1, 1, 'hA7, 125, 20), again + 7));

  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA1), again + 10));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA0), again + Dwell - 1));
  void'(send_at(0, cancel_order(SIDE_BUY, 0, 1, 'hA2), again + Dwell + 1));
  void'(send_at(0, cancel_order(SIDE_BUY, 1, 1, 'hA7), again + Dwell + 6));
  void'(send_at(0, cancel_order(SIDE_BUY, 1, 1, 'hA7), again + Dwell + 7));

  // at 120, A6 is old and A3 one ns short of its new dwell, then exactly at it
  void'(send_at(2, new_order(ORD_IOC, SIDE_SELL, 0, 3, 'hC0, 120, 10), again + Dwell + 2));
  void'(send_at(2, new_order(ORD_IOC, SIDE_SELL, 0, 3, 'hC1, 120, 40), again + Dwell + 3));
  drain_wheel();

  // the mass cancel and the session walk, after another round of replaces
  t = fresh_time(300) + 2 * Dwell;
  for (int k = 0; k < 4; k++)
    void'(send_at(0, new_order(ORD_LIMIT, SIDE_SELL, 1, 1, 'hB0 + k, 180, 20), t - 2 * Dwell + k));
  void'(send_at(0, replace_order(SIDE_SELL, 1, 1, 'hB0, 185, 20), t - Dwell + 4));
  void'(send_at(0, replace_order(SIDE_SELL, 1, 1, 'hB2, 180, 30), t - Dwell + 5));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA4, 100, 20), t));
  void'(send_at(0, mass_cancel(SIDE_BOTH, 0, 1), t + Dwell - 1));
  void'(send_at(0, replace_order(SIDE_BUY, 0, 1, 'hA5, 130, 20), t + Dwell + 10));
  wait_released();
  admin(ADM_SESSION_DOWN, 0, 0, 0, 1, 0, 1);
  admin(ADM_SESSION_UP, 0, 0, 0, 1);
  drain_wheel();
  expect_seen(RPT_DEFER_LATE, 0, "defer replace");
  expect_reason(RSN_STP, "defer replace");
  if (model.resting_count() != 0) tb_error("defer replace: orders left");
  expect_no_lane_rejects("defer replace");
  check_registers("defer replace");
endtask

// ---------------------------------------------------------------------------
// RESET WHILE CANCELS WAIT
// ---------------------------------------------------------------------------
// 48 orders over about 16 buckets, each cancelled 5 ns after entry, alternately on
// instrument 0 (fifteen buckets) and 1 (one bucket).
task defer_reset_load(longint unsigned coid);
  longint unsigned t = fresh_boundary(600);
  for (int k = 0; k < 48; k++) begin
    int lane = k % 3;
    longint unsigned entry = t + 350 * k;
    void'(send_at(
        lane,
        new_order(
            ORD_LIMIT, SIDE_BUY, k % 2, lane + 1, coid + k, 100 + 5 * (k % 16), 10
        ),
        entry
    ));
    void'(send_at(lane, cancel_order(SIDE_BUY, k % 2, lane + 1, coid + k), entry + 5));
  end
endtask

task defer_reset_open();
  open_instrument(0, defer_config(15 * 1024));
  open_instrument(1, defer_config(1024));
endtask

// Reset comes while cancels wait in every slot of the wheel and some take effect behind
// stalled reports. After it the same load runs again, and no cancel of the first may ever
// take effect, whatever the wheel's RAM still holds.
task test_defer_reset();
  feature_start();
  defer_reset_open();
  defer_reset_load('h1000);
  wait_lanes_idle();
  while (model.tally(RPT_CANCELLED, RSN_DEFERRED) < 4) @(posedge vif.clk);
  rpt_bp_mode = 3;
  md_bp_mode  = 3;
  wait_ns(3 * 1024);
  $display("defer reset: %0d cancels wait in the model at the reset", model.wheel.size());
  rpt_bp_mode = 0;
  md_bp_mode  = 0;
  feature_start();
  check_wheel_registers("defer reset, after the reset");
  wait_ns(20 * 1024);
  defer_reset_open();
  defer_reset_load('h1000);
  drain_wheel();
  wait_ns(20 * 1024);
  drain();
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "defer reset");
  expect_no_lane_rejects("defer reset");
  check_wheel_registers("defer reset");
  check_registers("defer reset");
endtask

// ---------------------------------------------------------------------------
// MASS CANCEL AGAINST A NEARLY FULL WHEEL
// ---------------------------------------------------------------------------
// Every lane but 3 parks 4,092 cancels on instrument 0 (fifteen buckets of 32,768 ns), which
// takes the engine about 100,000 cycles. Lane 3 session 4 then holds eligible, young and
// pending orders on instruments 1 and 4 (defer), 2 (reject) and 3 (MRT off), all with a
// 3,000 ns dwell.
task test_mass_wheel_edge();
  localparam int Dwell = 3000;
  localparam int Shift = 15;
  int filler = WheelEntries - 4;
  int lanes[7] = '{0, 1, 2, 4, 5, 6, 7};
  longint unsigned base;
  longint unsigned t;
  feature_start();
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, Shift);
  foreach (lanes[k]) open_session(lanes[k], 5, 10 * lanes[k]);
  open_session(3, 4, 40);
  open_instrument(0, defer_config(15 << Shift));
  open_instrument(1, defer_config(Dwell));
  open_instrument(2, instrument_config(5, 10, 100, 200, 1000, Dwell, MRT_REJECT));
  open_instrument(3, default_config());
  open_instrument(4, defer_config(Dwell));

  for (int n = 0; n < filler; n++)
    void'(send(
        lanes[n%7], new_order(ORD_LIMIT, SIDE_BUY, 0, 5, 'h10000 + n, 100 + 5 * (n % 16), 10)
    ));
  for (int n = 0; n < filler; n++)
    void'(send(lanes[n%7], cancel_order(SIDE_BUY, 0, 5, 'h10000 + n)));
  drain(1_000_000);
  if (model.wheel.size() != filler) tb_error("mass wheel: the filler did not defer");

  // E1 to E3 are eligible at the first mass cancel and F1 pending. C1 to C6 and C8 are young
  // in defer mode and C7 in reject mode.
  base = fresh_boundary(600) + 100;
  t = base;
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 1, 4, 'hE1, 120, 10), t));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 2, 4, 'hE2, 120, 10), t + 10));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 3, 4, 'hE3, 120, 10), t + 20));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 1, 4, 'hF1, 115, 10), t + 30));
  void'(send_at(3, cancel_order(SIDE_BUY, 1, 4, 'hF1), t + 40));
  for (int k = 0; k < 6; k++)
    void'(send_at(
        3, new_order(ORD_LIMIT, SIDE_BUY, 1, 4, 'hC1 + k, 105 + 5 * (k % 3), 10), t + Dwell + 10 * k
    ));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 2, 4, 'hC7, 110, 10), t + Dwell + 60));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 4, 4, 'hC8, 110, 10), t + Dwell + 70));

  // three deferrals fill the wheel, the rest stay, and a plain cancel finds it full
  void'(send_at(3, mass_cancel(SIDE_BUY, 1, 4), t + Dwell + 100));
  void'(send_at(3, cancel_order(SIDE_BUY, 1, 4, 'hC1), t + Dwell + 110));
  void'(send_at(3, mass_cancel(SIDE_BOTH, 255, 4), t + Dwell + 120));
  wait_released();
  if (model.wheel.size() != WheelEntries) tb_error("mass wheel: the wheel is not full");
  check_wheel_registers("mass wheel, full");

  // once the cancels of F1 and three C orders have gone, the wheel has four places for five
  // young orders
  t = base + (longint'(1) << Shift);
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_SELL, 1, 4, 'hD1, 180, 10), t + 50));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_SELL, 4, 4, 'hD2, 180, 10), t + 60));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_SELL, 1, 4, 'hD3, 185, 10), t + 70));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_SELL, 4, 4, 'hD4, 185, 10), t + 80));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_SELL, 1, 4, 'hD5, 190, 10), t + 90));
  void'(send_at(3, mass_cancel(SIDE_BOTH, 255, 4), t + 100));
  wait_released();

  // the filler's orders go by purge and their cancels come late
  admin(ADM_STATE, 0, TS_HALTED, 0, 0, 0, 0, 1);
  drain_wheel(10_000_000);
  post(3, mass_cancel(SIDE_BOTH, 255, 4));
  drain_wheel();
  expect_reason(RSN_WHEEL_FULL, "mass wheel");
  expect_seen(RPT_DEFERRED, RSN_MASS_CANCEL, "mass wheel");
  expect_seen(RPT_DEFER_LATE, 0, "mass wheel");
  if (model.resting_count() != 0) tb_error("mass wheel: orders left");
  check_wheel_registers("mass wheel");
  expect_no_lane_rejects("mass wheel");
  check_registers("mass wheel");
endtask

// ---------------------------------------------------------------------------
// MASS CANCEL WALK CHOICE
// ---------------------------------------------------------------------------
// Lane 0 session 1 rests three orders on each side of instrument 0, entered out of price
// order, so that the two walks give their reports in different orders. Lane 1 adds others
// on the named sides (one fewer than the tie, the tie, one more) and session 1 adds orders
// on instrument 1 (none or two), which moves the count on each side of the choice.
task walk_choice_case(int side, int others, int elsewhere, longint unsigned coid);
  int prices[3] = '{110, 125, 115};
  for (int k = 0; k < 3; k++) begin
    post(0, new_order(ORD_LIMIT, SIDE_BUY, 0, 1, coid + k, prices[k], 10));
    post(0, new_order(ORD_LIMIT, SIDE_SELL, 0, 1, coid + 4 + k, prices[k] + 50, 10));
  end
  for (int k = 0; k < elsewhere; k++)
    post(0, new_order(ORD_LIMIT, SIDE_BUY, 1, 1, coid + 8 + k, 120, 10));
  for (int k = 0; k < others; k++) begin
    int other_side = (side == SIDE_BOTH) ? k % 2 : side;
    int price = (other_side == SIDE_BUY) ? 120 : 170;
    post(1, new_order(ORD_LIMIT, other_side, 0, 2, coid + 12 + k, price, 10));
  end
  post(0, mass_cancel(side, 0, 1));
  post(0, mass_cancel(SIDE_BOTH, 255, 1));
  post(1, mass_cancel(SIDE_BOTH, 255, 2));
  drain();
endtask

// The session holds 6 + elsewhere orders, and the instrument 3 per named side plus others.
task test_mass_walk_choice();
  int sides[3] = '{SIDE_BUY, SIDE_SELL, SIDE_BOTH};
  longint unsigned coid = 'h100;
  feature_start();
  open_instrument(0, default_config());
  open_instrument(1, default_config());
  foreach (sides[k])
    for (int elsewhere = 0; elsewhere <= 2; elsewhere += 2) begin
      int named = (sides[k] == SIDE_BOTH) ? 6 : 3;
      int tie = 6 + elsewhere - named;
      for (int others = tie - 1; others <= tie + 1; others++) begin
        if (others < 0) continue;
        walk_choice_case(sides[k], others, elsewhere, coid);
        coid += 'h20;
      end
    end
  expect_seen(RPT_MASS_SUMMARY, RSN_MASS_CANCEL, "walk choice");
  if (model.resting_count() != 0) tb_error("walk choice: orders left");
  expect_no_lane_rejects("walk choice");
  check_wheel_registers("walk choice");
  check_registers("walk choice");
endtask

// ---------------------------------------------------------------------------
// STP ON ORDERS THAT BECOME ELIGIBLE AT THE EVENT
// ---------------------------------------------------------------------------
// Instrument m has STP mode m % 4, MRT in reject mode for m < 4 and defer mode above. In
// each case lane 2 (account 11) rests X at 150 and lane 3 (account 11) Z at 155, with Y of
// account 22 between them at 150. An aggressor of account 11 (a replace that re-enters, a
// new limit or a FOK) takes 155 one ns before, exactly at and one ns after X's dwell.
task stp_edge_case(int instrument, int kind, int delta, int unsigned dwell, longint unsigned coid);
  longint unsigned t;
  longint unsigned event_ts;
  wait_released();
  t = fresh_time(300);
  event_ts = t + 10 + dwell + longint'(delta);
  void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, instrument, 1, coid, 130, 30), t));
  void'(send_at(2, new_order(ORD_LIMIT, SIDE_SELL, instrument, 3, coid + 1, 150, 10), t + 10));
  void'(send_at(3, new_order(ORD_LIMIT, SIDE_SELL, instrument, 1, coid + 2, 155, 10), t + 10));
  void'(send_at(1, new_order(ORD_LIMIT, SIDE_SELL, instrument, 2, coid + 3, 150, 10), t + 11));
  case (kind)
    0: void'(send_at(0, replace_order(SIDE_BUY, instrument, 1, coid, 155, 30), event_ts));
    1:
    void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, instrument, 1, coid + 4, 155, 30), event_ts));
    default:
    void'(send_at(0, new_order(ORD_FOK, SIDE_BUY, instrument, 1, coid + 4, 155, 20), event_ts));
  endcase
endtask

task test_stp_replace_edge();
  localparam int Dwell = 2000;
  stp_mode_e modes[4] = '{STP_RESTING, STP_AGGRESSOR, STP_BOTH, STP_OFF};
  longint unsigned coid = 'h100;
  feature_start();
  open_session(3, 1, 11);
  for (int m = 0; m < 8; m++)
    open_instrument(m, stp_config((m < 4) ? MRT_REJECT : MRT_DEFER, Dwell, modes[m%4]));
  for (int kind = 0; kind < 3; kind++)
    for (int delta = -1; delta <= 1; delta++) begin
      for (int m = 0; m < 8; m++) begin
        stp_edge_case(m, kind, delta, Dwell, coid);
        coid += 8;
      end
      drain();
      for (int m = 0; m < 8; m++) begin
        admin(ADM_STATE, m, TS_HALTED, 0, 0, 0, 0, 1);
        admin(ADM_STATE, m, TS_CONTINUOUS);
      end
    end
  drain_wheel();
  expect_reason(RSN_STP, "stp edge");
  expect_reason(RSN_FOK_KILL, "stp edge");
  if (model.resting_count() != 0) tb_error("stp edge: orders left");
  expect_no_lane_rejects("stp edge");
  check_wheel_registers("stp edge");
  check_registers("stp edge");
endtask

// ---------------------------------------------------------------------------
// STP IN AN UNCROSS AT THE DWELL EDGE
// ---------------------------------------------------------------------------
// In call auction lane 0 rests bid X and lane 2 the later ask Y, both of account 11, one ns
// apart, with an ask of account 22 behind Y. The last message before the STATE command comes
// when Y is two ns short of its dwell, one short or exactly at it. It is a new order on
// instrument 40 or a rejected cancel. An admin event and several buckets of time events then
// pass before the uncross, and none of them may move the time of the eligibility test.
task test_stp_uncross_edge();
  localparam int Dwell = 2000;
  stp_mode_e modes[3] = '{STP_RESTING, STP_AGGRESSOR, STP_BOTH};
  longint unsigned coid = 'h100;
  int instrument = 0;
  feature_start();
  open_session(3, 1, 33);
  open_instrument(40, default_config());
  for (int mrt = MRT_REJECT; mrt <= MRT_DEFER; mrt++)
    foreach (modes[m])
      for (int delta = -2; delta <= 0; delta++)
        for (int last = 0; last < 2; last++) begin
          longint unsigned t;
          longint unsigned message_ts;
          shadow_write(instrument, stp_config(mrt, Dwell, modes[m]));
          admin(ADM_COMMIT, instrument);
          admin(ADM_STATE, instrument, TS_AUCTION);
          t = fresh_time(300);
          message_ts = t + 1 + Dwell + longint'(delta);
          void'(send_at(0, new_order(ORD_LIMIT, SIDE_BUY, instrument, 1, coid, 150, 10), t));
          void'(send_at(
              2, new_order(ORD_LIMIT, SIDE_SELL, instrument, 3, coid + 1, 150, 10), t + 1
          ));
          void'(send_at(
              1, new_order(ORD_LIMIT, SIDE_SELL, instrument, 2, coid + 2, 150, 10), t + 2
          ));
          if (last == 0)
            void'(send_at(3, new_order(ORD_LIMIT, SIDE_BUY, 40, 1, coid + 3, 100, 10), message_ts));
          else void'(send_at(3, cancel_order(SIDE_BUY, 40, 1, coid + 4), message_ts));
          admin(ADM_SESSION_UP, 0, 0, 3, 2);
          wait_ns(3 * bucket_size());
          admin(ADM_STATE, instrument, TS_CONTINUOUS);
          admin(ADM_STATE, instrument, TS_HALTED, 0, 0, 0, 0, 1);
          coid += 8;
          instrument++;
        end
  admin(ADM_STATE, 40, TS_HALTED, 0, 0, 0, 0, 1);
  expect_reason(RSN_STP, "stp uncross edge");
  if (model.resting_count() != 0) tb_error("stp uncross edge: orders left");
  expect_no_lane_rejects("stp uncross edge");
  check_wheel_registers("stp uncross edge");
  check_registers("stp uncross edge");
endtask

// ---------------------------------------------------------------------------
// LONG RANDOM RUN WITH DEFER MODE
// ---------------------------------------------------------------------------
// Traffic stops on every lane and drains before a lane is killed, because the model hears of
// the death only after the design has acted on it.
task kill_lane_in_traffic(int lane);
  foreach (traffic_paused[l]) traffic_paused[l] = 1;
  wait_lanes_idle();
  while (!model.all_released() || model.exp_rpt.size() != 0) @(posedge vif.clk);
  reg_write(RegCancelOnDisconnect, 32'(1 << lane));
  reg_write(RegLaneTimeout, 1500);
  kill_lane(lane, 1);
  reg_write(RegLaneTimeout, 32'hFFFF_FFFF);
  heartbeat_enable[lane] = 1;
  repeat (100) @(posedge vif.clk);
  foreach (traffic_paused[l]) traffic_paused[l] = 0;
  $display("lane %0d down at cycle %0d, %0d orders rest, %0d cancels wait", lane, vif.cycle,
           model.resting_count(), model.wheel.size());
endtask

// Instruments 0 to 4 defer or reject with dwells at and one ns either side of one and two
// buckets, 5 has MRT off, and all but 4 prevent self-trades. Sessions share accounts across
// lanes. The layout build has four instruments only. Buckets too short to place an admin
// command beside waiting cancels leave out the state and session commands.
task test_random_defer_long();
  amp_random_flow flow = new(seed * 83);
  amp_rng rng = new(seed * 89);
  int frames = 8000;
  int size;
  bit done = 0;
  longint unsigned fills;
  int hold = HoldWindowMin + rng.below(200);
  int shift = 9 + seed % 2;
  int instruments;
  instr_cfg_t configs[6];
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("hold=%d", hold));
  void'($value$plusargs("shift=%d", shift));
  start_run(hold, 3000);
  admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, shift);
  size = int'(bucket_size());
  for (int l = 0; l < NumLanes; l++) begin
    open_session(l, 1, 100 + l % 3);
    open_session(l, 2, 100 + (l + 1) % 4);
    lane_session(l, 3, 1, 300 + l);  // closed in the engine
    flow.sessions[l] = {1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 3};
  end
  configs = '{
      stp_config(MRT_DEFER, size - 1, STP_RESTING),
      stp_config(MRT_DEFER, size, STP_AGGRESSOR),
      stp_config(MRT_DEFER, size + 1, STP_BOTH),
      stp_config(MRT_REJECT, 2 * size, STP_RESTING),
      stp_config(MRT_DEFER, 2 * size - 1, STP_OFF),
      stp_config(MRT_OFF, 0, STP_BOTH)
  };
  instruments = (NumInstruments < 6) ? NumInstruments : 6;
  for (int i = 0; i < instruments; i++) open_instrument(i, configs[i]);
  flow.instruments = instruments;
  flow.mass_percent = 3;
  flow.young_percent = 40;
  flow.corrupt_percent = 5;
  foreach (beat_gap_percent[l]) beat_gap_percent[l] = 10;
  rpt_bp_mode = 1;
  rpt_bp_percent = 60;
  md_bp_mode = 2;
  md_bp_percent = 90;
  // Market data leaves the stall mode here, because stall_max sets its stalls too. Stalls of
  // thousands of cycles at its 10% rate leave it ready about 1% of the time, and the run then
  // outlasts the drain limit and the watchdog.
  if ($value$plusargs("stall=%d", stall_max)) begin
    rpt_bp_mode = 2;
    rpt_bp_percent = 99;
    md_bp_mode = 1;
  end

  fork
    begin
      random_traffic(flow, frames, rng);
      done = 1;
    end
    while (!done) begin
      int instrument = rng.below(instruments);
      int action = rng.below(10);
      repeat (1000 + rng.below(2000)) @(posedge vif.clk);
      if (done) break;
      if (size <= 2 * BucketGuardNs && action < 6) continue;
      if (action < 4) begin
        if (model.live[instrument].state == TS_CONTINUOUS)
          state_in_traffic(instrument, rng.chance(70) ? TS_AUCTION : TS_HALTED, rng.chance(40),
                           fills);
        else state_in_traffic(instrument, TS_CONTINUOUS, 0, fills);
      end else if (action < 6) begin
        int lane = rng.below(NumLanes);
        int session = 1 + rng.below(2);
        admin_in_traffic(admin_cmd(ADM_SESSION_DOWN, 0, 0, lane, session, 0, 1));
        repeat (rng.below(400)) @(posedge vif.clk);
        admin_in_traffic(admin_cmd(ADM_SESSION_UP, 0, 0, lane, session, 0));
      end else if (action < 7) begin
        kill_lane_in_traffic(1 + rng.below(NumLanes - 1));
      end
    end
  join
  drain_wheel();
  for (int i = 0; i < instruments; i++)
    if (model.live[i].state != TS_CONTINUOUS) state_in_traffic(i, TS_CONTINUOUS, 0, fills);
  drain_wheel();
  $display("random defer long: %0d events, %0d fills, %0d engine reports, %0d deferred, %0d fired",
           model.events_done, model.fills_done, engine_reports_seen, report_kinds.exists(
           RPT_DEFERRED * 256) ? report_kinds[RPT_DEFERRED*256] : 0, report_kinds.exists(
           RPT_CANCELLED * 256 + RSN_DEFERRED) ? report_kinds[RPT_CANCELLED*256+RSN_DEFERRED] : 0);
  expect_seen(RPT_DEFERRED, 0, "random defer long");
  expect_seen(RPT_DEFERRED, RSN_MASS_CANCEL, "random defer long");
  expect_seen(RPT_CANCELLED, RSN_DEFERRED, "random defer long");
  expect_reason(RSN_STP, "random defer long");
  check_wheel_registers("random defer long");
  check_registers("random defer long");
endtask
