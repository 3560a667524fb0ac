// Top-level testbench of amp_top: clock, time of day, reset checks and the environment.
`timescale 1ns / 1ps

module amp_top_tb;
  import amp_pkg::*;
  import amp_top_env_pkg::*;

  localparam longint unsigned TodStart = 64'd1_000_000;

  logic clk;
  amp_top_if top_if (.clk(clk));
  amp_top_env env;
  amp_top_cover u_cover (.top_if(top_if));

  // ---------------------------------------------------------------------------
  // CLOCK AND TIME OF DAY
  // ---------------------------------------------------------------------------
  initial begin
    clk = 0;
    forever #1.25 clk = ~clk;
  end

  // 2.5 ns a cycle, kept in whole ns as 2 and 3 in turn. The bus stops at 2^64 - 1 rather
  // than wrap, since it never decreases.
  initial begin
    longint unsigned tod_start;
    longint unsigned step;
    // +tod_start is hex, since Verilator caps a decimal plusarg at 2^63 - 1
    if (!$value$plusargs("tod_start=%h", tod_start)) tod_start = TodStart;
    top_if.tod      = tod_start;
    top_if.tod_hold = 0;
    top_if.cycle    = 0;
    forever begin
      @(posedge clk);
      step = (top_if.cycle % 2 == 1) ? 3 : 2;
      if (!top_if.tod_hold)
        top_if.tod <= (top_if.tod > ~64'd0 - step) ? ~64'd0 : top_if.tod + step;
      top_if.cycle <= top_if.cycle + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // DEVICE UNDER TEST
  // ---------------------------------------------------------------------------
  logic [NumLanes-1:0]                       s_tvalid;
  logic [NumLanes-1:0]                       s_tready;
  logic [NumLanes-1:0][IngressDataWidth-1:0] s_tdata;
  logic [NumLanes-1:0]                       s_tlast;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    assign s_tvalid[l] = top_if.s_tvalid[l];
    assign s_tdata[l] = top_if.s_tdata[l];
    assign s_tlast[l] = top_if.s_tlast[l];
    assign top_if.s_tready[l] = s_tready[l];
  end

  amp_top dut (
      .clk           (clk),
      .rst_n         (top_if.rst_n),
      .tod           (top_if.tod),
      .s_tvalid      (s_tvalid),
      .s_tready      (s_tready),
      .s_tdata       (s_tdata),
      .s_tlast       (s_tlast),
      .rpt_tvalid    (top_if.rpt_tvalid),
      .rpt_tready    (top_if.rpt_tready),
      .rpt_tdata     (top_if.rpt_tdata),
      .rpt_tlast     (top_if.rpt_tlast),
      .md_tvalid     (top_if.md_tvalid),
      .md_tready     (top_if.md_tready),
      .md_tdata      (top_if.md_tdata),
      .md_tlast      (top_if.md_tlast),
      .s_axil_awvalid(top_if.s_axil_awvalid),
      .s_axil_awready(top_if.s_axil_awready),
      .s_axil_awaddr (top_if.s_axil_awaddr),
      .s_axil_wvalid (top_if.s_axil_wvalid),
      .s_axil_wready (top_if.s_axil_wready),
      .s_axil_wdata  (top_if.s_axil_wdata),
      .s_axil_wstrb  (top_if.s_axil_wstrb),
      .s_axil_bvalid (top_if.s_axil_bvalid),
      .s_axil_bready (top_if.s_axil_bready),
      .s_axil_bresp  (top_if.s_axil_bresp),
      .s_axil_arvalid(top_if.s_axil_arvalid),
      .s_axil_arready(top_if.s_axil_arready),
      .s_axil_araddr (top_if.s_axil_araddr),
      .s_axil_rvalid (top_if.s_axil_rvalid),
      .s_axil_rready (top_if.s_axil_rready),
      .s_axil_rdata  (top_if.s_axil_rdata),
      .s_axil_rresp  (top_if.s_axil_rresp),
      .init_done     (top_if.init_done)
  );

  // ---------------------------------------------------------------------------
  // PORTS IN RESET AND INITIALIZATION
  // ---------------------------------------------------------------------------
  // The check starts on the second edge in reset: after a random start, a synchronized reset
  // that was already low has no falling edge, so flops clear only at the first clock edge.
  int reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= top_if.rst_n ? 0 : reset_edges + 1;
    if (env != null) begin
      if (!top_if.rst_n && reset_edges >= 1 && (s_tready != '0 || top_if.rpt_tvalid || top_if.md_tvalid ||
                            top_if.s_axil_awready || top_if.s_axil_wready ||
                            top_if.s_axil_arready || top_if.s_axil_bvalid || top_if.s_axil_rvalid))
        env.tb_error("port active in reset");
      if (top_if.rst_n && !top_if.init_done) begin
        if (top_if.s_axil_awready || top_if.s_axil_wready || top_if.s_axil_arready)
          env.tb_error("register port ready while init_done is low");
        if (s_tready != '0) env.tb_error("lane ready while init_done is low");
      end
      if (top_if.rst_n && top_if.init_done && env.init_done_cycle == 0)
        env.init_done_cycle = top_if.cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // WATCHDOG
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (env != null && top_if.cycle >= env.watchdog_cycles) begin
      $display("watchdog: %0d messages held in the model, %0d reports, %0d market data expected",
               env.model.pending_messages(), env.model.exp_rpt.size(), env.model.exp_md.size());
      for (int l = 0; l < NumLanes; l++)
      $display(
          "watchdog: lane %0d queue %0d, frame on the bus %0d, watermark %0d, lane rejects expected %0d",
          l,
          env.gw_queue[l].size(),
          env.gw_current[l] != null,
          env.model.watermark[l],
          env.model.exp_lane_rej[l].size()
      );
      $display("TEST FAILED: watchdog after %0d cycles", top_if.cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    env = new(top_if);
    env.run();
  end

endmodule
