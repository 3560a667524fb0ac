// One-read one-write RAM wrapper that returns the old word to a read of the word being written.
module amp_ram_1r1w #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 1
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data
);

  // MACRO CHOICE
  localparam amp_ram_pkg::ram_shape_t RegfileShape = amp_ram_pkg::best_shape(1'b1, Depth, Width);
  localparam int unsigned RegfileTiles = amp_ram_pkg::tile_count(
      RegfileShape.depth, RegfileShape.width, Depth, Width
  );
  localparam bit TwoCopies = Depth * Width > amp_ram_pkg::FlopBitsMax &&
      RegfileTiles > amp_ram_pkg::RegfileTilesMax;

  if (!TwoCopies) begin : g_array
    amp_ram_array #(
        .Depth  (Depth),
        .Width  (Width),
        .Regfile(1'b1)
    ) u_array (
        .clk(clk),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : g_two_copies
    // Two single-port copies. A write goes to the copy that the read of the same cycle leaves
    // free, and one live bit per word in flops tells which copy holds the newest data.
    logic [Depth-1:0]            live_q;
    logic                        rd_copy;
    logic                        wr_copy;
    logic                        rd_copy_q;
    logic [      1:0][Width-1:0] copy_rd_data;

    assign rd_copy = live_q[rd_addr];
    assign wr_copy = rd_en ? !rd_copy : 1'b0;

    // Plain always block, because the simulation fill below writes live_q too.
    always @(posedge clk) begin
      if (wr_en) begin
        live_q[wr_addr] <= wr_copy;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_copy_q <= rd_copy;
      end
    end

    for (genvar copy = 0; copy < 2; copy++) begin : g_copy
      logic copy_rd_en;
      logic copy_wr_en;

      assign copy_rd_en = rd_en && rd_copy == 1'(copy);
      assign copy_wr_en = wr_en && wr_copy == 1'(copy);

      amp_ram_sp #(
          .Depth(Depth),
          .Width(Width)
      ) u_copy (
          .clk(clk),
          .en(copy_rd_en || copy_wr_en),
          .we(copy_wr_en),
          .addr(copy_wr_en ? wr_addr : rd_addr),
          .wdata(wr_data),
          .rdata(copy_rd_data[copy])
      );
    end

    assign rd_data = copy_rd_data[rd_copy_q];

`ifndef SYNTHESIS
    initial begin : fill_random
      void'($urandom(amp_ram_pkg::fill_seed($sformatf("%m"))));
      for (int unsigned index = 0; index < Depth; index++) begin
        live_q[index] = 1'($urandom());
      end
    end
`endif
  end

endmodule
