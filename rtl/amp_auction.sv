// Uncross price scan of one instrument over the crossed levels, from best ask to best bid.
module amp_auction
  import amp_pkg::*;
#(
    parameter int unsigned ReadLatency = 2  // aggregate read to data, in cycles
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  instr_t      instrument,
    input  best_t       best_bid,
    input  best_t       best_ask,
    input  price_t      band_low,
    input  price_t      tick,
    input  price_t      ref_price,
    output logic        busy,
    output logic        done,
    output logic        crossed,
    output level_t      uncross_level,
    output price_t      uncross_price,
    output agg_qty_t    volume,
    output logic        agg_rd_en,
    output level_addr_t agg_rd_addr,
    input  agg_qty_t    agg_rdata,
    input  logic        agg_rd_occupied
);

  localparam int unsigned GapCycles = 3;  // last ask read to first bid read
  localparam int unsigned DistWidth = PriceWidth + 1;

  typedef logic [AggQtyWidth:0] diff_t;
  typedef logic [DistWidth-1:0] dist_t;

  typedef struct packed {
    agg_qty_t volume;
    agg_qty_t imbalance;
    dist_t    distance;
    level_t   level;
  } rank_t;

  typedef struct packed {
    rank_t  rank;
    price_t price;
  } candidate_t;

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_ASK,
    SCAN_GAP,
    SCAN_BID,
    SCAN_DRAIN
  } scan_state_e;

  // largest volume, smallest imbalance, nearest the reference, lowest price
  function automatic logic better(input rank_t a, input rank_t b);
    if (a.volume != b.volume) begin
      return a.volume > b.volume;
    end
    if (a.imbalance != b.imbalance) begin
      return a.imbalance < b.imbalance;
    end
    if (a.distance != b.distance) begin
      return a.distance < b.distance;
    end
    return a.level < b.level;
  endfunction

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  scan_state_e       state_q;
  instr_t            instrument_q;
  level_t            low_q;  // best ask
  level_t            high_q;  // best bid
  price_t            band_low_q;
  price_t            tick_q;
  price_t            ref_q;
  level_t            issue_level_q;
  price_t            issue_price_q;
  logic        [1:0] gap_q;
  logic              drained;
  logic              crosses;

  assign crosses = best_bid.valid && best_ask.valid && best_bid.level >= best_ask.level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCAN_IDLE;
      done    <= 1'b0;
      crossed <= 1'b0;
      gap_q   <= '0;
    end else begin
      done <= 1'b0;
      unique case (state_q)
        SCAN_IDLE: begin
          if (start) begin
            crossed <= crosses;
            if (crosses) begin
              state_q <= SCAN_ASK;
            end else begin
              done <= 1'b1;
            end
          end
        end
        SCAN_ASK: begin
          if (issue_level_q == high_q) begin
            state_q <= SCAN_GAP;
            gap_q   <= 2'(GapCycles - 1);
          end
        end
        SCAN_GAP: begin
          gap_q <= gap_q - 1'b1;
          if (gap_q == '0) begin
            state_q <= SCAN_BID;
          end
        end
        SCAN_BID: begin
          if (issue_level_q == low_q) begin
            state_q <= SCAN_DRAIN;
          end
        end
        SCAN_DRAIN: begin
          if (drained) begin
            state_q <= SCAN_IDLE;
            done    <= 1'b1;
          end
        end
        default: state_q <= SCAN_IDLE;
      endcase
    end
  end

  assign busy = state_q != SCAN_IDLE;

  // The price of the best bid level is ready before the bid pass, which
  // then steps down one tick per level.
  price_t high_offset_q;
  price_t high_price_q;

  always_ff @(posedge clk) begin
    if (state_q == SCAN_IDLE && start) begin
      instrument_q  <= instrument;
      low_q         <= best_ask.level;
      high_q        <= best_bid.level;
      band_low_q    <= band_low;
      tick_q        <= tick;
      ref_q         <= ref_price;
      issue_level_q <= best_ask.level;
    end else if (state_q == SCAN_ASK) begin
      issue_level_q <= issue_level_q == high_q ? high_q : issue_level_q + 1'b1;
    end else if (state_q == SCAN_BID) begin
      issue_level_q <= issue_level_q - 1'b1;
    end
    high_offset_q <= price_t'(high_q) * tick_q;
    high_price_q  <= band_low_q + high_offset_q;
    if (state_q == SCAN_GAP) begin
      issue_price_q <= high_price_q;
    end else if (state_q == SCAN_BID) begin
      issue_price_q <= issue_price_q - tick_q;
    end
  end

  // ---------------------------------------------------------------------------
  // AGGREGATE READS
  // ---------------------------------------------------------------------------
  logic   [ReadLatency-1:0] read_valid_q;
  logic   [ReadLatency-1:0] read_bid_q;
  level_t                   read_level_q [ReadLatency];
  price_t                   read_price_q [ReadLatency];
  logic                     issue;
  logic                     issue_bid;

  assign issue       = state_q == SCAN_ASK || state_q == SCAN_BID;
  assign issue_bid   = state_q == SCAN_BID;
  assign agg_rd_en   = issue;
  assign agg_rd_addr = {instrument_q, !issue_bid, issue_level_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= ReadLatency'({read_valid_q, issue});
    end
  end

  always_ff @(posedge clk) begin
    read_bid_q      <= ReadLatency'({read_bid_q, issue_bid});
    read_level_q[0] <= issue_level_q;
    read_price_q[0] <= issue_price_q;
    for (int k = 1; k < ReadLatency; k++) begin
      read_level_q[k] <= read_level_q[k-1];
      read_price_q[k] <= read_price_q[k-1];
    end
  end

  logic   arrive;
  logic   arrive_bid;
  level_t arrive_level;
  price_t arrive_price;

  assign arrive       = read_valid_q[ReadLatency-1];
  assign arrive_bid   = read_bid_q[ReadLatency-1];
  assign arrive_level = read_level_q[ReadLatency-1];
  assign arrive_price = read_price_q[ReadLatency-1];

  // The aggregate of an empty level is left stale in the RAM, so it counts as zero.
  agg_qty_t level_agg;

  assign level_agg = agg_rd_occupied ? agg_rdata : '0;

  // ---------------------------------------------------------------------------
  // ASK PASS: CUMULATIVE ASK QUANTITY
  // ---------------------------------------------------------------------------
  logic     ask_valid_q;
  level_t   ask_level_q;
  agg_qty_t ask_agg_q;
  logic     sum_valid_q;
  level_t   sum_level_q;
  agg_qty_t sum_ask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ask_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
    end else begin
      ask_valid_q <= arrive && !arrive_bid;
      sum_valid_q <= ask_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    ask_level_q <= arrive_level;
    ask_agg_q   <= level_agg;
    sum_level_q <= ask_level_q;
    if (state_q == SCAN_IDLE) begin
      sum_ask_q <= '0;
    end else if (ask_valid_q) begin
      sum_ask_q <= sum_ask_q + ask_agg_q;
    end
  end

  // SCRATCH
  // The cumulative ask of a level is read one cycle ahead of its bid
  // aggregate, so both arrive together.
  logic     scratch_rd_en;
  level_t   scratch_rd_level;
  agg_qty_t scratch_rd_data;

  if (ReadLatency > 1) begin : g_early_read
    assign scratch_rd_en    = read_valid_q[ReadLatency-2] && read_bid_q[ReadLatency-2];
    assign scratch_rd_level = read_level_q[ReadLatency-2];
  end else begin : g_issue_read
    assign scratch_rd_en    = issue_bid;
    assign scratch_rd_level = issue_level_q;
  end

  amp_ram_1r1w #(
      .Depth(NumLevels),
      .Width(AggQtyWidth)
  ) u_scratch (
      .clk(clk),
      .rd_en(scratch_rd_en),
      .rd_addr(scratch_rd_level),
      .rd_data(scratch_rd_data),
      .wr_en(sum_valid_q),
      .wr_addr(sum_level_q),
      .wr_data(sum_ask_q)
  );

  // ---------------------------------------------------------------------------
  // BID PASS: CANDIDATES
  // ---------------------------------------------------------------------------
  // stage 1: bid aggregate and cumulative ask of one level
  logic       s1_valid_q;
  level_t     s1_level_q;
  price_t     s1_price_q;
  agg_qty_t   s1_bid_q;
  agg_qty_t   s1_ask_sum_q;
  // stage 2: cumulative bid
  logic       s2_valid_q;
  level_t     s2_level_q;
  price_t     s2_price_q;
  agg_qty_t   s2_bid_sum_q;
  agg_qty_t   s2_ask_sum_q;
  // stage 3: differences
  logic       s3_valid_q;
  level_t     s3_level_q;
  price_t     s3_price_q;
  agg_qty_t   s3_bid_sum_q;
  agg_qty_t   s3_ask_sum_q;
  diff_t      s3_bid_over_q;
  agg_qty_t   s3_ask_over_q;
  dist_t      s3_above_q;
  dist_t      s3_below_q;
  // stage 4: candidate
  logic       s4_valid_q;
  candidate_t s4_q;
  // stage 5: compares against the best and the previous candidate
  logic       s5_valid_q;
  candidate_t s5_q;
  logic       s5_beats_best_q;
  logic       s5_beats_prev_q;
  // best so far
  logic       best_valid_q;
  candidate_t best_q;
  logic       prev_won_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= arrive && arrive_bid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  // The price differences are sign-extended, so their top bit is the sign.
  logic signed [DistWidth-1:0] ref_wide;
  logic signed [DistWidth-1:0] price_wide;
  dist_t                       above;
  dist_t                       below;

  assign ref_wide   = DistWidth'(ref_q);
  assign price_wide = DistWidth'(s2_price_q);
  assign above      = dist_t'(price_wide - ref_wide);
  assign below      = dist_t'(ref_wide - price_wide);

  always_ff @(posedge clk) begin
    s1_level_q   <= arrive_level;
    s1_price_q   <= arrive_price;
    s1_bid_q     <= level_agg;
    s1_ask_sum_q <= scratch_rd_data;

    s2_level_q   <= s1_level_q;
    s2_price_q   <= s1_price_q;
    s2_ask_sum_q <= s1_ask_sum_q;
    if (state_q == SCAN_IDLE) begin
      s2_bid_sum_q <= '0;
    end else if (s1_valid_q) begin
      s2_bid_sum_q <= s2_bid_sum_q + s1_bid_q;
    end

    s3_level_q    <= s2_level_q;
    s3_price_q    <= s2_price_q;
    s3_bid_sum_q  <= s2_bid_sum_q;
    s3_ask_sum_q  <= s2_ask_sum_q;
    s3_bid_over_q <= diff_t'(s2_bid_sum_q) - diff_t'(s2_ask_sum_q);
    s3_ask_over_q <= s2_ask_sum_q - s2_bid_sum_q;
    s3_above_q    <= above;
    s3_below_q    <= below;
  end

  always_ff @(posedge clk) begin
    s4_q.rank.level <= s3_level_q;
    s4_q.price <= s3_price_q;
    s4_q.rank.volume <= s3_bid_over_q[AggQtyWidth] ? s3_bid_sum_q : s3_ask_sum_q;
    s4_q.rank.imbalance <= s3_bid_over_q[AggQtyWidth] ? s3_ask_over_q
                                                      : s3_bid_over_q[AggQtyWidth-1:0];
    s4_q.rank.distance <= s3_above_q[DistWidth-1] ? s3_below_q : s3_above_q;

    s5_q <= s4_q;
    s5_beats_best_q <= !best_valid_q || better(s4_q.rank, best_q.rank);
    s5_beats_prev_q <= better(s4_q.rank, s5_q.rank);
  end

  // Candidate k was compared with the best before candidate k-1 was
  // decided, and with candidate k-1 itself; the decision of k-1 picks one.
  logic s5_wins;

  assign s5_wins = prev_won_q ? s5_beats_prev_q : s5_beats_best_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
      prev_won_q   <= 1'b0;
    end else begin
      prev_won_q <= s5_valid_q && s5_wins;
      if (state_q == SCAN_IDLE && start) begin
        best_valid_q <= 1'b0;
      end else if (s5_valid_q && s5_wins) begin
        best_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid_q && s5_wins) begin
      best_q <= s5_q;
    end
  end

  assign drained = !(|read_valid_q) && !ask_valid_q && !sum_valid_q && !s1_valid_q &&
                   !s2_valid_q && !s3_valid_q && !s4_valid_q && !s5_valid_q;

  assign uncross_level = best_q.rank.level;
  assign uncross_price = best_q.price;
  assign volume = crossed ? best_q.rank.volume : '0;

endmodule
