// AXI4-Lite handshake checks of the register block.
`ifndef SYNTHESIS
module amp_csr_sva
  import amp_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input logic                       s_awvalid,
    input logic                       s_awready,
    input logic [  AxilAddrWidth-1:0] s_awaddr,
    input logic                       s_wvalid,
    input logic                       s_wready,
    input logic [  AxilDataWidth-1:0] s_wdata,
    input logic [AxilDataWidth/8-1:0] s_wstrb,
    input logic                       s_bvalid,
    input logic                       s_bready,
    input logic [                1:0] s_bresp,
    input logic                       s_arvalid,
    input logic                       s_arready,
    input logic [  AxilAddrWidth-1:0] s_araddr,
    input logic                       s_rvalid,
    input logic                       s_rready,
    input logic [  AxilDataWidth-1:0] s_rdata,
    input logic [                1:0] s_rresp,
    input logic                       session_wr_valid,
    input logic                       shadow_wr_valid,
    input logic                       shadow_rd_en,
    input logic                       live_rd_en
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held_while_stalled(valid, ready, payload);
    valid && !ready |=> (valid && $stable(
        payload
    ));
  endproperty

  // ---------------------------------------------------------------------------
  // MASTER SIDE
  // ---------------------------------------------------------------------------
  assert property (held_while_stalled(s_awvalid, s_awready, s_awaddr))
  else $error("AW changed before its handshake");

  assert property (held_while_stalled(s_wvalid, s_wready, {s_wdata, s_wstrb}))
  else $error("W changed before its handshake");

  assert property (held_while_stalled(s_arvalid, s_arready, s_araddr))
  else $error("AR changed before its handshake");

  // ---------------------------------------------------------------------------
  // SLAVE SIDE
  // ---------------------------------------------------------------------------
  assert property (held_while_stalled(s_bvalid, s_bready, s_bresp))
  else $error("B changed before its handshake");

  assert property (held_while_stalled(s_rvalid, s_rready, {s_rdata, s_rresp}))
  else $error("R changed before its handshake");

  assert property (!init_done |-> !s_awready && !s_wready && !s_arready)
  else $error("AXI4-Lite ready before initialization");

  assert property (s_awready == s_wready)
  else $error("AW and W taken apart");

  assert property (s_awready |-> s_awvalid && s_wvalid)
  else $error("write ready without a full write");

  assert property (s_arready |-> s_arvalid)
  else $error("read ready without a read");

  assert property (s_bvalid |-> s_bresp == 2'b00 || s_bresp == 2'b10)
  else $error("write response other than OKAY or SLVERR");

  assert property (s_rvalid |-> s_rresp == 2'b00 || s_rresp == 2'b10)
  else $error("read response other than OKAY or SLVERR");

  // ---------------------------------------------------------------------------
  // ONE ACCESS AT A TIME
  // ---------------------------------------------------------------------------
  logic write_open;
  logic read_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (s_awvalid && s_awready) write_open <= 1'b1;
      else if (s_bvalid && s_bready) write_open <= 1'b0;
      if (s_arvalid && s_arready) read_open <= 1'b1;
      else if (s_rvalid && s_rready) read_open <= 1'b0;
    end
  end

  assert property (s_awready |-> !write_open && !read_open)
  else $error("write taken while an access is open");

  assert property (s_arready |-> !write_open && !read_open)
  else $error("read taken while an access is open");

  assert property (s_bvalid |-> write_open)
  else $error("write response without a write");

  assert property (s_rvalid |-> read_open)
  else $error("read response without a read");

  // ---------------------------------------------------------------------------
  // UNIT WRITES
  // ---------------------------------------------------------------------------
  assert property (session_wr_valid |=> !session_wr_valid)
  else $error("session write longer than one cycle");

  assert property (shadow_wr_valid |=> !shadow_wr_valid)
  else $error("shadow write longer than one cycle");

  // ---------------------------------------------------------------------------
  // TABLE READS
  // ---------------------------------------------------------------------------
  assert property (!(shadow_rd_en && live_rd_en))
  else $error("shadow and live tables read together");

  assert property (shadow_rd_en || live_rd_en |-> read_open)
  else $error("table read outside a read access");

  assert property (shadow_rd_en || live_rd_en |=> !shadow_rd_en && !live_rd_en)
  else $error("table read longer than one cycle");

endmodule

bind amp_csr amp_csr_sva u_csr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .s_awvalid       (s_awvalid),
    .s_awready       (s_awready),
    .s_awaddr        (s_awaddr),
    .s_wvalid        (s_wvalid),
    .s_wready        (s_wready),
    .s_wdata         (s_wdata),
    .s_wstrb         (s_wstrb),
    .s_bvalid        (s_bvalid),
    .s_bready        (s_bready),
    .s_bresp         (s_bresp),
    .s_arvalid       (s_arvalid),
    .s_arready       (s_arready),
    .s_araddr        (s_araddr),
    .s_rvalid        (s_rvalid),
    .s_rready        (s_rready),
    .s_rdata         (s_rdata),
    .s_rresp         (s_rresp),
    .session_wr_valid(session_wr.valid),
    .shadow_wr_valid (shadow_wr.valid),
    .shadow_rd_en    (shadow_rd_en),
    .live_rd_en      (live_rd_en)
);
`endif
