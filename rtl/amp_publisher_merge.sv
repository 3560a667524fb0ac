// Report stream merge of engine reports with lane and late rejects.
module amp_publisher_merge
  import amp_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               init_done,
    // engine report queue head
    input  logic                               engine_valid,
    output logic                               engine_ready,
    input  logic                               engine_end_token,
    input  logic                               engine_last,
    input  report_t                            engine_report,
    // lane and late reject queues
    input  logic         [       NumLanes-1:0] lane_rej_valid,
    output logic         [       NumLanes-1:0] lane_rej_ready,
    input  lane_reject_t                       lane_rej        [NumLanes],
    input  logic                               late_rej_valid,
    output logic                               late_rej_ready,
    input  lane_reject_t                       late_rej,
    // report stream
    output logic                               rpt_tvalid,
    input  logic                               rpt_tready,
    output logic         [ReportDataWidth-1:0] rpt_tdata,
    output logic                               rpt_tlast
);

  localparam int unsigned NumSources = NumLanes + 1;  // lane queues, then the late queue
  localparam int unsigned SourceWidth = $clog2(NumSources);
  localparam int unsigned SourceSlots = 1 << SourceWidth;  // padded to a power of two
  localparam int unsigned ReportBits = ReportBytes * 8;

  typedef logic [SourceWidth-1:0] source_t;

  // ---------------------------------------------------------------------------
  // FORMATTING
  // ---------------------------------------------------------------------------
  function automatic logic [ReportBits-1:0] engine_bytes(input report_t report,
                                                         input seq_t stream_seq);
    logic [ReportBits-1:0] bytes;
    bytes = '0;
    bytes[RptOffType*8+:8] = report.rtype;
    bytes[RptOffReason*8+:8] = report.reason;
    bytes[RptOffSide*8+:8] = 8'(report.side);
    bytes[RptOffOrderType*8+:8] = 8'(report.order_type);
    bytes[RptOffInstrument*8+:8] = report.instrument;
    bytes[RptOffLane*8+:8] = 8'(report.lane);
    bytes[RptOffSession*8+:16] = 16'(report.session);
    bytes[RptOffStreamSeq*8+:SeqWidth] = stream_seq;
    bytes[RptOffEventSeq*8+:SeqWidth] = report.event_seq;
    bytes[RptOffTimestamp*8+:TsWidth] = report.ts;
    bytes[RptOffCoid*8+:CoidWidth] = report.coid;
    bytes[RptOffPrice*8+:PriceWidth] = report.price;
    bytes[RptOffQuantity*8+:QtyWidth] = report.qty;
    bytes[RptOffLeaves*8+:QtyWidth] = report.leaves;
    bytes[RptOffFilled*8+:QtyWidth] = report.filled;
    bytes[RptOffMatchId*8+:MatchIdWidth] = report.match_id;
    bytes[RptOffAux*8+:32] = report.aux;
    return bytes;
  endfunction

  function automatic logic [ReportBits-1:0] reject_bytes(input lane_reject_t reject,
                                                         input seq_t stream_seq);
    logic [ReportBits-1:0] bytes;
    bytes = '0;
    bytes[RptOffType*8+:8] = RPT_LANE_REJECT;
    bytes[RptOffReason*8+:8] = reject.reason;
    bytes[RptOffOrderType*8+:8] = reject.msg_type;
    bytes[RptOffInstrument*8+:8] = reject.instrument;
    bytes[RptOffLane*8+:8] = 8'(reject.lane);
    bytes[RptOffSession*8+:16] = reject.session;
    bytes[RptOffStreamSeq*8+:SeqWidth] = stream_seq;
    bytes[RptOffTimestamp*8+:TsWidth] = reject.ts;
    bytes[RptOffCoid*8+:CoidWidth] = reject.coid;
    return bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // REJECT ROUND ROBIN
  // ---------------------------------------------------------------------------
  logic         [SourceSlots-1:0] reject_valid;
  lane_reject_t                   reject_record  [SourceSlots];
  source_t                        rr_pointer;
  source_t                        reject_pick;
  logic                           reject_pending;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      reject_valid[lane]  = lane_rej_valid[lane] && init_done;
      reject_record[lane] = lane_rej[lane];
    end
    reject_valid[NumLanes]  = late_rej_valid && init_done;
    reject_record[NumLanes] = late_rej;
    for (int slot = NumSources; slot < SourceSlots; slot++) begin
      reject_valid[slot]  = 1'b0;
      reject_record[slot] = '0;
    end
  end

  // first waiting source at or after the pointer
  always_comb begin
    logic [SourceWidth:0] candidate;
    reject_pick = '0;
    for (int offset = NumSources - 1; offset >= 0; offset--) begin
      candidate = {1'b0, rr_pointer} + (SourceWidth + 1)'(offset);
      if (candidate >= (SourceWidth + 1)'(NumSources)) begin
        candidate = candidate - (SourceWidth + 1)'(NumSources);
      end
      if (reject_valid[candidate[SourceWidth-1:0]]) begin
        reject_pick = candidate[SourceWidth-1:0];
      end
    end
  end

  assign reject_pending = |reject_valid;

  // ---------------------------------------------------------------------------
  // GRANT
  // ---------------------------------------------------------------------------
  logic mid_event;  // reports of an unfinished event have left
  logic reject_turn;  // an engine event went last, so a waiting reject goes next
  logic engine_is_report;
  logic end_pop;
  logic boundary;
  logic grant_reject;
  logic grant_engine;
  logic load_valid;
  logic load_ready;
  logic load_take;
  seq_t report_seq;
  seq_t reject_seq;
  logic [ReportBits-1:0] load_data;

  assign engine_is_report = engine_valid && !engine_end_token && init_done;
  assign end_pop = engine_valid && engine_end_token;
  assign boundary = !mid_event || end_pop;
  assign grant_reject = boundary && reject_pending && (reject_turn || !engine_is_report);
  assign grant_engine = engine_is_report && !grant_reject;
  assign load_valid = grant_engine || grant_reject;
  assign load_take = load_valid && load_ready;

  assign engine_ready = end_pop || (load_take && grant_engine);
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_rej_ready[lane] = load_take && grant_reject && (reject_pick == source_t'(lane));
    end
    late_rej_ready = load_take && grant_reject && (reject_pick == source_t'(NumLanes));
  end

  assign load_data = grant_reject ? reject_bytes(
      reject_record[reject_pick], reject_seq
  ) : engine_bytes(
      engine_report, report_seq
  );

  // ---------------------------------------------------------------------------
  // MERGE STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_event <= 1'b0;
    end else if (load_take && grant_engine) begin
      mid_event <= !engine_last;
    end else if (end_pop) begin
      mid_event <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_turn <= 1'b0;
    end else if (load_take) begin
      reject_turn <= grant_engine;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_pointer <= '0;
    end else if (load_take && grant_reject) begin
      rr_pointer <= (reject_pick == source_t'(NumSources - 1)) ? '0 : reject_pick + 1'b1;
    end
  end

  // SEQUENCE NUMBERS
  amp_publisher_seq u_report_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .take (load_take && grant_engine),
      .seq  (report_seq)
  );

  amp_publisher_seq u_reject_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .take (load_take && grant_reject),
      .seq  (reject_seq)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  amp_publisher_beats #(
      .BeatWidth(ReportDataWidth)
  ) u_report_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_data (load_data),
      .tvalid    (rpt_tvalid),
      .tready    (rpt_tready),
      .tdata     (rpt_tdata),
      .tlast     (rpt_tlast)
  );

endmodule
