// Order store testbench: free list, session lists and field RAMs against models.
`timescale 1ns / 1ps

module amp_order_store_tb;
  import amp_pkg::*;

  localparam int unsigned SessionCount = 2 ** GlobalSessionWidth;
  localparam int unsigned BitmapDepth = 2 ** $bits(lane_word_addr_t);
  localparam int unsigned RecentFreeWindow = 6;  // cycles before a freed handle must be reused first

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            sweep_done;
  logic            rec_en = 1'b0;
  logic            rec_we = 1'b0;
  handle_t         rec_addr = '0;
  order_rec_t      rec_wdata = '0;
  order_rec_t      rec_rdata;
  logic            qty_en = 1'b0;
  logic            qty_we = 1'b0;
  handle_t         qty_addr = '0;
  order_qty_t      qty_wdata = '0;
  order_qty_t      qty_rdata;
  logic            lnext_en = 1'b0;
  logic            lnext_we = 1'b0;
  handle_t         lnext_addr = '0;
  handle_ptr_t     lnext_wdata = '0;
  handle_ptr_t     lnext_rdata;
  logic            lprev_en = 1'b0;
  logic            lprev_we = 1'b0;
  handle_t         lprev_addr = '0;
  handle_ptr_t     lprev_wdata = '0;
  handle_ptr_t     lprev_rdata;
  logic            alloc_valid;
  handle_t         alloc_handle;
  logic            alloc_take = 1'b0;
  logic            free_valid = 1'b0;
  handle_t         free_handle = '0;
  logic            free_ready;
  logic            sess_valid = 1'b0;
  logic            sess_ready;
  session_req_t    sess_req = '0;
  logic            sess_idle;
  logic            open_rd_en = 1'b0;
  gsession_t       open_rd_session = '0;
  logic            open_rd_data;
  logic            snext_rd_en = 1'b0;
  handle_t         snext_rd_addr = '0;
  session_link_t   snext_rd_data;
  logic            stab_rd_en = 1'b0;
  gsession_t       stab_rd_session = '0;
  session_entry_t  stab_rd_data;
  logic            lane_rd_en = 1'b0;
  lane_word_addr_t lane_rd_addr = '0;
  lane_word_rd_t   lane_rd_data;
  count_t          live_orders;

  always #1.25 clk = !clk;

  amp_order_store dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .rec_en(rec_en),
      .rec_we(rec_we),
      .rec_addr(rec_addr),
      .rec_wdata(rec_wdata),
      .rec_rdata(rec_rdata),
      .qty_en(qty_en),
      .qty_we(qty_we),
      .qty_addr(qty_addr),
      .qty_wdata(qty_wdata),
      .qty_rdata(qty_rdata),
      .lnext_en(lnext_en),
      .lnext_we(lnext_we),
      .lnext_addr(lnext_addr),
      .lnext_wdata(lnext_wdata),
      .lnext_rdata(lnext_rdata),
      .lprev_en(lprev_en),
      .lprev_we(lprev_we),
      .lprev_addr(lprev_addr),
      .lprev_wdata(lprev_wdata),
      .lprev_rdata(lprev_rdata),
      .alloc_valid(alloc_valid),
      .alloc_handle(alloc_handle),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_handle(free_handle),
      .free_ready(free_ready),
      .sess_valid(sess_valid),
      .sess_ready(sess_ready),
      .sess_req(sess_req),
      .sess_idle(sess_idle),
      .open_rd_en(open_rd_en),
      .open_rd_session(open_rd_session),
      .open_rd_data(open_rd_data),
      .snext_rd_en(snext_rd_en),
      .snext_rd_addr(snext_rd_addr),
      .snext_rd_data(snext_rd_data),
      .stab_rd_en(stab_rd_en),
      .stab_rd_session(stab_rd_session),
      .stab_rd_data(stab_rd_data),
      .lane_rd_en(lane_rd_en),
      .lane_rd_addr(lane_rd_addr),
      .lane_rd_data(lane_rd_data),
      .live_orders(live_orders)
  );

  localparam longint unsigned WatchdogCycles = 4_000_000;

  `include "amp_store_tb_common.svh"

  // ---------------------------------------------------------------------------
  // FREE LIST MODEL
  // ---------------------------------------------------------------------------
  bit          allocated               [NumOrders];
  bit          in_free_list            [NumOrders];
  bit          freeing                 [NumOrders];
  int unsigned model_live = 0;
  int unsigned model_high_water = 0;
  int unsigned freed_count = 0;
  int unsigned fresh_while_listed = 0;
  longint      free_times              [        $];  // cycles of recent frees
  int unsigned allocated_list          [        $];
  bit          free_ready_low_q = 1'b0;

  function automatic void free_list_reset();
    foreach (allocated[h]) begin
      allocated[h] = 1'b0;
      in_free_list[h] = 1'b0;
      freeing[h] = 1'b0;
    end
    model_live = 0;
    model_high_water = 0;
    freed_count = 0;
    fresh_while_listed = 0;
    free_times.delete();
    allocated_list.delete();
    free_ready_low_q = 1'b0;
  endfunction

  function automatic void free_list_monitor();
    while (free_times.size() != 0 && free_times[0] <= cycle - RecentFreeWindow) begin
      void'(free_times.pop_front());
    end
    if (32'(live_orders) != model_live) begin
      fail($sformatf("live_orders %0d, expected %0d", live_orders, model_live));
    end
    if (!free_ready && free_ready_low_q) begin
      fail("free_ready low two cycles in a row");
    end
    free_ready_low_q = !free_ready;

    if (alloc_valid && alloc_take) begin
      int unsigned h = 32'(alloc_handle);
      if (allocated[h]) begin
        fail($sformatf("handle %0d allocated twice", h));
      end else if (h >= model_high_water) begin
        if (h != model_high_water) begin
          fail($sformatf("fresh handle %0d, expected %0d", h, model_high_water));
        end
        model_high_water = h + 1;
        if (freed_count > free_times.size()) begin
          fresh_while_listed++;
          if (fresh_while_listed > 2) begin
            fail($sformatf("fresh handle %0d given while the list holds %0d", h, freed_count));
          end
        end
      end else if (!in_free_list[h]) begin
        fail($sformatf("handle %0d given but not free", h));
      end else begin
        in_free_list[h] = 1'b0;
        freed_count--;
        fresh_while_listed = 0;
      end
      allocated[h] = 1'b1;
      allocated_list.push_back(h);
      model_live++;
    end

    if (free_valid && free_ready) begin
      int unsigned h = 32'(free_handle);
      if (!allocated[h]) fail($sformatf("test freed handle %0d that is not allocated", h));
      allocated[h] = 1'b0;
      freeing[h] = 1'b0;
      in_free_list[h] = 1'b1;
      freed_count++;
      free_times.push_back(cycle);
      model_live--;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SESSION MODEL
  // ---------------------------------------------------------------------------
  int unsigned                       session_list [SessionCount]                       [$];
  bit                                model_open   [SessionCount];
  int                                owner        [   NumOrders];
  instr_t                            scope_instr  [   NumOrders];
  logic                              scope_side   [   NumOrders];
  logic        [SessionWordBits-1:0] bitmap_mirror[ BitmapDepth];  // last word written

  // handles that no session list holds and no queued request links
  int unsigned                       link_pool    [           $];
  bit                                in_link_pool [   NumOrders];

  function automatic void link_pool_reset();
    link_pool.delete();
    for (int unsigned h = 0; h < NumOrders; h++) begin
      link_pool.push_back(h);
      in_link_pool[h] = 1'b1;
    end
  endfunction

  function automatic void link_pool_return(int unsigned h);
    if (!in_link_pool[h]) begin
      in_link_pool[h] = 1'b1;
      link_pool.push_back(h);
    end
  endfunction

  function automatic int unsigned take_link_handle();
    while (link_pool.size() != 0) begin
      int unsigned index = random_below(link_pool.size());
      int unsigned h = link_pool[index];
      link_pool[index] = link_pool[link_pool.size()-1];
      link_pool.pop_back();
      if (in_link_pool[h]) begin
        in_link_pool[h] = 1'b0;
        return h;
      end
    end
    return NumOrders;
  endfunction

  function automatic void session_reset();
    foreach (session_list[s]) begin
      session_list[s].delete();
      model_open[s] = 1'b0;
    end
    foreach (owner[h]) owner[h] = -1;
    link_pool_reset();
  endfunction

  function automatic int position_of(int unsigned session, int unsigned handle);
    foreach (session_list[session][i]) begin
      if (session_list[session][i] == handle) return i;
    end
    return -1;
  endfunction

  function automatic void session_apply(session_req_t req);
    int unsigned s = 32'(req.session);
    int unsigned h = 32'(req.handle);
    case (req.op)
      SESS_LINK: begin
        if (owner[h] != -1) fail($sformatf("test links handle %0d twice", h));
        session_list[s].push_back(h);
        owner[h] = s;
        in_link_pool[h] = 1'b0;
        scope_instr[h] = req.instrument;
        scope_side[h] = req.side;
      end
      SESS_UNLINK: begin
        int position = position_of(s, h);
        if (position < 0) begin
          fail($sformatf("test unlinks handle %0d not in session %0d", h, s));
        end else begin
          session_list[s].delete(position);
        end
        owner[h] = -1;
        link_pool_return(h);
      end
      SESS_OPEN: model_open[s] = 1'b1;
      default:   model_open[s] = 1'b0;
    endcase
  endfunction

  // walk and flag reads are checked one cycle later when the unit was idle
  bit              expect_next_q = 1'b0;
  session_link_t   expected_next_q;
  int unsigned     expected_next_handle_q;
  bit              expect_entry_q = 1'b0;
  session_entry_t  expected_entry_q;
  int unsigned     expected_entry_session_q;
  bit              expect_open_q = 1'b0;
  bit              expected_open_q;
  int unsigned     expected_open_session_q;
  bit              expect_lane_q = 1'b0;
  lane_word_rd_t   expected_lane_q;
  lane_word_addr_t expected_lane_addr_q;
  int unsigned     read_checks = 0;
  longint          session_accepts = 0;
  longint          session_issued = 0;
  longint          last_busy_cycle = 0;
  longint          last_accept_cycle = 0;
  longint          session_busy_cycles = 0;

  function automatic session_entry_t model_entry(int unsigned s);
    session_entry_t entry;
    entry = '0;
    entry.count = count_t'(session_list[s].size());
    if (session_list[s].size() != 0) begin
      entry.head = '{valid: 1'b1, handle: handle_t'(session_list[s][0])};
      entry.tail = '{valid: 1'b1, handle: handle_t'(session_list[s][$])};
    end
    return entry;
  endfunction

  `include "amp_lane_word_model.svh"

  function automatic bit same_ptr(handle_ptr_t actual, handle_ptr_t expected);
    return actual.valid == expected.valid && (!expected.valid || actual.handle == expected.handle);
  endfunction

  function automatic void session_monitor();
    // results of last cycle's reads
    if (expect_next_q) begin
      read_checks++;
      if (!same_ptr(
              snext_rd_data.ptr, expected_next_q.ptr
          ) || snext_rd_data.instrument != expected_next_q.instrument ||
              snext_rd_data.side != expected_next_q.side) begin
        fail($sformatf(
             "session next of %0d: %p, expected %p",
             expected_next_handle_q,
             snext_rd_data,
             expected_next_q
             ));
      end
    end
    if (expect_entry_q) begin
      read_checks++;
      if (stab_rd_data.count != expected_entry_q.count ||
          !same_ptr(
              stab_rd_data.head, expected_entry_q.head
          ) || !same_ptr(
              stab_rd_data.tail, expected_entry_q.tail
          )) begin
        fail($sformatf(
             "session table %0d: %p, expected %p",
             expected_entry_session_q,
             stab_rd_data,
             expected_entry_q
             ));
      end
    end
    if (expect_open_q) begin
      read_checks++;
      if (open_rd_data != expected_open_q) begin
        fail($sformatf(
             "open flag %0d: %0b, expected %0b",
             expected_open_session_q,
             open_rd_data,
             expected_open_q
             ));
      end
    end
    if (expect_lane_q) begin
      read_checks++;
      if (lane_rd_data != expected_lane_q) begin
        fail($sformatf(
             "lane word %0d: %p, expected %p", expected_lane_addr_q, lane_rd_data, expected_lane_q
             ));
      end
    end
    expect_next_q  = 1'b0;
    expect_entry_q = 1'b0;
    expect_open_q  = 1'b0;
    expect_lane_q  = 1'b0;

    // reads of this cycle, expected from requests accepted before it
    if (sess_idle && snext_rd_en && owner[snext_rd_addr] != -1) begin
      int unsigned h = 32'(snext_rd_addr);
      int unsigned s = owner[h];
      int position = position_of(s, h);
      expect_next_q = 1'b1;
      expected_next_handle_q = h;
      expected_next_q = '{ptr: '0, instrument: scope_instr[h], side: scope_side[h]};
      if (position + 1 < session_list[s].size()) begin
        expected_next_q.ptr = '{valid: 1'b1, handle: handle_t'(session_list[s][position+1])};
      end
    end
    if (sess_idle && stab_rd_en) begin
      expect_entry_q = 1'b1;
      expected_entry_session_q = stab_rd_session;
      expected_entry_q = model_entry(stab_rd_session);
    end
    if (sess_idle && lane_rd_en) begin
      expect_lane_q = 1'b1;
      expected_lane_addr_q = lane_rd_addr;
      expected_lane_q = model_lane_word(lane_rd_addr);
    end
    if (sess_idle && open_rd_en) begin
      expect_open_q = 1'b1;
      expected_open_session_q = open_rd_session;
      expected_open_q = model_open[open_rd_session];
    end

    // bitmap writes, kept for the comparison at idle
    if (dut.u_session.lane_en && dut.u_session.lane_we) begin
      bitmap_mirror[dut.u_session.lane_addr] = dut.u_session.write_q.lane_data.order_flags;
    end

    if (!sess_idle) begin
      session_busy_cycles++;
      last_busy_cycle = cycle;
    end
    if (sess_valid && sess_ready) begin
      session_apply(sess_req);
      session_accepts++;
      last_accept_cycle = cycle;
    end
  endfunction

  function automatic void check_bitmap();
    for (int unsigned word = 0; word < BitmapDepth; word++) begin
      logic [SessionWordBits-1:0] expected = '0;
      int unsigned lane = word / (2 ** SessionWordWidth);
      int unsigned index = word % (2 ** SessionWordWidth);
      if (index >= SessionWordsPerLane) continue;
      for (int unsigned b = 0; b < SessionWordBits; b++) begin
        int unsigned s = lane * SessionsPerLane + index * SessionWordBits + b;
        expected[b] = session_list[s].size() != 0;
      end
      if (dut.u_session.summary_q[word] != (expected != '0)) begin
        fail($sformatf(
             "bitmap summary bit %0d is %0b, expected %0b",
             word,
             dut.u_session.summary_q[word],
             expected != '0
             ));
      end else if (expected != '0 && bitmap_mirror[word] != expected) begin
        fail($sformatf("bitmap word %0d is %h, expected %h", word, bitmap_mirror[word], expected));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FIELD RAM MODEL
  // ---------------------------------------------------------------------------
  order_rec_t  rec_model         [int unsigned];
  order_qty_t  qty_model         [int unsigned];
  handle_ptr_t next_model        [int unsigned];
  handle_ptr_t prev_model        [int unsigned];
  bit          rec_expect_q = 0;
  bit          qty_expect_q = 0;
  bit          next_expect_q = 0;
  bit          prev_expect_q = 0;
  order_rec_t  rec_expected_q;
  order_qty_t  qty_expected_q;
  handle_ptr_t next_expected_q;
  handle_ptr_t prev_expected_q;

  function automatic void fields_monitor();
    if (rec_expect_q && rec_rdata != rec_expected_q) fail("record read mismatch");
    if (qty_expect_q && qty_rdata != qty_expected_q) fail("quantity read mismatch");
    if (next_expect_q && lnext_rdata != next_expected_q) fail("level next read mismatch");
    if (prev_expect_q && lprev_rdata != prev_expected_q) fail("level prev read mismatch");
    rec_expect_q  = 0;
    qty_expect_q  = 0;
    next_expect_q = 0;
    prev_expect_q = 0;
    if (rec_en && rec_we) rec_model[rec_addr] = rec_wdata;
    if (rec_en && !rec_we && rec_model.exists(rec_addr)) begin
      rec_expect_q   = 1;
      rec_expected_q = rec_model[rec_addr];
    end
    if (qty_en && qty_we) qty_model[qty_addr] = qty_wdata;
    if (qty_en && !qty_we && qty_model.exists(qty_addr)) begin
      qty_expect_q   = 1;
      qty_expected_q = qty_model[qty_addr];
    end
    if (lnext_en && lnext_we) next_model[lnext_addr] = lnext_wdata;
    if (lnext_en && !lnext_we && next_model.exists(lnext_addr)) begin
      next_expect_q   = 1;
      next_expected_q = next_model[lnext_addr];
    end
    if (lprev_en && lprev_we) prev_model[lprev_addr] = lprev_wdata;
    if (lprev_en && !lprev_we && prev_model.exists(lprev_addr)) begin
      prev_expect_q   = 1;
      prev_expected_q = prev_model[lprev_addr];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE
  // ---------------------------------------------------------------------------
  bit sess_taken = 1'b0;  // handshakes of the cycle just ended, for the stimulus
  bit free_taken = 1'b0;
  bit sess_settled = 1'b0;  // idle with nothing taken in the cycle just ended

  always @(posedge clk) begin
    cycle++;
    sess_taken   = sess_valid && sess_ready;
    sess_settled = sess_idle && !sess_taken;
    free_taken   = free_valid && free_ready;
    if (!in_reset) begin
      free_list_monitor();
      session_monitor();
      fields_monitor();
    end
    monitor_count++;
  end


  // ---------------------------------------------------------------------------
  // STIMULUS: FREE LIST
  // ---------------------------------------------------------------------------
  // Frees pick a random allocated handle and hold it until it is taken.
  function automatic void free_list_drive(int unsigned take_percent, int unsigned free_percent);
    if (free_taken) free_valid <= 1'b0;
    alloc_take <= chance(take_percent);
    if ((!free_valid || free_taken) && allocated_list.size() != 0 && chance(free_percent)) begin
      int unsigned index = random_below(allocated_list.size());
      int unsigned h = allocated_list[index];
      allocated_list.delete(index);
      if (allocated[h] && !freeing[h]) begin
        freeing[h] = 1'b1;
        free_valid  <= 1'b1;
        free_handle <= handle_t'(h);
      end
    end
  endfunction

  task automatic free_list_cycles(int unsigned cycles, int unsigned take_percent,
                                  int unsigned free_percent);
    for (int unsigned i = 0; i < cycles; i++) begin
      step();
      free_list_drive(take_percent, free_percent);
    end
    step();
    alloc_take <= 1'b0;
    while (free_valid && !free_taken) step();
    free_valid <= 1'b0;
    repeat (4) step();
  endtask

  task automatic test_free_list();
    int unsigned start_live;
    $display("free list: fill, drain, refill and churn");
    // every handle once from the high-water counter
    free_list_cycles(NumOrders + NumOrders / 2 + 16, 100, 0);
    if (model_high_water != NumOrders || model_live != NumOrders) begin
      fail($sformatf("fill gave %0d handles", model_live));
    end
    if (alloc_valid) fail("alloc_valid with every handle allocated");

    // free everything at full rate, then take it all back from the list
    start_live = model_live;
    while (allocated_list.size() != 0) free_list_cycles(64, 0, 100);
    if (model_live != 0) fail($sformatf("%0d handles left after freeing all", model_live));
    free_list_cycles(2 * NumOrders + 64, 100, 0);
    if (model_live != start_live) fail("refill from the list incomplete");
    if (model_high_water != NumOrders) fail("high-water counter moved after the fill");

    // churn: free and allocate at once, with frees at full rate
    repeat (4) free_list_cycles(2000, 30, 100);
    while (allocated_list.size() > NumOrders / 2) free_list_cycles(64, 0, 100);
    repeat (8) free_list_cycles(2000, 50, 50);
  endtask

  task automatic test_free_list_fresh();
    // partial fill so that fresh handles and list handles mix
    $display("free list: fresh handles mixed with frees");
    free_list_cycles(64, 100, 0);
    repeat (10) free_list_cycles(500, 40, 60);
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS: SESSIONS
  // ---------------------------------------------------------------------------
  int unsigned  hot_sessions              [$];
  int unsigned  last_unlink_session = 0;
  int           last_unlink_position = -1;
  session_req_t script_q                  [$];

  function automatic gsession_t global_session(int unsigned lane, int unsigned local_session);
    return gsession_t'((lane % NumLanes) * SessionsPerLane + (local_session % SessionsPerLane));
  endfunction

  function automatic void choose_hot_sessions();
    hot_sessions.delete();
    hot_sessions.push_back(global_session(0, 0));
    hot_sessions.push_back(global_session(0, 1));
    hot_sessions.push_back(global_session(0, SessionWordBits - 1));
    hot_sessions.push_back(global_session(0, SessionWordBits));
    hot_sessions.push_back(global_session(1, 0));
    hot_sessions.push_back(global_session(NumLanes - 1, SessionsPerLane - 1));
    hot_sessions.push_back(global_session(NumLanes / 2, 5));
    for (int i = 0; i < 3; i++) hot_sessions.push_back(random_below(SessionCount));
  endfunction

  function automatic session_req_t make_request(session_op_e op, int unsigned s, int unsigned h);
    session_req_t req;
    req = '0;
    req.op = op;
    req.session = gsession_t'(s);
    req.handle = handle_t'(h);
    if (op == SESS_LINK) begin
      req.instrument = instr_t'(random_below(NumInstruments));
      req.side = 1'($urandom);
    end
    return req;
  endfunction

  // random request against the model as it stands, biased towards neighbours
  function automatic bit random_request(output session_req_t req);
    int unsigned pick = random_below(100);
    int unsigned s = hot_sessions[random_below(hot_sessions.size())];
    if (chance(5)) s = random_below(SessionCount);
    if (pick < 10) begin
      req = make_request(chance(60) ? SESS_OPEN : SESS_CLOSE, s, 0);
      return 1'b1;
    end
    if (pick < 55 || session_list[s].size() == 0) begin
      int unsigned h = take_link_handle();
      if (h == NumOrders) return 1'b0;
      req = make_request(SESS_LINK, s, h);
      return 1'b1;
    end
    begin
      int position;
      int size = session_list[s].size();
      int unsigned shape = random_below(100);
      if (shape < 35 && last_unlink_position >= 0 &&
          session_list[last_unlink_session].size() != 0) begin
        s = last_unlink_session;
        size = session_list[s].size();
        position = last_unlink_position - int'(chance(50));
        if (position < 0) position = 0;
        if (position >= size) position = size - 1;
      end else if (shape < 55) begin
        position = 0;
      end else if (shape < 75) begin
        position = size - 1;
      end else begin
        position = random_below(size);
      end
      last_unlink_session = s;
      last_unlink_position = position;
      req = make_request(SESS_UNLINK, s, session_list[s][position]);
      return 1'b1;
    end
  endfunction

  // one cycle of session traffic: requests, walk reads and flag reads
  function automatic void session_drive(int unsigned request_percent, int unsigned read_percent);
    session_req_t req;
    if (sess_taken) sess_valid <= 1'b0;
    if (!sess_valid || sess_taken) begin
      if (script_q.size() != 0) begin
        sess_valid <= 1'b1;
        sess_req   <= script_q.pop_front();
        session_issued++;
      end else if (request_percent != 0 && chance(request_percent) && random_request(req)) begin
        sess_valid <= 1'b1;
        sess_req   <= req;
        session_issued++;
      end
    end
    snext_rd_en <= 1'b0;
    stab_rd_en <= 1'b0;
    lane_rd_en <= 1'b0;
    open_rd_en <= chance(read_percent);
    open_rd_session <= gsession_t'(hot_sessions[random_below(hot_sessions.size())]);
    if (chance(read_percent)) begin
      int unsigned s = hot_sessions[random_below(hot_sessions.size())];
      if (session_list[s].size() != 0 && chance(70)) begin
        snext_rd_en   <= 1'b1;
        snext_rd_addr <= handle_t'(session_list[s][random_below(session_list[s].size())]);
      end else if (chance(30)) begin
        lane_rd_en <= 1'b1;
        lane_rd_addr <= lane_word_addr_t'(s / SessionsPerLane * (2 ** SessionWordWidth) +
                                          s % SessionsPerLane / SessionWordBits);
      end else begin
        stab_rd_en      <= 1'b1;
        stab_rd_session <= gsession_t'(s);
      end
    end
  endfunction

  task automatic session_cycle(int unsigned request_percent, int unsigned read_percent);
    step();
    session_drive(request_percent, read_percent);
  endtask

  task automatic drain_sessions();
    do begin
      session_cycle(0, 0);
    end while (script_q.size() != 0 || session_issued != session_accepts || !sess_settled);
    open_rd_en <= 1'b0;
    step();
  endtask

  // read back every list of the hot sessions through the walk ports
  task automatic verify_sessions();
    drain_sessions();
    foreach (hot_sessions[i]) begin
      int unsigned s = hot_sessions[i];
      stab_rd_en      <= 1'b1;
      stab_rd_session <= gsession_t'(s);
      open_rd_en      <= 1'b1;
      open_rd_session <= gsession_t'(s);
      step();
      stab_rd_en <= 1'b0;
      open_rd_en <= 1'b0;
      lane_rd_en <= 1'b1;
      lane_rd_addr <= lane_word_addr_t'(s / SessionsPerLane * (2 ** SessionWordWidth) +
                                        s % SessionsPerLane / SessionWordBits);
      step();
      lane_rd_en <= 1'b0;
      foreach (session_list[s][j]) begin
        snext_rd_en   <= 1'b1;
        snext_rd_addr <= handle_t'(session_list[s][j]);
        step();
      end
      snext_rd_en <= 1'b0;
      step();
    end
    check_bitmap();
  endtask

  task automatic test_sessions_directed();
    int unsigned s = hot_sessions[0];
    int unsigned t = hot_sessions[1];
    int unsigned o = 100 % NumOrders, x = 101 % NumOrders, q = 102 % NumOrders;
    int unsigned r = 103 % NumOrders, y = 104 % NumOrders, z = 105 % NumOrders;
    session_req_t req;
    $display("sessions: directed neighbour cases");
    foreach (in_link_pool[h]) begin
      if (h inside {o, x, q, r, y, z}) in_link_pool[h] = 1'b0;
    end

    // list O X Q R, then X and Q removed back to back on different instruments
    script_q.push_back(make_request(SESS_OPEN, s, 0));
    req = make_request(SESS_LINK, s, o);
    script_q.push_back(req);
    req = make_request(SESS_LINK, s, x);
    req.instrument = 0;
    script_q.push_back(req);
    req = make_request(SESS_LINK, s, q);
    req.instrument = instr_t'(NumInstruments - 1);
    script_q.push_back(req);
    script_q.push_back(make_request(SESS_LINK, s, r));
    script_q.push_back(make_request(SESS_UNLINK, s, x));
    script_q.push_back(make_request(SESS_UNLINK, s, q));
    verify_sessions();

    // append Y, then remove the old tail R and append Z at once
    script_q.push_back(make_request(SESS_LINK, s, y));
    script_q.push_back(make_request(SESS_UNLINK, s, r));
    script_q.push_back(make_request(SESS_LINK, s, z));
    verify_sessions();

    // head pair, then reverse order pair, then the last order
    script_q.push_back(make_request(SESS_LINK, s, x));
    script_q.push_back(make_request(SESS_LINK, s, q));
    script_q.push_back(make_request(SESS_UNLINK, s, o));
    script_q.push_back(make_request(SESS_UNLINK, s, y));
    script_q.push_back(make_request(SESS_UNLINK, s, q));
    script_q.push_back(make_request(SESS_UNLINK, s, x));
    verify_sessions();
    script_q.push_back(make_request(SESS_UNLINK, s, z));
    script_q.push_back(make_request(SESS_LINK, t, z));
    script_q.push_back(make_request(SESS_LINK, s, o));
    script_q.push_back(make_request(SESS_UNLINK, t, z));
    script_q.push_back(make_request(SESS_CLOSE, s, 0));
    script_q.push_back(make_request(SESS_UNLINK, s, o));
    verify_sessions();
  endtask

  // A burst of requests without walk reads, timed from the first acceptance
  // to the last busy cycle.
  task automatic test_session_rate(int unsigned pairs);
    int unsigned s = hot_sessions[2];
    int unsigned handles[$];
    longint first_accept;
    longint accepts;
    longint span;
    $display("sessions: back-to-back requests");
    drain_sessions();
    for (int unsigned k = 0; k < pairs; k++) begin
      int unsigned h = take_link_handle();
      handles.push_back(h);
      script_q.push_back(make_request(SESS_LINK, s, h));
    end
    foreach (handles[k]) begin
      script_q.push_back(make_request(SESS_UNLINK, s, handles[(k%2==0)?k/2 : pairs-1-k/2]));
    end
    accepts = session_accepts;
    while (session_accepts == accepts) session_cycle(0, 0);
    first_accept = last_accept_cycle;
    drain_sessions();
    span = last_busy_cycle - first_accept + 1;
    $display("%0d requests busy for %0d cycles", 2 * pairs, span);
    if (span > 4 * pairs + 3) fail($sformatf("%0d requests took %0d cycles", 2 * pairs, span));

    // one request alone
    script_q.push_back(make_request(SESS_OPEN, s, 0));
    accepts = session_accepts;
    while (session_accepts == accepts) session_cycle(0, 0);
    first_accept = last_accept_cycle;
    drain_sessions();
    span = last_busy_cycle - first_accept + 1;
    $display("one request busy for %0d cycles", span);
    if (span > 4) fail($sformatf("one request took %0d cycles", span));
    verify_sessions();
  endtask

  task automatic test_sessions_random(int unsigned rounds);
    $display("sessions: random traffic with walk reads");
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned rate = (round % 3 == 0) ? 100 : 60;
      repeat (400) session_cycle(rate, 25);
      // quiet stretch, so that reads are compared
      repeat (20) session_cycle(0, 60);
      verify_sessions();
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS: FIELD RAMS
  // ---------------------------------------------------------------------------
  task automatic test_fields(int unsigned cycles);
    $display("fields: record, quantity and level link RAMs");
    for (int unsigned i = 0; i < cycles; i++) begin
      step();
      rec_en      <= chance(70);
      rec_we      <= chance(50);
      rec_addr    <= handle_t'(random_below(64));
      rec_wdata   <= order_rec_t'(random_bits());
      qty_en      <= chance(70);
      qty_we      <= chance(50);
      qty_addr    <= handle_t'(random_below(64));
      qty_wdata   <= order_qty_t'(random_bits());
      lnext_en    <= chance(70);
      lnext_we    <= chance(50);
      lnext_addr  <= handle_t'(random_below(64));
      lnext_wdata <= handle_ptr_t'(random_bits());
      lprev_en    <= chance(70);
      lprev_we    <= chance(50);
      lprev_addr  <= handle_t'(random_below(64));
      lprev_wdata <= handle_ptr_t'(random_bits());
    end
    step();
    rec_en   <= 1'b0;
    qty_en   <= 1'b0;
    lnext_en <= 1'b0;
    lprev_en <= 1'b0;
    repeat (2) step();
  endtask

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // Reset is applied in the middle of whatever traffic runs; the first cycle
  // after it takes requests on every port.
  task automatic apply_reset();
    longint sweep_start;
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (3) step();
    free_list_reset();
    session_reset();
    rec_model.delete();
    qty_model.delete();
    next_model.delete();
    prev_model.delete();
    script_q.delete();
    expect_next_q = 0;
    expect_entry_q = 0;
    expect_open_q = 0;
    last_unlink_position = -1;
    session_issued = session_accepts + 1;  // the request held over the sweep
    free_valid <= 1'b0;
    sess_valid <= 1'b0;
    snext_rd_en <= 1'b0;
    stab_rd_en <= 1'b0;
    rst_n <= 1'b1;
    alloc_take <= 1'b1;
    sess_valid <= 1'b1;
    sess_req <= make_request(SESS_OPEN, 0, 0);
    in_reset = 1'b0;
    step();
    sweep_start = cycle;
    // the request held since the first cycle is taken once the sweep ends
    while (!sess_taken) begin
      step();
      if (cycle - sweep_start > 3) alloc_take <= 1'b0;
      if (cycle - sweep_start > SessionCount + 8) begin
        fail("sweep did not finish");
        break;
      end
    end
    sess_valid <= 1'b0;
    alloc_take <= 1'b0;
    // release the handles taken in the first cycles so the tests start empty
    while (allocated_list.size() != 0) free_list_cycles(8, 0, 100);
    drain_sessions();
  endtask

  task automatic test_reset_state();
    $display("reset: table, flags and lists after the sweep");
    foreach (hot_sessions[i]) begin
      stab_rd_en      <= 1'b1;
      stab_rd_session <= gsession_t'(hot_sessions[i]);
      open_rd_en      <= 1'b1;
      open_rd_session <= gsession_t'(hot_sessions[i]);
      step();
    end
    for (int i = 0; i < 32; i++) begin
      int unsigned s = random_below(SessionCount);
      stab_rd_en      <= 1'b1;
      stab_rd_session <= gsession_t'(s);
      open_rd_en      <= 1'b1;
      open_rd_session <= gsession_t'(s);
      step();
    end
    stab_rd_en <= 1'b0;
    open_rd_en <= 1'b0;
    step();
    check_bitmap();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    session_reset();
    free_list_reset();
    choose_hot_sessions();
    foreach (bitmap_mirror[i]) bitmap_mirror[i] = '0;
    apply_reset();
    test_reset_state();

    if (test_name == "all" || test_name == "fields") test_fields(3000);
    if (test_name == "all" || test_name == "sessions") begin
      test_sessions_directed();
      test_session_rate(16);
      test_sessions_random(30);
    end
    if (test_name == "all" || test_name == "free") begin
      test_free_list_fresh();
      test_free_list();
    end

    // reset in the middle of traffic on every port
    if (test_name == "all" || test_name == "reset") begin
      $display("reset: in the middle of traffic");
      repeat (200) begin
        step();
        session_drive(100, 25);
        free_list_drive(60, 40);
      end
      apply_reset();
      test_reset_state();
      test_sessions_random(3);
      free_list_cycles(500, 50, 50);
    end

    $display("session requests %0d in %0d busy cycles, %0d read checks", session_accepts,
             session_busy_cycles, read_checks);
    finish_test();
  end

endmodule
