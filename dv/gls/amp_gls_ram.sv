// Four-state model of one ASAP7 fakeram or fakeregfile macro for gate-level simulation.
`timescale 1ns / 1ps

module amp_gls_ram #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32
) (
    input  logic                     rd_clk,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data,
    input  logic                     wr_clk,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic [        Width-1:0] wr_mask
);

  // Contents and the read register start unknown, as in silicon.
  logic [Width-1:0] word_q[Depth];

  // READ
  // Every pin is sampled at the clock edge. The read register changes only on a read and keeps
  // its word otherwise. A read in the cycle of a write to the same word returns the old word,
  // because the write lands after every read of that edge. An unknown enable merges the old and
  // the new word bit by bit, and an unknown address reads unknown.
  always @(posedge rd_clk) begin
    if (rd_en !== 1'b0) begin
      rd_data <= rd_en ? word_q[rd_addr] : rd_data;
    end
  end

  // WRITE
  // An unknown write address may hit any word, so every word turns unknown.
  always @(posedge wr_clk) begin
    if (wr_en !== 1'b0) begin
      if ($isunknown(wr_addr)) begin
        for (int unsigned index = 0; index < Depth; index++) begin
          word_q[index] <= 'x;
        end
      end else begin
        word_q[wr_addr] <= wr_en ? (wr_data & wr_mask) | (word_q[wr_addr] & ~wr_mask) :
            word_q[wr_addr];
      end
    end
  end

endmodule
