// Handle-indexed order store: field RAMs, free list and session unit.
module amp_order_store
  import amp_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    output logic            sweep_done,
    input  logic            rec_en,
    input  logic            rec_we,
    input  handle_t         rec_addr,
    input  order_rec_t      rec_wdata,
    output order_rec_t      rec_rdata,
    input  logic            qty_en,
    input  logic            qty_we,
    input  handle_t         qty_addr,
    input  order_qty_t      qty_wdata,
    output order_qty_t      qty_rdata,
    input  logic            lnext_en,
    input  logic            lnext_we,
    input  handle_t         lnext_addr,
    input  handle_ptr_t     lnext_wdata,
    output handle_ptr_t     lnext_rdata,
    input  logic            lprev_en,
    input  logic            lprev_we,
    input  handle_t         lprev_addr,
    input  handle_ptr_t     lprev_wdata,
    output handle_ptr_t     lprev_rdata,
    output logic            alloc_valid,
    output handle_t         alloc_handle,
    input  logic            alloc_take,
    input  logic            free_valid,
    input  handle_t         free_handle,
    output logic            free_ready,
    input  logic            sess_valid,
    output logic            sess_ready,
    input  session_req_t    sess_req,
    output logic            sess_idle,
    input  logic            open_rd_en,
    input  gsession_t       open_rd_session,
    output logic            open_rd_data,
    input  logic            snext_rd_en,
    input  handle_t         snext_rd_addr,
    output session_link_t   snext_rd_data,
    input  logic            stab_rd_en,
    input  gsession_t       stab_rd_session,
    output session_entry_t  stab_rd_data,
    input  logic            lane_rd_en,
    input  lane_word_addr_t lane_rd_addr,
    output lane_word_rd_t   lane_rd_data,
    output count_t          live_orders
);

  // ---------------------------------------------------------------------------
  // ORDER FIELDS
  // ---------------------------------------------------------------------------
  amp_ram_sp #(
      .Depth(NumOrders),
      .Width($bits(order_rec_t))
  ) u_record_ram (
      .clk(clk),
      .en(rec_en),
      .we(rec_we),
      .addr(rec_addr),
      .wdata(rec_wdata),
      .rdata(rec_rdata)
  );

  amp_ram_sp #(
      .Depth(NumOrders),
      .Width($bits(order_qty_t))
  ) u_quantity_ram (
      .clk(clk),
      .en(qty_en),
      .we(qty_we),
      .addr(qty_addr),
      .wdata(qty_wdata),
      .rdata(qty_rdata)
  );

  // ---------------------------------------------------------------------------
  // LEVEL LINKS
  // ---------------------------------------------------------------------------
  amp_ram_sp #(
      .Depth(NumOrders),
      .Width($bits(handle_ptr_t))
  ) u_level_next_ram (
      .clk(clk),
      .en(lnext_en),
      .we(lnext_we),
      .addr(lnext_addr),
      .wdata(lnext_wdata),
      .rdata(lnext_rdata)
  );

  amp_ram_sp #(
      .Depth(NumOrders),
      .Width($bits(handle_ptr_t))
  ) u_level_prev_ram (
      .clk(clk),
      .en(lprev_en),
      .we(lprev_we),
      .addr(lprev_addr),
      .wdata(lprev_wdata),
      .rdata(lprev_rdata)
  );

  // ---------------------------------------------------------------------------
  // FREE LIST
  // ---------------------------------------------------------------------------
  amp_store_free_list u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_handle(alloc_handle),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_handle(free_handle),
      .free_ready(free_ready),
      .live_orders(live_orders)
  );

  // ---------------------------------------------------------------------------
  // SESSIONS
  // ---------------------------------------------------------------------------
  amp_store_session u_session (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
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
      .lane_rd_data(lane_rd_data)
  );

endmodule
