// Price ladder testbench: occupancy, best prices, level search and level RAMs against a model.
`timescale 1ns / 1ps

module amp_price_ladder_tb;
  import amp_pkg::*;

  localparam int unsigned BestSettle = 3;  // cycles from acceptance to final best prices
  localparam int unsigned EmptySettle = 2;  // cycles from acceptance to instr_empty

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                    clk = 1'b0;
  logic                                    rst_n = 1'b0;
  logic                                    ptr_en = 1'b0;
  logic                                    ptr_we = 1'b0;
  level_addr_t                             ptr_addr = '0;
  level_addr_t                             ptr_rd_addr;
  level_ptr_t                              ptr_wdata = '0;
  level_ptr_t                              ptr_rdata;
  logic                                    ptr_rd_occupied;
  logic                                    agg_en = 1'b0;
  logic                                    agg_we = 1'b0;
  level_addr_t                             agg_addr = '0;
  agg_qty_t                                agg_wdata = '0;
  agg_qty_t                                agg_rdata;
  logic                                    mrt_en = 1'b0;
  logic                                    mrt_we = 1'b0;
  level_addr_t                             mrt_addr = '0;
  level_mrt_t                              mrt_wdata = '0;
  level_mrt_t                              mrt_rdata;
  bucket_stamp_t                           mrt_rd_stamp = '0;
  logic               [    MrtBuckets-1:0] mrt_rd_live_mask = '0;
  logic                                    mrt_rd_clear;
  logic                                    occ_valid = 1'b0;
  logic                                    occ_ready;
  occ_req_t                                occ = '0;
  best_t                                   best_bid              [NumInstruments];
  best_t                                   best_ask              [NumInstruments];
  logic               [NumInstruments-1:0] best_busy;
  logic                                    search_valid = 1'b0;
  level_search_req_t                       search_req = '0;
  logic                                    search_resp_valid;
  level_search_resp_t                      search_resp;
  logic               [NumInstruments-1:0] instr_empty;

  always #1.25 clk = !clk;

  // outside reads the address is a don't-care, so another one is driven there
  assign ptr_rd_addr = ptr_en && !ptr_we ? ptr_addr : ~ptr_addr;

  amp_price_ladder dut (
      .clk(clk),
      .rst_n(rst_n),
      .ptr_en(ptr_en),
      .ptr_we(ptr_we),
      .ptr_addr(ptr_addr),
      .ptr_rd_addr(ptr_rd_addr),
      .ptr_wdata(ptr_wdata),
      .ptr_rdata(ptr_rdata),
      .ptr_rd_occupied(ptr_rd_occupied),
      .agg_en(agg_en),
      .agg_we(agg_we),
      .agg_addr(agg_addr),
      .agg_wdata(agg_wdata),
      .agg_rdata(agg_rdata),
      .mrt_en(mrt_en),
      .mrt_we(mrt_we),
      .mrt_addr(mrt_addr),
      .mrt_wdata(mrt_wdata),
      .mrt_rdata(mrt_rdata),
      .mrt_rd_stamp(mrt_rd_stamp),
      .mrt_rd_live_mask(mrt_rd_live_mask),
      .mrt_rd_clear(mrt_rd_clear),
      .occ_valid(occ_valid),
      .occ_ready(occ_ready),
      .occ(occ),
      .best_bid(best_bid),
      .best_ask(best_ask),
      .best_busy(best_busy),
      .search_valid(search_valid),
      .search_req(search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp(search_resp),
      .instr_empty(instr_empty)
  );

  localparam longint unsigned WatchdogCycles = 2_000_000;

  `include "amp_store_tb_common.svh"

  // ---------------------------------------------------------------------------
  // OCCUPANCY MODEL
  // ---------------------------------------------------------------------------
  bit          occupied          [NumInstruments]                                 [2] [NumLevels];
  int unsigned side_count        [NumInstruments]                                 [2];
  best_t       model_best        [NumInstruments]                                 [2];
  longint      last_accept       [NumInstruments];
  int unsigned max_settle = 0;
  int unsigned occ_accepts = 0;
  int unsigned best_clears = 0;
  int unsigned search_checks = 0;
  int unsigned found_checks = 0;
  int unsigned flag_checks = 0;
  int unsigned mrt_clear_checks  [             2] = '{0, 0};  // by expected value

  function automatic void model_reset();
    for (int unsigned i = 0; i < NumInstruments; i++) begin
      for (int unsigned s = 0; s < 2; s++) begin
        for (int unsigned l = 0; l < NumLevels; l++) occupied[i][s][l] = 1'b0;
        side_count[i][s] = 0;
        model_best[i][s] = '0;
      end
      last_accept[i] = -100;
    end
  endfunction

  function automatic best_t scan_best(int unsigned i, int unsigned s);
    if (s == 0) begin
      for (int l = NumLevels - 1; l >= 0; l--) begin
        if (occupied[i][s][l]) return '{valid: 1'b1, level: level_t'(l)};
      end
    end else begin
      for (int l = 0; l < NumLevels; l++) begin
        if (occupied[i][s][l]) return '{valid: 1'b1, level: level_t'(l)};
      end
    end
    return '0;
  endfunction

  // next occupied level strictly behind from: lower for bids, higher for asks
  function automatic level_search_resp_t model_search(level_search_req_t req);
    level_search_resp_t resp;
    int unsigned i = req.instrument;
    int unsigned s = req.side;
    resp = '0;
    if (s == 0) begin
      for (int l = int'(req.from_level) - 1; l >= 0; l--) begin
        if (occupied[i][s][l]) begin
          resp = '{found: 1'b1, level: level_t'(l)};
          break;
        end
      end
    end else begin
      for (int l = int'(req.from_level) + 1; l < NumLevels; l++) begin
        if (occupied[i][s][l]) begin
          resp = '{found: 1'b1, level: level_t'(l)};
          break;
        end
      end
    end
    return resp;
  endfunction

  function automatic void model_apply(occ_req_t req);
    int unsigned i = req.instrument;
    int unsigned s = req.side;
    int unsigned l = req.level;
    if (req.op == OCC_SET) begin
      if (occupied[i][s][l]) fail("test sets an occupied level");
      occupied[i][s][l] = 1'b1;
      side_count[i][s]++;
    end else begin
      if (!occupied[i][s][l]) fail("test clears an empty level");
      if (model_best[i][s].valid && model_best[i][s].level == level_t'(l)) best_clears++;
      occupied[i][s][l] = 1'b0;
      side_count[i][s]--;
    end
    model_best[i][s] = scan_best(i, s);
    last_accept[i]   = cycle;
    occ_accepts++;
  endfunction

  // ---------------------------------------------------------------------------
  // LEVEL RAM MODEL
  // ---------------------------------------------------------------------------
  level_ptr_t ptr_model[int unsigned];
  agg_qty_t   agg_model[int unsigned];
  level_mrt_t mrt_model[int unsigned];

  typedef struct {
    bit          check_data;
    level_ptr_t  data;
    bit          occupied;
    int unsigned addr;
  } ptr_expect_t;

  ptr_expect_t        ptr_expect_q         [2];
  bit                 ptr_expect_valid_q   [2];
  bit                 agg_expect_valid_q   [2];
  agg_qty_t           agg_expect_q         [2];
  bit                 mrt_expect_valid_q   [2];
  level_mrt_t         mrt_expect_q         [2];
  bit                 mrt_clear_expect_q;
  bit                 search_expect_valid_q[3];
  level_search_resp_t search_expect_q      [3];
  level_search_req_t  search_req_q         [3];

  // no order of the record entered a bucket that the mask still counts as young
  function automatic bit model_mrt_clear(level_mrt_t record, bucket_stamp_t now,
                                         logic [MrtBuckets-1:0] mask);
    int unsigned age = 32'(bucket_stamp_t'(now - record.stamp));
    for (int unsigned k = 0; k < MrtBuckets; k++) begin
      if (record.bitmap[k] && k + age < MrtBuckets && mask[k+age]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void pipes_reset();
    for (int k = 0; k < 2; k++) begin
      ptr_expect_valid_q[k] = 0;
      agg_expect_valid_q[k] = 0;
      mrt_expect_valid_q[k] = 0;
    end
    for (int k = 0; k < 3; k++) search_expect_valid_q[k] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------

  function automatic void check_outputs();
    // reads issued two cycles ago
    if (ptr_expect_valid_q[1]) begin
      flag_checks++;
      if (ptr_rd_occupied != ptr_expect_q[1].occupied) begin
        fail($sformatf(
             "occupied flag of level address %0h is %0b, expected %0b",
             ptr_expect_q[1].addr,
             ptr_rd_occupied,
             ptr_expect_q[1].occupied
             ));
      end
      if (ptr_expect_q[1].check_data && ptr_rdata != ptr_expect_q[1].data) begin
        fail($sformatf("pointer record %0h mismatch", ptr_expect_q[1].addr));
      end
    end
    if (agg_expect_valid_q[1] && agg_rdata != agg_expect_q[1]) fail("aggregate mismatch");
    if (mrt_expect_valid_q[1] && mrt_rdata != mrt_expect_q[1]) fail("MRT record mismatch");
    if (mrt_expect_valid_q[1]) begin
      mrt_clear_checks[mrt_clear_expect_q]++;
      if (mrt_rd_clear != mrt_clear_expect_q) begin
        fail($sformatf(
             "MRT clear flag %0b of record %p, expected %0b",
             mrt_rd_clear,
             mrt_expect_q[1],
             mrt_clear_expect_q
             ));
      end
    end

    // searches issued three cycles ago
    if (search_resp_valid != search_expect_valid_q[2]) begin
      fail($sformatf(
           "search_resp_valid %0b, expected %0b", search_resp_valid, search_expect_valid_q[2]));
    end else if (search_resp_valid) begin
      search_checks++;
      if (search_expect_q[2].found) found_checks++;
      if (search_resp.found != search_expect_q[2].found ||
          (search_resp.found && search_resp.level != search_expect_q[2].level)) begin
        fail($sformatf(
             "search %p gave %p, expected %p", search_req_q[2], search_resp, search_expect_q[2]));
      end
    end

    // best prices and empty flags of settled instruments
    for (int unsigned i = 0; i < NumInstruments; i++) begin
      longint age = cycle - last_accept[i];
      if (!best_busy[i]) begin
        if (best_bid[i] != model_best[i][0] || best_ask[i] != model_best[i][1]) begin
          fail($sformatf(
               "instrument %0d best bid %p ask %p, expected %p %p, %0d cycles after",
               i,
               best_bid[i],
               best_ask[i],
               model_best[i][0],
               model_best[i][1],
               age
               ));
        end
      end
      if (age >= BestSettle && best_busy[i]) begin
        fail($sformatf("instrument %0d busy %0d cycles after its last set or clear", i, age));
      end
      if (age >= EmptySettle &&
          instr_empty[i] != (side_count[i][0] == 0 && side_count[i][1] == 0)) begin
        fail($sformatf("instr_empty[%0d] is %0b", i, instr_empty[i]));
      end
    end
  endfunction

  // settle time seen: the first cycle after acceptance with best_busy low
  longint settle_start[NumInstruments];

  function automatic void record_settle();
    for (int unsigned i = 0; i < NumInstruments; i++) begin
      if (settle_start[i] >= 0 && !best_busy[i] && cycle > settle_start[i]) begin
        if (cycle - settle_start[i] > max_settle) max_settle = cycle - settle_start[i];
        settle_start[i] = -1;
      end
    end
  endfunction

  function automatic void sample_inputs();
    // shift the expectation pipes
    ptr_expect_valid_q[1] = ptr_expect_valid_q[0];
    ptr_expect_q[1] = ptr_expect_q[0];
    agg_expect_valid_q[1] = agg_expect_valid_q[0];
    agg_expect_q[1] = agg_expect_q[0];
    mrt_expect_valid_q[1] = mrt_expect_valid_q[0];
    mrt_expect_q[1] = mrt_expect_q[0];
    mrt_clear_expect_q = model_mrt_clear(mrt_expect_q[0], mrt_rd_stamp, mrt_rd_live_mask);
    for (int k = 2; k > 0; k--) begin
      search_expect_valid_q[k] = search_expect_valid_q[k-1];
      search_expect_q[k] = search_expect_q[k-1];
      search_req_q[k] = search_req_q[k-1];
    end

    // reads of this cycle see every set and clear accepted before it
    ptr_expect_valid_q[0] = ptr_en && !ptr_we;
    if (ptr_en && !ptr_we) begin
      ptr_expect_q[0].addr = ptr_addr;
      ptr_expect_q[0].occupied = occupied[ptr_addr[$bits(level_addr_t)-1:LevelWidth+1]][
          ptr_addr[LevelWidth]][ptr_addr[LevelWidth-1:0]];
      ptr_expect_q[0].check_data = ptr_model.exists(ptr_addr);
      if (ptr_model.exists(ptr_addr)) ptr_expect_q[0].data = ptr_model[ptr_addr];
    end
    if (ptr_en && ptr_we) ptr_model[ptr_addr] = ptr_wdata;
    agg_expect_valid_q[0] = agg_en && !agg_we && agg_model.exists(agg_addr);
    if (agg_expect_valid_q[0]) agg_expect_q[0] = agg_model[agg_addr];
    if (agg_en && agg_we) agg_model[agg_addr] = agg_wdata;
    mrt_expect_valid_q[0] = mrt_en && !mrt_we && mrt_model.exists(mrt_addr);
    if (mrt_expect_valid_q[0]) mrt_expect_q[0] = mrt_model[mrt_addr];
    if (mrt_en && mrt_we) mrt_model[mrt_addr] = mrt_wdata;

    search_expect_valid_q[0] = search_valid;
    search_req_q[0] = search_req;
    if (search_valid) search_expect_q[0] = model_search(search_req);

    if (occ_valid && occ_ready) begin
      model_apply(occ);
      settle_start[occ.instrument] = cycle;
    end
  endfunction

  bit occ_taken = 1'b0;  // handshake of the cycle just ended, for the stimulus

  always @(posedge clk) begin
    cycle++;
    occ_taken = occ_valid && occ_ready;
    if (!in_reset) begin
      check_outputs();
      record_settle();
      sample_inputs();
    end
    monitor_count++;
  end


  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  int unsigned hot_instruments[$];
  occ_req_t    occ_script_q[$];

  function automatic level_t interesting_level();
    int unsigned pick = random_below(8);
    int unsigned word_bits = (NumLevels < 32) ? NumLevels : 32;
    int unsigned base = random_below(NumLevels / word_bits) * word_bits;
    case (pick)
      0: return level_t'(base);
      1: return level_t'(base + word_bits - 1);
      2: return '0;
      3: return level_t'(NumLevels - 1);
      default: return level_t'(random_below(NumLevels));
    endcase
  endfunction

  // a set of an empty level or a clear of an occupied one, often the best
  function automatic occ_req_t random_occ();
    occ_req_t req;
    int unsigned i = hot_instruments[random_below(hot_instruments.size())];
    int unsigned s = random_below(2);
    bit clear_side = side_count[i][s] != 0 && (chance(45) || side_count[i][s] > NumLevels / 4);
    req = '0;
    req.instrument = instr_t'(i);
    req.side = 1'(s);
    if (clear_side) begin
      req.op = OCC_CLEAR;
      if (chance(50)) begin
        req.level = model_best[i][s].level;
      end else begin
        int unsigned l = random_below(NumLevels);
        while (!occupied[i][s][l]) l = (l + 1) % NumLevels;
        req.level = level_t'(l);
      end
    end else begin
      int unsigned l = interesting_level();
      req.op = OCC_SET;
      while (occupied[i][s][l]) l = (l + 1) % NumLevels;
      req.level = level_t'(l);
    end
    return req;
  endfunction

  function automatic level_addr_t random_level_addr();
    int unsigned i = hot_instruments[random_below(hot_instruments.size())];
    return {instr_t'(i), 1'($urandom), interesting_level()};
  endfunction

  function automatic void drive(int unsigned occ_percent, int unsigned read_percent,
                                int unsigned search_percent, int unsigned write_percent);
    if (occ_taken) occ_valid <= 1'b0;
    if (!occ_valid || occ_taken) begin
      if (occ_script_q.size() != 0) begin
        occ_valid <= 1'b1;
        occ <= occ_script_q.pop_front();
      end else if (chance(occ_percent)) begin
        occ_valid <= 1'b1;
        occ <= random_occ();
      end
    end
    ptr_en <= chance(read_percent) || chance(write_percent);
    ptr_we <= chance(write_percent);
    ptr_addr <= random_level_addr();
    ptr_wdata <= level_ptr_t'(random_bits());
    agg_en <= chance(read_percent) || chance(write_percent);
    agg_we <= chance(write_percent);
    agg_addr <= random_level_addr();
    agg_wdata <= agg_qty_t'(random_bits());
    mrt_en <= chance(read_percent) || chance(write_percent);
    mrt_we <= chance(write_percent);
    mrt_addr <= random_level_addr();
    mrt_wdata <= level_mrt_t'(random_bits());
    mrt_rd_stamp <= bucket_stamp_t'($urandom);
    if (mrt_expect_valid_q[0] && chance(80)) begin
      mrt_rd_stamp <= mrt_expect_q[0].stamp + bucket_stamp_t'(random_below(MrtBuckets + 2));
    end
    mrt_rd_live_mask <= MrtBuckets'((17'd1 << random_below(MrtBuckets + 1)) - 17'd1);
    search_valid <= chance(search_percent);
    search_req <= '{
        instrument: instr_t'(hot_instruments[random_below(hot_instruments.size())]),
        side: 1'($urandom),
        from_level: interesting_level()
    };
  endfunction

  task automatic run(int unsigned cycles, int unsigned occ_percent, int unsigned read_percent,
                     int unsigned search_percent, int unsigned write_percent);
    repeat (cycles) begin
      step();
      drive(occ_percent, read_percent, search_percent, write_percent);
    end
  endtask

  task automatic quiet(int unsigned cycles);
    repeat (cycles) begin
      step();
      if (occ_taken) occ_valid <= 1'b0;
      ptr_en <= 1'b0;
      agg_en <= 1'b0;
      mrt_en <= 1'b0;
      search_valid <= 1'b0;
    end
    while (occ_valid && !occ_taken) step();
    occ_valid <= 1'b0;
    repeat (4) step();
  endtask

  // every level of one side read and searched
  task automatic sweep_side(int unsigned i, int unsigned s);
    for (int unsigned l = 0; l < NumLevels; l++) begin
      step();
      if (occ_taken) occ_valid <= 1'b0;
      ptr_en <= 1'b1;
      ptr_we <= 1'b0;
      ptr_addr <= {instr_t'(i), 1'(s), level_t'(l)};
      search_valid <= 1'b1;
      search_req <= '{instrument: instr_t'(i), side: 1'(s), from_level: level_t'(l)};
    end
    step();
    ptr_en <= 1'b0;
    search_valid <= 1'b0;
    repeat (4) step();
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (3) step();
    model_reset();
    pipes_reset();
    ptr_model.delete();
    agg_model.delete();
    mrt_model.delete();
    occ_script_q.delete();
    foreach (settle_start[i]) settle_start[i] = -1;
    rst_n <= 1'b1;
    in_reset = 1'b0;
    // every port is used in the first cycle after reset
    occ_valid <= 1'b1;
    occ <= '{op: OCC_SET, instrument: instr_t'(hot_instruments[0]), side: 1'b0, level: '0};
    ptr_en <= 1'b1;
    ptr_we <= 1'b0;
    ptr_addr <= {instr_t'(hot_instruments[0]), 1'b0, level_t'(0)};
    search_valid <= 1'b1;
    search_req <= '{instrument: instr_t'(hot_instruments[0]), side: 1'b1, from_level: '0};
    step();
    if (occ_taken) occ_valid <= 1'b0;
    ptr_en <= 1'b0;
    search_valid <= 1'b0;
  endtask

  task automatic test_reset_state();
    $display("reset: occupancy reads as zero over random RAM contents");
    foreach (hot_instruments[k]) begin
      sweep_side(hot_instruments[k], 0);
      sweep_side(hot_instruments[k], 1);
    end
  endtask

  task automatic test_directed();
    int unsigned i = hot_instruments[0];
    int unsigned word_bits = (NumLevels < 32) ? NumLevels : 32;
    int unsigned levels[$];
    int unsigned target;
    $display("directed: word boundaries and best-level clears");
    quiet(4);
    // a ladder of levels on each side around every word boundary
    for (int unsigned base = 0; base < NumLevels; base += word_bits) begin
      levels.push_back(base);
      levels.push_back(base + word_bits - 1);
    end
    levels.push_back(NumLevels / 2 + 1);
    for (int unsigned s = 0; s < 2; s++) begin
      foreach (levels[k]) begin
        if (!occupied[i][s][levels[k]] && !pending_set(i, s, levels[k])) begin
          occ_script_q.push_back('{op: OCC_SET, instrument: instr_t'(i), side: 1'(s),
                                 level: level_t'(levels[k])});
        end
      end
    end
    target = occ_accepts + occ_script_q.size();
    while (occ_accepts < target) run(1, 0, 30, 30, 0);
    quiet(4);
    sweep_side(i, 0);
    sweep_side(i, 1);

    // clear the best of each side back to back until the side is empty
    for (int unsigned s = 0; s < 2; s++) begin
      while (side_count[i][s] != 0) begin
        int unsigned target = occ_accepts + 1;
        occ_script_q.push_back('{op: OCC_CLEAR, instrument: instr_t'(i), side: 1'(s),
                               level: model_best[i][s].level});
        while (occ_accepts < target) run(1, 0, 50, 50, 0);
      end
    end
    quiet(4);
    sweep_side(i, 0);
    sweep_side(i, 1);

    // a replace that moves the only order: clear then set on one instrument at once
    occ_script_q.push_back('{op: OCC_SET, instrument: instr_t'(i), side: 1'b0, level: '0});
    occ_script_q.push_back('{op: OCC_CLEAR, instrument: instr_t'(i), side: 1'b0, level: '0});
    occ_script_q.push_back('{op: OCC_SET, instrument: instr_t'(i), side: 1'b0,
                           level: level_t'(NumLevels - 1)});
    occ_script_q.push_back('{op: OCC_CLEAR, instrument: instr_t'(i), side: 1'b0,
                           level: level_t'(NumLevels - 1)});
    occ_script_q.push_back('{op: OCC_SET, instrument: instr_t'(i), side: 1'b0,
                           level: level_t'(word_bits)});
    target = occ_accepts + occ_script_q.size();
    while (occ_accepts < target) run(1, 0, 50, 50, 0);
    quiet(4);
  endtask

  function automatic bit pending_set(int unsigned i, int unsigned s, int unsigned l);
    foreach (occ_script_q[k]) begin
      if (occ_script_q[k].instrument == instr_t'(i) && occ_script_q[k].side == 1'(s) &&
          occ_script_q[k].level == level_t'(l))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // HAZARDS
  // ---------------------------------------------------------------------------
  instr_t hazard_other;  // instrument searched beside the one under change

  function automatic level_t word_level(int unsigned word, int unsigned position);
    int unsigned word_bits = (NumLevels < 32) ? NumLevels : 32;
    return level_t'(word * word_bits + position);
  endfunction

  function automatic void push_occ(occ_op_e op, instr_t instrument, logic side, level_t level);
    occ_script_q.push_back('{op: op, instrument: instrument, side: side, level: level});
  endfunction

  // A search and a flag read leave in every cycle, so each lands at another
  // distance from the sets and clears around it.
  task automatic run_script();
    int unsigned target = occ_accepts + occ_script_q.size();
    int unsigned turn = 0;
    occ_req_t    current = occ;
    while (occ_accepts < target) begin
      if (occ_taken) occ_valid <= 1'b0;
      if ((!occ_valid || occ_taken) && occ_script_q.size() != 0) begin
        current = occ_script_q[0];
        occ_valid <= 1'b1;
        occ <= occ_script_q.pop_front();
      end
      ptr_en <= 1'b1;
      ptr_we <= 1'b0;
      ptr_addr <= {current.instrument, current.side, current.level};
      search_valid <= 1'b1;
      unique case (turn % 3)
        0: begin
          search_req <= '{
              instrument: current.instrument,
              side: current.side,
              from_level: current.side ? level_t'(0) : level_t'(NumLevels - 1)
          };
        end
        1: begin
          search_req <= '{
              instrument: current.instrument,
              side: current.side,
              from_level: current.level
          };
        end
        default: begin
          search_req <= '{
              instrument: hazard_other,
              side: current.side,
              from_level: current.side ? level_t'(0) : level_t'(NumLevels - 1)
          };
        end
      endcase
      turn++;
      step();
    end
    occ_valid <= 1'b0;
    quiet(4);
  endtask

  task automatic test_hazards();
    instr_t first = instr_t'(hot_instruments[0]);
    instr_t second = instr_t'(hot_instruments[1]);
    $display("hazards: forwarding around the acceptance cycle");
    hazard_other = second;

    // first request after reset and same-word writes back to back
    apply_reset();
    push_occ(OCC_SET, first, 1'b0, word_level(0, 1));
    push_occ(OCC_SET, first, 1'b0, word_level(0, 2));
    push_occ(OCC_CLEAR, first, 1'b0, word_level(0, 1));
    push_occ(OCC_SET, first, 1'b0, word_level(0, 1));
    push_occ(OCC_CLEAR, first, 1'b0, word_level(0, 2));
    push_occ(OCC_CLEAR, first, 1'b0, word_level(0, 1));
    push_occ(OCC_CLEAR, first, 1'b0, word_level(0, 0));
    run_script();

    // summary bit set by the write of the acceptance cycle, then a best clear
    push_occ(OCC_SET, first, 1'b0, word_level(3, 5));
    push_occ(OCC_SET, first, 1'b0, word_level(1, 7));
    push_occ(OCC_CLEAR, first, 1'b0, word_level(3, 5));
    run_script();

    // summary bit cleared by the write of the acceptance cycle, then a best clear
    push_occ(OCC_SET, first, 1'b0, word_level(0, 3));
    push_occ(OCC_SET, first, 1'b0, word_level(3, 9));
    run_script();
    push_occ(OCC_CLEAR, first, 1'b0, word_level(1, 7));
    push_occ(OCC_CLEAR, first, 1'b0, word_level(3, 9));
    run_script();

    // best written in the acceptance cycle, same instrument and side
    push_occ(OCC_SET, first, 1'b0, word_level(2, 0));
    push_occ(OCC_SET, first, 1'b0, word_level(1, 0));
    run_script();

    // best written in the acceptance cycle for another instrument or side
    push_occ(OCC_SET, second, 1'b0, word_level(0, 4));
    push_occ(OCC_SET, first, 1'b1, word_level(0, 30));
    run_script();
    push_occ(OCC_SET, first, 1'b0, word_level(3, 0));
    push_occ(OCC_SET, second, 1'b0, word_level(0, 5));
    push_occ(OCC_SET, first, 1'b0, word_level(3, 1));
    push_occ(OCC_SET, first, 1'b1, word_level(1, 0));
    run_script();

    // same word index written for another instrument or side in the acceptance cycle
    push_occ(OCC_SET, first, 1'b0, word_level(0, 10));
    push_occ(OCC_SET, second, 1'b0, word_level(0, 11));
    push_occ(OCC_SET, first, 1'b1, word_level(0, 12));
    push_occ(OCC_SET, first, 1'b0, word_level(0, 13));
    run_script();

    // acceptance in the cycle the best search of a cleared best level writes
    push_occ(OCC_CLEAR, first, 1'b0, word_level(3, 0));
    run_script();
    push_occ(OCC_CLEAR, first, 1'b0, word_level(3, 1));
    push_occ(OCC_SET, first, 1'b0, word_level(2, 9));
    run_script();

    // the same on the ask side, against the other instrument
    hazard_other = first;
    push_occ(OCC_SET, second, 1'b1, word_level(2, 6));
    push_occ(OCC_SET, second, 1'b1, word_level(0, 8));
    push_occ(OCC_SET, second, 1'b1, word_level(0, 9));
    push_occ(OCC_CLEAR, second, 1'b1, word_level(0, 8));
    push_occ(OCC_SET, second, 1'b1, word_level(1, 2));
    push_occ(OCC_CLEAR, second, 1'b1, word_level(0, 9));
    push_occ(OCC_SET, second, 1'b1, word_level(1, 1));
    run_script();
    sweep_side(first, 0);
    sweep_side(first, 1);
    sweep_side(second, 0);
    sweep_side(second, 1);
  endtask

  task automatic test_random(int unsigned rounds);
    $display("random: sets, clears, reads and searches at once");
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned occ_rate = (round % 4 == 0) ? 100 : 50;
      run(1000, occ_rate, 40, 40, 20);
      quiet(4);
      sweep_side(hot_instruments[random_below(hot_instruments.size())], random_below(2));
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    hot_instruments.push_back(0);
    if (NumInstruments > 1) begin
      hot_instruments.push_back(NumInstruments - 1);
      hot_instruments.push_back(1);
      hot_instruments.push_back(random_below(NumInstruments));
    end
    model_reset();
    apply_reset();
    test_reset_state();
    if (test_name == "all" || test_name == "directed") test_directed();
    if (test_name == "all" || test_name == "random") test_random(40);
    if (test_name == "hazards") test_hazards();
    if (test_name == "all" || test_name == "reset") begin
      $display("reset: in the middle of traffic");
      run(300, 100, 40, 40, 20);
      apply_reset();
      test_random(3);
      apply_reset();
      test_reset_state();
    end
    $display("occ requests %0d (best clears %0d), searches %0d (found %0d), flags %0d",
             occ_accepts, best_clears, search_checks, found_checks, flag_checks);
    $display("best prices final at most %0d cycles after acceptance", max_settle);
    $display("MRT clear flags %0d set, %0d clear", mrt_clear_checks[1], mrt_clear_checks[0]);
    if (max_settle > BestSettle) fail($sformatf("best prices took %0d cycles", max_settle));
    finish_test();
  end

endmodule
