// Orders leaving the book against the minimum resting time, each paired with the report that names it.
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
    input logic       removal_judged,    // age taken at removal_judged_ts, not at the report
    input ts_t        removal_judged_ts,

    // items as the match core writes them to its output queue
    input logic      item_valid,
    input book_out_t item,

    output logic dwell_ok,    // no order leaves before its dwell but by a fill, disconnect or purge
    output logic cancel_ok,   // every cancel of a resting order names an order that left
    output logic removal_ok,  // every order that left is named by a report of its event
    output logic room_ok      // no removal or report is lost for want of room
);

  typedef struct packed {
    seq_t      seq;
    lane_t     lane;
    session_t  session;
    coid_t     coid;
    ts_t       entry_ts;
    dwell_t    dwell;
    mrt_mode_e mode;
    logic      judged;
    ts_t       judged_ts;
  } removal_t;

  typedef struct packed {
    seq_t         seq;
    lane_t        lane;
    session_t     session;
    coid_t        coid;
    report_type_e rtype;
    reason_e      reason;
    ts_t          ts;
    logic         replaced;  // the event replaced this order first
    logic         must;      // only a resting order can be named so
  } exit_t;

  // ---------------------------------------------------------------------------
  // INCOMING REMOVAL AND REPORT
  // ---------------------------------------------------------------------------
  report_t  report;
  seq_t     item_seq;
  removal_t removal_in;
  exit_t    exit_in;
  logic     exit_valid;
  logic     replace_valid_q;
  seq_t     replace_seq_q;
  lane_t    replace_lane_q;
  session_t replace_session_q;
  coid_t    replace_coid_q;

  assign report   = item.report;
  assign item_seq = item.is_md ? item.md.event_seq : report.event_seq;

  always_comb begin
    removal_in           = '0;
    removal_in.seq       = removal_seq;
    removal_in.lane      = removal_record.lane;
    removal_in.session   = removal_record.session;
    removal_in.coid      = removal_record.coid;
    removal_in.entry_ts  = removal_record.entry_ts;
    removal_in.dwell     = removal_dwell;
    removal_in.mode      = removal_mode;
    removal_in.judged    = removal_judged;
    removal_in.judged_ts = removal_judged_ts;
  end

  assign exit_valid = item_valid && !item.is_md &&
      (report.rtype == RPT_ACK_CANCEL || report.rtype == RPT_CANCELLED ||
       (report.rtype == RPT_FILL && report.leaves == '0));

  // STP may also cancel an aggressor that never rested, so its reports need no removal
  always_comb begin
    exit_in = '0;
    exit_in.seq = report.event_seq;
    exit_in.lane = report.lane;
    exit_in.session = report.session;
    exit_in.coid = report.coid;
    exit_in.rtype = report.rtype;
    exit_in.reason = report.reason;
    exit_in.ts = report.ts;
    exit_in.replaced = replace_valid_q && replace_seq_q == report.event_seq &&
        replace_lane_q == report.lane && replace_session_q == report.session &&
        replace_coid_q == report.coid;
    exit_in.must     = report.rtype == RPT_ACK_CANCEL ||
        (report.rtype == RPT_CANCELLED && (report.reason == RSN_REPLACE_FILLED ||
         report.reason == RSN_DEFERRED || report.reason == RSN_MASS_CANCEL ||
         report.reason == RSN_PURGE || report.reason == RSN_DISCONNECT));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_valid_q <= 1'b0;
    end else if (item_valid && !item.is_md && report.rtype == RPT_ACK_REPLACE) begin
      replace_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid && !item.is_md && report.rtype == RPT_ACK_REPLACE) begin
      replace_seq_q     <= report.event_seq;
      replace_lane_q    <= report.lane;
      replace_session_q <= report.session;
      replace_coid_q    <= report.coid;
    end
  end

  // ---------------------------------------------------------------------------
  // PAIR VERDICT
  // ---------------------------------------------------------------------------
  // A replace passed its own MRT check, so an STP stop of the order it moved
  // is not held to the dwell. An uncross judges age at the last message event.
  function automatic logic young_cancel(removal_t removal, exit_t exit_report);
    ts_t  judged_ts;
    logic cancel;
    logic exempt;
    logic young;
    judged_ts = removal.judged ? removal.judged_ts : exit_report.ts;
    cancel = exit_report.rtype == RPT_ACK_CANCEL || exit_report.rtype == RPT_CANCELLED;
    exempt = exit_report.rtype == RPT_CANCELLED && (exit_report.reason == RSN_DISCONNECT ||
        exit_report.reason == RSN_PURGE || (exit_report.reason == RSN_STP && exit_report.replaced));
    young = removal.mode != MRT_OFF && (judged_ts < removal.entry_ts ||
        judged_ts - removal.entry_ts < ts_t'(removal.dwell));
    return cancel && !exempt && young;
  endfunction

  function automatic logic names(removal_t removal, exit_t exit_report);
    return removal.seq == exit_report.seq && removal.lane == exit_report.lane &&
        removal.session == exit_report.session && removal.coid == exit_report.coid;
  endfunction

  // ---------------------------------------------------------------------------
  // WAITING REMOVALS AND REPORTS
  // ---------------------------------------------------------------------------
  // A removal and its report come in either order, but both before the first
  // item of a later event, so whatever still waits when the item stream moves
  // on to another event stays unpaired.
  removal_t removal_q      [Depth];
  logic     removal_valid_q[Depth];
  exit_t    exit_q         [Depth];
  logic     exit_valid_q   [Depth];
  removal_t removal_d      [Depth];
  logic     removal_valid_d[Depth];
  exit_t    exit_d         [Depth];
  logic     exit_valid_d   [Depth];
  seq_t     last_seq_q;

  always_comb begin
    logic moved_on;
    logic item_paired;
    logic removal_paired;
    logic removal_placed;
    logic exit_placed;
    moved_on       = item_valid && item_seq != last_seq_q;
    dwell_ok       = 1'b1;
    cancel_ok      = 1'b1;
    removal_ok     = 1'b1;
    room_ok        = 1'b1;
    item_paired    = 1'b0;
    removal_paired = 1'b0;
    removal_d      = removal_q;
    exit_d         = exit_q;

    // unpaired at the end of their event
    for (int k = 0; k < Depth; k++) begin
      removal_valid_d[k] = removal_valid_q[k];
      exit_valid_d[k]    = exit_valid_q[k];
      if (moved_on && removal_valid_q[k] && removal_q[k].seq == last_seq_q) begin
        removal_valid_d[k] = 1'b0;
        removal_ok         = 1'b0;
      end
      if (moved_on && exit_valid_q[k] && exit_q[k].seq == last_seq_q) begin
        exit_valid_d[k] = 1'b0;
        if (exit_q[k].must) begin
          cancel_ok = 1'b0;
        end
      end
    end

    // report against a waiting removal, then against the incoming one
    if (exit_valid) begin
      for (int k = 0; k < Depth; k++) begin
        if (!item_paired && removal_valid_d[k] && names(removal_q[k], exit_in)) begin
          item_paired        = 1'b1;
          removal_valid_d[k] = 1'b0;
          if (young_cancel(removal_q[k], exit_in)) begin
            dwell_ok = 1'b0;
          end
        end
      end
      if (!item_paired && removal_valid && names(removal_in, exit_in)) begin
        item_paired    = 1'b1;
        removal_paired = 1'b1;
        if (young_cancel(removal_in, exit_in)) begin
          dwell_ok = 1'b0;
        end
      end
    end

    // incoming removal against a waiting report
    if (removal_valid && !removal_paired) begin
      for (int k = 0; k < Depth; k++) begin
        if (!removal_paired && exit_valid_d[k] && names(removal_in, exit_q[k])) begin
          removal_paired  = 1'b1;
          exit_valid_d[k] = 1'b0;
          if (young_cancel(removal_in, exit_q[k])) begin
            dwell_ok = 1'b0;
          end
        end
      end
    end

    // whatever is left waits
    removal_placed = !removal_valid || removal_paired;
    exit_placed    = !exit_valid || item_paired;
    for (int k = 0; k < Depth; k++) begin
      if (!removal_placed && !removal_valid_d[k]) begin
        removal_d[k]       = removal_in;
        removal_valid_d[k] = 1'b1;
        removal_placed     = 1'b1;
      end
      if (!exit_placed && !exit_valid_d[k]) begin
        exit_d[k]       = exit_in;
        exit_valid_d[k] = 1'b1;
        exit_placed     = 1'b1;
      end
    end
    room_ok = removal_placed && exit_placed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < Depth; k++) begin
        removal_valid_q[k] <= 1'b0;
        exit_valid_q[k]    <= 1'b0;
      end
      last_seq_q <= '0;
    end else begin
      for (int k = 0; k < Depth; k++) begin
        removal_valid_q[k] <= removal_valid_d[k];
        exit_valid_q[k]    <= exit_valid_d[k];
      end
      if (item_valid) begin
        last_seq_q <= item_seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Depth; k++) begin
      removal_q[k] <= removal_d[k];
      exit_q[k]    <= exit_d[k];
    end
  end

  logic unused_fields;

  assign unused_fields = ^{removal_record, report, item.last};

endmodule
