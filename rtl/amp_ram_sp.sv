// Single-port RAM wrapper with a one-cycle read that holds until the next read.
module amp_ram_sp #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  amp_ram_array #(
      .Depth  (Depth),
      .Width  (Width),
      .Regfile(1'b0)
  ) u_array (
      .clk(clk),
      .rd_en(en && !we),
      .rd_addr(addr),
      .rd_data(rdata),
      .wr_en(en && we),
      .wr_addr(addr),
      .wr_data(wdata)
  );

endmodule
