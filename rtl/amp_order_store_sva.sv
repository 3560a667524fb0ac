// Bound checks of amp_order_store: handshakes, handle ownership and session list use.
`ifndef SYNTHESIS
module amp_order_store_sva
  import amp_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         sweep_done,
    input logic         alloc_valid,
    input handle_t      alloc_handle,
    input logic         alloc_take,
    input logic         free_valid,
    input handle_t      free_handle,
    input logic         free_ready,
    input logic         sess_valid,
    input logic         sess_ready,
    input session_req_t sess_req,
    input logic         sess_idle,
    input logic         snext_rd_en,
    input logic         stab_rd_en,
    input count_t       live_orders
);

  // ---------------------------------------------------------------------------
  // SHADOW STATE
  // ---------------------------------------------------------------------------
  logic         allocated_q                                      [NumOrders];
  logic         linked_q                                         [NumOrders];
  count_t       live_q;
  logic         alloc_accept;
  logic         free_accept;
  logic         sess_accept;
  handle_t      alloc_handle_q;  // last cycle's request payloads
  handle_t      free_handle_q;
  session_req_t sess_req_q;

  assign alloc_accept = alloc_valid && alloc_take;
  assign free_accept  = free_valid && free_ready;
  assign sess_accept  = sess_valid && sess_ready;

  always_ff @(posedge clk) begin
    alloc_handle_q <= alloc_handle;
    free_handle_q  <= free_handle;
    sess_req_q     <= sess_req;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned h = 0; h < NumOrders; h++) begin
        allocated_q[h] <= 1'b0;
        linked_q[h]    <= 1'b0;
      end
      live_q <= '0;
    end else begin
      if (alloc_accept) allocated_q[alloc_handle] <= 1'b1;
      if (free_accept) allocated_q[free_handle] <= 1'b0;
      live_q <= live_q + count_t'(alloc_accept) - count_t'(free_accept);
      if (sess_accept && sess_req.op == SESS_LINK) linked_q[sess_req.handle] <= 1'b1;
      if (sess_accept && sess_req.op == SESS_UNLINK) linked_q[sess_req.handle] <= 1'b0;
    end
  end

  // Assertions read the arrays through these lookups, because Verilator copies every array that
  // an assertion names at each time step. Public lookups are kept apart from the assertions.
  logic alloc_allocated /* verilator public_flat_rd */;
  logic free_allocated  /* verilator public_flat_rd */;
  logic sess_linked     /* verilator public_flat_rd */;

  assign alloc_allocated = allocated_q[alloc_handle];
  assign free_allocated  = allocated_q[free_handle];
  assign sess_linked     = linked_q[sess_req.handle];

  // ---------------------------------------------------------------------------
  // FREE LIST
  // ---------------------------------------------------------------------------
  // Each antecedent also takes the sampled reset, because at the edge that
  // releases reset disable iff already sees it high while the sampled inputs
  // still belong to the reset cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && alloc_accept |-> !alloc_allocated)
  else $error("%m: handle %0d handed out while allocated", alloc_handle);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && free_accept |-> free_allocated)
  else $error("%m: handle %0d freed while not allocated", free_handle);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> live_orders == live_q)
  else $error("%m: live_orders %0d, %0d handles allocated", live_orders, live_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && alloc_valid && !alloc_take |=> alloc_valid && alloc_handle == alloc_handle_q)
  else $error("%m: alloc_handle changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !free_ready |=> free_ready)
  else $error("%m: frees refused two cycles in a row");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && free_valid && !free_ready |=> free_valid && free_handle == free_handle_q)
  else $error("%m: free request changed before it was taken");

  // ---------------------------------------------------------------------------
  // SESSION UNIT
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !sweep_done |-> !sess_ready && !sess_idle)
  else $error("%m: session request port open during the sweep");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && sweep_done |=> sweep_done)
  else $error("%m: sweep_done fell");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sess_valid && !sess_ready |=> sess_valid && sess_req == sess_req_q)
  else $error("%m: session request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sess_accept && sess_req.op == SESS_LINK |-> !sess_linked)
  else $error("%m: handle %0d linked to a session twice", sess_req.handle);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sess_accept && sess_req.op == SESS_UNLINK |-> sess_linked)
  else $error("%m: handle %0d unlinked but not in a session list", sess_req.handle);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (snext_rd_en || stab_rd_en) |-> sweep_done)
  else $error("%m: session walk read during the sweep");

endmodule

bind amp_order_store amp_order_store_sva u_amp_order_store_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_done(sweep_done),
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
    .snext_rd_en(snext_rd_en),
    .stab_rd_en(stab_rd_en),
    .live_orders(live_orders)
);
`endif
