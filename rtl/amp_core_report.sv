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
  localparam int unsigned PayloadWidth = ($bits(
      report_t
  ) > $bits(
      md_t
  )) ? $bits(
      report_t
  ) : $bits(
      md_t
  );

  // A report and a market-data message share one payload field in the queue,
  // since an item is only ever one of them.
  typedef struct packed {
    logic                    is_md;
    logic                    last;
    logic [PayloadWidth-1:0] payload;
  } queued_item_t;

  logic                               push;
  book_out_t                          push_item;
  queued_item_t                       push_word;
  queued_item_t                       pop_word;
  logic         [QueueCountWidth-1:0] count;

  assign push      = stage_item_valid || fill_item_valid;
  assign push_item = fill_item_valid ? fill_item : stage_item;

  always_comb begin
    push_word.is_md = push_item.is_md;
    push_word.last = push_item.last;
    push_word.payload = push_item.is_md ? PayloadWidth'(push_item.md)
                                        : PayloadWidth'(push_item.report);
  end

  amp_fifo #(
      .Width($bits(queued_item_t)),
      .Depth(Depth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_word),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (pop_word),
      .count    (count)
  );

  always_comb begin
    out       = '0;
    out.is_md = pop_word.is_md;
    out.last  = pop_word.last;
    if (pop_word.is_md) begin
      out.md = md_t'(pop_word.payload[$bits(md_t)-1:0]);
    end else begin
      out.report = report_t'(pop_word.payload[$bits(report_t)-1:0]);
    end
  end

  assign room  = 6'(Depth) - 6'(count);
  assign empty = count == '0;

endmodule
