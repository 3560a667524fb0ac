// Output queue of reports and market-data requests, in event order.
module amp_core_report
  import amp_pkg::*;
  import amp_core_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input logic clk,
    input logic rst_n,

    // the stages and the fill loop never write in one cycle
    input logic      stage_item_valid,
    input book_out_t stage_item,
    input logic      fill_item_valid,
    input book_out_t fill_item,

    output logic      out_valid,
    input  logic      out_ready,
    output book_out_t out,

    output logic       push_ready,
    output logic [5:0] room,
    output logic       empty
);

  localparam int unsigned QueueCountWidth = $clog2(Depth + 1);

  logic                            push;
  book_out_t                       push_item;
  logic      [QueueCountWidth-1:0] count;

  assign push      = stage_item_valid || fill_item_valid;
  assign push_item = fill_item_valid ? fill_item : stage_item;

  amp_fifo #(
      .Width($bits(book_out_t)),
      .Depth(Depth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_item),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out),
      .count    (count)
  );

  assign room  = 6'(Depth) - 6'(count);
  assign empty = count == '0;

endmodule
