// Bound checks of amp_price_ladder: handshakes, occupancy use, flags and settle times.
`ifndef SYNTHESIS
module amp_price_ladder_sva
  import amp_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ptr_en,
    input logic                             ptr_we,
    input level_addr_t                      ptr_addr,
    input level_addr_t                      ptr_rd_addr,
    input logic                             ptr_rd_occupied,
    input logic                             occ_valid,
    input logic                             occ_ready,
    input occ_req_t                         occ,
    input best_t                            best_bid         [NumInstruments],
    input best_t                            best_ask         [NumInstruments],
    input logic        [NumInstruments-1:0] best_busy,
    input logic                             search_valid,
    input logic                             search_resp_valid,
    input logic        [NumInstruments-1:0] instr_empty
);

  localparam int unsigned LevelDepth = 2 ** $bits(level_addr_t);
  localparam int unsigned BestSettle = 3;  // cycles from acceptance to final best prices

  // ---------------------------------------------------------------------------
  // SHADOW OCCUPANCY
  // ---------------------------------------------------------------------------
  logic occupied_q[LevelDepth];
  int unsigned level_count_q[NumInstruments];
  int unsigned level_count_last_q[NumInstruments];
  int unsigned age_q[NumInstruments];  // cycles since the last set or clear
  logic accept;
  level_addr_t occ_addr;
  logic [1:0] flag_valid_q;
  logic [1:0] flag_expected_q;
  logic [2:0] search_pending_q;
  occ_req_t occ_q;  // last cycle's request
  level_addr_t best_bid_addr[NumInstruments];
  level_addr_t best_ask_addr[NumInstruments];

  assign accept   = occ_valid && occ_ready;
  assign occ_addr = {occ.instrument, occ.side, occ.level};

  always_ff @(posedge clk) begin
    occ_q <= occ;
  end

  always_comb begin
    for (int unsigned i = 0; i < NumInstruments; i++) begin
      best_bid_addr[i] = {instr_t'(i), 1'b0, best_bid[i].level};
      best_ask_addr[i] = {instr_t'(i), 1'b1, best_ask[i].level};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned a = 0; a < LevelDepth; a++) occupied_q[a] <= 1'b0;
      for (int unsigned i = 0; i < NumInstruments; i++) begin
        level_count_q[i] <= 0;
        level_count_last_q[i] <= 0;
        age_q[i] <= BestSettle;
      end
      flag_valid_q     <= '0;
      flag_expected_q  <= '0;
      search_pending_q <= '0;
    end else begin
      if (accept) occupied_q[occ_addr] <= (occ.op == OCC_SET);
      for (int unsigned i = 0; i < NumInstruments; i++) begin
        level_count_last_q[i] <= level_count_q[i];
        if (accept && 32'(occ.instrument) == i) begin
          level_count_q[i] <= (occ.op == OCC_SET) ? level_count_q[i] + 1 : level_count_q[i] - 1;
          age_q[i] <= 1;
        end else if (age_q[i] < BestSettle) begin
          age_q[i] <= age_q[i] + 1;
        end
      end
      flag_valid_q     <= {flag_valid_q[0], ptr_en && !ptr_we};
      flag_expected_q  <= {flag_expected_q[0], occupied_q[ptr_addr]};
      search_pending_q <= {search_pending_q[1:0], search_valid};
    end
  end

  // Assertions read occupied_q through lookups like this one, because Verilator copies every
  // array that an assertion names at each time step. Public lookups are kept apart from the
  // assertions.
  logic occ_occupied /* verilator public_flat_rd */;

  assign occ_occupied = occupied_q[occ_addr];

  // ---------------------------------------------------------------------------
  // SET AND CLEAR
  // ---------------------------------------------------------------------------
  // Each antecedent also takes the sampled reset, because at the edge that
  // releases reset disable iff already sees it high while the sampled inputs
  // still belong to the reset cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && occ_valid && !occ_ready |=> occ_valid && occ == occ_q)
  else $error("%m: occupancy request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !occ_ready |=> occ_ready)
  else $error("%m: occupancy requests refused two cycles in a row");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept && occ.op == OCC_SET |-> !occ_occupied)
  else $error("%m: set of the occupied level %0h", occ_addr);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept && occ.op == OCC_CLEAR |-> occ_occupied)
  else $error("%m: clear of the empty level %0h", occ_addr);

  // ---------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ptr_en && !ptr_we |-> ptr_rd_addr == ptr_addr)
  else $error("%m: read address %0h differs from the pointer address %0h", ptr_rd_addr, ptr_addr);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && flag_valid_q[1] |-> ptr_rd_occupied == flag_expected_q[1])
  else $error("%m: occupied flag %0b, expected %0b", ptr_rd_occupied, flag_expected_q[1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> search_resp_valid == search_pending_q[2])
  else $error("%m: search response out of step with its request");

  // ---------------------------------------------------------------------------
  // BEST PRICES
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NumInstruments; i++) begin : g_instrument
    logic bid_occupied /* verilator public_flat_rd */;
    logic ask_occupied /* verilator public_flat_rd */;

    assign bid_occupied = occupied_q[best_bid_addr[i]];
    assign ask_occupied = occupied_q[best_ask_addr[i]];

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && age_q[i] >= BestSettle |-> !best_busy[i])
    else $error("%m: instrument %0d busy past the settle time", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !best_busy[i] && best_bid[i].valid |-> bid_occupied)
    else $error("%m: best bid of instrument %0d is an empty level", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !best_busy[i] && best_ask[i].valid |-> ask_occupied)
    else $error("%m: best ask of instrument %0d is an empty level", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && age_q[i] >= 2 |-> instr_empty[i] == (level_count_last_q[i] == 0))
    else $error("%m: instr_empty[%0d] disagrees with the occupancy", i);
  end

endmodule

bind amp_price_ladder amp_price_ladder_sva u_amp_price_ladder_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ptr_en(ptr_en),
    .ptr_we(ptr_we),
    .ptr_addr(ptr_addr),
    .ptr_rd_addr(ptr_rd_addr),
    .ptr_rd_occupied(ptr_rd_occupied),
    .occ_valid(occ_valid),
    .occ_ready(occ_ready),
    .occ(occ),
    .best_bid(best_bid),
    .best_ask(best_ask),
    .best_busy(best_busy),
    .search_valid(search_valid),
    .search_resp_valid(search_resp_valid),
    .instr_empty(instr_empty)
);
`endif
