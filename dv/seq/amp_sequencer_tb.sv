// Testbench of the fair sequencer: lane drivers, a time bus, an admin source and an event checker.
`timescale 1ns / 1ps

module amp_sequencer_tb;
  import amp_pkg::*;

  localparam realtime ClockPeriod = 2.5ns;
  localparam int unsigned TodStart = 1000;
  localparam int unsigned Watchdog = 400_000;

  // DUT PORTS
  logic                         clk;
  logic                         rst_n;
  logic                         init_done;
  logic          [NumLanes-1:0] lane_msg_valid;
  logic          [NumLanes-1:0] lane_msg_ready;
  lane_msg_t                    lane_msg       [NumLanes];
  logic          [NumLanes-1:0] lane_stall;
  ts_t                          tod;
  seq_cfg_t                     cfg;
  bucket_shift_t                bucket_shift;
  logic                         adm_valid;
  logic                         adm_ready;
  admin_cmd_t                   adm;
  logic                         ev_valid;
  logic                         ev_ready;
  event_t                       ev;
  logic                         rej_valid;
  logic                         rej_ready;
  lane_reject_t                 rej;
  lane_health_t                 health         [NumLanes];

  amp_sequencer u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .lane_msg_valid(lane_msg_valid),
      .lane_msg_ready(lane_msg_ready),
      .lane_msg      (lane_msg),
      .lane_stall    (lane_stall),
      .tod           (tod),
      .cfg           (cfg),
      .bucket_shift  (bucket_shift),
      .adm_valid     (adm_valid),
      .adm_ready     (adm_ready),
      .adm           (adm),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev            (ev),
      .rej_valid     (rej_valid),
      .rej_ready     (rej_ready),
      .rej           (rej),
      .health        (health)
  );

  // CLOCK, CYCLE COUNT AND TIME BUS
  // The time bus advances 2.5 ns a cycle, rounded down to whole nanoseconds.
  int unsigned cycle;
  bit          tod_frozen;
  ts_t         tod_offset;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic ts_t tod_at(int unsigned c);
    return tod_offset + ts_t'(TodStart) + ts_t'(c) * 5 / 2;
  endfunction

  always @(negedge clk) begin
    if (!tod_frozen) begin
      tod <= tod_at(cycle);
    end
  end

  // ERRORS
  function automatic void fail(string text);
    $display("cycle %0d: %s", cycle, text);
    $display("TEST FAILED: %s", text);
    $fatal(1, "sequencer test failed");
  endfunction

  // LANE DRIVERS
  typedef struct {
    lane_msg_t   msg;
    int unsigned earliest;  // first cycle on which it may be offered
  } item_t;

  item_t       send_q         [NumLanes] [$];
  bit          offering       [NumLanes];
  bit          stall_force    [NumLanes];
  ts_t         last_sent      [NumLanes];
  int unsigned accept_count   [NumLanes];
  int unsigned last_push_cycle[NumLanes];
  int unsigned message_count;

  // watermark history for the latency measurement
  ts_t         mark_ts        [NumLanes] [$];
  int unsigned mark_cycle     [NumLanes] [$];

  function automatic void send(int unsigned lane, msg_type_e kind, ts_t ts, int unsigned earliest);
    item_t item;
    item.msg            = '0;
    item.msg.kind       = kind;
    item.msg.ts         = ts;
    item.msg.session    = session_t'($urandom_range(0, 1023));
    item.msg.account    = account_t'($urandom);
    item.msg.instrument = instr_field_t'($urandom_range(0, 63));
    item.msg.side       = ($urandom_range(0, 1) == 0) ? SIDE_BUY : SIDE_SELL;
    item.msg.price      = price_t'($urandom_range(1, 100000));
    item.msg.qty        = qty_t'($urandom_range(1, 1000));
    item.msg.coid       = {32'(lane), 32'(message_count)};
    item.earliest       = earliest;
    message_count++;
    last_push_cycle[lane] = cycle;
    if (ts <= last_sent[lane]) begin
      fail($sformatf("testbench sends lane %0d timestamp %0d after %0d", lane, ts, last_sent[lane]
           ));
    end
    last_sent[lane] = ts;
    send_q[lane].push_back(item);
  endfunction

  for (genvar l = 0; l < NumLanes; l++) begin : g_driver
    always @(negedge clk) begin
      if (!rst_n) begin
        offering[l] = 1'b0;
      end else if (!offering[l] && send_q[l].size() > 0 && send_q[l][0].earliest <= cycle) begin
        offering[l] = 1'b1;
      end
      lane_msg_valid[l] <= offering[l];
      lane_msg[l]       <= offering[l] ? send_q[l][0].msg : '0;
      lane_stall[l]     <= stall_force[l] || (offering[l] && !lane_msg_ready[l]);
    end
  end

  // KEEPALIVE HEARTBEATS AND OUTPUT READY
  // A lane with a keepalive period sends a heartbeat whenever it has been quiet that long, stamped
  // with the time bus less its own lag.
  int unsigned keepalive         [NumLanes];
  int unsigned lag               [NumLanes];
  int unsigned ev_ready_percent;
  int unsigned rej_ready_percent;

  always @(negedge clk) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (rst_n && keepalive[l] != 0 && send_q[l].size() == 0 && !offering[l] &&
          cycle - last_push_cycle[l] >= keepalive[l]) begin
        send(l, MSG_HEARTBEAT, later(
             last_sent[l] + 1, (tod_at(cycle) > ts_t'(lag[l])) ? tod_at(cycle) - ts_t'(lag[l]) : '0
             ), cycle);
      end
    end
    ev_ready  <= $urandom_range(1, 100) <= ev_ready_percent;
    rej_ready <= $urandom_range(1, 100) <= rej_ready_percent;
  end

  function automatic ts_t later(ts_t a, ts_t b);
    return (a > b) ? a : b;
  endfunction

  // ADMIN SOURCE
  admin_cmd_t admin_send_q  [$];
  admin_cmd_t admin_expect_q[$];

  always @(negedge clk) begin
    adm_valid <= rst_n && admin_send_q.size() > 0;
    adm       <= (admin_send_q.size() > 0) ? admin_send_q[0] : '0;
  end

  // EXPECTED MESSAGES
  // Every accepted message is pending until it leaves once, released or rejected late.
  typedef struct {
    lane_msg_t   msg;
    int unsigned lane;
    int unsigned accept_cycle;
    bit          done;
  } pending_t;

  pending_t    accepted   [$];
  int unsigned open_count;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (lane_msg_valid[l] && lane_msg_ready[l]) begin
          pending_t entry;
          if (!offering[l]) begin
            fail($sformatf("lane %0d accepted without an offer", l));
          end
          entry.msg          = lane_msg[l];
          entry.lane         = l;
          entry.accept_cycle = cycle;
          entry.done         = 1'b0;
          accept_count[l]++;
          mark_ts[l].push_back(lane_msg[l].ts);
          mark_cycle[l].push_back(cycle);
          if (lane_msg[l].kind != MSG_HEARTBEAT) begin
            accepted.push_back(entry);
            open_count++;
          end
          void'(send_q[l].pop_front());
          offering[l] = 1'b0;
        end
      end
      if (adm_valid && adm_ready) begin
        admin_expect_q.push_back(admin_send_q.pop_front());
      end
    end
  end

  function automatic int find_pending(int unsigned lane, ts_t ts);
    for (int i = 0; i < accepted.size(); i++) begin
      if (accepted[i].lane == lane && accepted[i].msg.ts == ts && !accepted[i].done) begin
        return i;
      end
    end
    return -1;
  endfunction

  // EVENT CHECKER
  // Ranks are tracked from the released stream alone, as the specification defines them.
  typedef struct {
    event_kind_e kind;
    int unsigned lane;
    ts_t         ts;
    seq_t        seq;
    int unsigned cycle;
    int          index;  // entry of accepted, messages only
  } out_t;

  out_t        released      [       $];
  out_t        rejected      [       $];
  seq_t        seq_expect;
  ts_t         engine_time;
  ts_t         previous_time;
  bit          track_active;
  bit          track_multi;
  int unsigned track_base;
  int unsigned track_first;
  ts_t         track_ts;
  int unsigned track_lane;
  int unsigned down_owed     [NumLanes];
  bit          live_seen     [NumLanes];
  int unsigned deaths        [NumLanes];
  int unsigned death_cycle   [NumLanes];

  function automatic int unsigned rank_of(int unsigned lane, int unsigned base);
    return (lane + 8 - base) % 8;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_expect   = seq_t'(1);
      engine_time  = '0;
      track_active = 1'b0;
      track_multi  = 1'b0;
      track_base   = 0;
      track_first  = 0;
      track_ts     = '0;
      track_lane   = 0;
    end else begin
      if (ev_valid && ev_ready) begin
        out_t out;
        out.kind  = ev.kind;
        out.lane  = ev.lane;
        out.ts    = ev.ts;
        out.seq   = ev.seq;
        out.cycle = cycle;
        out.index = -1;
        if (ev.kind == EV_TIME) begin
          if (ev.seq != '0) begin
            fail($sformatf("time event with sequence number %0d", ev.seq));
          end
        end else begin
          if (ev.seq != seq_expect) begin
            fail($sformatf("sequence number %0d, expected %0d", ev.seq, seq_expect));
          end
          seq_expect = ev.seq + 1;
        end
        if (ev.ts < engine_time) begin
          fail($sformatf("engine time falls from %0d to %0d", engine_time, ev.ts));
        end
        previous_time = engine_time;
        engine_time   = ev.ts;
        unique case (ev.kind)
          EV_MESSAGE: begin
            out.index = find_pending(ev.lane, ev.ts);
            if (out.index < 0) begin
              fail($sformatf("message of lane %0d at %0d not pending", ev.lane, ev.ts));
            end else begin
              if (accepted[out.index].msg != ev.msg) begin
                fail($sformatf("payload of lane %0d at %0d differs", ev.lane, ev.ts));
              end
              accepted[out.index].done = 1'b1;
              open_count--;
            end
            if (down_owed[ev.lane] != 0) begin
              fail($sformatf("message of lane %0d ahead of its lane-down event", ev.lane));
            end
            if (track_active && ev.ts == track_ts) begin
              if (rank_of(ev.lane, track_base) <= rank_of(track_lane, track_base)) begin
                fail($sformatf(
                     "tie at %0d: lane %0d after lane %0d with base %0d",
                     ev.ts,
                     ev.lane,
                     track_lane,
                     track_base
                     ));
              end
              track_multi = 1'b1;
            end else begin
              if (track_active && ev.ts < track_ts) begin
                fail($sformatf("message at %0d after message at %0d", ev.ts, track_ts));
              end
              if (track_multi) begin
                track_base = (track_first + 1) % 8;
              end
              track_first  = ev.lane;
              track_multi  = 1'b0;
              track_active = 1'b1;
            end
            track_ts   = ev.ts;
            track_lane = ev.lane;
          end
          EV_TIME: begin
            track_active = 1'b0;
            if (ev.ts >> bucket_shift <= previous_time >> bucket_shift) begin
              fail($sformatf("time event at %0d stays in the bucket of %0d", ev.ts, previous_time));
            end
          end
          EV_ADMIN: begin
            if (admin_expect_q.size() == 0) begin
              fail("admin event without a command");
            end else if (admin_expect_q.pop_front() != ev.admin) begin
              fail("admin event out of order");
            end
          end
          EV_LANE_DOWN: begin
            if (down_owed[ev.lane] == 0) begin
              fail($sformatf("lane-down event of lane %0d without a timeout", ev.lane));
            end
            down_owed[ev.lane] = 0;
          end
        endcase
        released.push_back(out);
      end

      if (rej_valid && rej_ready) begin
        out_t out;
        out.kind  = EV_MESSAGE;
        out.lane  = rej.lane;
        out.ts    = rej.ts;
        out.seq   = '0;
        out.cycle = cycle;
        out.index = find_pending(rej.lane, rej.ts);
        if (rej.reason != RSN_LATE) begin
          fail($sformatf("reject reason %0d", rej.reason));
        end
        if (out.index < 0) begin
          fail($sformatf("late reject of lane %0d at %0d not pending", rej.lane, rej.ts));
        end else begin
          accepted[out.index].done = 1'b1;
          open_count--;
          if (rej.coid != accepted[out.index].msg.coid) begin
            fail("late reject carries another message");
          end
        end
        rejected.push_back(out);
      end

      // lane health: deaths owe a lane-down event when cancel-on-disconnect is set
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (live_seen[l] && !health[l].live && cfg.lane_enable[l]) begin
          deaths[l]++;
          death_cycle[l] = cycle;
          if (cfg.cancel_on_disconnect[l]) begin
            down_owed[l] = 1;
          end
        end
        live_seen[l] = health[l].live;
      end
    end
  end

  function automatic void dump_events(int unsigned last);
    for (
        int k = (released.size() > last) ? released.size() - last : 0; k < released.size(); k++
    ) begin
      $display("  event %0d: kind %s lane %0d ts %0d cycle %0d", released[k].seq,
               released[k].kind.name(), released[k].lane, released[k].ts, released[k].cycle);
    end
  endfunction

  // RESET AND CONFIGURATION
  task automatic reset_dut();
    rst_n     = 1'b0;
    init_done = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      send_q[l].delete();
      offering[l]     = 1'b0;
      stall_force[l]  = 1'b0;
      last_sent[l]    = '0;
      accept_count[l] = 0;
      mark_ts[l].delete();
      mark_cycle[l].delete();
      down_owed[l]       = 0;
      keepalive[l]       = 0;
      lag[l]             = 0;
      last_push_cycle[l] = 0;
      live_seen[l]       = 1'b1;
      deaths[l]          = 0;
      death_cycle[l]     = 0;
    end
    accepted.delete();
    released.delete();
    rejected.delete();
    admin_send_q.delete();
    admin_expect_q.delete();
    open_count = 0;
    repeat (4) @(posedge clk);
    #0.3ns;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #0.3ns;
    init_done = 1'b1;
  endtask

  // WAITING
  function automatic bit all_sent();
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (send_q[l].size() != 0) begin
        return 1'b0;
      end
    end
    return admin_send_q.size() == 0;
  endfunction

  task automatic wait_drained(int unsigned limit);
    int unsigned start = cycle;
    while (!(all_sent() && open_count == 0 && admin_expect_q.size() == 0 && !ev_valid &&
             !rej_valid)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("not drained after %0d cycles, %0d messages open", limit, open_count));
        return;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // REFERENCE MERGE
  // The accepted messages sorted by timestamp, each timestamp group ordered by rank, with the
  // base moved after every group of two or more.
  task automatic check_merge();
    pending_t    sorted   [$];
    out_t        messages [$];
    int unsigned base = 0;
    int unsigned i = 0;
    sorted = accepted;
    sorted.sort() with (item.msg.ts);
    foreach (released[k]) begin
      if (released[k].kind == EV_MESSAGE) begin
        messages.push_back(released[k]);
      end
    end
    if (messages.size() != sorted.size()) begin
      fail($sformatf("%0d messages released, %0d accepted", messages.size(), sorted.size()));
      return;
    end
    while (i < sorted.size()) begin
      int unsigned j = i;
      pending_t    group[$];
      while (j < sorted.size() && sorted[j].msg.ts == sorted[i].msg.ts) begin
        group.push_back(sorted[j]);
        j++;
      end
      group.sort() with (rank_of(item.lane, base));
      foreach (group[g]) begin
        if (messages[i+g].lane != group[g].lane || messages[i+g].ts != group[g].msg.ts) begin
          fail($sformatf(
               "release %0d is lane %0d at %0d, the merge gives lane %0d at %0d",
               i + g,
               messages[i+g].lane,
               messages[i+g].ts,
               group[g].lane,
               group[g].msg.ts
               ));
          return;
        end
      end
      if (group.size() > 1) begin
        base = (group[0].lane + 1) % 8;
      end
      i = j;
    end
  endtask

  task automatic check_no_death();
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (deaths[l] != 0) begin
        fail($sformatf("lane %0d declared dead", l));
      end
    end
  endtask

  function automatic ts_t now_ts();
    return tod_at(cycle);
  endfunction

  task automatic configure(int unsigned hold, int unsigned timeout);
    cfg                      = '0;
    cfg.hold_window          = 15'(hold);
    cfg.lane_timeout         = 32'(timeout);
    cfg.skew_bound           = 32'd100000;
    cfg.cancel_on_disconnect = '1;
    cfg.lane_enable          = '1;
    bucket_shift             = bucket_shift_t'(10);
    ev_ready_percent         = 100;
    rej_ready_percent        = 100;
    tod_frozen               = 1'b0;
    tod_offset               = '0;
  endtask

  // closing heartbeats past every message of every lane, so that every buffer drains
  task automatic close_lanes(ts_t after);
    ts_t last = after;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      last = later(last, last_sent[l]);
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      send(l, MSG_HEARTBEAT, last + 1, cycle);
    end
  endtask

  `include "amp_sequencer_tests.svh"

  // MAIN
  string test;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      test = "basic";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle          = 0;
    lane_msg_valid = '0;
    adm_valid      = 1'b0;
    configure(64, 0);
    tod = tod_at(0);
    reset_dut();
    run_test(test);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(ClockPeriod * Watchdog);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1, "watchdog");
  end

endmodule
