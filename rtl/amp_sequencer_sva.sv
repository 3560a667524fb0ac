// Bound checks of amp_sequencer: handshakes, release order, nothing lost and lane timeouts.
`ifndef SYNTHESIS
module amp_sequencer_sva
  import amp_pkg::*;
#(
    parameter int unsigned TsBits = TsWidth
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    init_done,
    input logic         [NumLanes-1:0]             lane_msg_valid,
    input logic         [NumLanes-1:0]             lane_msg_ready,
    input lane_msg_t                               lane_msg      [NumLanes],
    input logic         [NumLanes-1:0]             lane_stall,
    input seq_cfg_t                                cfg,
    input logic                                    ev_valid,
    input logic                                    ev_ready,
    input event_t                                  ev,
    input logic                                    rej_valid,
    input logic                                    rej_ready,
    input lane_reject_t                            rej,
    input lane_health_t                            health        [NumLanes],
    input logic         [NumLanes-1:0]             death,
    input logic                                    ev_room,
    input logic         [NumLanes-1:0][TsBits-1:0] watermark,
    input logic         [NumLanes-1:0]             timeout_pulse,
    input logic         [NumLanes-1:0]             rejoin_pulse
);

  // OUTPUT HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid && !ev_ready |=> ev_valid && $stable(
      ev
  ))
  else $error("%m: event changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) rej_valid && !rej_ready |=> rej_valid && $stable(
      rej
  ))
  else $error("%m: late reject changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> lane_msg_ready == '0)
  else $error("%m: a lane accepted before initialization finished");

  // RELEASED STREAM
  // The tracked message is the fourth of lane 0 in simulation. The proofs track any message.
  logic order_ok;
  logic seq_ok;
  logic time_ok;
  logic lane_order_ok;
  logic track_ok;

  logic timeout_ok;

  amp_seq_stream_check u_stream (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .cfg           (cfg),
      .lane_stall    (lane_stall),
      .health        (health),
      .lane_msg_valid(lane_msg_valid),
      .lane_msg_ready(lane_msg_ready),
      .lane_msg      (lane_msg),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev            (ev),
      .rej_valid     (rej_valid),
      .rej_ready     (rej_ready),
      .rej           (rej),
      .track_lane    ('0),
      .track_index   (8'd3),
      .order_ok      (order_ok),
      .seq_ok        (seq_ok),
      .time_ok       (time_ok),
      .lane_order_ok (lane_order_ok),
      .track_ok      (track_ok),
      .timeout_ok    (timeout_ok)
  );

  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("%m: message released out of (timestamp, rank) order");

  assert property (@(posedge clk) disable iff (!rst_n) seq_ok)
  else $error("%m: sequence numbers not consecutive");

  assert property (@(posedge clk) disable iff (!rst_n) time_ok)
  else $error("%m: engine time falls");

  assert property (@(posedge clk) disable iff (!rst_n) lane_order_ok)
  else $error("%m: a lane's message left twice or out of order");

  assert property (@(posedge clk) disable iff (!rst_n) track_ok)
  else $error("%m: the tracked message was lost or changed");

  assert property (@(posedge clk) disable iff (!rst_n) timeout_ok)
  else $error("%m: a lane silent beyond the timeout is still live");

  // LANES
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    // The offer is compared with a registered copy, because $stable of an unpacked element is not
    // taken by every simulator.
    lane_msg_t offered_q;
    logic      waiting_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= lane_msg_valid[l] && !lane_msg_ready[l];
      end
    end

    always_ff @(posedge clk) begin
      offered_q <= lane_msg[l];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q |-> lane_msg_valid[l] && lane_msg[l] == offered_q)
    else $error("%m: lane %0d message changed before it was taken", l);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_msg_valid[l] && lane_msg_ready[l] |-> lane_msg[l].ts[TsBits-1:0] > watermark[l])
    else $error("%m: lane %0d timestamp not above its watermark", l);

    // DR-1: a lane that holds messages never times out while the event output is full
    assert property (@(posedge clk) disable iff (!rst_n)
        death[l] && health[l].level != '0 |-> ev_room)
    else $error("%m: lane %0d timed out with buffered messages during an egress stall", l);

    // LANE HEALTH PULSES
    // Exactly one timeout pulse per death and one rejoin pulse per return, and a lane that was
    // disabled goes down without a timeout pulse.
    assert property (@(posedge clk) disable iff (!rst_n)
        timeout_pulse[l] |-> health[l].live && !rejoin_pulse[l] ##1 !health[l].live)
    else $error("%m: lane %0d timeout pulse without a death", l);

    assert property (@(posedge clk) disable iff (!rst_n)
        rejoin_pulse[l] |-> !health[l].live ##1 health[l].live)
    else $error("%m: lane %0d rejoin pulse without a return", l);

    assert property (@(posedge clk) disable iff (!rst_n)
        health[l].live && cfg.lane_enable[l] ##1 !health[l].live |-> $past(
        timeout_pulse[l]
    ))
    else $error("%m: lane %0d died without a timeout pulse", l);

    assert property (@(posedge clk) disable iff (!rst_n)
        !health[l].live ##1 health[l].live |-> $past(
        rejoin_pulse[l]
    ))
    else $error("%m: lane %0d came back without a rejoin pulse", l);
  end

endmodule

bind amp_sequencer amp_sequencer_sva #(
    .TsBits(TsBits)
) u_sequencer_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .lane_msg_valid(lane_msg_valid),
    .lane_msg_ready(lane_msg_ready),
    .lane_msg      (lane_msg),
    .lane_stall    (lane_stall),
    .cfg           (cfg),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev            (ev),
    .rej_valid     (rej_valid),
    .rej_ready     (rej_ready),
    .rej           (rej),
    .health        (health),
    .death         (death),
    .ev_room       (ev_room),
    .watermark     (watermark),
    .timeout_pulse (timeout_pulse),
    .rejoin_pulse  (rejoin_pulse)
);
`endif
