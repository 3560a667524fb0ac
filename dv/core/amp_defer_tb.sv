// Directed deferred-cancel testbench of the engine, with expected reports written out by hand.
`timescale 1ns / 1ps

module amp_defer_tb;
  import amp_pkg::*;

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
  instr_field_t                  last_commit_instrument;
  bucket_shift_t                 bucket_shift;
  trading_state_e                instr_state            [NumInstruments];
  book_count_t                   count;
  logic           [NumLanes-1:0] cam_used;
  count_t                        live_orders;
  logic                          sweep_done;
  wheel_status_t                 wheel_status;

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
      .last_commit_status    (last_commit_status),
      .last_commit_instrument(last_commit_instrument),
      .bucket_shift          (bucket_shift),
      .instr_state           (instr_state),
      .count                 (count),
      .cam_used              (cam_used),
      .live_orders           (live_orders),
      .sweep_done            (sweep_done),
      .wheel_status          (wheel_status)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT CAPTURE
  // ---------------------------------------------------------------------------
  book_out_t got            [$];
  book_out_t want           [$];
  int        errors;
  int        deferred_count;
  int        fired_count;
  int        late_count;
  int        mass_count;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) got.push_back(out);
    if (rst_n) begin
      deferred_count += int'(count.deferred);
      fired_count += int'(count.fired);
      late_count += int'(count.fire_late);
      mass_count += int'(count.mass_cancel);
    end
  end

  always @(posedge clk) out_ready <= $urandom_range(99) >= 30;

  function automatic string show(book_out_t item);
    if (item.is_md) begin
      return $sformatf(
          "md type=%0d side=%0d ins=%0d seq=%0d price=%0d qty=%0d count=%0d last=%0d",
          item.md.mtype,
          item.md.side,
          item.md.instrument,
          item.md.event_seq,
          item.md.price,
          item.md.qty,
          item.md.count,
          item.last
      );
    end
    return $sformatf(
        "report type=%0d rsn=%0d side=%0d ot=%0d ins=%0d lane=%0d ses=%0d seq=%0d ts=%0d coid=%0h price=%0d qty=%0d leaves=%0d filled=%0d mid=%0d aux=%0h last=%0d",
        item.report.rtype,
        item.report.reason,
        item.report.side,
        item.report.order_type,
        item.report.instrument,
        item.report.lane,
        item.report.session,
        item.report.event_seq,
        item.report.ts,
        item.report.coid,
        item.report.price,
        item.report.qty,
        item.report.leaves,
        item.report.filled,
        item.report.match_id,
        item.report.aux,
        item.last
    );
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  seq_t next_seq;

  task automatic send(event_t e, ts_t ts);
    e.seq = next_seq;
    e.ts  = ts;
    next_seq++;
    if (clk) @(negedge clk);
    ev       = e;
    ev_valid = 1'b1;
    #1;
    while (!ev_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    ev_valid = 1'b0;
  endtask

  function automatic event_t message(msg_type_e kind, coid_t coid, int side, int price, int qty,
                                     int session = 1);
    event_t e;
    e                = '0;
    e.kind           = EV_MESSAGE;
    e.lane           = lane_t'(1);
    e.msg.kind       = kind;
    e.msg.order_type = ORD_LIMIT;
    e.msg.side       = side_scope_e'(side);
    e.msg.session    = session_t'(session);
    e.msg.account    = account_t'(7);
    e.msg.coid       = coid;
    e.msg.price      = price_t'(price);
    e.msg.qty        = qty_t'(qty);
    return e;
  endfunction

  task automatic admin(admin_op_e op, trading_state_e state, ts_t ts, int session = 1,
                       logic flag = 1'b0, int shift = 0);
    event_t e;
    e               = '0;
    e.kind          = EV_ADMIN;
    e.admin.op      = op;
    e.admin.state   = state;
    e.admin.lane    = 3'd1;
    e.admin.session = session_t'(session);
    e.admin.cancel  = flag;
    e.admin.purge   = flag;
    e.admin.shift   = bucket_shift_t'(shift);
    send(e, ts);
  endtask

  task automatic time_event(ts_t ts);
    event_t e;
    e      = '0;
    e.kind = EV_TIME;
    send(e, ts);
  endtask

  task automatic shadow_write(int field, logic [31:0] data);
    if (clk) @(negedge clk);
    shadow_wr.valid      = 1'b1;
    shadow_wr.instrument = '0;
    shadow_wr.field      = 4'(field);
    shadow_wr.data       = data;
    @(negedge clk);
    shadow_wr.valid = 1'b0;
  endtask

  task automatic settle();
    repeat (50) @(posedge clk);
    while (!dut.u_match_core.book_idle || out_valid) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // EXPECTED ITEMS
  // ---------------------------------------------------------------------------
  function automatic report_t order_fields(report_type_e rtype, reason_e reason, int side,
                                           seq_t seq, ts_t ts, coid_t coid, int price, int qty,
                                           int leaves, int filled, int session = 1);
    report_t r;
    r            = '0;
    r.rtype      = rtype;
    r.reason     = reason;
    r.side       = 2'(side);
    r.order_type = ORD_LIMIT;
    r.lane       = lane_t'(1);
    r.session    = session_t'(session);
    r.event_seq  = seq;
    r.ts         = ts;
    r.coid       = coid;
    r.price      = price_t'(price);
    r.qty        = qty_t'(qty);
    r.leaves     = qty_t'(leaves);
    r.filled     = qty_t'(filled);
    return r;
  endfunction

  task automatic expect_report(report_t r, logic last);
    book_out_t item;
    item        = '0;
    item.report = r;
    item.last   = last;
    want.push_back(item);
  endtask

  task automatic expect_level(int side, seq_t seq, int price, int qty, int orders, logic last);
    book_out_t item;
    item              = '0;
    item.is_md        = 1'b1;
    item.last         = last;
    item.md.mtype     = MD_LEVEL;
    item.md.side      = side[0];
    item.md.event_seq = seq;
    item.md.price     = price_t'(price);
    item.md.qty       = agg_qty_t'(qty);
    item.md.count     = 32'(orders);
    want.push_back(item);
  endtask

  task automatic expect_new(seq_t seq, ts_t ts, coid_t coid, int side, int price, int qty,
                            int level_qty, int orders, int session = 1);
    expect_report(order_fields(
                  RPT_ACK_NEW, RSN_NONE, side, seq, ts, coid, price, qty, qty, 0, session), 1'b0);
    expect_level(side, seq, price, level_qty, orders, 1'b1);
  endtask

  // new order that rests alone at its level
  task automatic add(coid_t coid, int side, int price, int qty, ts_t ts, int session = 1);
    seq_t s;
    s = next_seq;
    send(message(MSG_NEW, coid, side, price, qty, session), ts);
    expect_new(s, ts, coid, side, price, qty, qty, 1, session);
  endtask

  // new order that becomes the second at its level
  task automatic add_second(coid_t coid, int side, int price, int qty, ts_t ts, int level_qty);
    seq_t s;
    s = next_seq;
    send(message(MSG_NEW, coid, side, price, qty), ts);
    expect_new(s, ts, coid, side, price, qty, level_qty, 2);
  endtask

  // cancel of a resting order by handle, and the level it leaves
  task automatic expect_gone(reason_e reason, int side, seq_t seq, ts_t ts, coid_t coid, int price,
                             int qty, int level_qty, int orders, int session = 1);
    expect_report(order_fields(RPT_CANCELLED, reason, side, seq, ts, coid, price, qty, 0, 0, session
                  ), 1'b0);
    expect_level(side, seq, price, level_qty, orders, 1'b1);
  endtask

  task automatic expect_admin(admin_op_e op, seq_t seq, ts_t ts, int session, logic last);
    report_t r;
    r           = '0;
    r.rtype     = RPT_ADMIN;
    r.lane      = lane_t'(1);
    r.session   = session_t'(session);
    r.event_seq = seq;
    r.ts        = ts;
    r.aux       = {8'(CMT_OK), 4'b0000, op, 16'h0000};
    expect_report(r, last);
  endtask

  task automatic expect_state(trading_state_e state, seq_t seq);
    book_out_t item;
    item              = '0;
    item.is_md        = 1'b1;
    item.last         = 1'b1;
    item.md.mtype     = MD_STATE;
    item.md.state     = state;
    item.md.event_seq = seq;
    want.push_back(item);
  endtask

  // buy order that takes one resting sell order completely
  task automatic expect_take(seq_t seq, ts_t ts, coid_t buyer, coid_t seller, int price, int qty,
                             int match);
    report_t   r;
    book_out_t item;
    expect_report(order_fields(RPT_ACK_NEW, RSN_NONE, 0, seq, ts, buyer, price, qty, qty, 0), 1'b0);
    r          = order_fields(RPT_FILL, RSN_NONE, 0, seq, ts, buyer, price, qty, 0, qty);
    r.match_id = match;
    expect_report(r, 1'b0);
    r          = order_fields(RPT_FILL, RSN_NONE, 1, seq, ts, seller, price, qty, 0, qty);
    r.match_id = match;
    expect_report(r, 1'b0);
    item              = '0;
    item.is_md        = 1'b1;
    item.md.mtype     = MD_TRADE;
    item.md.event_seq = seq;
    item.md.price     = price_t'(price);
    item.md.qty       = agg_qty_t'(qty);
    item.md.count     = 32'(match);
    want.push_back(item);
    expect_level(1, seq, price, 0, 0, 1'b1);
  endtask

  task automatic check_all(string name);
    if (got.size() != want.size()) begin
      errors++;
      $error("%s: %0d items, want %0d", name, got.size(), want.size());
    end
    foreach (want[n]) begin
      if (n >= got.size()) break;
      if (got[n] != want[n]) begin
        errors++;
        $error("%s item %0d\n  got  %s\n  want %s", name, n, show(got[n]), show(want[n]));
      end
    end
    $display("%s: %0d items checked", name, want.size());
    if (errors != 0) foreach (got[n]) $display("%s got %0d: %s", name, n, show(got[n]));
    got.delete();
    want.delete();
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIO
  // ---------------------------------------------------------------------------
  // Dwell 1,500 ns and 1,024 ns buckets: an order entered at t is due in
  // bucket ceil((t + 1500) / 1024).
  task automatic setup(int dwell);
    shadow_write(0, 1);  // tick
    shadow_write(1, 1);  // lot
    shadow_write(2, 0);  // band low
    shadow_write(3, NumLevels - 1);  // band high
    shadow_write(4, 1000);  // max quantity
    shadow_write(6, dwell);
    shadow_write(7, MRT_DEFER);
    repeat (2) @(posedge clk);
    admin(ADM_COMMIT, TS_HALTED, 1000);
    admin(ADM_STATE, TS_CONTINUOUS, 1000);
    admin(ADM_SESSION_UP, TS_HALTED, 1000);
    admin(ADM_SESSION_UP, TS_HALTED, 1000, 2);
    settle();
    got.delete();
  endtask

  task automatic run_defer();
    seq_t s_cancel_a, s_cancel_c, s_cancel_e, s_cancel_f, s;
    report_t r;

    // A rests, its early cancel is deferred to bucket 12
    s = next_seq;
    send(message(MSG_NEW, 'hA, 0, 100, 10), 10000);
    expect_new(s, 10000, 'hA, 0, 100, 10, 10, 1);
    s_cancel_a = next_seq;
    send(message(MSG_CANCEL, 'hA, 0, 0, 0), 10500);
    expect_report(order_fields(RPT_DEFERRED, RSN_NONE, 0, s_cancel_a, 10500, 'hA, 100, 10, 0, 0),
                  1'b1);

    // a second cancel and a replace find the cancel pending
    s = next_seq;
    send(message(MSG_CANCEL, 'hA, 0, 0, 0), 10600);
    expect_report(order_fields(RPT_REJECT, RSN_CANCEL_PENDING, 0, s, 10600, 'hA, 0, 0, 0, 0), 1'b1);
    s = next_seq;
    send(message(MSG_REPLACE, 'hA, 0, 100, 5), 10700);
    expect_report(order_fields(RPT_REJECT, RSN_CANCEL_PENDING, 0, s, 10700, 'hA, 100, 5, 0, 0),
                  1'b1);

    // B rests behind A, an early replace of B is rejected in defer mode too
    s = next_seq;
    send(message(MSG_NEW, 'hB, 0, 100, 5), 11000);
    expect_new(s, 11000, 'hB, 0, 100, 5, 15, 2);
    s = next_seq;
    send(message(MSG_REPLACE, 'hB, 0, 100, 4), 11100);
    expect_report(order_fields(RPT_REJECT, RSN_MRT, 0, s, 11100, 'hB, 100, 4, 0, 0), 1'b1);

    // a time event at the start of bucket 12 fires A's cancel ahead of itself
    time_event(12 * 1024);
    expect_report(order_fields(
                  RPT_CANCELLED, RSN_DEFERRED, 0, s_cancel_a, 12 * 1024, 'hA, 100, 10, 0, 0), 1'b0);
    expect_level(0, s_cancel_a, 100, 5, 1, 1'b1);

    // C's deferred cancel (due in bucket 15) finds C filled
    s = next_seq;
    send(message(MSG_NEW, 'hC, 1, 200, 3), 13000);
    expect_new(s, 13000, 'hC, 1, 200, 3, 3, 1);
    s_cancel_c = next_seq;
    send(message(MSG_CANCEL, 'hC, 1, 0, 0), 13100);
    expect_report(order_fields(RPT_DEFERRED, RSN_NONE, 1, s_cancel_c, 13100, 'hC, 200, 3, 0, 0),
                  1'b1);
    s = next_seq;
    send(message(MSG_NEW, 'hD, 0, 200, 3), 13200);
    expect_take(s, 13200, 'hD, 'hC, 200, 3, 1);

    // F (due 16) is deferred after E (due 17), and fires first
    add('hF, 0, 102, 2, 14500);
    add('hE, 0, 101, 1, 15000);
    s_cancel_e = next_seq;
    send(message(MSG_CANCEL, 'hE, 0, 0, 0), 15100);
    expect_report(order_fields(RPT_DEFERRED, RSN_NONE, 0, s_cancel_e, 15100, 'hE, 101, 1, 0, 0),
                  1'b1);
    s_cancel_f = next_seq;
    send(message(MSG_CANCEL, 'hF, 0, 0, 0), 15200);
    expect_report(order_fields(RPT_DEFERRED, RSN_NONE, 0, s_cancel_f, 15200, 'hF, 102, 2, 0, 0),
                  1'b1);

    // one cancel of B at bucket 19 makes buckets 15, 16 and 17 due first
    s = next_seq;
    send(message(MSG_CANCEL, 'hB, 0, 0, 0), 20000);
    r           = '0;
    r.rtype     = RPT_DEFER_LATE;
    r.side      = 2'd1;
    r.lane      = lane_t'(1);
    r.session   = session_t'(1);
    r.event_seq = s_cancel_c;
    r.ts        = 15 * 1024;
    r.coid      = 'hC;
    expect_report(r, 1'b1);
    expect_report(order_fields(
                  RPT_CANCELLED, RSN_DEFERRED, 0, s_cancel_f, 16 * 1024, 'hF, 102, 2, 0, 0), 1'b0);
    expect_level(0, s_cancel_f, 102, 0, 0, 1'b1);
    expect_report(order_fields(
                  RPT_CANCELLED, RSN_DEFERRED, 0, s_cancel_e, 17 * 1024, 'hE, 101, 1, 0, 0), 1'b0);
    expect_level(0, s_cancel_e, 101, 0, 0, 1'b1);
    expect_report(order_fields(RPT_ACK_CANCEL, RSN_NONE, 0, s, 20000, 'hB, 100, 5, 0, 0), 1'b0);
    expect_level(0, s, 100, 0, 0, 1'b1);

    settle();
    check_all("defer");
    if (deferred_count != 4 || fired_count != 3 || late_count != 1) begin
      errors++;
      $error("counts deferred %0d fired %0d late %0d, want 4, 3 and 1", deferred_count,
             fired_count, late_count);
    end
    if (wheel_status.count != '0 || wheel_status.high_water != wheel_count_t'(3)) begin
      errors++;
      $error("wheel count %0d high water %0d, want 0 and 3", wheel_status.count,
             wheel_status.high_water);
    end
  endtask

  // Twelve deferred cancels of one level fire in one drain, and a mass cancel
  // walks the same kind of level. Firings must take one issue slot each.
  longint cycle;
  longint take_cycles[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && dut.u_match_core.inject_take &&
        dut.u_match_core.inject_event.op == amp_core_pkg::OP_HCANCEL) begin
      take_cycles.push_back(cycle);
    end
  end

  task automatic check_spacing(string name, int most);
    int widest;
    widest = 0;
    for (int n = 1; n < take_cycles.size(); n++) begin
      if (take_cycles[n] - take_cycles[n-1] > widest)
        widest = int'(take_cycles[n] - take_cycles[n-1]);
    end
    $display("%s: %0d cancels by handle, at most %0d cycles apart", name, take_cycles.size(),
             widest);
    if (widest > most) begin
      errors++;
      $error("%s: cancels by handle %0d cycles apart, want at most %0d", name, widest, most);
    end
    take_cycles.delete();
  endtask

  task automatic run_stream();
    localparam int Orders = 12;
    seq_t cancel_seq[Orders];
    seq_t s;
    int total;
    report_t r;

    total = 0;
    for (int k = 0; k < Orders; k++) begin
      s = next_seq;
      total += k + 1;
      send(message(MSG_NEW, 'h100 + k, 0, 150, k + 1), 30000 + k * 10);
      expect_new(s, 30000 + k * 10, 'h100 + k, 0, 150, k + 1, total, k + 1);
    end
    for (int k = 0; k < Orders; k++) begin
      cancel_seq[k] = next_seq;
      send(message(MSG_CANCEL, 'h100 + k, 0, 0, 0), 30200 + k * 10);
      expect_report(
          order_fields(
          RPT_DEFERRED, RSN_NONE, 0, cancel_seq[k], 30200 + k * 10, 'h100 + k, 150, k + 1, 0, 0),
          1'b1);
    end
    settle();
    take_cycles.delete();
    time_event(31 * 1024);
    for (int k = 0; k < Orders; k++) begin
      total -= k + 1;
      expect_gone(RSN_DEFERRED, 0, cancel_seq[k], 31 * 1024, 'h100 + k, 150, k + 1, total,
                  Orders - 1 - k);
    end
    settle();
    check_spacing("drain", 4);

    for (int k = 0; k < Orders; k++) begin
      s = next_seq;
      send(message(MSG_NEW, 'h200 + k, 0, 160, 1), 33000 + k * 10);
      expect_new(s, 33000 + k * 10, 'h200 + k, 0, 160, 1, k + 1, k + 1);
    end
    settle();
    take_cycles.delete();
    s = next_seq;
    send(message(MSG_MASS_CANCEL, 0, SIDE_BUY, 0, 0), 36000);
    for (int k = 0; k < Orders; k++) begin
      expect_gone(RSN_MASS_CANCEL, 0, s, 36000, 'h200 + k, 160, 1, Orders - 1 - k, Orders - 1 - k);
    end
    r     = order_fields(RPT_MASS_SUMMARY, RSN_MASS_CANCEL, 0, s, 36000, 0, 0, 0, 0, 0);
    r.aux = Orders;
    expect_report(r, 1'b1);
    settle();
    check_spacing("walk", 4);

    // a shift command waits for the cancel due before it, which empties the
    // book and the wheel; with 4,096 ns buckets the wheel counts again from
    // the new unit
    add('h250, 0, 90, 3, 37000);
    cancel_seq[1] = next_seq;
    send(message(MSG_CANCEL, 'h250, 0, 0, 0), 37100);
    expect_report(order_fields(RPT_DEFERRED, RSN_NONE, 0, cancel_seq[1], 37100, 'h250, 90, 3, 0, 0),
                  1'b1);
    s = next_seq;
    admin(ADM_BUCKET_SHIFT, TS_HALTED, 40000, 1, 1'b0, 12);
    expect_gone(RSN_DEFERRED, 0, cancel_seq[1], 38 * 1024, 'h250, 90, 3, 0, 0);
    expect_admin(ADM_BUCKET_SHIFT, s, 40000, 1, 1'b1);
    add('h300, 1, 400, 7, 40100);
    cancel_seq[0] = next_seq;
    send(message(MSG_CANCEL, 'h300, 1, 0, 0), 40200);
    expect_report(order_fields(RPT_DEFERRED, RSN_NONE, 1, cancel_seq[0], 40200, 'h300, 400, 7, 0, 0
                  ), 1'b1);
    time_event(11 * 4096 - 1);
    time_event(11 * 4096);
    expect_gone(RSN_DEFERRED, 1, cancel_seq[0], 11 * 4096, 'h300, 400, 7, 0, 0);
    settle();
    check_all("stream");
  endtask

  // Sixteen deferred cancels fill the wheel at proof size; each order then
  // fills, its handle is used again, and the seventeenth cancel finds the
  // wheel full. The sixteen firings find their orders gone.
  task automatic run_full();
    seq_t    cancel_seq[WheelEntries+1];
    seq_t    s;
    ts_t     t;
    report_t r;
    t = 10000;
    for (int k = 0; k <= WheelEntries; k++) begin
      s = next_seq;
      send(message(MSG_NEW, 'h400 + k, 1, 5, 1), t);
      expect_new(s, t, 'h400 + k, 1, 5, 1, 1, 1);
      cancel_seq[k] = next_seq;
      send(message(MSG_CANCEL, 'h400 + k, 1, 0, 0), t + 1);
      if (k < WheelEntries) begin
        expect_report(order_fields(
                      RPT_DEFERRED, RSN_NONE, 1, cancel_seq[k], t + 1, 'h400 + k, 5, 1, 0, 0),
                      1'b1);
      end else begin
        expect_report(order_fields(
                      RPT_REJECT, RSN_WHEEL_FULL, 1, cancel_seq[k], t + 1, 'h400 + k, 0, 0, 0, 0),
                      1'b1);
      end
      s = next_seq;
      send(message(MSG_NEW, 'h500 + k, 0, 5, 1), t + 2);
      expect_take(s, t + 2, 'h500 + k, 'h400 + k, 5, 1, k + 1);
      t += 10;
    end

    // every entry is due in bucket 25
    time_event(25 * 1024);
    for (int k = 0; k < WheelEntries; k++) begin
      r           = '0;
      r.rtype     = RPT_DEFER_LATE;
      r.side      = 2'd1;
      r.lane      = lane_t'(1);
      r.session   = session_t'(1);
      r.event_seq = cancel_seq[k];
      r.ts        = 25 * 1024;
      r.coid      = 'h400 + k;
      expect_report(r, 1'b1);
    end
    settle();
    check_all("full");
    if (late_count != WheelEntries || wheel_status.high_water != wheel_count_t'(WheelEntries)) begin
      errors++;
      $error("%0d late firings and a high water of %0d, want %0d of each", late_count,
             wheel_status.high_water, WheelEntries);
    end
  endtask

  // A mass cancel cancels, skips and defers, a session down, a purge and a
  // lane-down event cancel whatever MRT says.
  task automatic run_walk();
    seq_t s_cancel_d, s_mass, s;
    report_t r;

    add('hA, 0, 100, 10, 10000);
    s = next_seq;
    send(message(MSG_NEW, 'hB, 0, 100, 5, 2), 10100);
    expect_new(s, 10100, 'hB, 0, 100, 5, 15, 2, 2);
    add('hC, 1, 300, 4, 10200);
    add('hD, 0, 101, 2, 13000);
    s_cancel_d = next_seq;
    send(message(MSG_CANCEL, 'hD, 0, 0, 0), 13100);
    expect_report(order_fields(RPT_DEFERRED, RSN_NONE, 0, s_cancel_d, 13100, 'hD, 101, 2, 0, 0),
                  1'b1);
    add('hE, 0, 102, 1, 13200);

    // session 1 in entry order: A and C cancelled, D skipped, E deferred to bucket 15
    s_mass = next_seq;
    begin
      event_t e;
      e                = message(MSG_MASS_CANCEL, 0, SIDE_BOTH, 0, 0);
      e.msg.instrument = InstrAll;
      send(e, 13300);
    end
    expect_gone(RSN_MASS_CANCEL, 0, s_mass, 13300, 'hA, 100, 10, 5, 1);
    expect_gone(RSN_MASS_CANCEL, 1, s_mass, 13300, 'hC, 300, 4, 0, 0);
    expect_report(order_fields(RPT_DEFERRED, RSN_MASS_CANCEL, 0, s_mass, 13300, 'hE, 102, 1, 0, 0),
                  1'b1);
    r            = '0;
    r.rtype      = RPT_MASS_SUMMARY;
    r.reason     = RSN_MASS_CANCEL;
    r.side       = 2'(SIDE_BOTH);
    r.instrument = InstrAll;
    r.lane       = lane_t'(1);
    r.session    = session_t'(1);
    r.event_seq  = s_mass;
    r.ts         = 13300;
    r.aux        = 2;
    r.qty        = 1;
    r.filled     = 1;
    expect_report(r, 1'b1);

    // bucket 15 fires D's and E's cancels ahead of the session down, which then cancels B
    s = next_seq;
    admin(ADM_SESSION_DOWN, TS_HALTED, 16000, 2, 1'b1);
    expect_gone(RSN_DEFERRED, 0, s_cancel_d, 15 * 1024, 'hD, 101, 2, 0, 0);
    expect_gone(RSN_DEFERRED, 0, s_mass, 15 * 1024, 'hE, 102, 1, 0, 0);
    expect_admin(ADM_SESSION_DOWN, s, 16000, 2, 1'b1);
    expect_gone(RSN_DISCONNECT, 0, s, 16000, 'hB, 100, 5, 0, 0, 2);

    // purge: bids from the best down, then asks from the best up
    add('hF, 1, 200, 3, 16100);
    add('h10, 1, 201, 1, 16200);
    add('h11, 0, 50, 2, 16300);
    s = next_seq;
    admin(ADM_STATE, TS_HALTED, 16400, 1, 1'b1);
    expect_admin(ADM_STATE, s, 16400, 1, 1'b0);
    expect_state(TS_HALTED, s);
    expect_gone(RSN_PURGE, 0, s, 16400, 'h11, 50, 2, 0, 0);
    expect_gone(RSN_PURGE, 1, s, 16400, 'hF, 200, 3, 0, 0);
    expect_gone(RSN_PURGE, 1, s, 16400, 'h10, 201, 1, 0, 0);
    s = next_seq;
    admin(ADM_STATE, TS_CONTINUOUS, 16500);
    expect_admin(ADM_STATE, s, 16500, 1, 1'b0);
    expect_state(TS_CONTINUOUS, s);

    // lane down
    add('h12, 0, 60, 1, 16600);
    s = next_seq;
    begin
      event_t e;
      e      = '0;
      e.kind = EV_LANE_DOWN;
      e.lane = lane_t'(1);
      send(e, 16700);
    end
    expect_gone(RSN_DISCONNECT, 0, s, 16700, 'h12, 60, 1, 0, 0);
    r           = '0;
    r.rtype     = RPT_MASS_SUMMARY;
    r.reason    = RSN_DISCONNECT;
    r.lane      = lane_t'(1);
    r.event_seq = s;
    r.ts        = 16700;
    r.aux       = 1;
    expect_report(r, 1'b1);

    // a mass cancel of one side walks the level and passes over session 2
    s = next_seq;
    admin(ADM_SESSION_UP, TS_HALTED, 16800, 2);
    expect_admin(ADM_SESSION_UP, s, 16800, 2, 1'b1);
    add('h20, 0, 70, 4, 17000);
    add('h21, 1, 300, 1, 17100);
    add('h22, 1, 301, 1, 17200);
    s = next_seq;
    send(message(MSG_NEW, 'h23, 0, 70, 6, 2), 17300);
    expect_new(s, 17300, 'h23, 0, 70, 6, 10, 2, 2);
    s = next_seq;
    send(message(MSG_MASS_CANCEL, 0, SIDE_BUY, 0, 0), 20000);
    expect_gone(RSN_MASS_CANCEL, 0, s, 20000, 'h20, 70, 4, 6, 1);
    r     = order_fields(RPT_MASS_SUMMARY, RSN_MASS_CANCEL, 0, s, 20000, 0, 0, 0, 0, 0);
    r.aux = 1;
    expect_report(r, 1'b1);

    settle();
    check_all("walk");
    if (mass_count != 2) begin
      errors++;
      $error("%0d mass cancel walks counted, want 2", mass_count);
    end
  endtask

  // Dwell 1,024 ns: one level holds an order of bucket 10 and a new order of
  // bucket 12, another the survivor of two bucket-10 orders after the cancel of
  // the other in bucket 12. The dwell is then raised to 15,360 ns 256 times,
  // lowered in between, and a mass cancel in bucket 12 must defer all three.
  task automatic run_dwell_cycle();
    seq_t s_mass, s;
    report_t r;

    add('h1, 0, 100, 10, 10340);
    add('h2, 0, 200, 10, 10340);
    add_second('h3, 0, 200, 5, 10440, 15);
    add_second('h4, 0, 100, 3, 12340, 13);
    s = next_seq;
    send(message(MSG_CANCEL, 'h3, 0, 0, 0), 12340);
    expect_report(order_fields(RPT_ACK_CANCEL, RSN_NONE, 0, s, 12340, 'h3, 200, 5, 0, 0), 1'b0);
    expect_level(0, s, 200, 10, 1, 1'b1);
    settle();
    check_all("dwell cycle orders");

    // admin reports are left out, the commits only have to succeed
    admin(ADM_STATE, TS_HALTED, 12340);
    for (int raise = 0; raise < 256; raise++) begin
      if (raise != 0) begin
        shadow_write(6, 1024);
        admin(ADM_COMMIT, TS_HALTED, 12340);
      end
      shadow_write(6, 15 * 1024);
      admin(ADM_COMMIT, TS_HALTED, 12340);
    end
    admin(ADM_STATE, TS_CONTINUOUS, 12340);
    settle();
    if (last_commit_status != CMT_OK) begin
      errors++;
      $error("last commit status %0d", last_commit_status);
    end
    got.delete();

    // session walk in entry order, every order still inside the dwell
    s_mass = next_seq;
    send(message(MSG_MASS_CANCEL, 0, SIDE_BOTH, 0, 0), 13240);
    expect_report(order_fields(RPT_DEFERRED, RSN_MASS_CANCEL, 0, s_mass, 13240, 'h1, 100, 10, 0, 0),
                  1'b1);
    expect_report(order_fields(RPT_DEFERRED, RSN_MASS_CANCEL, 0, s_mass, 13240, 'h2, 200, 10, 0, 0),
                  1'b1);
    expect_report(order_fields(RPT_DEFERRED, RSN_MASS_CANCEL, 0, s_mass, 13240, 'h4, 100, 3, 0, 0),
                  1'b1);
    r = order_fields(RPT_MASS_SUMMARY, RSN_MASS_CANCEL, SIDE_BOTH, s_mass, 13240, 0, 0, 0, 0, 0);
    r.qty = 3;
    expect_report(r, 1'b1);

    // due in bucket ceil((entry + 15,360) / 1,024): 26 for the old orders, 28 for the young one
    time_event(26 * 1024);
    expect_gone(RSN_DEFERRED, 0, s_mass, 26 * 1024, 'h1, 100, 10, 3, 1);
    expect_gone(RSN_DEFERRED, 0, s_mass, 26 * 1024, 'h2, 200, 10, 0, 0);
    time_event(28 * 1024);
    expect_gone(RSN_DEFERRED, 0, s_mass, 28 * 1024, 'h4, 100, 3, 0, 0);

    settle();
    check_all("dwell cycle");
  endtask


  initial begin
    string test_name;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    next_seq       = 1;
    errors         = 0;
    deferred_count = 0;
    fired_count    = 0;
    late_count     = 0;
    mass_count     = 0;
    ev_valid       = 1'b0;
    ev             = '0;
    shadow_wr      = '0;
    out_ready      = 1'b1;
    rst_n          = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (sweep_done);
    repeat (5) @(posedge clk);
    if (!$value$plusargs("test=%s", test_name)) test_name = "defer";
    setup(test_name == "full" ? 15000 : test_name == "dwell_cycle" ? 1024 : 1500);
    fork
      if (test_name == "walk") run_walk();
      else if (test_name == "stream") run_stream();
      else if (test_name == "full") run_full();
      else if (test_name == "dwell_cycle") run_dwell_cycle();
      else run_defer();
      begin
        repeat (200000) @(posedge clk);
        errors++;
        $error("watchdog");
      end
    join_any
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
