// Flop array with one registered read port and one write port.
module amp_ram_flops #(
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

  logic [Width-1:0] word_q[Depth];

  // STORAGE
  // A plain always block, because the simulation fill below writes the array too.
  always @(posedge clk) begin
    if (wr_en) begin
      word_q[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= word_q[rd_addr];
    end
  end

`ifndef SYNTHESIS
  // RANDOM START CONTENTS
  initial begin : fill_random
    logic [Width-1:0] fill_word;
    logic [     31:0] random_bits;
    void'($urandom(amp_ram_pkg::fill_seed($sformatf("%m"))));
    random_bits = '0;
    // Both loops stay rolled. Verilator unrolls them once per instance, and in the coverage
    // build of the top testbench they made most of the C++.
    /* verilator unroll_disable */
    for (int unsigned index = 0; index < Depth; index++) begin
      /* verilator unroll_disable */
      for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
        if (bit_index[4:0] == 5'd0) begin
          random_bits = $urandom();
        end
        fill_word[bit_index] = random_bits[bit_index[4:0]];
      end
      word_q[index] = fill_word;
    end
  end

  // ADDRESS RANGE
  if (Depth != 2 ** $clog2(Depth)) begin : g_range_check
    always @(posedge clk) begin
      if (rd_en && 32'(rd_addr) >= Depth) begin
        $error("%m: read address %0d is outside the %0d words", rd_addr, Depth);
      end
      if (wr_en && 32'(wr_addr) >= Depth) begin
        $error("%m: write address %0d is outside the %0d words", wr_addr, Depth);
      end
    end
  end
`endif

endmodule
