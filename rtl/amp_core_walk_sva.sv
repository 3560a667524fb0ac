// Bound checks of amp_core_walk: handshakes, grants, link read-ahead and the levels it reads.
`ifndef SYNTHESIS
module amp_core_walk_sva
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     cmd_valid,
    input logic     cmd_ready,
    input logic     hc_valid,
    input logic     hc_ready,
    input hcancel_t hc,
    input logic     busy,
    input logic     done,
    input logic     stab_rd_en,
    input logic     snext_rd_en,
    input handle_t  snext_rd_addr,
    input logic     lane_rd_en,
    input logic     cfg_rd_en,
    input logic     search_valid,
    input logic     level_rd_gnt,
    input logic     level_rd_en,
    input count_t   level_count,
    input logic     ptr_rd_occupied,
    input logic     lnext_rd_gnt,
    input logic     lnext_rd_en,
    input handle_t  lnext_rd_addr
);

  // ---------------------------------------------------------------------------
  // SHADOW STATE
  // ---------------------------------------------------------------------------
  logic          taken_valid_q;  // a cancel of this walk has been taken
  handle_t       taken_handle_q;
  logic          accept;
  logic          take;
  logic    [1:0] level_read_q;  // level reads whose data arrives in one and in two cycles

  assign accept = cmd_valid && cmd_ready;
  assign take   = hc_valid && hc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid_q <= 1'b0;
    end else if (accept) begin
      taken_valid_q <= 1'b0;
    end else if (take) begin
      taken_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_read_q <= '0;
    end else begin
      level_read_q <= {level_read_q[0], level_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      taken_handle_q <= hc.handle;
    end
  end

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  // Each antecedent also takes the sampled reset, because at the edge that
  // releases reset disable iff already sees it high while the sampled inputs
  // still belong to the reset cycle.
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> cmd_ready == !busy)
  else $error("%m: command ready while busy");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && hc_valid |-> busy)
  else $error("%m: cancel offered outside a walk");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hc_valid && !hc_ready |=> hc_valid && $stable(
      hc
  ))
  else $error("%m: cancel changed or withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && done |-> !busy && $past(busy))
  else $error("%m: done outside the end of a walk");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hc_valid |-> (hc.kind == HC_MASS) == (hc.reason == RSN_MASS_CANCEL))
  else $error("%m: cancel kind %0d with reason %0d", hc.kind, hc.reason);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hc_valid |-> hc.kind != HC_FIRE && hc.entry_seq == '0)
  else $error("%m: walk cancel with a wheel kind or an entry sequence number");

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && level_rd_en |-> level_rd_gnt)
  else $error("%m: level read without its grant");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && lnext_rd_en |-> lnext_rd_gnt)
  else $error("%m: level link read without its grant");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (stab_rd_en || snext_rd_en || lane_rd_en || cfg_rd_en || search_valid ||
                level_rd_en || lnext_rd_en) |-> busy || accept)
  else $error("%m: read outside a walk");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $countones(
      {stab_rd_en, snext_rd_en, lane_rd_en}
  ) <= 1)
  else $error("%m: two session unit reads in one cycle");

  // The link of an order already taken may be rewritten by its own unlink's
  // neighbours, so it must never be read again.
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && busy && taken_valid_q && snext_rd_en |-> snext_rd_addr != taken_handle_q)
  else $error("%m: session link of taken order %0d read", taken_handle_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && busy && taken_valid_q && lnext_rd_en |-> lnext_rd_addr != taken_handle_q)
  else $error("%m: level link of taken order %0d read", taken_handle_q);

  // A walk reads the best level of a side, or the next level found by a search
  // strictly behind the one it walks. Its own cancels touch only levels it has
  // already read, and no other event enters while it runs, so every level read
  // still holds orders.
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && level_read_q[1] |-> ptr_rd_occupied && level_count != '0)
  else $error("%m: level read with no orders");

endmodule

bind amp_core_walk amp_core_walk_sva u_amp_core_walk_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .hc_valid(hc_valid),
    .hc_ready(hc_ready),
    .hc(hc),
    .busy(busy),
    .done(done),
    .stab_rd_en(stab_rd_en),
    .snext_rd_en(snext_rd_en),
    .snext_rd_addr(snext_rd_addr),
    .lane_rd_en(lane_rd_en),
    .cfg_rd_en(cfg_rd_en),
    .search_valid(search_valid),
    .level_rd_gnt(level_rd_gnt),
    .level_rd_en(level_rd_en),
    .level_count(ptr_rdata.count),
    .ptr_rd_occupied(ptr_rd_occupied),
    .lnext_rd_gnt(lnext_rd_gnt),
    .lnext_rd_en(lnext_rd_en),
    .lnext_rd_addr(lnext_rd_addr)
);
`endif
