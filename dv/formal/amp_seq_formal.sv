// Formal harness of the sequencer at the proof size, with narrow timestamps.
module amp_seq_formal
  import amp_pkg::*;
#(
    parameter int unsigned TsBits    = 4,
    parameter bit          Timeouts  = 1'b0,  // lane timeouts on, outputs always ready
    parameter int unsigned CountBits = 5,
    parameter bit          DeadCheck = 1'b0   // prove the timeout bound instead of the order
) (
    input logic                          clk,
    input logic          [ NumLanes-1:0] lane_msg_valid,
    input lane_msg_t     [ NumLanes-1:0] lane_msg,
    input logic          [ NumLanes-1:0] lane_stall,
    input ts_t                           tod,
    input seq_cfg_t                      cfg,
    input bucket_shift_t                 bucket_shift,
    input logic                          adm_valid,
    input admin_cmd_t                    adm,
    input logic                          ev_ready_free,
    input logic                          rej_ready_free,
    input lane_t                         track_lane,
    input logic          [CountBits-1:0] track_index
);

  localparam logic [TimeoutWidth-1:0] TimeoutMax = 3;
  localparam ts_t TsLimit = ts_t'(1) << TsBits;

  // RESET AND START
  // Reset is held in the first cycle, and the ports open two cycles later.
  logic [1:0] start_q = '0;
  logic       rst_n;
  logic       init_done;
  logic       settled;

  assign rst_n     = start_q != 2'd0;
  assign init_done = start_q == 2'd3;
  assign settled   = start_q != 2'd0;

  always_ff @(posedge clk) begin
    if (start_q != 2'd3) begin
      start_q <= start_q + 1'b1;
    end
  end

  // DUT
  logic         [NumLanes-1:0] lane_msg_ready;
  lane_msg_t                   lane_msg_port  [NumLanes];
  logic                        adm_ready;
  logic                        ev_valid;
  logic                        ev_ready;
  event_t                      ev;
  logic                        rej_valid;
  logic                        rej_ready;
  lane_reject_t                rej;
  lane_health_t                health         [NumLanes];

  assign ev_ready  = Timeouts ? 1'b1 : ev_ready_free;
  assign rej_ready = Timeouts ? 1'b1 : rej_ready_free;

  for (genvar l = 0; l < NumLanes; l++) begin : g_port
    assign lane_msg_port[l] = lane_msg[l];
  end

  amp_sequencer #(
      .TsBits(TsBits)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .lane_msg_valid(lane_msg_valid),
      .lane_msg_ready(lane_msg_ready),
      .lane_msg      (lane_msg_port),
      .lane_stall    (lane_stall),
      .tod           (tod),
      .cfg           (cfg),
      .bucket_shift  (bucket_shift),
      .adm_valid     (adm_valid),
      .adm_ready     (adm_ready),
      .adm           (adm),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev            (ev),
      .rej_valid     (rej_valid),
      .rej_ready     (rej_ready),
      .rej           (rej),
      .health        (health)
  );

  // ENVIRONMENT
  // Lane checkers hold an offer until it is taken and pass strictly increasing timestamps. The
  // time bus never falls, and the registers hold still, except the lane timeout of the dead-lane
  // proof, which may change in any cycle.
  ts_t           [ NumLanes-1:0] lane_last_q = '0;
  logic          [ NumLanes-1:0] waiting_q = '0;
  lane_msg_t     [ NumLanes-1:0] offered_q;
  ts_t                           tod_q = '0;
  seq_cfg_t                      cfg_q;
  bucket_shift_t                 bucket_shift_q;
  logic                          adm_waiting_q = 1'b0;
  admin_cmd_t                    adm_q;
  lane_t                         track_lane_q;
  logic          [CountBits-1:0] track_index_q;
  seq_cfg_t                      cfg_held;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      waiting_q[l] <= lane_msg_valid[l] && !lane_msg_ready[l];
      offered_q[l] <= lane_msg[l];
      if (lane_msg_valid[l] && lane_msg_ready[l]) begin
        lane_last_q[l] <= lane_msg[l].ts;
      end
    end
    tod_q          <= tod;
    cfg_q          <= cfg;
    bucket_shift_q <= bucket_shift;
    adm_waiting_q  <= adm_valid && !adm_ready;
    adm_q          <= adm;
    track_lane_q   <= track_lane;
    track_index_q  <= track_index;
  end

  always_comb begin
    cfg_held = cfg;
    if (DeadCheck) begin
      cfg_held.lane_timeout = cfg_q.lane_timeout;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      assume (!waiting_q[l] || (lane_msg_valid[l] && lane_msg[l] == offered_q[l]));
      assume (!lane_msg_valid[l] || lane_msg[l].ts > lane_last_q[l]);
      assume (lane_msg[l].ts < TsLimit);
      assume (lane_msg[l].kind == MSG_NEW || lane_msg[l].kind == MSG_HEARTBEAT);
      assume ({lane_msg[l].order_type, lane_msg[l].side, lane_msg[l].instrument,
               lane_msg[l].session, lane_msg[l].account, lane_msg[l].coid, lane_msg[l].price,
               lane_msg[l].qty} == '0);
    end
    assume (tod < TsLimit);
    assume (cfg.hold_window <= 2);
    assume (cfg.lane_enable == '1);
    assume (Timeouts ? cfg.lane_timeout <= TimeoutMax : cfg.lane_timeout == '0);
    assume (bucket_shift <= 2);
    assume (!adm_waiting_q || (adm_valid && adm == adm_q));
    // The checker's place counters stop at their largest value, where no message can be tracked.
    assume (track_index != '1);
    if (settled) begin
      assume (tod >= tod_q);
      assume (cfg_held == cfg_q);
      assume (bucket_shift == bucket_shift_q);
      assume (track_lane == track_lane_q);
      assume (track_index == track_index_q);
    end
  end

  // PROPERTIES
  logic order_ok;
  logic seq_ok;
  logic time_ok;
  logic lane_order_ok;
  logic track_ok;
  logic timeout_ok;

  amp_seq_stream_check #(
      .CountBits(CountBits)
  ) u_stream (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .cfg           (cfg),
      .lane_stall    (lane_stall),
      .health        (health),
      .lane_msg_valid(lane_msg_valid),
      .lane_msg_ready(lane_msg_ready),
      .lane_msg      (lane_msg_port),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev            (ev),
      .rej_valid     (rej_valid),
      .rej_ready     (rej_ready),
      .rej           (rej),
      .track_lane    (track_lane),
      .track_index   (track_index),
      .order_ok      (order_ok),
      .seq_ok        (seq_ok),
      .time_ok       (time_ok),
      .lane_order_ok (lane_order_ok),
      .track_ok      (track_ok),
      .timeout_ok    (timeout_ok)
  );

  // The environment must leave room for a tie released in rank order.
  cover property (@(posedge clk) rst_n && ev_valid && ev_ready && ev.kind == EV_MESSAGE &&
      u_stream.active_q && ev.ts == u_stream.last_ts_q);

  if (DeadCheck) begin : g_dead
    assert property (@(posedge clk) !rst_n || timeout_ok);
  end else begin : g_order
    assert property (@(posedge clk) !rst_n || order_ok);
    assert property (@(posedge clk) !rst_n || seq_ok);
    assert property (@(posedge clk) !rst_n || time_ok);
    assert property (@(posedge clk) !rst_n || lane_order_ok);
    assert property (@(posedge clk) !rst_n || track_ok);
  end

endmodule
