// Bring-up testbench of the engine behind the sequencer, checked against the book model.
`timescale 1ns / 1ps

module amp_engine_tb;
  import amp_pkg::*;
  import amp_core_model_pkg::*;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  logic                          ev_valid;
  logic                          ev_ready;
  event_t                        ev;
  logic                          out_valid;
  logic                          out_ready;
  book_out_t                     out;
  shadow_write_t                 shadow_wr;
  logic           [        31:0] shadow_rd_data;
  commit_status_e                last_commit_status;
  instr_t                        last_commit_instrument;
  bucket_shift_t                 bucket_shift;
  trading_state_e                instr_state            [NumInstruments];
  book_count_t                   count;
  logic           [NumLanes-1:0] cam_used;
  logic                          dir_relocated;
  count_t                        live_orders;
  logic                          sweep_done;

  amp_engine dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ev_valid              (ev_valid),
      .ev_ready              (ev_ready),
      .ev                    (ev),
      .out_valid             (out_valid),
      .out_ready             (out_ready),
      .out                   (out),
      .shadow_wr             (shadow_wr),
      .shadow_rd_en          (1'b0),
      .shadow_rd_instrument  ('0),
      .shadow_rd_field       ('0),
      .shadow_rd_data        (shadow_rd_data),
      .live_rd_en            (1'b0),
      .live_rd_instrument    ('0),
      .live_rd_field         ('0),
      .live_rd_data          (),
      .last_commit_status    (last_commit_status),
      .last_commit_instrument(last_commit_instrument),
      .bucket_shift          (bucket_shift),
      .instr_state           (instr_state),
      .count                 (count),
      .cam_used              (cam_used),
      .dir_relocated         (dir_relocated),
      .live_orders           (live_orders),
      .sweep_done            (sweep_done)
  );

  // ---------------------------------------------------------------------------
  // MODEL AND SCOREBOARD
  // ---------------------------------------------------------------------------
  book_model   model;
  event_expect expected                                              [$];
  seq_t        next_seq;
  ts_t         last_ts;
  int          errors;
  int          events_sent;
  longint      cycle;
  int          backpressure;  // percent of cycles with out_ready low
  string       test_name;

  book_out_t   group                                                 [$];

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic string show_report(report_t r);
    return $sformatf(
        "type=%0d rsn=%0d side=%0d ot=%0d ins=%0d lane=%0d ses=%0d seq=%0d ts=%0d coid=%0h price=%0d qty=%0d leaves=%0d filled=%0d mid=%0d aux=%0h",
        r.rtype,
        r.reason,
        r.side,
        r.order_type,
        r.instrument,
        r.lane,
        r.session,
        r.event_seq,
        r.ts,
        r.coid,
        r.price,
        r.qty,
        r.leaves,
        r.filled,
        r.match_id,
        r.aux
    );
  endfunction

  function automatic string show_md(md_t m);
    return $sformatf(
        "type=%0d side=%0d ins=%0d state=%0d seq=%0d price=%0d qty=%0d count=%0d",
        m.mtype,
        m.side,
        m.instrument,
        m.state,
        m.event_seq,
        m.price,
        m.qty,
        m.count
    );
  endfunction

  // compare one event's items with the model when its last item arrives
  task automatic check_group();
    event_expect x;
    int nr;
    int nm;
    if (expected.size() == 0) begin
      fail($sformatf("output for no expected event (%0d items)", group.size()));
      group.delete();
      return;
    end
    x  = expected.pop_front();
    nr = 0;
    nm = 0;
    foreach (group[n]) begin
      if (group[n].is_md) begin
        if (nm >= x.mds.size()) fail($sformatf("seq %0d extra md %s", x.seq, show_md(group[n].md)));
        else if (group[n].md != x.mds[nm])
          fail($sformatf(
               "seq %0d md %0d\n  got  %s\n  want %s",
               x.seq,
               nm,
               show_md(
                   group[n].md
               ),
               show_md(
                   x.mds[nm]
               )
               ));
        nm++;
      end else begin
        if (nr >= x.reports.size())
          fail($sformatf("seq %0d extra report %s", x.seq, show_report(group[n].report)));
        else if (group[n].report != x.reports[nr])
          fail($sformatf(
               "seq %0d report %0d\n  got  %s\n  want %s",
               x.seq,
               nr,
               show_report(
                   group[n].report
               ),
               show_report(
                   x.reports[nr]
               )
               ));
        nr++;
      end
    end
    if (nr != x.reports.size() || nm != x.mds.size()) begin
      fail($sformatf(
           "seq %0d has %0d reports and %0d md, want %0d and %0d",
           x.seq,
           nr,
           nm,
           x.reports.size(),
           x.mds.size()
           ));
    end
    group.delete();
  endtask

  // output items, with the time of each aggressor fill for the measurements
  longint first_item_cycle[seq_t];
  longint first_fill_cycle[seq_t];
  longint fill_cycles[$];
  seq_t fill_seq[$];

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      seq_t seq;
      seq = out.is_md ? out.md.event_seq : out.report.event_seq;
      if (!first_item_cycle.exists(seq)) first_item_cycle[seq] = cycle;
      if (!out.is_md && out.report.rtype == RPT_FILL) begin
        if (!first_fill_cycle.exists(seq)) first_fill_cycle[seq] = cycle;
        fill_cycles.push_back(cycle);
        fill_seq.push_back(seq);
      end
      group.push_back(out);
      if (out.last) check_group();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_ready <= ($urandom_range(99) >= backpressure);
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  longint sent_cycle[seq_t];
  longint core_cycle[seq_t];

  always @(posedge clk) begin
    if (rst_n && dut.u_match_core.vev_valid && dut.u_match_core.vev_ready) begin
      core_cycle[dut.u_match_core.vev.ev.seq] = cycle;
    end
  end

  task automatic send(event_t e, ts_t ts);
    event_expect x;
    e.seq = next_seq;
    e.ts  = ts;
    next_seq++;
    last_ts = ts;
    x = model.step(e);
    if (x != null) expected.push_back(x);
    // Drive on the falling edge and look at ev_ready shortly before the rising
    // one, since ready may depend on the event itself.
    if (clk) @(negedge clk);
    ev       = e;
    ev_valid = 1'b1;
    #1;
    while (!ev_ready) begin
      @(negedge clk);
      #1;
    end
    sent_cycle[e.seq] = cycle;
    @(negedge clk);
    ev_valid = 1'b0;
    events_sent++;
  endtask

  function automatic event_t message(msg_type_e kind, int lane, int session, coid_t coid,
                                     int instrument, int side, order_type_e order_type, int price,
                                     int qty);
    event_t e;
    e                = '0;
    e.kind           = EV_MESSAGE;
    e.lane           = lane_t'(lane);
    e.msg.kind       = kind;
    e.msg.order_type = order_type;
    e.msg.side       = side_scope_e'(side);
    e.msg.instrument = 8'(instrument);
    e.msg.session    = session_t'(session);
    e.msg.account    = account_t'(lane * 1024 + session);
    e.msg.coid       = coid;
    e.msg.price      = price_t'(price);
    e.msg.qty        = qty_t'(qty);
    return e;
  endfunction

  task automatic add(int lane, int session, coid_t coid, int instrument, int side,
                     order_type_e order_type, int price, int qty, ts_t ts);
    send(message(MSG_NEW, lane, session, coid, instrument, side, order_type, price, qty), ts);
  endtask

  task automatic cancel(int lane, int session, coid_t coid, int instrument, int side, ts_t ts);
    send(message(MSG_CANCEL, lane, session, coid, instrument, side, ORD_LIMIT, 0, 0), ts);
  endtask

  task automatic replace(int lane, int session, coid_t coid, int instrument, int side, int price,
                         int qty, ts_t ts);
    send(message(MSG_REPLACE, lane, session, coid, instrument, side, ORD_LIMIT, price, qty), ts);
  endtask

  task automatic admin(admin_op_e op, int instrument, trading_state_e state, int lane, int session,
                       int shift);
    event_t e;
    e                  = '0;
    e.kind             = EV_ADMIN;
    e.admin.op         = op;
    e.admin.tag        = 16'(next_seq);
    e.admin.instrument = 8'(instrument);
    e.admin.state      = state;
    e.admin.lane       = 3'(lane);
    e.admin.session    = session_t'(session);
    e.admin.shift      = bucket_shift_t'(shift);
    send(e, last_ts);
  endtask

  task automatic time_event(ts_t ts);
    event_t e;
    e      = '0;
    e.kind = EV_TIME;
    send(e, ts);
  endtask

  task automatic shadow_write(int instrument, int field, logic [31:0] data);
    if (clk) @(negedge clk);
    shadow_wr.valid      = 1'b1;
    shadow_wr.instrument = instr_t'(instrument);
    shadow_wr.field      = 4'(field);
    shadow_wr.data       = data;
    @(negedge clk);
    shadow_wr.valid = 1'b0;
    case (field)
      0: model.shadow[instrument].tick = data;
      1: model.shadow[instrument].lot = data;
      2: model.shadow[instrument].band_low = data;
      3: model.shadow[instrument].band_high = data;
      4: model.shadow[instrument].max_qty = data;
      5: model.shadow[instrument].ref_price = data;
      6: model.shadow[instrument].dwell = data;
      7: model.shadow[instrument].mrt_mode = mrt_mode_e'(data[1:0]);
      8: model.shadow[instrument].stp_mode = stp_mode_e'(data[1:0]);
      default: ;
    endcase
  endtask

  task automatic configure(int instrument, int tick, int lot, int band_low, int band_high,
                           int max_qty, int dwell, mrt_mode_e mode);
    shadow_write(instrument, 0, tick);
    shadow_write(instrument, 1, lot);
    shadow_write(instrument, 2, band_low);
    shadow_write(instrument, 3, band_high);
    shadow_write(instrument, 4, max_qty);
    shadow_write(instrument, 6, dwell);
    shadow_write(instrument, 7, mode);
    repeat (2) @(posedge clk);
    admin(ADM_COMMIT, instrument, TS_HALTED, 0, 0, 0);
    admin(ADM_STATE, instrument, TS_CONTINUOUS, 0, 0, 0);
  endtask

  task automatic open_session(int lane, int session);
    admin(ADM_SESSION_UP, 0, TS_HALTED, lane, session, 0);
  endtask

  task automatic drain(int limit = 200000);
    int n;
    n = 0;
    while ((expected.size() != 0 || !dut.u_match_core.book_idle) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (20) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d events still without output", expected.size()));
  endtask

  // reset with events in flight: the model and the scoreboard start again with the block
  task automatic restart();
    @(negedge clk);
    rst_n    = 1'b0;
    ev_valid = 1'b0;
    repeat (4) @(negedge clk);
    expected.delete();
    group.delete();
    model    = new();
    next_seq = 1;
    rst_n    = 1'b1;
    wait (sweep_done);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  `include "amp_engine_tests.svh"
  `include "amp_engine_auction_tests.svh"

  // watchdog
  longint watchdog_limit;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 3000000;
    wait (cycle > watchdog_limit);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $fatal(1, "watchdog");
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 0;
    void'($urandom(seed));
    model       = new();
    next_seq    = 1;
    last_ts     = 64'd1000;
    errors      = 0;
    events_sent = 0;
    cycle       = 0;
    ev_valid    = 1'b0;
    ev          = '0;
    shadow_wr   = '0;
    out_ready   = 1'b1;
    rst_n       = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (sweep_done);
    repeat (5) @(posedge clk);
    run_test(test_name);
    drain();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
