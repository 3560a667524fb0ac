// Orders leaving the book against the minimum resting time, each matched with its own report.
module amp_book_mrt_check
  import amp_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,

    // order whose handle the match core returns
    input logic       removal_valid,
    input seq_t       removal_seq,
    input order_rec_t removal_record,
    input dwell_t     removal_dwell,
    input mrt_mode_e  removal_mode,

    // book output
    input logic      out_valid,
    input logic      out_ready,
    input book_out_t out,

    output logic dwell_ok,    // no order leaves before its dwell but by a fill, disconnect or purge
    output logic removal_ok,  // every cancel of a resting order names an order that left
    output logic room_ok      // no removal is lost for want of room
);

  typedef struct packed {
    seq_t      seq;
    lane_t     lane;
    session_t  session;
    coid_t     coid;
    ts_t       entry_ts;
    dwell_t    dwell;
    mrt_mode_e mode;
  } removal_t;

  // ---------------------------------------------------------------------------
  // REPORT OF THE OLDEST REMOVAL
  // ---------------------------------------------------------------------------
  // Removals wait in event order, and the reports of an event leave in the
  // order its orders left, so a report can only name the oldest one.
  removal_t entry_q       [Depth];
  logic     valid_q       [Depth];
  report_t  report;
  logic     item_take;
  logic     report_take;
  seq_t     item_seq;
  logic     head_match;
  logic     cancel_report;
  logic     fill_exit;
  logic     exempt;
  logic     young;
  logic     must_match;
  logic     pop;

  assign report = out.report;
  assign item_take = out_valid && out_ready;
  assign report_take = item_take && !out.is_md;
  assign item_seq = out.is_md ? out.md.event_seq : report.event_seq;

  assign head_match = report_take && valid_q[0] && entry_q[0].seq == report.event_seq &&
      entry_q[0].lane == report.lane && entry_q[0].session == report.session &&
      entry_q[0].coid == report.coid;

  assign cancel_report = report.rtype == RPT_ACK_CANCEL || report.rtype == RPT_CANCELLED;
  assign fill_exit = report.rtype == RPT_FILL && report.leaves == '0;
  assign exempt = report.rtype == RPT_CANCELLED &&
      (report.reason == RSN_DISCONNECT || report.reason == RSN_PURGE);

  // age in nanoseconds, with an event ahead of the entry counted as young
  assign young = entry_q[0].mode != MRT_OFF &&
      (report.ts < entry_q[0].entry_ts || report.ts - entry_q[0].entry_ts < ts_t'(entry_q[0].dwell));

  // STP may also cancel an aggressor that never rested, so its reports are not required to match
  assign must_match = report_take && (report.rtype == RPT_ACK_CANCEL ||
      (report.rtype == RPT_CANCELLED && (report.reason == RSN_REPLACE_FILLED ||
       report.reason == RSN_DEFERRED || report.reason == RSN_MASS_CANCEL ||
       report.reason == RSN_PURGE || report.reason == RSN_DISCONNECT)));

  assign dwell_ok = !(head_match && cancel_report && !exempt && young);
  assign removal_ok = !must_match || head_match;
  assign pop = head_match && (cancel_report || fill_exit);

  // ---------------------------------------------------------------------------
  // QUEUE OF REMOVALS
  // ---------------------------------------------------------------------------
  // A crossing replace that fills completely leaves without a report of its
  // own, so the last item of an event drops what the event left unnamed.
  removal_t entry_d  [Depth];
  logic     valid_d  [Depth];
  removal_t incoming;
  logic     placed;

  always_comb begin
    incoming          = '0;
    incoming.seq      = removal_seq;
    incoming.lane     = removal_record.lane;
    incoming.session  = removal_record.session;
    incoming.coid     = removal_record.coid;
    incoming.entry_ts = removal_record.entry_ts;
    incoming.dwell    = removal_dwell;
    incoming.mode     = removal_mode;
  end

  always_comb begin
    logic dropping;
    int   first;
    int   shift;
    first    = pop ? 1 : 0;
    shift    = first;
    dropping = item_take && out.last;
    for (int k = 0; k < Depth; k++) begin
      if (k >= first) begin
        if (dropping && valid_q[k] && entry_q[k].seq == item_seq) begin
          shift = k + 1;
        end else begin
          dropping = 1'b0;
        end
      end
    end
    for (int k = 0; k < Depth; k++) begin
      if (k + shift < Depth) begin
        entry_d[k] = entry_q[k+shift];
        valid_d[k] = valid_q[k+shift];
      end else begin
        entry_d[k] = '0;
        valid_d[k] = 1'b0;
      end
    end
    placed = !removal_valid;
    for (int k = 0; k < Depth; k++) begin
      if (!placed && !valid_d[k]) begin
        entry_d[k] = incoming;
        valid_d[k] = 1'b1;
        placed     = 1'b1;
      end
    end
  end

  assign room_ok = placed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < Depth; k++) begin
        valid_q[k] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < Depth; k++) begin
        valid_q[k] <= valid_d[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Depth; k++) begin
      entry_q[k] <= entry_d[k];
    end
  end

  logic unused_fields;

  assign unused_fields = ^{removal_record, report};

endmodule
