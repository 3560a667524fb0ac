// Report and market-data publisher behind the match core.
module amp_publisher
  import amp_pkg::*;
#(
    parameter int unsigned ReportQueueDepth = 8,
    parameter int unsigned MdQueueDepth = 8,
    localparam int unsigned ReportLevelWidth = $clog2(ReportQueueDepth + 1),
    localparam int unsigned MdLevelWidth = $clog2(MdQueueDepth + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                init_done,
    // book output
    input  logic                                book_valid,
    output logic                                book_ready,
    input  book_out_t                           book,
    // reject queues
    input  logic         [        NumLanes-1:0] lane_rej_valid,
    output logic         [        NumLanes-1:0] lane_rej_ready,
    input  lane_reject_t                        lane_rej            [NumLanes],
    input  logic                                late_rej_valid,
    output logic                                late_rej_ready,
    input  lane_reject_t                        late_rej,
    // report stream
    output logic                                rpt_tvalid,
    input  logic                                rpt_tready,
    output logic         [ ReportDataWidth-1:0] rpt_tdata,
    output logic                                rpt_tlast,
    // market-data stream
    output logic                                md_tvalid,
    input  logic                                md_tready,
    output logic         [     MdDataWidth-1:0] md_tdata,
    output logic                                md_tlast,
    // queue levels for status
    output logic         [ReportLevelWidth-1:0] pub_csr_report_level,
    output logic         [    MdLevelWidth-1:0] pub_csr_md_level
);

  localparam int unsigned MdBits = MdBytes * 8;

  // report queue entry: a report, or the end mark of an event whose last item is market data
  typedef struct packed {
    logic    end_token;
    logic    last;
    report_t report;
  } report_entry_t;

  // ---------------------------------------------------------------------------
  // INPUT STEERING
  // ---------------------------------------------------------------------------
  // init_done is taken through a flop, which keeps it off the grant paths.
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  logic          report_in_ready;
  logic          md_in_ready;
  logic          book_take;
  logic          event_open;  // a report of the current event is queued without its end
  logic          report_push;
  logic          md_push;
  report_entry_t report_in;

  assign book_ready          = init_done_q && report_in_ready && md_in_ready;
  assign book_take           = book_valid && book_ready;
  assign report_push         = book_take && (!book.is_md || (book.last && event_open));
  assign md_push             = book_take && book.is_md;

  assign report_in.end_token = book.is_md;
  assign report_in.last      = book.last;
  assign report_in.report    = book.report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_open <= 1'b0;
    end else if (book_take) begin
      event_open <= !book.last && (event_open || !book.is_md);
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT PATH
  // ---------------------------------------------------------------------------
  logic          report_out_valid;
  logic          report_out_ready;
  report_entry_t report_out;

  amp_fifo #(
      .Width($bits(report_entry_t)),
      .Depth(ReportQueueDepth)
  ) u_report_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (report_push),
      .in_ready (report_in_ready),
      .in_data  (report_in),
      .out_valid(report_out_valid),
      .out_ready(report_out_ready),
      .out_data (report_out),
      .count    (pub_csr_report_level)
  );

  amp_publisher_merge u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done_q),
      .engine_valid    (report_out_valid),
      .engine_ready    (report_out_ready),
      .engine_end_token(report_out.end_token),
      .engine_last     (report_out.last),
      .engine_report   (report_out.report),
      .lane_rej_valid  (lane_rej_valid),
      .lane_rej_ready  (lane_rej_ready),
      .lane_rej        (lane_rej),
      .late_rej_valid  (late_rej_valid),
      .late_rej_ready  (late_rej_ready),
      .late_rej        (late_rej),
      .rpt_tvalid      (rpt_tvalid),
      .rpt_tready      (rpt_tready),
      .rpt_tdata       (rpt_tdata),
      .rpt_tlast       (rpt_tlast)
  );

  // ---------------------------------------------------------------------------
  // MARKET-DATA PATH
  // ---------------------------------------------------------------------------
  logic              md_out_valid;
  logic              md_out_ready;
  md_t               md_out;
  logic              md_load_valid;
  logic              md_load_ready;
  logic [MdBits-1:0] md_load_data;
  seq_t              md_seq;

  amp_fifo #(
      .Width($bits(md_t)),
      .Depth(MdQueueDepth)
  ) u_md_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (md_push),
      .in_ready (md_in_ready),
      .in_data  (book.md),
      .out_valid(md_out_valid),
      .out_ready(md_out_ready),
      .out_data (md_out),
      .count    (pub_csr_md_level)
  );

  function automatic logic [MdBits-1:0] md_bytes(input md_t md, input seq_t stream_seq);
    logic [MdBits-1:0] bytes;
    bytes = '0;
    bytes[MdOffType*8+:8] = md.mtype;
    bytes[MdOffSide*8+:8] = 8'(md.side);
    bytes[MdOffInstrument*8+:8] = md.instrument;
    bytes[MdOffState*8+:8] = 8'(md.state);
    bytes[MdOffStreamSeq*8+:SeqWidth] = stream_seq;
    bytes[MdOffEventSeq*8+:SeqWidth] = md.event_seq;
    bytes[MdOffPrice*8+:PriceWidth] = md.price;
    bytes[MdOffQuantity*8+:AggQtyWidth] = md.qty;
    bytes[MdOffCount*8+:32] = md.count;
    return bytes;
  endfunction

  assign md_load_valid = md_out_valid && init_done_q;
  assign md_out_ready  = md_load_valid && md_load_ready;
  assign md_load_data  = md_bytes(md_out, md_seq);

  amp_publisher_seq u_md_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .take (md_out_ready),
      .seq  (md_seq)
  );

  amp_publisher_beats #(
      .BeatWidth(MdDataWidth)
  ) u_md_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(md_load_valid),
      .load_ready(md_load_ready),
      .load_data (md_load_data),
      .tvalid    (md_tvalid),
      .tready    (md_tready),
      .tdata     (md_tdata),
      .tlast     (md_tlast)
  );

endmodule
