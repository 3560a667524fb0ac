// One ASAP7 fakeram or fakeregfile macro, or its model in simulation.
module amp_ram_tile_macro #(
    parameter bit          Regfile   = 1'b0,
    parameter int unsigned TileDepth = 2048,
    parameter int unsigned TileWidth = 39,
    parameter int unsigned Width     = 39
) (
    input  logic                         clk,
    input  logic                         rd_en,
    input  logic [$clog2(TileDepth)-1:0] rd_addr,
    output logic [            Width-1:0] rd_data,
    input  logic                         wr_en,
    input  logic [$clog2(TileDepth)-1:0] wr_addr,
    input  logic [            Width-1:0] wr_data
);

  localparam int unsigned AddressWidth = $clog2(TileDepth);

  if (Width > TileWidth) begin : g_width_error
    $error("amp_ram_tile_macro: Width is above TileWidth");
  end

  logic                    macro_rd_en;
  logic [AddressWidth-1:0] macro_rd_addr;

  // PORT SHARING
  // The single-port macro reads on every access, so a write also returns the old word.
  if (Regfile) begin : g_regfile_ports
    assign macro_rd_en   = rd_en;
    assign macro_rd_addr = rd_addr;
  end else begin : g_single_port
    assign macro_rd_en   = rd_en || wr_en;
    assign macro_rd_addr = wr_en ? wr_addr : rd_addr;
  end

`ifdef SYNTHESIS
  logic [TileWidth-1:0] macro_wr_data;
  logic [TileWidth-1:0] macro_rd_data;

  assign macro_wr_data = TileWidth'(wr_data);
  assign rd_data = macro_rd_data[Width-1:0];

  `define AMP_RAM_SINGLE_PORT(macro) \
    macro u_macro ( \
        .clk(clk), \
        .ce_in(macro_rd_en), \
        .we_in(wr_en), \
        .addr_in(macro_rd_addr), \
        .wd_in(macro_wr_data), \
        .rd_out(macro_rd_data) \
    );

  `define AMP_RAM_REGFILE(macro) \
    macro u_macro ( \
        .rclk(clk), \
        .ren_in(macro_rd_en), \
        .raddr_in(macro_rd_addr), \
        .rdata_out(macro_rd_data), \
        .wclk(clk), \
        .wen_in(wr_en), \
        .waddr_in(wr_addr), \
        .wdata_in(macro_wr_data), \
        .wmask_in({TileWidth{1'b1}}) \
    );

  // MACRO
  if (Regfile && TileDepth == 32 && TileWidth == 46) begin : g_regfile_32x46
    `AMP_RAM_REGFILE(fakeregfile_32x46)
  end else if (Regfile && TileDepth == 64 && TileWidth == 64) begin : g_regfile_64x64
    `AMP_RAM_REGFILE(fakeregfile_64x64)
  end else if (Regfile && TileDepth == 128 && TileWidth == 64) begin : g_regfile_128x64
    `AMP_RAM_REGFILE(fakeregfile_128x64)
  end else if (!Regfile && TileDepth == 64 && TileWidth == 21) begin : g_ram_64x21
    `AMP_RAM_SINGLE_PORT(fakeram7_64x21)
  end else if (!Regfile && TileDepth == 64 && TileWidth == 25) begin : g_ram_64x25
    `AMP_RAM_SINGLE_PORT(fakeram7_64x25)
  end else if (!Regfile && TileDepth == 64 && TileWidth == 28) begin : g_ram_64x28
    `AMP_RAM_SINGLE_PORT(fakeram7_64x28)
  end else if (!Regfile && TileDepth == 64 && TileWidth == 256) begin : g_ram_64x256
    `AMP_RAM_SINGLE_PORT(fakeram7_64x256)
  end else if (!Regfile && TileDepth == 128 && TileWidth == 64) begin : g_ram_128x64
    `AMP_RAM_SINGLE_PORT(fakeram7_128x64)
  end else if (!Regfile && TileDepth == 256 && TileWidth == 32) begin : g_ram_256x32
    `AMP_RAM_SINGLE_PORT(fakeram7_256x32)
  end else if (!Regfile && TileDepth == 256 && TileWidth == 34) begin : g_ram_256x34
    `AMP_RAM_SINGLE_PORT(fakeram7_256x34)
  end else if (!Regfile && TileDepth == 256 && TileWidth == 256) begin : g_ram_256x256
    `AMP_RAM_SINGLE_PORT(fakeram7_256x256)
  end else if (!Regfile && TileDepth == 2048 && TileWidth == 39) begin : g_ram_2048x39
    `AMP_RAM_SINGLE_PORT(fakeram7_2048x39)
  end else begin : g_no_macro
    $error("amp_ram_tile_macro: no macro has this shape");
  end

  `undef AMP_RAM_SINGLE_PORT
  `undef AMP_RAM_REGFILE
`else
  // MODEL
  amp_ram_flops #(
      .Depth(TileDepth),
      .Width(Width)
  ) u_model (
      .clk(clk),
      .rd_en(macro_rd_en),
      .rd_addr(macro_rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  if (!Regfile) begin : g_port_check
    always @(posedge clk) begin
      if (rd_en && wr_en) begin
        $error("%m: a single-port tile got a read and a write in one cycle");
      end
    end
  end
`endif

endmodule
