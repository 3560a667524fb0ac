// HELPERS

// messages of the released stream, in order
function automatic void message_outs(output out_t messages[$]);
  messages.delete();
  foreach (released[k]) begin
    if (released[k].kind == EV_MESSAGE) begin
      messages.push_back(released[k]);
    end
  end
endfunction

// first lane of every timestamp group of two or more
function automatic void group_leaders(output int unsigned leaders[$]);
  out_t messages[$];
  message_outs(messages);
  leaders.delete();
  for (int k = 0; k < messages.size(); k++) begin
    if ((k == 0 || messages[k-1].ts != messages[k].ts) && k + 1 < messages.size() &&
        messages[k+1].ts == messages[k].ts) begin
      leaders.push_back(messages[k].lane);
    end
  end
endfunction

task automatic wait_until(ts_t when);
  while (tod_at(
      cycle
  ) < when) begin
    @(posedge clk);
  end
endtask

// first cycle at which lane l had a watermark at or above ts, or zero
function automatic int unsigned mark_pass(int unsigned lane, ts_t ts);
  for (int k = 0; k < mark_ts[lane].size(); k++) begin
    if (mark_ts[lane][k] >= ts) begin
      return mark_cycle[lane][k];
    end
  end
  return 0;
endfunction

function automatic int unsigned time_pass(ts_t ts);
  int unsigned c = 0;
  while (tod_at(
      c
  ) < ts + ts_t'(cfg.hold_window)) begin
    c++;
  end
  return c;
endfunction

function automatic int unsigned released_count(int unsigned lane);
  int unsigned n = 0;
  foreach (released[k]) begin
    if (released[k].kind == EV_MESSAGE && released[k].lane == lane) begin
      n++;
    end
  end
  return n;
endfunction

function automatic int unsigned events_of(event_kind_e kind);
  int unsigned n = 0;
  foreach (released[k]) begin
    if (released[k].kind == kind) begin
      n++;
    end
  end
  return n;
endfunction

// random traffic: every lane sends count messages, stamped near the time bus and rounded to
// grid nanoseconds so that lanes tie often, with heartbeats in between
task automatic random_traffic(int unsigned count, int unsigned gap, int unsigned grid,
                              int unsigned heartbeat_percent);
  int unsigned start = cycle;
  for (int unsigned l = 0; l < NumLanes; l++) begin
    int unsigned when = start;
    for (int unsigned k = 0; k < count; k++) begin
      ts_t ts;
      when += $urandom_range(1, 2 * gap);
      ts = (tod_at(when) + $urandom_range(0, 3 * grid)) / grid * grid;
      ts = later(ts, last_sent[l] + grid);
      if ($urandom_range(1, 100) <= heartbeat_percent) begin
        send(l, MSG_HEARTBEAT, ts, when);
      end else begin
        send(l, MSG_NEW, ts, when);
      end
    end
  end
endtask

// TESTS

task automatic test_basic();
  ts_t t = now_ts() + 100;
  send(0, MSG_NEW, t + 10, cycle);
  send(1, MSG_NEW, t + 5, cycle);
  send(2, MSG_NEW, t + 10, cycle);
  send(0, MSG_CANCEL, t + 20, cycle + 10);
  send(3, MSG_NEW, t + 15, cycle + 20);
  close_lanes(t + 50);
  wait_drained(5000);
  check_merge();
  if (events_of(EV_MESSAGE) != 5) begin
    fail("basic: five messages expected");
  end
endtask

task automatic test_merge_random(int unsigned ready_percent);
  ev_ready_percent = ready_percent;
  random_traffic(120, 10, 8, 20);
  close_lanes(0);
  wait_drained(100000);
  check_merge();
  check_no_death();
endtask

// DR-9: lanes that tie on every timestamp take turns in first place
task automatic test_ties(int unsigned lanes, int unsigned groups);
  int unsigned leaders[$];
  ts_t t = now_ts() + 200;
  for (int unsigned g = 0; g < groups; g++) begin
    for (int unsigned l = 0; l < lanes; l++) begin
      send(l, MSG_NEW, t + 16 * g, cycle);
    end
  end
  close_lanes(t + 16 * groups);
  wait_drained(50000);
  check_merge();
  group_leaders(leaders);
  if (leaders.size() != groups) begin
    fail($sformatf("%0d tie groups released, %0d sent", leaders.size(), groups));
  end
  foreach (leaders[g]) begin
    if (leaders[g] != g % lanes) begin
      fail($sformatf("tie group %0d led by lane %0d, expected lane %0d", g, leaders[g], g % lanes));
    end
  end
endtask

// DR-10: a message that arrives while a later head waits for its watermark is released first,
// whatever the cycle of its arrival
task automatic test_dr10();
  for (int unsigned offset = 0; offset < 10; offset++) begin
    ts_t t = now_ts() + 400;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (l != 3 && l != 5) begin
        send(l, MSG_HEARTBEAT, t + 300, cycle);
      end
    end
    send(3, MSG_HEARTBEAT, t + 100, cycle);
    send(5, MSG_NEW, t + 200, cycle);
    wait_until(t + 200 + ts_t'(cfg.hold_window));
    repeat (offset) @(posedge clk);
    send(3, MSG_NEW, t + 150, cycle);
    send(3, MSG_HEARTBEAT, t + 250, cycle);
    send(5, MSG_HEARTBEAT, t + 300, cycle);
    send(3, MSG_HEARTBEAT, t + 300, cycle);
    wait_drained(2000);
  end
  check_merge();
  if (events_of(EV_MESSAGE) != 20) begin
    fail("dr10: twenty messages expected");
  end
endtask

// DR-1: an egress stall ten times the timeout with every lane busy kills no lane
task automatic test_dr1();
  int unsigned stall_start;
  configure(64, 200);
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = 40;
  end
  random_traffic(150, 6, 4, 0);
  repeat (300) @(posedge clk);
  stall_start      = cycle;
  ev_ready_percent = 0;
  repeat (2000) @(posedge clk);
  for (int unsigned l = 0; l < NumLanes; l++) begin
    if (health[l].level != 7'(LaneBufferDepth)) begin
      fail($sformatf("lane %0d holds %0d messages at the end of the stall", l, health[l].level));
    end
  end
  ev_ready_percent = 100;
  wait_drained(20000);
  check_no_death();
  check_merge();
  if (stall_start == 0) begin
    fail("dr1: no stall");
  end
endtask

// Second review, case 2: a lane whose tready the block holds low never times out, and its count
// starts from zero when tready rises
task automatic test_stall_timeout();
  int unsigned timeout = 150;
  int unsigned rise;
  configure(64, timeout);
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = (l == 4) ? 0 : 30;
  end
  stall_force[4] = 1'b1;
  repeat (3 * timeout) @(posedge clk);
  if (deaths[4] != 0) begin
    fail("case 2: stalled lane declared dead");
  end
  stall_force[4] = 1'b0;
  rise = cycle;
  repeat (2 * timeout) @(posedge clk);
  if (deaths[4] != 1) begin
    fail("case 2: silent lane not declared dead after the stall");
  end else if (death_cycle[4] < rise + timeout || death_cycle[4] > rise + timeout + 4) begin
    fail($sformatf(
         "case 2: dead %0d cycles after tready rose, timeout %0d", death_cycle[4] - rise, timeout));
  end
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  repeat (20) @(posedge clk);
  if (events_of(EV_LANE_DOWN) != 1 || down_owed[4] != 0) begin
    fail("case 2: one lane-down event expected");
  end
endtask

// Second review, case 1: a lane whose clock crawls keeps sending heartbeats but holds back
// releases, and is timed out by the blocking count; its late traffic is then rejected
task automatic test_slow_lane();
  int unsigned timeout = 300;
  int unsigned block_start;
  ts_t         t;
  configure(64, timeout);
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = 16;
  end
  lag[2] = 5000;
  repeat (50) @(posedge clk);
  t = now_ts();
  send(0, MSG_NEW, t + 10, cycle);
  send(1, MSG_NEW, t + 20, cycle);
  block_start = time_pass(t + 10);
  wait_until(t + 10 + ts_t'(cfg.hold_window));
  repeat (timeout + 40) @(posedge clk);
  if (deaths[2] != 1) begin
    fail("case 1: lagging lane not declared dead");
  end else if (death_cycle[2] > block_start + timeout + 16) begin
    fail($sformatf("case 1: dead %0d cycles after the head was due", death_cycle[2] - block_start));
  end
  for (int unsigned l = 0; l < NumLanes; l++) begin
    if (l != 2 && deaths[l] != 0) begin
      fail($sformatf("case 1: lane %0d declared dead", l));
    end
  end
  keepalive[2] = 0;
  send(2, MSG_NEW, last_sent[2] + 1, cycle);
  wait_drained(4000);
  if (rejected.size() != 1 || rejected[0].lane != 2) begin
    $display("rejected %0d, live %0d, level %0d", rejected.size(), health[2].live, health[2].level);
    dump_events(8);
    fail("case 1: the lagging lane's message must be rejected late");
  end
  if (events_of(EV_LANE_DOWN) != 1) begin
    fail("case 1: one lane-down event expected");
  end
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
endtask

// Second review, case 4: time events move the last released timestamp, which stamps admin events
// and decides late rejects
task automatic test_time_events();
  int unsigned k;
  ts_t         point;
  admin_cmd_t  command;
  configure(64, 100);
  bucket_shift = bucket_shift_t'(6);
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = (l == 6) ? 0 : 8;
  end
  repeat (600) @(posedge clk);
  if (deaths[6] != 1) begin
    fail("case 4: silent lane not declared dead");
  end
  if (events_of(EV_TIME) < 4) begin
    fail($sformatf("case 4: %0d time events while idle", events_of(EV_TIME)));
  end
  foreach (released[j]) begin
    if (released[j].kind == EV_TIME && released[j].ts + ts_t'(cfg.hold_window) > tod_at(
            released[j].cycle
        )) begin
      fail("case 4: time event ahead of the time bus less the hold window");
    end
  end

  // a message of the dead lane at the last time event's stamp is late
  k = released.size() - 1;
  while (released[k].kind != EV_TIME) begin
    k--;
  end
  point = released[k].ts;
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  send(6, MSG_NEW, point, cycle);
  command     = '0;
  command.op  = ADM_STATE;
  command.tag = 16'h1234;
  admin_send_q.push_back(command);
  repeat (40) @(posedge clk);
  if (rejected.size() != 1 || rejected[0].ts != point) begin
    fail("case 4: message at the time event's stamp must be rejected late");
  end
  k = 0;
  while (k < released.size() && released[k].kind != EV_ADMIN) begin
    k++;
  end
  if (k == released.size() || released[k-1].kind != EV_TIME ||
      released[k].ts != released[k-1].ts) begin
    dump_events(6);
    fail("case 4: admin event must carry the stamp of the time event before it");
  end
endtask

// DR-11: heartbeat floods on two lanes take nothing from the release rate of the others
task automatic measure_rate(bit flood, output int unsigned finished, output int unsigned level_max);
  int unsigned start;
  int unsigned target = events_of(EV_MESSAGE) + 1500;
  ts_t         t = now_ts();
  for (int unsigned l = 0; l < NumLanes; l++) begin
    t = later(t, last_sent[l] + 1);
  end
  wait_until(t);
  start = cycle;
  t     = now_ts();
  for (int unsigned l = 0; l < 6; l++) begin
    for (int unsigned k = 0; k < 250; k++) begin
      send(l, MSG_NEW, t + 60 * k + 10 * l + 10, start + 24 * k + 4 * l);
    end
  end
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = (l < 6) ? 30 : (flood ? 1 : 24);
  end
  level_max = 0;
  while (events_of(
      EV_MESSAGE
  ) < target) begin
    @(posedge clk);
    for (int unsigned l = 0; l < 6; l++) begin
      if (32'(health[l].level) > level_max) begin
        level_max = 32'(health[l].level);
      end
    end
    if (cycle - start > 20000) begin
      fail("dr11: messages not released");
      return;
    end
  end
  finished = cycle - start;
  for (int unsigned l = 0; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  close_lanes(now_ts() + 1000);
  wait_drained(5000);
endtask

task automatic test_dr11();
  int unsigned quiet_cycles;
  int unsigned quiet_level;
  int unsigned flood_cycles;
  int unsigned flood_level;
  measure_rate(1'b0, quiet_cycles, quiet_level);
  measure_rate(1'b1, flood_cycles, flood_level);
  $display("dr11: 1500 messages in %0d cycles with quiet heartbeats, %0d with two floods",
           quiet_cycles, flood_cycles);
  $display("dr11: deepest buffer %0d quiet, %0d flooded", quiet_level, flood_level);
  if (flood_cycles > quiet_cycles + 8 || flood_level > quiet_level + 1) begin
    fail("dr11: heartbeat floods slowed the releases");
  end
  check_merge();
endtask

// release rate with every lane backlogged
task automatic test_rate();
  int unsigned first_cycle;
  int unsigned count;
  out_t        messages           [$];
  ts_t         t = now_ts() + 100;
  for (int unsigned l = 0; l < NumLanes; l++) begin
    for (int unsigned k = 0; k < 60; k++) begin
      send(l, MSG_NEW, t + 8 * k + l, cycle);
    end
  end
  close_lanes(t + 2000);
  wait_drained(20000);
  check_merge();
  message_outs(messages);
  first_cycle = messages[40].cycle;
  count = 400;
  $display("rate: %0d releases in %0d cycles", count, messages[40+count].cycle - first_cycle);
  if (messages[40+count].cycle - first_cycle > 4 * count) begin
    fail("rate: fewer than one release every 4 cycles");
  end
endtask

// release latency against the hold window plus 16 cycles
task automatic test_latency(int unsigned hold);
  int unsigned worst = 0;
  configure(hold, 0);
  for (int unsigned k = 0; k < 40; k++) begin
    ts_t         t = now_ts();
    int unsigned sender = $urandom_range(0, NumLanes - 1);
    int unsigned ready;
    int unsigned start;
    int          index;
    send(sender, MSG_NEW, t, cycle);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (l != sender) begin
        send(l, MSG_HEARTBEAT, t + 1, cycle + $urandom_range(0, 40));
      end
    end
    wait_drained(10000);
    index = -1;
    foreach (released[j]) begin
      if (released[j].kind == EV_MESSAGE && released[j].ts == t && released[j].lane == sender) begin
        index = j;
      end
    end
    if (index < 0) begin
      fail("latency: message not released");
    end
    start = time_pass(t);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (l != sender && mark_pass(l, t) > start) begin
        start = mark_pass(l, t);
      end
    end
    ready = released[index].cycle - start;
    if (ready > worst) begin
      worst = ready;
    end
  end
  $display("latency: hold window %0d ns, worst %0d cycles after both conditions held", hold, worst);
  if (worst > 16) begin
    fail($sformatf("latency: %0d cycles beyond the hold window", worst));
  end
endtask

task automatic test_admin();
  admin_cmd_t command;
  ev_ready_percent = 70;
  random_traffic(40, 12, 8, 10);
  for (int unsigned k = 0; k < 12; k++) begin
    command      = '0;
    command.op   = ADM_SESSION_UP;
    command.tag  = 16'(k);
    command.lane = 3'(k % NumLanes);
    admin_send_q.push_back(command);
    repeat ($urandom_range(5, 60)) @(posedge clk);
  end
  close_lanes(0);
  wait_drained(50000);
  check_merge();
  for (int k = 1; k < released.size(); k++) begin
    if (released[k].kind == EV_ADMIN && released[k].ts != released[k-1].ts) begin
      fail("admin event not stamped with the last released timestamp");
    end
  end
  if (events_of(EV_ADMIN) != 12) begin
    fail("admin: twelve admin events expected");
  end
endtask

// MURPHI COUNTEREXAMPLES

// a head popped from a lane with more buffered must not be released twice or overtaken by another
// lane while its successor is read from the RAM, and an arrival in the read cycle goes behind it
task automatic test_refill();
  for (int unsigned offset = 0; offset < 8; offset++) begin
    ts_t t = now_ts() + 300;
    for (int unsigned l = 2; l < NumLanes; l++) begin
      send(l, MSG_HEARTBEAT, t + 100, cycle);
    end
    send(0, MSG_NEW, t + 10, cycle);
    send(0, MSG_NEW, t + 12, cycle);
    send(1, MSG_NEW, t + 11, cycle);
    send(1, MSG_NEW, t + 13, cycle);
    wait_until(t + 10 + ts_t'(cfg.hold_window));
    repeat (offset) @(posedge clk);
    send(0, MSG_NEW, t + 14, cycle);
    send(1, MSG_HEARTBEAT, t + 100, cycle);
    send(0, MSG_HEARTBEAT, t + 100, cycle);
    wait_drained(2000);
  end
  check_merge();
endtask

// the heads of the next timestamp group are ranked with the moved base
task automatic test_rank_next();
  out_t messages[$];
  ts_t t = now_ts() + 200;
  send(0, MSG_NEW, t, cycle);
  send(0, MSG_NEW, t + 2, cycle);
  send(1, MSG_NEW, t, cycle);
  send(1, MSG_NEW, t + 2, cycle);
  close_lanes(t + 10);
  wait_drained(2000);
  message_outs(messages);
  if (messages.size() != 4 || messages[0].lane != 0 || messages[1].lane != 1 ||
      messages[2].lane != 1 || messages[3].lane != 0) begin
    fail("rank: expected lanes 0, 1, 1, 0");
  end
  check_merge();
endtask

// a dead lane's message at or below the last released timestamp is rejected late, and a
// heartbeat at that timestamp does not revive the lane
task automatic test_dead_lane();
  ts_t t;
  configure(64, 100);
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 10;
  end
  repeat (200) @(posedge clk);
  if (deaths[0] != 1 || health[0].live) begin
    fail("dead lane: lane 0 must time out");
  end
  send(1, MSG_NEW, now_ts() + 5, cycle);
  repeat (60) @(posedge clk);
  t = released[released.size()-1].ts;
  send(0, MSG_HEARTBEAT, t - 1, cycle);
  repeat (20) @(posedge clk);
  if (health[0].live) begin
    fail("dead lane: a heartbeat below the last released timestamp revived the lane");
  end
  send(0, MSG_NEW, t, cycle);
  repeat (30) @(posedge clk);
  if (rejected.size() != 1 || rejected[0].ts != t || health[0].live) begin
    fail("dead lane: message at the last released timestamp must be rejected late");
  end
  send(0, MSG_NEW, now_ts() + 1000, cycle);
  repeat (10) @(posedge clk);
  if (!health[0].live) begin
    fail("dead lane: a message above the last released timestamp must revive the lane");
  end
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  close_lanes(0);
  wait_drained(4000);
  if (released_count(0) != 1) begin
    fail("dead lane: the revived lane's message must be released");
  end
endtask

// a time event never passes the watermark of a lane that rejoins with a heartbeat in the same
// decision
task automatic test_rejoin_time();
  configure(64, 60);
  bucket_shift = bucket_shift_t'(5);
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 6;
  end
  repeat (100) @(posedge clk);
  for (int unsigned k = 0; k < 24; k++) begin
    ts_t t = released[released.size()-1].ts;
    repeat (k % 7) @(posedge clk);
    send(0, MSG_HEARTBEAT, later(t + 1, last_sent[0] + 1), cycle);
    send(0, MSG_NEW, later(t + 2, last_sent[0] + 1), cycle + 1);
    repeat (150) @(posedge clk);
  end
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  close_lanes(0);
  wait_drained(4000);
endtask

// a dead lane that rejoins while a due time point is still in the minimum tree holds that point
// back, so no time event passes the rejoined watermark
task automatic test_rejoin_due();
  configure(64, 60);
  for (int unsigned l = 1; l < NumLanes; l++) begin
    send(l, MSG_HEARTBEAT, now_ts() + 1_000_000, cycle);
    keepalive[l] = 6;
  end
  tod_frozen = 1'b1;
  repeat (200) @(posedge clk);
  for (int unsigned delay = 1; delay <= 8; delay++) begin
    ts_t last;
    if (health[0].live) begin
      fail("rejoin due: lane 0 must be dead");
    end
    last = released[released.size()-1].ts;

    // the time bus jumps four buckets, then lane 0 comes back just above the last time event
    @(negedge clk);
    tod <= tod + 4096;
    repeat (delay) @(posedge clk);
    send(0, MSG_HEARTBEAT, later(last_sent[0] + 1, last + 1), cycle);
    send(0, MSG_NEW, last_sent[0] + 1, cycle + 20);
    repeat (200) @(posedge clk);
  end
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  close_lanes(0);
  wait_drained(4000);
  $display("rejoin due: %0d released from lane 0, %0d rejected late, %0d time events",
           released_count(0), rejected.size(), events_of(EV_TIME));
endtask

// a lane revived by a heartbeat stays in the watermark test in the decision right after its
// rejoin, even when a timely head arrives meanwhile that its watermark now holds back
task automatic test_rejoin_snapshot();
  configure(64, 60);
  bucket_shift = bucket_shift_t'(20);
  for (int unsigned l = 2; l < NumLanes; l++) begin
    keepalive[l] = 6;
  end
  for (int unsigned offset = 0; offset < 8; offset++) begin
    ts_t last;
    repeat (150) @(posedge clk);
    if (health[0].live || health[1].live) begin
      fail("rejoin snapshot: lanes 0 and 1 must be dead");
    end
    send(2, MSG_NEW, last_sent[2] + 1, cycle);
    repeat (30) @(posedge clk);
    last = released[released.size()-1].ts;
    send(1, MSG_HEARTBEAT, later(last_sent[1] + 1, last + 1), cycle);
    send(0, MSG_NEW, later(last_sent[0] + 1, last + 5), cycle + offset);
    send(1, MSG_NEW, last + 3, cycle + 20);
    send(1, MSG_HEARTBEAT, last + 10, cycle + 21);
    repeat (40) @(posedge clk);
  end
  for (int unsigned l = 2; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  close_lanes(0);
  wait_drained(4000);
  // lane 1's message is late when the head of lane 0 went first
  $display("rejoin snapshot: lane 1 released %0d, rejected late %0d", released_count(1),
           rejected.size());
  if (released_count(0) != 8 || released_count(1) + rejected.size() != 8) begin
    fail("rejoin snapshot: eight messages of each lane expected");
  end
endtask

// a lane-down event goes out ahead of the messages of the lane's rejoin
task automatic test_down_order();
  configure(64, 80);
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 10;
  end
  ev_ready_percent = 0;
  repeat (200) @(posedge clk);
  if (deaths[0] != 1) begin
    fail("down order: lane 0 must time out");
  end
  send(0, MSG_NEW, now_ts(), cycle);
  keepalive[0] = 10;
  repeat (20) @(posedge clk);
  ev_ready_percent = 100;
  repeat (200) @(posedge clk);
  if (events_of(EV_LANE_DOWN) != 1 || released_count(0) != 1) begin
    dump_events(10);
    fail("down order: one lane-down event and one message expected");
  end
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  close_lanes(now_ts() + 1000);
  wait_drained(4000);
endtask

// reset in mid-traffic, then a message offered in the first cycle the ports open
task automatic test_reset();
  seq_t first_seq;
  random_traffic(30, 10, 8, 0);
  repeat (400) @(posedge clk);
  reset_dut();
  send(5, MSG_NEW, now_ts() + 10, cycle);
  close_lanes(now_ts() + 100);
  wait_drained(4000);
  first_seq = '0;
  foreach (released[k]) begin
    if (released[k].kind != EV_TIME && first_seq == '0) begin
      first_seq = released[k].seq;
    end
  end
  if (first_seq != seq_t'(1) || events_of(
          EV_MESSAGE
      ) != 1 || released_count(
          5
      ) != 1) begin
    fail("reset: one message, and sequence numbers from 1, expected after reset");
  end
  random_traffic(40, 10, 8, 10);
  close_lanes(0);
  wait_drained(40000);
  check_merge();
endtask

// random silences and lagging restarts with timeouts on: every message leaves once, in order
task automatic test_random_timeouts();
  configure(64, 120);
  ev_ready_percent  = 80;
  rej_ready_percent = 80;
  for (int unsigned round = 0; round < 12; round++) begin
    // a dead lane comes back with a timestamp near the last release, often at or below it
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (!health[l].live && released.size() > 0) begin
        ts_t last = released[released.size()-1].ts;
        send(l, MSG_NEW, later(last_sent[l] + 1, last - $urandom_range(0, 100)), cycle);
      end
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      int unsigned when = cycle + $urandom_range(0, 200);
      int          shift = int'($urandom_range(0, 1200)) - 900;
      for (int unsigned k = 0; k < $urandom_range(0, 6); k++) begin
        ts_t ts = later(last_sent[l] + 1, tod_at(when) + ts_t'(shift));
        send(l, ($urandom_range(0, 3) == 0) ? MSG_HEARTBEAT : MSG_NEW, ts, when);
        when += $urandom_range(1, 30);
      end
    end
    repeat (400) @(posedge clk);
  end
  close_lanes(now_ts() + 1000);
  wait_drained(20000);
  $display("random timeouts: %0d released, %0d rejected late, %0d lane-down, %0d time events",
           events_of(EV_MESSAGE), rejected.size(), events_of(EV_LANE_DOWN), events_of(EV_TIME));
  if (rejected.size() == 0 || events_of(EV_LANE_DOWN) == 0) begin
    fail("random timeouts: no late reject or lane-down event");
  end
endtask

task automatic run_test(string name);
  case (name)
    "basic":              test_basic();
    "merge_random":       test_merge_random(100);
    "merge_backpressure": test_merge_random(60);
    "ties2":              test_ties(2, 40);
    "ties8":              test_ties(8, 24);
    "dr10":               test_dr10();
    "dr1":                test_dr1();
    "stall_timeout":      test_stall_timeout();
    "slow_lane":          test_slow_lane();
    "time_events":        test_time_events();
    "dr11":               test_dr11();
    "rate":               test_rate();
    "latency": begin
      test_latency(64);
      test_latency(1000);
      test_latency(16384);
    end
    "admin":              test_admin();
    "refill":             test_refill();
    "rank_next":          test_rank_next();
    "dead_lane":          test_dead_lane();
    "rejoin_time":        test_rejoin_time();
    "rejoin_due":         test_rejoin_due();
    "down_order":         test_down_order();
    "rejoin_snapshot":    test_rejoin_snapshot();
    "reset":              test_reset();
    "random_timeouts":    test_random_timeouts();
    "idle":               test_idle();
    "lane_enable":        test_lane_enable();
    "timeout_off":        test_timeout_off();
    "timeout_lower":      test_timeout_lower();
    "time_top":           test_time_top();
    default:              fail({"unknown test ", name});
  endcase
endtask
// silent lanes time out one by one, and the idle sequencer sends one time event a bucket
task automatic test_idle();
  configure(64, 50);
  repeat (3000) @(posedge clk);
  if (events_of(EV_LANE_DOWN) != NumLanes) begin
    fail("idle: every silent lane must send its lane-down event");
  end
  for (int k = 1; k < released.size(); k++) begin
    if (released[k].kind == EV_TIME && released[k-1].kind == EV_TIME &&
        (released[k].ts >> 10) != (released[k-1].ts >> 10) + 1) begin
      fail("idle: time events must follow one bucket after another");
    end
  end
  if (events_of(EV_TIME) < 6) begin
    fail("idle: time events missing");
  end
endtask

// a lane cleared in the lane-enable register is not live, and once set again it rejoins on its
// next message, which is released
task automatic test_lane_enable();
  configure(64, 100);
  cfg.lane_enable[0] = 1'b0;
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 10;
  end
  repeat (20) @(posedge clk);
  if (health[0].live) begin
    fail("lane enable: a disabled lane must not be live");
  end
  repeat (300) @(posedge clk);
  if (health[0].live) begin
    fail("lane enable: a disabled lane must stay down");
  end
  cfg.lane_enable[0] = 1'b1;
  send(0, MSG_NEW, now_ts() + 1000, cycle);
  repeat (20) @(posedge clk);
  if (!health[0].live) begin
    fail("lane enable: the lane must rejoin on its first message after the enable");
  end
  for (int unsigned l = 1; l < NumLanes; l++) begin
    keepalive[l] = 0;
  end
  close_lanes(0);
  wait_drained(4000);
  if (released_count(0) != 1) begin
    fail("lane enable: the rejoined lane's message must be released");
  end
endtask

// the reset values of the sequencer settings
task automatic configure_reset_values();
  configure(64, 4000);
  cfg.skew_bound           = 32'd1_000_000;
  cfg.cancel_on_disconnect = '0;
endtask

task automatic write_timeout(int unsigned timeout);
  @(negedge clk);
  cfg.lane_timeout = 32'(timeout);
endtask

// a timeout of 0 written in mid-silence keeps every lane live, and a timeout written after it
// counts from zero
task automatic test_timeout_off();
  int unsigned write_cycle;
  configure_reset_values();
  repeat (300) @(posedge clk);
  write_timeout(0);
  repeat (4500) @(posedge clk);
  for (int unsigned l = 0; l < NumLanes; l++) begin
    if (!health[l].live) begin
      fail($sformatf("timeout off: lane %0d not live", l));
    end
  end
  check_no_death();
  write_timeout(500);
  write_cycle = cycle;
  repeat (520) @(posedge clk);
  for (int unsigned l = 0; l < NumLanes; l++) begin
    int unsigned delay = death_cycle[l] - write_cycle;
    if (deaths[l] != 1) begin
      fail($sformatf("timeout off: lane %0d not declared dead once after the timeout", l));
    end else if (delay < 500 || delay > 504) begin
      fail($sformatf("timeout off: lane %0d dead %0d cycles after the write", l, delay));
    end
  end
endtask

// a timeout raised and then lowered below the silence already counted kills every lane at once
task automatic test_timeout_lower();
  int unsigned write_cycle;
  configure_reset_values();
  repeat (100) @(posedge clk);
  write_timeout(32'hFFFF_FFFF);
  repeat (1000) @(posedge clk);
  check_no_death();
  write_timeout(400);
  write_cycle = cycle;
  repeat (20) @(posedge clk);
  for (int unsigned l = 0; l < NumLanes; l++) begin
    int unsigned delay = death_cycle[l] - write_cycle;
    if (deaths[l] != 1) begin
      fail($sformatf("timeout lower: lane %0d not declared dead once", l));
    end else if (delay > 3) begin
      fail($sformatf("timeout lower: lane %0d dead %0d cycles after the write", l, delay));
    end
  end
endtask

task automatic set_tod(ts_t value);
  @(negedge clk);
  tod_frozen = 1'b1;
  tod <= value;
endtask

// at a time bus of 2^64 - 1 a head within the hold window of the top is released, and nothing
// follows it in the last bucket; then, after a reset, heartbeats at 2^64 - 1 give one time event
task automatic test_time_top();
  ts_t top = '1;
  configure_reset_values();
  set_tod(top - 5000);
  send(0, MSG_NEW, top - 30, cycle);
  for (int unsigned l = 1; l < NumLanes; l++) begin
    send(l, MSG_HEARTBEAT, top - 20, cycle);
  end
  repeat (100) @(posedge clk);
  if (events_of(EV_MESSAGE) != 0) begin
    fail("time top: message released inside the hold window");
  end
  set_tod(top);
  repeat (100) @(posedge clk);
  if (released_count(0) != 1) begin
    fail("time top: message within the hold window of 2^64 not released");
  end
  if (released[released.size()-1].kind != EV_MESSAGE) begin
    dump_events(4);
    fail("time top: event after the message in the last bucket");
  end

  reset_dut();
  for (int unsigned l = 0; l < NumLanes; l++) begin
    send(l, MSG_HEARTBEAT, top, cycle);
  end
  repeat (100) @(posedge clk);
  if (released.size() != 1 || released[0].kind != EV_TIME || released[0].ts != top) begin
    dump_events(4);
    fail("time top: one time event stamped 2^64 - 1 expected");
  end
endtask
