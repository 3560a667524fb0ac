// Bound assertions of the lane checker.
`ifndef SYNTHESIS
module amp_lane_checker_sva
  import amp_pkg::*;
#(
    parameter int unsigned Lane = 0,
    parameter int unsigned MessageQueueDepth = 2,
    parameter int unsigned RejectQueueDepth = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                init_done,
    input logic                                sweep_done,
    input logic                                s_tvalid,
    input logic                                s_tready,
    input logic         [IngressDataWidth-1:0] s_tdata,
    input logic                                s_tlast,
    input logic                                session_wr_valid,
    input lane_t                               session_wr_lane,
    input logic                                msg_valid,
    input logic                                msg_ready,
    input lane_msg_t                           msg,
    input logic                                rej_valid,
    input logic                                rej_ready,
    input lane_reject_t                        rej,
    input logic                                accept_pulse,
    input logic                                reject_pulse,
    input reason_e                             reject_reason,
    input logic                                beat_accept,
    input logic                                accept_s3,
    input logic                                reject_s3,
    input reason_e                             reason_s3,
    input logic         [                 3:0] msg_count,
    input logic         [                 3:0] rej_count,
    input logic                                complete_s2,
    input logic                                complete_s3
);

  logic frame_end;
  logic live_q;
  logic reject_room;
  logic message_room;
  logic ingress_held;
  logic ingress_same;
  logic msg_held;
  logic rej_held;
  logic outcome;
  logic [IngressDataWidth:0] ingress_beat_q;

  assign frame_end    = beat_accept && s_tlast;
  assign reject_room  = 32'(rej_count) < RejectQueueDepth;
  assign message_room = 32'(msg_count) < MessageQueueDepth;
  assign ingress_held = s_tvalid && !s_tready;
  assign ingress_same = s_tvalid && ({s_tlast, s_tdata} == ingress_beat_q);
  assign msg_held     = msg_valid && !msg_ready;
  assign rej_held     = rej_valid && !rej_ready;
  assign outcome      = accept_s3 || reject_s3;

  always_ff @(posedge clk) begin
    ingress_beat_q <= {s_tlast, s_tdata};
  end

  // Checks start the cycle after reset ends. The disable also takes rst_n itself, because a
  // random start state can leave live_q set until the first edge inside reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // INGRESS HANDSHAKE
  assume_ingress_stable :
  assume property (@(posedge clk) disable iff (!rst_n || !live_q) ingress_held |=> ingress_same);

  assert_ready_in_reset :
  assert property (@(posedge clk) !live_q |-> !s_tready);

  assert_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) !init_done |-> !s_tready);

  // OUTPUT HANDSHAKES
  assert_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) msg_held |=> msg_valid && $stable(
      msg
  ));

  assert_rej_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) rej_held |=> rej_valid && $stable(
      rej
  ));

  // QUEUES
  assert_reject_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) reject_s3 |-> reject_room);

  assert_message_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) accept_s3 |-> message_room);

  // OUTCOMES
  assert_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) outcome == $past(frame_end, 3));

  assert_single_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) !(accept_s3 && reject_s3));

  assert_reject_has_reason :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q)
      reject_s3 |-> (reason_s3 != RSN_NONE) && (reason_s3 <= RSN_TS_FUTURE));

  assert_pulses :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q)
      !(accept_pulse && reject_pulse) && (reject_pulse == (reject_reason != RSN_NONE)));

  // The timestamp compare in s2 reads last_ts_q without a bypass.
  assert_no_timestamp_bypass :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) complete_s2 |-> !complete_s3);

  // SESSION WRITES
  assert_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q)
      session_wr_valid && (session_wr_lane == lane_t'(Lane)) |-> sweep_done);

endmodule

bind amp_lane_checker amp_lane_checker_sva #(
    .Lane(Lane),
    .MessageQueueDepth(MessageQueueDepth),
    .RejectQueueDepth(RejectQueueDepth)
) u_amp_lane_checker_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .sweep_done(sweep_done),
    .s_tvalid(s_tvalid),
    .s_tready(s_tready),
    .s_tdata(s_tdata),
    .s_tlast(s_tlast),
    .session_wr_valid(session_wr.valid),
    .session_wr_lane(session_wr.lane),
    .msg_valid(msg_valid),
    .msg_ready(msg_ready),
    .msg(msg),
    .rej_valid(rej_valid),
    .rej_ready(rej_ready),
    .rej(rej),
    .accept_pulse(accept_pulse),
    .reject_pulse(reject_pulse),
    .reject_reason(reject_reason),
    .beat_accept(beat_accept),
    .accept_s3(accept_s3),
    .reject_s3(reject_s3),
    .reason_s3(reason_s3),
    .msg_count(4'(msg_count)),
    .rej_count(4'(rej_count)),
    .complete_s2(complete_s2),
    .complete_s3(complete_s3)
);
`endif
