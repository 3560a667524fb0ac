// Bound checks of amp_fifo: no overflow, no underflow and data in order.
`ifndef SYNTHESIS
module amp_fifo_sva #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          Width-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          Width-1:0] out_data,
    input logic [$clog2(Depth+1)-1:0] count
);

  // REFERENCE QUEUE
  // Words are kept by sequence number. Sequence numbers in the FIFO differ by at most Depth,
  // so their low bits index the copy without collisions.
  localparam int unsigned CopyBits = $clog2(Depth + 1);

  logic            [Width-1:0] copy_q         [2**CopyBits];
  longint unsigned             push_count_q;
  longint unsigned             pop_count_q;
  longint unsigned             expected_count;
  logic            [Width-1:0] expected_front;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q <= 0;
      pop_count_q  <= 0;
    end else begin
      if (in_valid && in_ready) begin
        push_count_q <= push_count_q + 1;
      end
      if (out_valid && out_ready) begin
        pop_count_q <= pop_count_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      copy_q[push_count_q[CopyBits-1:0]] <= in_data;
    end
  end

  assign expected_count = push_count_q - pop_count_q;
  assign expected_front = copy_q[pop_count_q[CopyBits-1:0]];

  // OVERFLOW AND UNDERFLOW
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= Depth)
  else $error("%m: count %0d is above the depth %0d", count, Depth);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == Depth |-> !in_ready)
  else $error("%m: ready while full");

  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("%m: valid while empty");

  assert property (@(posedge clk) disable iff (!rst_n) 64'(count) == expected_count)
  else $error("%m: count %0d, expected %0d", count, expected_count);

  // ORDER AND STABILITY
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == expected_front)
  else $error("%m: out_data %h, expected %h", out_data, expected_front);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("%m: output changed before it was taken");

endmodule

bind amp_fifo amp_fifo_sva #(
    .Width(Width),
    .Depth(Depth)
) u_amp_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
`endif
