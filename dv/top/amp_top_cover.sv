// Cover points of the top-level ports and lanes, sampled from the port signals and the reference model.
module amp_top_cover
  import amp_pkg::*;
  import amp_ref_model_pkg::*;
(
    amp_top_if top_if
);

  // lane events
  localparam int LaneTimeout = 0;
  localparam int LaneRejoin = 1;
  localparam int LaneFuture = 2;
  localparam int LaneRegression = 3;

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  covergroup report_reason_cg with function sample (report_type_e report_type, int reason);
    lane_reject: coverpoint reason iff (report_type == RPT_LANE_REJECT) {
      bins truncated = {RSN_TRUNCATED};
      bins overlong = {RSN_OVERLONG};
      bins crc = {RSN_CRC};
      bins type_field = {RSN_TYPE};
      bins reserved = {RSN_RESERVED};
      bins field = {RSN_FIELD};
      bins session = {RSN_SESSION};
      bins ts_regression = {RSN_TS_REGRESSION};
      bins ts_future = {RSN_TS_FUTURE};
      bins late = {RSN_LATE};
    }
    engine_reject: coverpoint reason iff (report_type == RPT_REJECT) {
      bins session_closed = {RSN_SESSION_CLOSED};
      bins state = {RSN_STATE};
      bins qty_zero = {RSN_QTY_ZERO};
      bins qty_max = {RSN_QTY_MAX};
      bins price_band = {RSN_PRICE_BAND};
      bins tick = {RSN_TICK};
      bins lot = {RSN_LOT};
      bins duplicate_id = {RSN_DUPLICATE_ID};
      bins unknown_id = {RSN_UNKNOWN_ID};
      bins mismatch = {RSN_MISMATCH};
      bins cancel_pending = {RSN_CANCEL_PENDING};
      bins mrt = {RSN_MRT};
      bins wheel_full = {RSN_WHEEL_FULL};
      bins store_full = {RSN_STORE_FULL};
      bins directory_full = {RSN_DIRECTORY_FULL};
    }
    cancel: coverpoint reason iff (report_type == RPT_CANCELLED) {
      bins ioc_remainder = {RSN_IOC_REMAINDER};
      bins fok_kill = {RSN_FOK_KILL};
      bins market_remain = {RSN_MARKET_REMAIN};
      bins stp = {RSN_STP};
      bins purge = {RSN_PURGE};
      bins disconnect = {RSN_DISCONNECT};
      bins deferred = {RSN_DEFERRED};
      bins replace_filled = {RSN_REPLACE_FILLED};
      bins mass_cancel = {RSN_MASS_CANCEL};
    }
  endgroup

  covergroup egress_stall_cg with function sample (bit report_stalled, bit md_stalled);
    report_stream: coverpoint report_stalled {bins stalled = {1};}
    md_stream: coverpoint md_stalled {bins stalled = {1};}
  endgroup

  covergroup lane_cg with function sample (int lane, int lane_event);
    lane: coverpoint lane {bins lane[] = {[0 : NumLanes - 1]};}
    lane_event: coverpoint lane_event {
      bins timeout = {LaneTimeout};
      bins rejoin = {LaneRejoin};
      bins ts_future = {LaneFuture};
      bins ts_regression = {LaneRegression};
    }
    lane_x_event: cross lane, lane_event;
  endgroup

  report_reason_cg report_reason = new();
  egress_stall_cg  egress_stall = new();
  lane_cg          lane_health = new();

  // ---------------------------------------------------------------------------
  // REPORT STREAM
  // ---------------------------------------------------------------------------
  byte unsigned report_bytes[$];

  always @(posedge top_if.clk) begin
    if (!top_if.rst_n) begin
      report_bytes.delete();
    end else if (top_if.rpt_tvalid && top_if.rpt_tready) begin
      for (int i = 0; i < ReportDataWidth / 8; i++) report_bytes.push_back(top_if.rpt_tdata[8*i+:8]);
      if (top_if.rpt_tlast) begin
        if (report_bytes.size() == ReportBytes) begin
          automatic byte unsigned data[] = report_bytes;
          automatic rpt_rec_t report = rpt_decode(data);
          report_reason.sample(report_type_e'(report.rtype), report.reason);
          if (report.rtype == RPT_LANE_REJECT && report.reason == RSN_TS_FUTURE)
            lane_health.sample(report.lane, LaneFuture);
          if (report.rtype == RPT_LANE_REJECT && report.reason == RSN_TS_REGRESSION)
            lane_health.sample(report.lane, LaneRegression);
        end
        report_bytes.delete();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EGRESS STALLS
  // ---------------------------------------------------------------------------
  always @(posedge top_if.clk) begin
    if (top_if.rst_n && (top_if.rpt_tvalid || top_if.md_tvalid))
      egress_stall.sample(top_if.rpt_tvalid && !top_if.rpt_tready,
                          top_if.md_tvalid && !top_if.md_tready);
  end

  // ---------------------------------------------------------------------------
  // LANE HEALTH
  // ---------------------------------------------------------------------------
  // The model marks a lane dead once the testbench has read its timeout from lane health, and
  // live again when a later message arrives. A model reset makes every lane live, so a rise
  // counts only while the sequence numbers go on.
  bit              lane_live     [NumLanes];
  longint unsigned model_seq = 0;

  initial foreach (lane_live[l]) lane_live[l] = 1;

  always @(posedge top_if.clk) begin
    if (amp_top_tb.env != null && amp_top_tb.env.model != null) begin
      automatic amp_ref_model model = amp_top_tb.env.model;
      automatic bit continued = model.seq_next >= model_seq;
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_live[l] && !model.lane_live[l]) lane_health.sample(l, LaneTimeout);
        if (!lane_live[l] && model.lane_live[l] && continued) lane_health.sample(l, LaneRejoin);
        lane_live[l] = model.lane_live[l];
      end
      model_seq = model.seq_next;
    end
  end

endmodule
