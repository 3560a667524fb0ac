// RAM array in flops up to 4,096 bits, else in tiles of one macro shape.
module amp_ram_array #(
    parameter int unsigned Depth   = 2,
    parameter int unsigned Width   = 1,
    parameter bit          Regfile = 1'b0
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data
);

  if (Depth < 2 || Width < 1) begin : g_size_error
    $error("amp_ram_array: Depth must be at least 2 and Width at least 1");
  end

  if (Depth * Width <= amp_ram_pkg::FlopBitsMax) begin : g_flops
    amp_ram_flops #(
        .Depth(Depth),
        .Width(Width)
    ) u_flops (
        .clk(clk),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : g_tiles
    localparam amp_ram_pkg::ram_shape_t Shape = amp_ram_pkg::best_shape(Regfile, Depth, Width);
    localparam int unsigned TileDepth = Shape.depth;
    localparam int unsigned TileWidth = Shape.width;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned AddressWidth = $clog2(Depth);
    localparam int unsigned TileAddressWidth = $clog2(TileDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 2 ** RowWidth;  // rows a row index can name

    logic [TileAddressWidth-1:0]            rd_tile_addr;
    logic [TileAddressWidth-1:0]            wr_tile_addr;
    logic [        RowWidth-1:0]            rd_row;
    logic [        RowWidth-1:0]            wr_row;
    logic [        RowSlots-1:0][Width-1:0] row_rd_data;  // rows past the last read zero
    logic                                   read_q;
    logic [        RowWidth-1:0]            rd_row_q;
    logic [           Width-1:0]            hold_q;

    // ADDRESS SPLIT
    if (Rows == 1) begin : g_one_row
      assign rd_tile_addr = TileAddressWidth'(rd_addr);
      assign wr_tile_addr = TileAddressWidth'(wr_addr);
      assign rd_row = '0;
      assign wr_row = '0;
    end else begin : g_rows
      assign rd_tile_addr = rd_addr[TileAddressWidth-1:0];
      assign wr_tile_addr = wr_addr[TileAddressWidth-1:0];
      assign rd_row = rd_addr[AddressWidth-1:TileAddressWidth];
      assign wr_row = wr_addr[AddressWidth-1:TileAddressWidth];
    end

    // TILES
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        localparam int unsigned Low = column * TileWidth;
        localparam int unsigned Bits = (Width - Low < TileWidth) ? Width - Low : TileWidth;

        amp_ram_tile_macro #(
            .Regfile(Regfile),
            .TileDepth(TileDepth),
            .TileWidth(TileWidth),
            .Width(Bits)
        ) u_tile (
            .clk(clk),
            .rd_en(rd_en && rd_row == RowWidth'(row)),
            .rd_addr(rd_tile_addr),
            .rd_data(row_rd_data[row][Low+:Bits]),
            .wr_en(wr_en && wr_row == RowWidth'(row)),
            .wr_addr(wr_tile_addr),
            .wr_data(wr_data[Low+:Bits])
        );
      end
    end

    // A row index has room for more rows than a count that is not a power of two, so the
    // output select sees zero rows there and never reads past the end of row_rd_data.
    for (genvar row = Rows; row < RowSlots; row++) begin : g_no_row
      assign row_rd_data[row] = '0;
    end

    // OUTPUT SELECT AND HOLD
    // A tile output changes on a write to its own tile, so the word of the last read is kept
    // in hold_q. read_q is rewritten every cycle and needs no reset.
    always_ff @(posedge clk) begin
      read_q <= rd_en;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= rd_data;
      end
    end

    assign rd_data = read_q ? row_rd_data[rd_row_q] : hold_q;
  end

endmodule
