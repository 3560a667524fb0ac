// Walker testbench: every walk kind against a model of the walk, over models of the read ports.
`timescale 1ns / 1ps

module amp_core_walk_tb;
  import amp_pkg::*;
  import amp_core_pkg::*;

  localparam int unsigned SessionCount = 2 ** GlobalSessionWidth;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  // cycle costs with every grant given and the cancels taken at once
  localparam int unsigned FirstSessionCancel = 6;  // command to first offer, session walk
  localparam int unsigned FirstLevelCancel = 8;  // command to first offer, level walk
  localparam int unsigned CancelCycles = 2;  // next order of the same list
  localparam int unsigned PassCycles = 2;  // each order passed over
  localparam int unsigned LevelCycles = 5;  // first order of the next level
  localparam int unsigned SingleLevelCycles = 6;  // when the previous level held one order
  localparam int unsigned SessionCycles = 5;  // first order of the next session of a lane
  localparam int unsigned WordCycles = 7;  // when that session is in a later bitmap word

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               cmd_valid = 1'b0;
  logic               cmd_ready;
  walk_cmd_t          cmd = '0;
  logic               hc_valid;
  logic               hc_ready = 1'b0;
  hcancel_t           hc;
  logic               busy;
  logic               done;
  count_t             side_count               [NumInstruments] [2];
  logic               stab_rd_en;
  gsession_t          stab_rd_session;
  session_entry_t     stab_rd_data = '0;
  logic               snext_rd_en;
  handle_t            snext_rd_addr;
  session_link_t      snext_rd_data = '0;
  logic               lane_rd_en;
  lane_word_addr_t    lane_rd_addr;
  lane_word_rd_t      lane_rd_data = '0;
  logic               cfg_rd_en;
  instr_t             cfg_rd_instrument;
  event_cfg_t         cfg_rd_data = '0;
  best_t              best_bid                 [NumInstruments];
  best_t              best_ask                 [NumInstruments];
  logic               search_valid;
  level_search_req_t  search_req;
  logic               search_resp_valid = 1'b0;
  level_search_resp_t search_resp = '0;
  logic               level_rd_gnt = 1'b0;
  logic               level_rd_en;
  level_addr_t        level_rd_addr;
  level_ptr_t         ptr_rdata = '0;
  logic               ptr_rd_occupied = 1'b0;
  logic               lnext_rd_gnt = 1'b0;
  logic               lnext_rd_en;
  handle_t            lnext_rd_addr;
  handle_ptr_t        lnext_rdata = '0;

  always #1.25 clk = !clk;

  amp_core_walk dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .hc_valid(hc_valid),
      .hc_ready(hc_ready),
      .hc(hc),
      .busy(busy),
      .done(done),
      .side_count(side_count),
      .stab_rd_en(stab_rd_en),
      .stab_rd_session(stab_rd_session),
      .stab_rd_data(stab_rd_data),
      .snext_rd_en(snext_rd_en),
      .snext_rd_addr(snext_rd_addr),
      .snext_rd_data(snext_rd_data),
      .lane_rd_en(lane_rd_en),
      .lane_rd_addr(lane_rd_addr),
      .lane_rd_data(lane_rd_data),
      .cfg_rd_en(cfg_rd_en),
      .cfg_rd_instrument(cfg_rd_instrument),
      .cfg_rd_data(cfg_rd_data),
      .best_bid(best_bid),
      .best_ask(best_ask),
      .search_valid(search_valid),
      .search_req(search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp(search_resp),
      .level_rd_gnt(level_rd_gnt),
      .level_rd_en(level_rd_en),
      .level_rd_addr(level_rd_addr),
      .ptr_rdata(ptr_rdata),
      .ptr_rd_occupied(ptr_rd_occupied),
      .lnext_rd_gnt(lnext_rd_gnt),
      .lnext_rd_en(lnext_rd_en),
      .lnext_rd_addr(lnext_rd_addr),
      .lnext_rdata(lnext_rdata)
  );

  `include "amp_store_tb_common.svh"

  // ---------------------------------------------------------------------------
  // BOOK MODEL
  // ---------------------------------------------------------------------------
  // Lists as the book holds them, and the link RAMs as the book stages write
  // them: an unlink rewrites the neighbours and leaves the order's own words.
  typedef struct {
    bit          live;
    int unsigned instrument;
    bit          side;
    int unsigned level;
    int unsigned session;
  } order_t;

  order_t orders[NumOrders];
  int unsigned session_list[SessionCount][$];
  int unsigned level_list[int unsigned][$];  // by level address
  session_link_t snext_ram[NumOrders];
  handle_ptr_t lnext_ram[NumOrders];
  session_entry_t stab_ram[SessionCount];
  level_ptr_t ptr_ram[int unsigned];
  event_cfg_t cfg_model[NumInstruments];
  int unsigned live_handles[$];
  int unsigned side_orders[NumInstruments][2];
  bit instrument_dirty[NumInstruments];
  longint unlink_due[int unsigned];  // handle to the cycle of its unlink

  function automatic int unsigned address_of(int unsigned instrument, bit side, int unsigned level);
    return int'(level_address(instr_t'(instrument), side, level_t'(level)));
  endfunction

  function automatic handle_ptr_t pointer(int unsigned list[$], int position);
    if (position < 0 || position >= list.size()) return '0;
    return '{valid: 1'b1, handle: handle_t'(list[position])};
  endfunction

  function automatic void refresh_session(int unsigned s);
    stab_ram[s].head  = pointer(session_list[s], 0);
    stab_ram[s].tail  = pointer(session_list[s], session_list[s].size() - 1);
    stab_ram[s].count = count_t'(session_list[s].size());
  endfunction

  function automatic void refresh_level(int unsigned address);
    if (level_list[address].size() != 0) begin
      ptr_ram[address] = '{
          head: handle_t'(level_list[address][0]),
          tail: handle_t'(level_list[address][$]),
          count: count_t'(level_list[address].size())
      };
    end
  endfunction

  function automatic void add_order(int unsigned h, int unsigned instrument, bit side,
                                    int unsigned level, int unsigned s);
    int unsigned address = address_of(instrument, side, level);
    orders[h] = '{live: 1'b1, instrument: instrument, side: side, level: level, session: s};
    live_handles.push_back(h);
    side_orders[instrument][side]++;
    instrument_dirty[instrument] = 1'b1;
    snext_ram[h] = '{ptr: '0, instrument: instr_t'(instrument), side: side};
    if (session_list[s].size() != 0) snext_ram[session_list[s][$]].ptr = '{1'b1, handle_t'(h)};
    session_list[s].push_back(h);
    refresh_session(s);
    lnext_ram[h] = '0;
    if (!level_list.exists(address)) level_list[address] = {};
    if (level_list[address].size() != 0) lnext_ram[level_list[address][$]] = '{1'b1, handle_t'(h)};
    level_list[address].push_back(h);
    refresh_level(address);
  endfunction

  function automatic int position_of(int unsigned list[$], int unsigned h);
    foreach (list[i]) if (list[i] == h) return i;
    return -1;
  endfunction

  function automatic void remove_order(int unsigned h);
    int unsigned s = orders[h].session;
    int unsigned address = address_of(orders[h].instrument, orders[h].side, orders[h].level);
    int position = position_of(session_list[s], h);
    if (position > 0) begin
      snext_ram[session_list[s][position-1]].ptr = pointer(session_list[s], position + 1);
    end
    session_list[s].delete(position);
    refresh_session(s);
    position = position_of(level_list[address], h);
    if (position > 0) begin
      lnext_ram[level_list[address][position-1]] = pointer(level_list[address], position + 1);
    end
    level_list[address].delete(position);
    refresh_level(address);
    orders[h].live = 1'b0;
    side_orders[orders[h].instrument][orders[h].side]--;
    instrument_dirty[orders[h].instrument] = 1'b1;
    position = position_of(live_handles, h);
    live_handles.delete(position);
  endfunction

  function automatic void clear_book();
    while (live_handles.size() != 0) remove_order(live_handles[0]);
    unlink_due.delete();
  endfunction

  function automatic int unsigned side_total(int unsigned instrument, bit side);
    return side_orders[instrument][side];
  endfunction

  function automatic bit occupied(int unsigned instrument, bit side, int level);
    int unsigned address = address_of(instrument, side, level);
    return level_list.exists(address) && level_list[address].size() != 0;
  endfunction

  // best level, or the next occupied level behind from_level
  function automatic level_search_resp_t find_level(int unsigned instrument, bit side,
                                                    int from_level);
    if (side) begin
      for (int level = from_level + 1; level < NumLevels; level++) begin
        if (occupied(instrument, side, level)) return '{found: 1'b1, level: level_t'(level)};
      end
    end else begin
      for (int level = from_level - 1; level >= 0; level--) begin
        if (occupied(instrument, side, level)) return '{found: 1'b1, level: level_t'(level)};
      end
    end
    return '0;
  endfunction

  `include "amp_lane_word_model.svh"

  // ---------------------------------------------------------------------------
  // WALK MODEL
  // ---------------------------------------------------------------------------
  hcancel_t expected_q[$];
  int unsigned orders_passed = 0;  // orders the walks pass over
  int unsigned mass_level_walks = 0;

  function automatic hcancel_t model_cancel(walk_cmd_t c, int unsigned h, bit filter,
                                            int unsigned s);
    hcancel_t result = '0;
    result.kind = (c.kind == WALK_MASS) ? HC_MASS : HC_FORCE;
    result.handle = handle_t'(h);
    result.instrument = instr_t'(orders[h].instrument);
    result.side = orders[h].side;
    result.seq = c.seq;
    result.ts = c.ts;
    result.session_filter = filter;
    result.session = gsession_t'(s);
    result.cfg = cfg_model[orders[h].instrument];
    result.reason         = (c.kind == WALK_MASS) ? RSN_MASS_CANCEL :
                            (c.kind == WALK_PURGE) ? RSN_PURGE : RSN_DISCONNECT;
    return result;
  endfunction

  function automatic bit model_in_scope(walk_cmd_t c, int unsigned h);
    if (c.kind != WALK_MASS) return 1'b1;
    if (c.instrument != InstrAll && int'(c.instrument) != orders[h].instrument) return 1'b0;
    if (c.side != SIDE_BOTH && int'(c.side) != int'(orders[h].side)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void model_session(walk_cmd_t c, int unsigned s);
    for (int i = 0; i < session_list[s].size(); i++) begin
      int unsigned h = session_list[s][i];
      if (model_in_scope(c, h)) expected_q.push_back(model_cancel(c, h, 1'b0, s));
      else orders_passed++;
    end
  endfunction

  function automatic void model_levels(walk_cmd_t c, int unsigned instrument, bit side, bit filter,
                                       int unsigned s);
    level_search_resp_t level;
    level = find_level(instrument, side, side ? -1 : NumLevels);
    while (level.found) begin
      int unsigned address = address_of(instrument, side, level.level);
      for (int i = 0; i < level_list[address].size(); i++) begin
        expected_q.push_back(model_cancel(c, level_list[address][i], filter, s));
      end
      level = find_level(instrument, side, level.level);
    end
  endfunction

  function automatic void model_walk(walk_cmd_t c);
    int unsigned s = int'(global_session(c.lane, c.session));
    int unsigned instrument = int'(instr_t'(c.instrument));
    expected_q.delete();
    unique case (c.kind)
      WALK_SESSION: model_session(c, s);
      WALK_LANE: begin
        for (int unsigned i = 0; i < SessionsPerLane; i++) begin
          model_session(c, int'(c.lane) * SessionsPerLane + i);
        end
      end
      WALK_PURGE: begin
        model_levels(c, instrument, 1'b0, 1'b0, 0);
        model_levels(c, instrument, 1'b1, 1'b0, 0);
      end
      default: begin
        int unsigned book_side_orders = 0;
        if (c.side != SIDE_SELL) book_side_orders += side_total(instrument, 1'b0);
        if (c.side != SIDE_BUY) book_side_orders += side_total(instrument, 1'b1);
        if (c.instrument != InstrAll && book_side_orders < session_list[s].size()) begin
          mass_level_walks++;
          if (c.side != SIDE_SELL) model_levels(c, instrument, 1'b0, 1'b1, s);
          if (c.side != SIDE_BUY) model_levels(c, instrument, 1'b1, 1'b1, s);
        end else begin
          model_session(c, s);
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // PORT MODELS AND CHECKS
  // ---------------------------------------------------------------------------
  int unsigned ready_percent = 100;
  int unsigned grant_percent = 100;
  int unsigned keep_percent = 0;  // mass cancels the book stages leave resting
  bit ready_every_fourth = 1'b0;
  logic ptr_pipe_valid = 1'b0;
  level_ptr_t ptr_pipe_data;
  logic ptr_pipe_occupied;
  logic [2:0] search_pipe_valid = '0;
  level_search_resp_t search_pipe[3];
  longint accept_cycle = 0;
  longint offer_cycles[$];  // cycles a new cancel was first offered
  longint take_cycles[$];
  longint done_cycle = -1;
  bit walk_open = 1'b0;
  walk_kind_e walk_kind = WALK_MASS;
  bit offered_q = 1'b0;
  int unsigned walks_checked = 0;
  int unsigned cancels_checked = 0;
  int unsigned accepts = 0;

  task automatic drive_book_state();
    for (int unsigned i = 0; i < NumInstruments; i++) begin
      if (instrument_dirty[i]) begin
        level_search_resp_t bid = find_level(i, 1'b0, NumLevels);
        level_search_resp_t ask = find_level(i, 1'b1, -1);
        side_count[i][0] <= count_t'(side_total(i, 1'b0));
        side_count[i][1] <= count_t'(side_total(i, 1'b1));
        best_bid[i] <= '{valid: bid.found, level: bid.level};
        best_ask[i] <= '{valid: ask.found, level: ask.level};
        instrument_dirty[i] = 1'b0;
      end
    end
  endtask

  function automatic void take_cancel();
    hcancel_t expected;
    int unsigned h = int'(hc.handle);
    take_cycles.push_back(cycle);
    if (!walk_open) begin
      fail($sformatf("cancel of handle %0d taken outside a walk", h));
      return;
    end
    if (expected_q.size() == 0) begin
      fail($sformatf("cancel of handle %0d beyond the end of the walk", h));
      return;
    end
    expected = expected_q.pop_front();
    cancels_checked++;
    if (hc !== expected) begin
      fail($sformatf("cancel %p, expected %p", hc, expected));
      return;
    end
    if (hc.session_filter && orders[h].session != int'(hc.session)) return;
    if (hc.kind == HC_MASS && chance(keep_percent)) return;
    unlink_due[h] = cycle + 1 + random_below(8);
  endfunction

  function automatic void apply_unlinks();
    int unsigned due[$];
    foreach (unlink_due[h]) if (unlink_due[h] <= cycle) due.push_back(h);
    foreach (due[i]) begin
      remove_order(due[i]);
      unlink_due.delete(due[i]);
    end
  endfunction

  function automatic void check_done();
    if (!walk_open) begin
      fail("done outside a walk");
      return;
    end
    walk_open  = 1'b0;
    done_cycle = cycle;
    walks_checked++;
    if (expected_q.size() != 0) begin
      fail($sformatf(
           "walk ended with %0d cancels missing, next %p", expected_q.size(), expected_q[0]));
    end
    // a session walk knows its end when its last order is read
    if (take_cycles.size() != 0 && (take_cycles[$] >= cycle ||
        walk_kind == WALK_SESSION && take_cycles[$] != cycle - 1)) begin
      fail($sformatf("done %0d cycles after the last cancel", cycle - take_cycles[$]));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_pipe_valid    <= 1'b0;
      search_pipe_valid <= '0;
      search_resp_valid <= 1'b0;
      hc_ready          <= 1'b0;
      offered_q = 1'b0;
      walk_open = 1'b0;
      foreach (unlink_due[h]) remove_order(h);
      unlink_due.delete();
      drive_book_state();
    end else begin
      cycle++;

      // cancels and walk ends
      if (hc_valid && !offered_q) offer_cycles.push_back(cycle);
      offered_q = hc_valid && !hc_ready;
      if (hc_valid && hc_ready) take_cancel();
      if (done) check_done();
      if (cmd_valid && cmd_ready) begin
        model_walk(cmd);
        walk_kind = cmd.kind;
        walk_open = 1'b1;
        accept_cycle = cycle;
        accepts++;
        offer_cycles.delete();
        take_cycles.delete();
      end

      // one-cycle reads
      stab_rd_data <= stab_rd_en ? stab_ram[stab_rd_session] : session_entry_t'(random_bits());
      snext_rd_data <= snext_rd_en ? snext_ram[snext_rd_addr] : session_link_t'(random_bits());
      lane_rd_data <= lane_rd_en ? model_lane_word(lane_rd_addr) : lane_word_rd_t'(random_bits());
      cfg_rd_data <= cfg_rd_en ? cfg_model[cfg_rd_instrument] : event_cfg_t'(random_bits());
      lnext_rdata <= lnext_rd_en ? lnext_ram[lnext_rd_addr] : handle_ptr_t'(random_bits());

      // level pointer, two cycles: the RAM, then the output register
      ptr_pipe_valid <= level_rd_en;
      if (level_rd_en) begin
        ptr_pipe_data <= ptr_ram.exists(
            int'(level_rd_addr)
        ) ? ptr_ram[int'(level_rd_addr)] : level_ptr_t'(random_bits());
        ptr_pipe_occupied <= level_list.exists(
            int'(level_rd_addr)
        ) && level_list[int'(level_rd_addr)].size() != 0;
      end
      ptr_rdata <= ptr_pipe_valid ? ptr_pipe_data : level_ptr_t'(random_bits());
      ptr_rd_occupied <= ptr_pipe_valid ? ptr_pipe_occupied : 1'(random_bits());

      // level search, response three cycles after the request
      search_pipe_valid <= {search_pipe_valid[1:0], search_valid};
      if (search_valid) begin
        search_pipe[0] <=
            find_level(int'(search_req.instrument), search_req.side, int'(search_req.from_level));
      end
      search_pipe[1] <= search_pipe[0];
      search_pipe[2] <= search_pipe[1];
      search_resp_valid <= search_pipe_valid[1];
      search_resp <= search_pipe_valid[1] ? search_pipe[1] : level_search_resp_t'(random_bits());

      // writes land after this cycle's reads
      apply_unlinks();
      drive_book_state();

      if (ready_every_fourth) hc_ready <= (cycle % 4) == 3;
      else hc_ready <= chance(ready_percent);
      level_rd_gnt <= chance(grant_percent);
      lnext_rd_gnt <= chance(grant_percent);
      monitor_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  int unsigned hot_instruments[$];
  int unsigned hot_sessions[$];

  function automatic void choose_hot();
    int unsigned locals[$] = '{0, 1, 5, 31, 32, 33, 97, 500, SessionsPerLane - 1};
    hot_instruments = '{0, NumInstruments - 1, 1 % NumInstruments};
    hot_sessions.delete();
    foreach (locals[i]) begin
      hot_sessions.push_back(locals[i] % SessionsPerLane);
      hot_sessions.push_back(SessionsPerLane * (NumLanes - 1) + locals[i] % SessionsPerLane);
      hot_sessions.push_back(SessionsPerLane * 3 % SessionCount + locals[i] % SessionsPerLane);
    end
    for (int unsigned i = 0; i < NumInstruments; i++) begin
      cfg_model[i] = event_cfg_t'(random_bits());
      instrument_dirty[i] = 1'b1;
    end
  endfunction

  function automatic int unsigned free_handle();
    int unsigned h;
    do h = random_below(NumOrders); while (orders[h].live);
    return h;
  endfunction

  function automatic int unsigned random_level();
    int unsigned picks[$] = '{0, NumLevels - 1, NumLevels / 2, NumLevels / 2 + 1};
    if (chance(40)) return picks[random_below(picks.size())];
    return random_below(NumLevels);
  endfunction

  function automatic void random_book(int unsigned count);
    clear_book();
    if (count > NumOrders) count = NumOrders;
    // half the orders go to four busy sessions, so that walks are long
    repeat (count) begin
      int unsigned s = hot_sessions[random_below(chance(50)?4 : hot_sessions.size())];
      add_order(free_handle(), hot_instruments[random_below(hot_instruments.size())],
                1'(random_below(2)), random_level(), s);
    end
  endfunction

  function automatic walk_cmd_t random_command(walk_kind_e kind);
    walk_cmd_t   c = '0;
    int unsigned s = hot_sessions[random_below(hot_sessions.size())];
    if (live_handles.size() != 0 && chance(70)) begin
      s = orders[live_handles[random_below(live_handles.size())]].session;
    end
    c.kind = kind;
    c.lane = lane_t'(s / SessionsPerLane);
    c.session = session_t'(s % SessionsPerLane);
    c.seq = seq_t'({$urandom, $urandom});
    c.ts = ts_t'({$urandom, $urandom});
    c.side = side_scope_e'(random_below(3));
    c.instrument = chance(30) ? InstrAll :
        instrument_field(instr_t'(hot_instruments[random_below(hot_instruments.size())]));
    if (kind == WALK_PURGE) begin
      c.instrument =
          instrument_field(instr_t'(hot_instruments[random_below(hot_instruments.size())]));
    end
    return c;
  endfunction

  task automatic settle();
    while (unlink_due.size() != 0) step();
    step();
  endtask

  task automatic run_walk(walk_cmd_t c);
    int unsigned accepts_before;
    settle();
    accepts_before = accepts;
    cmd_valid <= 1'b1;
    cmd       <= c;
    do step(); while (accepts == accepts_before);
    cmd_valid <= 1'b0;
    while (walk_open) step();
  endtask

  task automatic random_walks(int unsigned count, int unsigned book_size);
    walk_kind_e kinds[4] = '{WALK_MASS, WALK_SESSION, WALK_LANE, WALK_PURGE};
    repeat (count) begin
      if (chance(30) || live_handles.size() < 4) random_book(book_size);
      run_walk(random_command(kinds[random_below(4)]));
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    step();
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_kind(walk_kind_e kind);
    repeat (40) begin
      random_book(10 + random_below(120));
      run_walk(random_command(kind));
    end
  endtask

  // scopes of a mass cancel, in both walk shapes
  task automatic test_scopes();
    side_scope_e sides[3] = '{SIDE_BUY, SIDE_SELL, SIDE_BOTH};
    for (int unsigned shape = 0; shape < 2; shape++) begin
      foreach (sides[i]) begin
        repeat (6) begin
          walk_cmd_t   c = random_command(WALK_MASS);
          int unsigned s = int'(global_session(c.lane, c.session));
          int unsigned instrument = hot_instruments[random_below(hot_instruments.size())];
          random_book(shape == 0 ? 150 : 20);
          // a heavy session makes the level walk the shorter one
          repeat (shape == 0 ? 5 : 30) begin
            if (live_handles.size() < NumOrders) begin
              add_order(free_handle(), chance(60) ? instrument : hot_instruments[0],
                        1'(random_below(2)), random_level(), s);
            end
          end
          c.side = sides[i];
          c.instrument = instrument_field(instr_t'(instrument));
          run_walk(c);
        end
      end
    end
  endtask

  // equal counts keep the session walk, one order fewer on the book side takes the levels
  task automatic test_choice();
    for (int unsigned fewer = 0; fewer < 2; fewer++) begin
      walk_cmd_t   c = random_command(WALK_MASS);
      int unsigned s = int'(global_session(c.lane, c.session));
      int unsigned other = (s + 1) % SessionCount;
      int unsigned session_orders = (NumOrders >= 64) ? 12 : 4;
      clear_book();
      c.instrument = instrument_field(instr_t'(0));
      c.side = SIDE_BUY;
      for (int unsigned i = 0; i < session_orders; i++) begin
        add_order(free_handle(), (i % 2 == 0) ? 0 : NumInstruments - 1, 1'(i % 3 == 0),
                  random_level(), s);
      end
      // buy orders of instrument 0, the session's own among them
      while (side_total(
          0, 1'b0
      ) < session_orders - fewer) begin
        add_order(free_handle(), 0, 1'b0, random_level(), other);
      end
      model_walk(c);
      if (fewer == 1 && !expected_q[0].session_filter || fewer == 0 && expected_q.size() != 0 &&
          expected_q[0].session_filter) begin
        fail("choice model picked the wrong walk");
      end
      run_walk(c);
    end
  endtask

  task automatic test_empty();
    walk_kind_e kinds[4] = '{WALK_MASS, WALK_SESSION, WALK_LANE, WALK_PURGE};
    clear_book();
    foreach (kinds[i]) begin
      run_walk(random_command(kinds[i]));
      if (take_cycles.size() != 0) fail("empty walk gave cancels");
      $display("empty %s walk: done %0d cycles after the command", kinds[i].name(),
               done_cycle - accept_cycle);
    end
    // a session with orders on other instruments only
    random_book(40);
    begin
      walk_cmd_t c = random_command(WALK_MASS);
      c.instrument = instrument_field(instr_t'(2 % NumInstruments));
      run_walk(c);
    end
  endtask

  task automatic test_backpressure();
    ready_percent = 30;
    grant_percent = 40;
    keep_percent  = 30;
    random_walks(120, 150);
    ready_every_fourth = 1'b1;
    random_walks(40, 150);
  endtask

  task automatic test_reset();
    repeat (12) begin
      walk_cmd_t   c = random_command(chance(50) ? WALK_LANE : WALK_PURGE);
      int unsigned accepts_before;
      random_book(120);
      ready_percent = 50;
      grant_percent = 60;
      settle();
      accepts_before = accepts;
      cmd_valid <= 1'b1;
      cmd       <= c;
      do step(); while (accepts == accepts_before);
      cmd_valid <= 1'b0;
      repeat (5 + random_below(60)) step();
      // a command is waiting when reset releases
      c = random_command(WALK_MASS);
      cmd_valid <= 1'b1;
      cmd       <= c;
      rst_n     <= 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      accepts_before = accepts;
      step();
      if (accepts != accepts_before + 1) fail("command not taken in the first cycle after reset");
      cmd_valid <= 1'b0;
      while (walk_open) step();
    end
  endtask

  // cycle costs with every grant given and each cancel taken as offered
  function automatic void expect_gaps(string what, int unsigned first, int unsigned last,
                                      int unsigned gap);
    for (int unsigned i = first; i <= last; i++) begin
      if (offer_cycles[i] - offer_cycles[i-1] != gap) begin
        fail($sformatf(
             "%s: cancel %0d offered %0d cycles after the one accepts_before, expected %0d",
             what,
             i,
             offer_cycles[i] - offer_cycles[i-1],
             gap
             ));
        return;
      end
    end
    $display("%s: %0d cycles", what, gap);
  endfunction

  task automatic test_rate();
    walk_cmd_t   c;
    int unsigned s = hot_sessions[1];
    int unsigned orders_per_list = (NumOrders >= 64) ? 8 : 3;
    ready_percent = 100;
    grant_percent = 100;

    // one session, every order in scope
    clear_book();
    for (int unsigned i = 0; i < orders_per_list; i++) add_order(free_handle(), 0, 1'b0, 3, s);
    c = random_command(WALK_SESSION);
    c.lane = lane_t'(s / SessionsPerLane);
    c.session = session_t'(s % SessionsPerLane);
    run_walk(c);
    if (offer_cycles[0] - accept_cycle != FirstSessionCancel) begin
      fail($sformatf("first session cancel after %0d cycles", offer_cycles[0] - accept_cycle));
    end
    expect_gaps("cancel within a session", 1, orders_per_list - 1, CancelCycles);

    // three orders passed over between cancels
    clear_book();
    for (int unsigned i = 0; i < orders_per_list; i++) begin
      add_order(free_handle(), (i % 4 == 0) ? 0 : NumInstruments - 1, 1'b0, 3, s);
    end
    for (int unsigned i = 0; i < orders_per_list; i++) begin
      add_order(free_handle(), 0, 1'b0, 4, hot_sessions[2]);
    end
    c.kind = WALK_MASS;
    c.instrument = instrument_field(instr_t'(0));
    c.side = SIDE_BOTH;
    run_walk(c);
    if (NumInstruments > 1) begin
      expect_gaps("three orders passed over", 1, 1, CancelCycles + 3 * PassCycles);
    end

    // purge of single-order levels, then of three-order levels
    clear_book();
    for (int unsigned level = 0; level < 4; level++) begin
      add_order(free_handle(), 0, 1'b0, level * 2, s);
    end
    c.kind = WALK_PURGE;
    run_walk(c);
    if (offer_cycles[0] - accept_cycle != FirstLevelCancel) begin
      fail($sformatf("first level cancel after %0d cycles", offer_cycles[0] - accept_cycle));
    end
    expect_gaps("next level after one order", 1, 3, SingleLevelCycles);
    clear_book();
    for (int unsigned level = 0; level < 3; level++) begin
      for (int unsigned i = 0; i < 3; i++) begin
        add_order(free_handle(), 0, 1'b1, level, hot_sessions[random_below(hot_sessions.size())]);
      end
    end
    run_walk(c);
    expect_gaps("cancel within a level", 1, 2, CancelCycles);
    expect_gaps("next level after three orders", 3, 3, LevelCycles);

    // lane walk of single-order sessions, two in one word, then one in the next word
    clear_book();
    add_order(free_handle(), 0, 1'b0, 1, s / SessionsPerLane * SessionsPerLane);
    add_order(free_handle(), 0, 1'b0, 1, s / SessionsPerLane * SessionsPerLane + 1);
    if (SessionWordsPerLane > 1) begin
      add_order(free_handle(), 0, 1'b0, 1, s / SessionsPerLane * SessionsPerLane + SessionWordBits);
    end
    c.kind = WALK_LANE;
    run_walk(c);
    expect_gaps("next session in the word", 1, 1, SessionCycles);
    if (SessionWordsPerLane > 1) expect_gaps("next session in a later word", 2, 2, WordCycles);

    // the book stages take one cancel every fourth cycle and the walker keeps up
    ready_every_fourth = 1'b1;
    clear_book();
    for (int unsigned i = 0; i < 4 * orders_per_list; i++) begin
      add_order(free_handle(), 1 % NumInstruments, 1'(i % 2), random_level(), s);
    end
    c.kind = WALK_SESSION;
    run_walk(c);
    expect_gaps_taken(4);
    ready_every_fourth = 1'b0;
  endtask

  function automatic void expect_gaps_taken(int unsigned gap);
    for (int unsigned i = 1; i < take_cycles.size(); i++) begin
      if (take_cycles[i] - take_cycles[i-1] != gap) begin
        fail($sformatf(
             "cancel %0d taken %0d cycles after the one accepts_before at the stage rate",
             i,
             take_cycles[i] - take_cycles[i-1]
             ));
        return;
      end
    end
    $display("stage rate: one cancel every %0d cycles", gap);
  endfunction

  // The models start empty whatever the simulator's start state, since the coverage runs begin
  // from random values.
  function automatic void clear_models();
    foreach (stab_ram[s]) stab_ram[s] = '0;
    foreach (snext_ram[h]) snext_ram[h] = '0;
    foreach (lnext_ram[h]) lnext_ram[h] = '0;
    foreach (orders[h]) orders[h] = '{default: 0};
    foreach (side_orders[i, side]) side_orders[i][side] = 0;
    foreach (instrument_dirty[i]) instrument_dirty[i] = 1'b0;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    clear_models();
    choose_hot();
    drive_book_state();
    do_reset();
    $display("walk test %s, seed %0d", test_name, seed);
    if (test_name == "session" || test_name == "all") test_kind(WALK_SESSION);
    if (test_name == "mass" || test_name == "all") test_kind(WALK_MASS);
    if (test_name == "lane" || test_name == "all") test_kind(WALK_LANE);
    if (test_name == "purge" || test_name == "all") test_kind(WALK_PURGE);
    if (test_name == "scopes" || test_name == "all") test_scopes();
    if (test_name == "choice" || test_name == "all") test_choice();
    if (test_name == "empty" || test_name == "all") test_empty();
    if (test_name == "rate" || test_name == "all") test_rate();
    if (test_name == "backpressure" || test_name == "all") test_backpressure();
    if (test_name == "reset" || test_name == "all") test_reset();
    $display("%0d walks and %0d cancels checked, %0d orders passed over, %0d mass cancels by level",
             walks_checked, cancels_checked, orders_passed, mass_level_walks);
    if (walks_checked == 0) fail("no walk checked");
    finish_test();
  end

endmodule
