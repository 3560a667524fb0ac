// Stream sequence number of the publisher, counting from 1 after reset.
module amp_publisher_seq
  import amp_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic take,   // the current number is used in this cycle
    output seq_t seq
);

  // The increment is applied one cycle after the take, so the late grant reaches only a single
  // flop and never the carry chain.
  seq_t seq_q;
  logic taken_q;

  assign seq = taken_q ? seq_q + 1'b1 : seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q   <= seq_t'(1);
      taken_q <= 1'b0;
    end else begin
      seq_q   <= seq;
      taken_q <= take;
    end
  end

endmodule
