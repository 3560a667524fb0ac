// Ports of amp_top as the testbench classes drive and sample them.
interface amp_top_if (
    input logic clk
);
  import amp_pkg::*;

  logic                                   rst_n;
  ts_t                                    tod;
  bit                                     tod_hold;  // a test sets tod itself
  longint unsigned                        cycle;
  logic                                   init_done;

  // lanes, one element a lane
  logic                                   s_tvalid       [NumLanes];
  logic                                   s_tready       [NumLanes];
  logic            [IngressDataWidth-1:0] s_tdata        [NumLanes];
  logic                                   s_tlast        [NumLanes];

  // egress streams
  logic                                   rpt_tvalid;
  logic                                   rpt_tready;
  logic            [ ReportDataWidth-1:0] rpt_tdata;
  logic                                   rpt_tlast;
  logic                                   md_tvalid;
  logic                                   md_tready;
  logic            [     MdDataWidth-1:0] md_tdata;
  logic                                   md_tlast;

  // registers
  logic                                   s_axil_awvalid;
  logic                                   s_axil_awready;
  logic            [   AxilAddrWidth-1:0] s_axil_awaddr;
  logic                                   s_axil_wvalid;
  logic                                   s_axil_wready;
  logic            [   AxilDataWidth-1:0] s_axil_wdata;
  logic            [ AxilDataWidth/8-1:0] s_axil_wstrb;
  logic                                   s_axil_bvalid;
  logic                                   s_axil_bready;
  logic            [                 1:0] s_axil_bresp;
  logic                                   s_axil_arvalid;
  logic                                   s_axil_arready;
  logic            [   AxilAddrWidth-1:0] s_axil_araddr;
  logic                                   s_axil_rvalid;
  logic                                   s_axil_rready;
  logic            [   AxilDataWidth-1:0] s_axil_rdata;
  logic            [                 1:0] s_axil_rresp;
endinterface
