// Shapes of the ASAP7 fakeram and fakeregfile macros, each on the one RAM model.
`timescale 1ns / 1ps

// SINGLE PORT
// One access a cycle when ce_in is high. A write also reads, so rd_out then takes the old word.
`define AMP_GLS_SINGLE_PORT(name, depth, width) \
module name ( \
    input  logic                     clk, \
    input  logic                     ce_in, \
    input  logic                     we_in, \
    input  logic [$clog2(depth)-1:0] addr_in, \
    input  logic [        width-1:0] wd_in, \
    output logic [        width-1:0] rd_out \
); \
  amp_gls_ram #( \
      .Depth(depth), \
      .Width(width) \
  ) u_ram ( \
      .rd_clk (clk), \
      .rd_en  (ce_in), \
      .rd_addr(addr_in), \
      .rd_data(rd_out), \
      .wr_clk (clk), \
      .wr_en  (ce_in && we_in), \
      .wr_addr(addr_in), \
      .wr_data(wd_in), \
      .wr_mask({width{1'b1}}) \
  ); \
endmodule

// REGISTER FILE
// One read and one masked write a cycle, each on its own clock.
`define AMP_GLS_REGFILE(name, depth, width) \
module name ( \
    input  logic                     rclk, \
    input  logic                     ren_in, \
    input  logic [$clog2(depth)-1:0] raddr_in, \
    output logic [        width-1:0] rdata_out, \
    input  logic                     wclk, \
    input  logic                     wen_in, \
    input  logic [$clog2(depth)-1:0] waddr_in, \
    input  logic [        width-1:0] wdata_in, \
    input  logic [        width-1:0] wmask_in \
); \
  amp_gls_ram #( \
      .Depth(depth), \
      .Width(width) \
  ) u_ram ( \
      .rd_clk (rclk), \
      .rd_en  (ren_in), \
      .rd_addr(raddr_in), \
      .rd_data(rdata_out), \
      .wr_clk (wclk), \
      .wr_en  (wen_in), \
      .wr_addr(waddr_in), \
      .wr_data(wdata_in), \
      .wr_mask(wmask_in) \
  ); \
endmodule

`AMP_GLS_SINGLE_PORT(fakeram7_64x21, 64, 21)
`AMP_GLS_SINGLE_PORT(fakeram7_64x25, 64, 25)
`AMP_GLS_SINGLE_PORT(fakeram7_64x28, 64, 28)
`AMP_GLS_SINGLE_PORT(fakeram7_64x256, 64, 256)
`AMP_GLS_SINGLE_PORT(fakeram7_128x64, 128, 64)
`AMP_GLS_SINGLE_PORT(fakeram7_256x32, 256, 32)
`AMP_GLS_SINGLE_PORT(fakeram7_256x34, 256, 34)
`AMP_GLS_SINGLE_PORT(fakeram7_256x256, 256, 256)
`AMP_GLS_SINGLE_PORT(fakeram7_2048x39, 2048, 39)

`AMP_GLS_REGFILE(fakeregfile_32x46, 32, 46)
`AMP_GLS_REGFILE(fakeregfile_64x64, 64, 64)
`AMP_GLS_REGFILE(fakeregfile_128x64, 128, 64)

`undef AMP_GLS_SINGLE_PORT
`undef AMP_GLS_REGFILE
