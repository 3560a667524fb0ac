// Bound check that the handshake ports of amp_top are known once reset has ended.
module amp_top_port_check #(
    parameter int unsigned Lanes = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Lanes-1:0] s_tvalid,
    input logic [Lanes-1:0] s_tready,
    input logic             rpt_tvalid,
    input logic             rpt_tready,
    input logic             md_tvalid,
    input logic             md_tready,
    input logic             s_axil_awready,
    input logic             s_axil_wready,
    input logic             s_axil_bvalid,
    input logic             s_axil_arready,
    input logic             s_axil_rvalid,
    input logic             init_done
);

  // The testbench may hold rst_n high before its first reset, when every register of a netlist
  // is still unknown, so the checks wait for the first reset.
  bit reset_seen;

  always @(negedge rst_n) begin
    reset_seen = 1'b1;
  end

  property known(signal);
    @(posedge clk) reset_seen && rst_n |-> !$isunknown(
        signal
    );
  endproperty

  // RESET
  assert property (@(posedge clk) reset_seen |-> !$isunknown(rst_n))
  else $error("%m: rst_n unknown after the first reset");

  // LANES
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assert property (known(s_tvalid[lane]))
    else $error("%m: s_tvalid[%0d] unknown after reset", lane);

    assert property (known(s_tready[lane]))
    else $error("%m: s_tready[%0d] unknown after reset", lane);
  end

  // STREAMS AND REGISTER PORT
  localparam int unsigned Controls = 10;

  logic [Controls-1:0] control;

  assign control = {
    init_done,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready,
    md_tready,
    md_tvalid,
    rpt_tready,
    rpt_tvalid
  };

  function automatic string control_name(int unsigned index);
    case (index)
      0: return "rpt_tvalid";
      1: return "rpt_tready";
      2: return "md_tvalid";
      3: return "md_tready";
      4: return "s_axil_awready";
      5: return "s_axil_wready";
      6: return "s_axil_bvalid";
      7: return "s_axil_arready";
      8: return "s_axil_rvalid";
      default: return "init_done";
    endcase
  endfunction

  for (genvar index = 0; index < Controls; index++) begin : g_control
    assert property (known(control[index]))
    else $error("%m: %s unknown after reset", control_name(index));
  end

endmodule

// Ports only, so the same bind serves the RTL and a netlist of amp_top.
bind amp_top amp_top_port_check #(
    .Lanes(amp_pkg::NumLanes)
) u_port_check (
    .clk(clk),
    .rst_n(rst_n),
    .s_tvalid(s_tvalid),
    .s_tready(s_tready),
    .rpt_tvalid(rpt_tvalid),
    .rpt_tready(rpt_tready),
    .md_tvalid(md_tvalid),
    .md_tready(md_tready),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .init_done(init_done)
);
