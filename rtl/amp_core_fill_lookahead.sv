// Level lookahead of the fill loop: searches the crossing levels ahead and fetches their heads.
module amp_core_fill_lookahead
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       lookahead_on,
    input logic       flush,
    input logic       prime,
    input logic [1:0] phase,

    // aggressor
    input logic   side_book,
    input instr_t instrument,
    input level_t start_level,
    input level_t limit_level,
    input price_t fill_tick,
    input price_t fill_band_low,

    // price ladder
    output logic               level_rd_en,
    output level_addr_t        level_rd_addr,
    input  level_ptr_t         ptr_rdata,
    input  agg_qty_t           agg_rdata,
    output logic               search_valid,
    output level_search_req_t  search_req,
    input  logic               search_resp_valid,
    input  level_search_resp_t search_resp,

    // head order read, addressed by ptr_rdata.head
    output logic       head_rd_en,
    input  order_rec_t rec_rdata,
    input  order_qty_t qty_rdata,

    // levels toward the walker
    input  logic       queue_pop,
    output logic       queue_valid,
    output level_ctx_t queue_head,
    output logic       drained       // nothing more to take
);

  localparam int unsigned QueueDepth = 2;

  // ---------------------------------------------------------------------------
  // SEARCH CHAIN
  // ---------------------------------------------------------------------------
  // One search is in flight at a time, each from the level the last one
  // found. A found level waits in a short queue for the fetch chain.
  logic   [2:0] search_wait_q;  // responses due in 1, 2 and 3 cycles
  logic         search_end_q;
  logic         search_held_q;  // a found level still to be searched from
  level_t       search_from_q;
  level_t       found_level_q                                             [QueueDepth];
  logic   [1:0] found_count_q;
  logic   [1:0] found_after;
  logic         found_push;
  logic         found_pop;
  logic         resp_crosses;

  // a buy takes asks up to its limit, a sell takes bids down to its limit
  assign resp_crosses = side_book ? (search_resp.level <= limit_level)
                                  : (search_resp.level >= limit_level);
  assign found_push = search_wait_q[0] && search_resp_valid && search_resp.found && resp_crosses;
  assign found_after = found_count_q + 2'(found_push) - 2'(found_pop);

  always_comb begin
    search_valid          = 1'b0;
    search_req            = '0;
    search_req.instrument = instrument;
    search_req.side       = side_book;
    search_req.from_level = start_level;
    if (prime) begin
      search_valid = 1'b1;
    end else if (lookahead_on && found_push && found_after < 2'(QueueDepth)) begin
      search_valid          = 1'b1;
      search_req.from_level = search_resp.level;
    end else if (lookahead_on && search_held_q && found_after < 2'(QueueDepth)) begin
      search_valid          = 1'b1;
      search_req.from_level = search_from_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_wait_q <= '0;
      search_end_q  <= 1'b0;
      search_held_q <= 1'b0;
    end else if (flush) begin
      search_wait_q <= '0;
      search_end_q  <= 1'b0;
      search_held_q <= 1'b0;
    end else begin
      search_wait_q <= {search_valid, search_wait_q[2:1]};
      if (search_wait_q[0] && !found_push) begin
        search_end_q <= 1'b1;
      end
      if (search_valid) begin
        search_held_q <= 1'b0;
      end else if (found_push) begin
        search_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (found_push) begin
      search_from_q <= search_resp.level;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_count_q <= '0;
    end else if (flush) begin
      found_count_q <= '0;
    end else begin
      found_count_q <= found_after;
    end
  end

  always_ff @(posedge clk) begin
    if (found_pop) begin
      found_level_q[0] <= found_level_q[1];
    end
    if (found_push) begin
      found_level_q[1'(found_count_q-2'(found_pop))] <= search_resp.level;
    end
  end

  // ---------------------------------------------------------------------------
  // FETCH CHAIN
  // ---------------------------------------------------------------------------
  // Pointer and aggregate read, two cycles later the read of the head order,
  // one cycle later the level context is complete.
  logic [2:0] fetch_valid_q;  // pointer read 1 and 2 cycles ago, head read 1 cycle ago
  level_t fetch_level_q[3];
  price_t fetch_offset_q;
  price_t fetch_price_q;
  level_ptr_t fetch_ptr_q;
  agg_qty_t fetch_agg_q;
  logic fetch_issue;
  logic [1:0] queue_count_q;
  level_ctx_t queue_q[QueueDepth];
  logic queue_push;
  level_ctx_t queue_in;
  logic [2:0] queue_committed;

  assign queue_committed = 3'(queue_count_q) + 3'(fetch_valid_q[0]) + 3'(fetch_valid_q[1]) +
                           3'(fetch_valid_q[2]);
  assign fetch_issue = lookahead_on && !prime && phase == 2'd2 && found_count_q != '0 &&
                       queue_committed < 3'(QueueDepth);
  assign found_pop = fetch_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= '0;
    end else if (flush) begin
      fetch_valid_q <= '0;
    end else begin
      fetch_valid_q <= {fetch_valid_q[1], fetch_valid_q[0], prime || fetch_issue};
    end
  end

  always_ff @(posedge clk) begin
    fetch_level_q[0] <= prime ? start_level : found_level_q[0];
    fetch_level_q[1] <= fetch_level_q[0];
    fetch_level_q[2] <= fetch_level_q[1];
    fetch_offset_q   <= price_t'(fetch_level_q[0]) * fill_tick;
    fetch_price_q    <= fill_band_low + fetch_offset_q;
    if (fetch_valid_q[1]) begin
      fetch_ptr_q <= ptr_rdata;
      fetch_agg_q <= agg_rdata;
    end
  end

  always_comb begin
    queue_in       = '0;
    queue_in.level = fetch_level_q[2];
    queue_in.price = fetch_price_q;
    queue_in.ptr   = fetch_ptr_q;
    queue_in.agg   = fetch_agg_q;
    queue_in.rec   = rec_rdata;
    queue_in.qty   = qty_rdata;
  end

  assign queue_push = fetch_valid_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (flush) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      queue_q[0] <= queue_q[1];
    end
    if (queue_push) begin
      queue_q[1'(queue_count_q-2'(queue_pop))] <= queue_in;
    end
  end

  // ladder read
  always_comb begin
    level_rd_en   = prime || fetch_issue;
    level_rd_addr = level_address(instrument, side_book, prime ? start_level : found_level_q[0]);
  end

  // walker side
  assign head_rd_en = fetch_valid_q[1];
  assign queue_valid = queue_count_q != '0;
  assign queue_head = queue_q[0];

  assign drained = search_end_q && search_wait_q == '0 && found_count_q == '0 &&
                   fetch_valid_q == '0 && queue_count_q == '0;

endmodule
