// Testbench of the uncross price scan against a brute-force model of every candidate level.
`timescale 1ns / 1ps
module amp_auction_scan_tb;
  import amp_pkg::*;

  localparam realtime ClockPeriod = 2.5ns;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned LevelDepth = 2 ** $bits(level_addr_t);

  logic clk;

  `include "amp_front_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        rst_n;
  logic        start;
  instr_t      instrument;
  best_t       best_bid;
  best_t       best_ask;
  price_t      band_low;
  price_t      tick;
  price_t      ref_price;
  logic        busy;
  logic        done;
  logic        crossed;
  level_t      uncross_level;
  price_t      uncross_price;
  agg_qty_t    volume;
  logic        agg_rd_en;
  level_addr_t agg_rd_addr;
  agg_qty_t    agg_rdata;
  logic        agg_rd_occupied;

  amp_auction #(
      .ReadLatency(ReadLatency)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .instrument(instrument),
      .best_bid(best_bid),
      .best_ask(best_ask),
      .band_low(band_low),
      .tick(tick),
      .ref_price(ref_price),
      .busy(busy),
      .done(done),
      .crossed(crossed),
      .uncross_level(uncross_level),
      .uncross_price(uncross_price),
      .volume(volume),
      .agg_rd_en(agg_rd_en),
      .agg_rd_addr(agg_rd_addr),
      .agg_rdata(agg_rdata),
      .agg_rd_occupied(agg_rd_occupied)
  );

  // ---------------------------------------------------------------------------
  // AGGREGATE RAM
  // ---------------------------------------------------------------------------
  // Empty levels keep a stale aggregate, as the ladder leaves them.
  agg_qty_t    book_agg      [ LevelDepth];
  bit          book_occupied [ LevelDepth];
  agg_qty_t    read_data_q   [ReadLatency];
  bit          read_occ_q    [ReadLatency];
  int unsigned reads_outside;
  int unsigned reads_total;
  level_t      range_low;
  level_t      range_high;

  always @(posedge clk) begin
    read_data_q[0] <= agg_rd_en ? book_agg[agg_rd_addr] : 'x;
    read_occ_q[0]  <= agg_rd_en ? book_occupied[agg_rd_addr] : 1'b0;
    for (int k = 1; k < ReadLatency; k++) begin
      read_data_q[k] <= read_data_q[k-1];
      read_occ_q[k]  <= read_occ_q[k-1];
    end
    if (rst_n && agg_rd_en) begin
      reads_total++;
      if (level_t'(agg_rd_addr) < range_low || level_t'(agg_rd_addr) > range_high ||
          instr_t'(agg_rd_addr >> (LevelWidth + 1)) != instrument) begin
        reads_outside++;
      end
    end
  end

  assign agg_rdata       = read_data_q[ReadLatency-1];
  assign agg_rd_occupied = read_occ_q[ReadLatency-1];

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  typedef enum int {
    RULE_VOLUME,
    RULE_IMBALANCE,
    RULE_DISTANCE,
    RULE_PRICE
  } rule_e;

  typedef struct {
    bit       crossed;
    int       level;
    longint   price;
    agg_qty_t volume;
    rule_e    rule;
  } outcome_t;

  `include "amp_auction_scan_cover.svh"

  function automatic agg_qty_t level_qty(input int side, input int level);
    level_addr_t address = {instrument, side[0], level_t'(level)};
    return book_occupied[address] ? book_agg[address] : '0;
  endfunction

  function automatic outcome_t model_scan();
    outcome_t result;
    int       low = best_ask.level;
    int       high = best_bid.level;
    agg_qty_t bid_sum               [NumLevels];
    agg_qty_t ask_sum               [NumLevels];
    agg_qty_t best_volume;
    agg_qty_t best_imbalance;
    longint   best_distance;
    int       finalists             [        $];
    int       narrowed              [        $];
    result = '{crossed: 1'b0, level: 0, price: 0, volume: '0, rule: RULE_VOLUME};
    result.crossed = best_bid.valid && best_ask.valid && high >= low;
    if (!result.crossed) return result;
    for (int level = low; level <= high; level++) begin
      ask_sum[level] = level_qty(1, level) + (level > low ? ask_sum[level-1] : '0);
    end
    for (int level = high; level >= low; level--) begin
      bid_sum[level] = level_qty(0, level) + (level < high ? bid_sum[level+1] : '0);
    end
    best_volume = '0;
    for (int level = low; level <= high; level++) begin
      agg_qty_t level_volume = bid_sum[level] < ask_sum[level] ? bid_sum[level] : ask_sum[level];
      if (level_volume > best_volume) begin
        best_volume = level_volume;
        finalists.delete();
      end
      if (level_volume == best_volume) finalists.push_back(level);
    end
    result.rule = RULE_VOLUME;
    if (finalists.size() > 1) begin
      result.rule = RULE_IMBALANCE;
      best_imbalance = '1;
      foreach (finalists[k]) begin
        int level = finalists[k];
        agg_qty_t gap = bid_sum[level] > ask_sum[level] ? bid_sum[level] - ask_sum[level]
                                                        : ask_sum[level] - bid_sum[level];
        if (gap < best_imbalance) begin
          best_imbalance = gap;
          narrowed.delete();
        end
        if (gap == best_imbalance) narrowed.push_back(level);
      end
      finalists = narrowed;
    end
    if (finalists.size() > 1) begin
      result.rule   = RULE_DISTANCE;
      best_distance = -1;
      narrowed.delete();
      foreach (finalists[k]) begin
        longint price = longint'(band_low) + longint'(finalists[k]) * longint'(tick);
        longint distance = price > longint'(ref_price) ? price - longint'(ref_price)
                                                        : longint'(ref_price) - price;
        if (best_distance < 0 || distance < best_distance) begin
          best_distance = distance;
          narrowed.delete();
        end
        if (distance == best_distance) narrowed.push_back(finalists[k]);
      end
      finalists = narrowed;
    end
    if (finalists.size() > 1) result.rule = RULE_PRICE;
    result.level  = finalists.min() [0];
    result.price  = longint'(band_low) + longint'(result.level) * longint'(tick);
    result.volume = best_volume;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // BOOKS
  // ---------------------------------------------------------------------------
  // Quantities come from a small set when ties are wanted.
  function automatic agg_qty_t random_qty(input bit little);
    if (little) return agg_qty_t'($urandom_range(1, 4));
    case ($urandom_range(
        3
    ))
      0: return agg_qty_t'($urandom_range(1, 100));
      1: return agg_qty_t'({$urandom(), $urandom()} >> 20);
      2: return agg_qty_t'(32'hFFFF_FFFF) * $urandom_range(1, 64);
      default: return agg_qty_t'($urandom());
    endcase
  endfunction

  // Fills the instrument's levels: bids up to high, asks from low, stale junk elsewhere.
  task automatic make_book(input int low, input int high, input int fill_percent, input bit little);
    for (int level = 0; level < NumLevels; level++) begin
      for (int side = 0; side < 2; side++) begin
        level_addr_t address = {instrument, side[0], level_t'(level)};
        bit in_side = side == 0 ? level <= high : level >= low;
        book_agg[address] = agg_qty_t'({$urandom(), $urandom()});
        book_occupied[address] = in_side && $urandom_range(99) < fill_percent;
        if (book_occupied[address]) book_agg[address] = random_qty(little);
      end
    end
    book_occupied[{instrument, 1'b0, level_t'(high)}] = 1'b1;
    book_agg[{instrument, 1'b0, level_t'(high)}] = random_qty(little);
    book_occupied[{instrument, 1'b1, level_t'(low)}] = 1'b1;
    book_agg[{instrument, 1'b1, level_t'(low)}] = random_qty(little);
  endtask

  task automatic random_settings();
    instrument = instr_t'($urandom_range(NumInstruments - 1));
    tick = price_t'($urandom_range(1, 3) == 1 ? $urandom_range(1, 1 << 20) : $urandom_range(1, 9));
    band_low = price_t'(-$urandom_range(0, 1 << 30));
    ref_price = price_t'(longint'(band_low) + longint'($urandom_range(0, NumLevels - 1)) *
                         longint'(tick) + longint'($urandom_range(0, 2)) - 1);
    if ($urandom_range(9) == 0) ref_price = price_t'($urandom());
  endtask

  // ---------------------------------------------------------------------------
  // RUN ONE SCAN
  // ---------------------------------------------------------------------------
  int unsigned rule_count[4];
  int unsigned scans;

  task automatic run_scan(input bit valid_bid, input bit valid_ask, input int low, input int high,
                          output int unsigned cycles);
    outcome_t        expected;
    longint unsigned started;
    best_bid   = '{valid: valid_bid, level: level_t'(high)};
    best_ask   = '{valid: valid_ask, level: level_t'(low)};
    range_low  = level_t'(low);
    range_high = level_t'(high);
    expected   = model_scan();
    @(negedge clk);
    start   = 1'b1;
    started = cycle;
    @(negedge clk);
    start = 1'b0;
    best_bid = '{valid: $urandom_range(1), level: level_t'($urandom())};
    best_ask = '{valid: $urandom_range(1), level: level_t'($urandom())};
    while (!done) @(negedge clk);
    cycles = 32'(cycle - started);
    scans++;
    if (crossed !== expected.crossed) begin
      fail($sformatf("crossed %b, model %b", crossed, expected.crossed));
    end else if (expected.crossed) begin
      rule_count[expected.rule]++;
      uncross_rule.sample(expected.rule);
      if (uncross_level !== level_t'(expected.level) || volume !== expected.volume ||
          uncross_price !== price_t'(expected.price)) begin
        fail($sformatf(
             "scan %0d..%0d: level %0d volume %0d price %0d, model %0d %0d %0d (%s)",
             low,
             high,
             uncross_level,
             volume,
             uncross_price,
             expected.level,
             expected.volume,
             expected.price,
             expected.rule.name()
             ));
      end
    end else if (volume !== '0) begin
      fail("volume without a cross");
    end
    @(negedge clk);
    if (busy) fail("busy after done");
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_narrow();
    int unsigned cycles;
    for (int round = 0; round < 300; round++) begin
      int width = $urandom_range(1, 8);
      int low = $urandom_range(0, NumLevels - width);
      random_settings();
      make_book(low, low + width - 1, $urandom_range(30, 100), $urandom_range(1));
      run_scan(1'b1, 1'b1, low, low + width - 1, cycles);
      if (cycles != 2 * width + ReadLatency + 10) begin
        fail($sformatf("%0d levels took %0d cycles", width, cycles));
      end
    end
  endtask

  task automatic test_wide();
    int unsigned cycles;
    for (int round = 0; round < 6; round++) begin
      random_settings();
      make_book(0, NumLevels - 1, round == 0 ? 100 : $urandom_range(5, 100), round[0]);
      run_scan(1'b1, 1'b1, 0, NumLevels - 1, cycles);
    end
    $display("MEASURE auction_scan_cycles_512 %0d", cycles);
    for (int width = 1; width <= NumLevels; width *= 8) begin
      random_settings();
      make_book(0, width - 1, 50, 1'b0);
      run_scan(1'b1, 1'b1, 0, width - 1, cycles);
      $display("MEASURE auction_scan_cycles_%0d %0d", width, cycles);
    end
  endtask

  // Small books with small quantities until each rule has decided cases on its own.
  task automatic test_rules();
    int unsigned cycles;
    int round = 0;
    while ((rule_count[RULE_VOLUME] < 30 || rule_count[RULE_IMBALANCE] < 30 ||
            rule_count[RULE_DISTANCE] < 30 || rule_count[RULE_PRICE] < 30) && round < 20000) begin
      int width = $urandom_range(1, 6);
      int low = $urandom_range(0, NumLevels - width);
      random_settings();
      tick = price_t'($urandom_range(1, 3));
      if ($urandom_range(1)) begin
        // reference halfway between two levels
        tick = 2;
        ref_price =
            price_t'(longint'(band_low) + 2 * longint'($urandom_range(low, low + width - 1)) + 1);
      end
      make_book(low, low + width - 1, $urandom_range(20, 100), 1'b1);
      run_scan(1'b1, 1'b1, low, low + width - 1, cycles);
      round++;
    end
    foreach (rule_count[index]) begin
      rule_e rule = rule_e'(index);
      $display("rule %s decided %0d scans", rule.name(), rule_count[index]);
      if (rule_count[index] < 30) fail($sformatf("rule %s decided too few scans", rule.name()));
    end
  endtask

  task automatic test_empty();
    int unsigned cycles;
    for (int round = 0; round < 100; round++) begin
      int low = $urandom_range(0, NumLevels - 1);
      int high = $urandom_range(0, NumLevels - 1);
      random_settings();
      make_book(low, high, 50, 1'b0);
      reads_total = 0;
      case (round % 4)
        0: run_scan(1'b0, 1'b1, low, high, cycles);
        1: run_scan(1'b1, 1'b0, low, high, cycles);
        2: run_scan(1'b0, 1'b0, low, high, cycles);
        default: begin
          if (high >= low) high = low == 0 ? -1 : low - 1;
          if (high < 0) begin
            low  = 1;
            high = 0;
          end
          make_book(low, high, 50, 1'b0);
          run_scan(1'b1, 1'b1, low, high, cycles);
        end
      endcase
      if (reads_total != 0) fail("a scan without a cross read the ladder");
      if (cycles != 1) fail($sformatf("a scan without a cross took %0d cycles", cycles));
    end
  endtask

  // reset in mid-scan, then a start in the first cycle after reset
  task automatic test_reset();
    int unsigned cycles;
    outcome_t    expected;
    for (int round = 0; round < 20; round++) begin
      int width = $urandom_range(2, NumLevels);
      int low = $urandom_range(0, NumLevels - width);
      random_settings();
      make_book(low, low + width - 1, 60, 1'b0);
      range_low  = level_t'(low);
      range_high = level_t'(low + width - 1);
      best_bid   = '{valid: 1'b1, level: level_t'(low + width - 1)};
      best_ask   = '{valid: 1'b1, level: level_t'(low)};
      @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      repeat ($urandom_range(0, 2 * width + 12)) @(negedge clk);
      #(ClockPeriod / 4);
      rst_n = 1'b0;
      #(ClockPeriod / 4);
      if (done || busy) fail("done or busy in reset");
      @(negedge clk);
      rst_n = 1'b1;
      random_settings();
      make_book(low, low + width - 1, 60, 1'b0);
      best_bid = '{valid: 1'b1, level: level_t'(low + width - 1)};
      best_ask = '{valid: 1'b1, level: level_t'(low)};
      expected = model_scan();
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      while (!done) @(negedge clk);
      if (!crossed || uncross_level !== level_t'(expected.level) || volume !== expected.volume) begin
        fail($sformatf(
             "after reset: level %0d volume %0d, model %0d %0d",
             uncross_level,
             volume,
             expected.level,
             expected.volume
             ));
      end
    end
    run_scan(1'b1, 1'b1, 0, 3, cycles);
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "narrow";
    void'($urandom(seed));
    rst_n = 1'b0;
    start = 1'b0;
    instrument = '0;
    best_bid = '0;
    best_ask = '0;
    band_low = '0;
    tick = 1;
    ref_price = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "narrow": test_narrow();
      "wide":   test_wide();
      "rules":  test_rules();
      "empty":  test_empty();
      "reset":  test_reset();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    if (reads_outside != 0) fail($sformatf("%0d reads outside the crossed levels", reads_outside));
    $display("%0d scans checked", scans);
    finish_test();
  end

endmodule
