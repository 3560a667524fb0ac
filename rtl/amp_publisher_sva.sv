// Handshake and merge checks of the publisher.
`ifndef SYNTHESIS
module amp_publisher_sva
  import amp_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               init_done,
    input logic                               book_valid,
    input logic                               book_ready,
    input book_out_t                          book,
    input logic                               report_push,
    input logic                               md_push,
    input logic         [       NumLanes-1:0] lane_rej_valid,
    input logic         [       NumLanes-1:0] lane_rej_ready,
    input lane_reject_t                       lane_rej          [NumLanes],
    input logic                               late_rej_valid,
    input logic                               late_rej_ready,
    input lane_reject_t                       late_rej,
    input logic                               rpt_tvalid,
    input logic                               rpt_tready,
    input logic         [ReportDataWidth-1:0] rpt_tdata,
    input logic                               rpt_tlast,
    input logic                               md_tvalid,
    input logic                               md_tready,
    input logic         [    MdDataWidth-1:0] md_tdata,
    input logic                               md_tlast,
    input logic                               merge_mid_event,
    input logic                               merge_end_pop,
    input logic                               merge_grant_reject,
    input logic                               merge_load_take
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // EGRESS STREAMS
  // ---------------------------------------------------------------------------
  assert property (rpt_tvalid && !rpt_tready |=> rpt_tvalid && $stable(
      rpt_tdata
  ) && $stable(
      rpt_tlast
  ))
  else $error("report beat changed while stalled");

  assert property (md_tvalid && !md_tready |=> md_tvalid && $stable(md_tdata) && $stable(md_tlast))
  else $error("market-data beat changed while stalled");

  assert property (rpt_tvalid && rpt_tready && !rpt_tlast |=> rpt_tvalid && rpt_tlast)
  else $error("report second beat missing");

  assert property (md_tvalid && md_tready && !md_tlast |=> md_tvalid && md_tlast)
  else $error("market-data second beat missing");

  // a last beat only follows a first beat
  logic report_second_due;
  logic md_second_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_second_due <= 1'b0;
      md_second_due     <= 1'b0;
    end else begin
      if (rpt_tvalid && rpt_tready) report_second_due <= !rpt_tlast;
      if (md_tvalid && md_tready) md_second_due <= !md_tlast;
    end
  end

  assert property (rpt_tvalid |-> rpt_tlast == report_second_due)
  else $error("report beat out of place");

  assert property (md_tvalid |-> md_tlast == md_second_due)
  else $error("market-data beat out of place");

  // ---------------------------------------------------------------------------
  // INITIALIZATION
  // ---------------------------------------------------------------------------
  assert property (!init_done |-> !rpt_tvalid && !md_tvalid && !book_ready)
  else $error("egress handshake before initialization");

  assert property (!init_done |-> lane_rej_ready == '0 && !late_rej_ready)
  else $error("publisher handshake before initialization");

  // ---------------------------------------------------------------------------
  // INPUT HANDSHAKES
  // ---------------------------------------------------------------------------
  property held_while_stalled(valid, ready, payload);
    valid && !ready |=> (valid && $stable(
        payload
    ));
  endproperty

  assert property (held_while_stalled(book_valid, book_ready, book))
  else $error("book item changed while stalled");

  assert property (held_while_stalled(late_rej_valid, late_rej_ready, late_rej))
  else $error("late reject changed while stalled");

  // Records are packed here because $stable of an unpacked array element crashes Verilator.
  lane_reject_t [NumLanes-1:0] lane_rej_packed;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) lane_rej_packed[lane] = lane_rej[lane];
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    assert property (held_while_stalled(
        lane_rej_valid[lane], lane_rej_ready[lane], lane_rej_packed[lane]
    ))
    else $error("lane reject changed while stalled");

    assert property (lane_rej_ready[lane] |-> lane_rej_valid[lane])
    else $error("lane reject taken without valid");
  end

  assert property (late_rej_ready |-> late_rej_valid)
  else $error("late reject taken without valid");

  assert property ($onehot0({late_rej_ready, lane_rej_ready}))
  else $error("two rejects taken in one cycle");

  assert property (book_valid && book_ready |-> report_push || md_push)
  else $error("book item dropped");

  // ---------------------------------------------------------------------------
  // MERGE
  // ---------------------------------------------------------------------------
  assert property (merge_grant_reject && merge_load_take |-> !merge_mid_event || merge_end_pop)
  else $error("reject merged inside an event");

  assert property (merge_end_pop |-> merge_mid_event)
  else $error("event end without an open event");

endmodule

bind amp_publisher amp_publisher_sva u_publisher_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (init_done),
    .book_valid        (book_valid),
    .book_ready        (book_ready),
    .book              (book),
    .report_push       (report_push),
    .md_push           (md_push),
    .lane_rej_valid    (lane_rej_valid),
    .lane_rej_ready    (lane_rej_ready),
    .lane_rej          (lane_rej),
    .late_rej_valid    (late_rej_valid),
    .late_rej_ready    (late_rej_ready),
    .late_rej          (late_rej),
    .rpt_tvalid        (rpt_tvalid),
    .rpt_tready        (rpt_tready),
    .rpt_tdata         (rpt_tdata),
    .rpt_tlast         (rpt_tlast),
    .md_tvalid         (md_tvalid),
    .md_tready         (md_tready),
    .md_tdata          (md_tdata),
    .md_tlast          (md_tlast),
    .merge_mid_event   (u_merge.mid_event),
    .merge_end_pop     (u_merge.end_pop),
    .merge_grant_reject(u_merge.grant_reject),
    .merge_load_take   (u_merge.load_take)
);
`endif
