// Fair sequencer: merges the lanes by (timestamp, rank) behind the hold window.
module amp_sequencer
  import amp_pkg::*;
#(
    parameter int unsigned TsBits = TsWidth  // proofs narrow the timestamps they compare
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_done,
    input  logic          [NumLanes-1:0] lane_msg_valid,
    output logic          [NumLanes-1:0] lane_msg_ready,
    input  lane_msg_t                    lane_msg      [NumLanes],
    input  logic          [NumLanes-1:0] lane_stall,
    input  ts_t                          tod,
    input  seq_cfg_t                     cfg,
    input  bucket_shift_t                bucket_shift,
    input  logic                         adm_valid,
    output logic                         adm_ready,
    input  admin_cmd_t                   adm,
    output logic                         ev_valid,
    input  logic                         ev_ready,
    output event_t                       ev,
    output logic                         rej_valid,
    input  logic                         rej_ready,
    output lane_reject_t                 rej,
    output lane_health_t                 health        [NumLanes],
    output logic          [NumLanes-1:0] timeout_pulse,             // the lane was declared dead
    output logic          [NumLanes-1:0] rejoin_pulse               // a dead lane came back
);

  localparam int unsigned RankBits = 3;  // rank is taken modulo 8
  localparam int unsigned AdminDepth = 4;
  localparam int unsigned OutputDepth = 2;

  typedef logic [TsBits-1:0] stamp_t;
  typedef logic [RankBits-1:0] rank_t;

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_LANE_DOWN,
    ACT_ADMIN,
    ACT_LATE,
    ACT_MESSAGE,
    ACT_TIME
  } action_e;

  // TIME BUS
  // The time bus is registered, then the hold window is taken off in a stage of its own. A
  // timestamp plus the hold window saturates at the top of time, so a time bus of all ones (at the
  // compared width) passes every timestamp.
  ts_t    tod_q;
  logic   tod_top;
  logic   time_limit_low_q;
  stamp_t time_limit_q;

  assign tod_top = tod_q[TsBits-1:0] == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_q            <= '0;
      time_limit_low_q <= 1'b1;
      time_limit_q     <= '0;
    end else begin
      tod_q <= tod;
      if (tod_top) begin
        time_limit_low_q <= 1'b0;
        time_limit_q     <= '1;
      end else begin
        {time_limit_low_q, time_limit_q} <= {1'b0, tod_q[TsBits-1:0]} -
            (TsBits + 1)'(cfg.hold_window);
      end
    end
  end

  // LANES
  logic      [NumLanes-1:0]                                pop;
  logic      [NumLanes-1:0]                                head_valid;
  stamp_t    [NumLanes-1:0]                                head_ts;
  lane_msg_t                                               head_msg       [NumLanes];
  stamp_t    [NumLanes-1:0]                                watermark;
  logic      [NumLanes-1:0]                                arrival;
  logic      [NumLanes-1:0][$clog2(LaneBufferDepth+1)-1:0] level;
  logic      [NumLanes-1:0]                                live;
  logic      [NumLanes-1:0]                                heard;
  logic      [NumLanes-1:0]                                death;
  logic      [NumLanes-1:0]                                winner;
  logic      [NumLanes-1:0]                                release_ok;
  logic      [NumLanes-1:0]                                late;
  logic      [NumLanes-1:0]                                rejoin;
  logic      [NumLanes-1:0]                                blocking;
  logic                                                    decide;
  logic                                                    winner_at_last;
  logic                                                    ev_room;
  logic                                                    rej_room;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    amp_seq_lane_buffer #(
        .Depth (LaneBufferDepth),
        .TsBits(TsBits)
    ) u_buffer (
        .clk       (clk),
        .rst_n     (rst_n),
        .open      (init_done),
        .msg_valid (lane_msg_valid[l]),
        .msg_ready (lane_msg_ready[l]),
        .msg       (lane_msg[l]),
        .pop       (pop[l]),
        .head_valid(head_valid[l]),
        .head_ts   (head_ts[l]),
        .head_msg  (head_msg[l]),
        .watermark (watermark[l]),
        .arrival   (arrival[l]),
        .level     (level[l])
    );

    amp_seq_liveness u_liveness (
        .clk        (clk),
        .rst_n      (rst_n),
        .open       (init_done),
        .enable     (cfg.lane_enable[l]),
        .timeout    (cfg.lane_timeout),
        .stall      (lane_stall[l]),
        .empty      (level[l] == '0),
        .arrival    (arrival[l]),
        .block_valid(decide && ev_room),
        .blocking   (blocking[l]),
        .rejoin     (rejoin[l]),
        .live       (live[l]),
        .heard      (heard[l]),
        .death      (death[l]),
        .rejoined   (rejoin_pulse[l])
    );

    assign health[l] = '{live: live[l], level: level[l], watermark: ts_t'(watermark[l])};
  end

  assign timeout_pulse = death;

  // RANK AND TIE GROUPS
  // A tie group is two or more consecutive message releases with one timestamp. Once a group
  // closes, the base moves to one past the lane that opened it. The rank registers follow the
  // base a cycle later, inside the two cycles in which no decision is taken.
  stamp_t                last_ts_q;
  logic                  group_active_q;  // the last event was a message
  logic                  group_multi_q;  // the open group is a tie group
  rank_t                 base_q;
  rank_t                 first_lane_q;
  rank_t  [NumLanes-1:0] rank_base_q;
  rank_t  [NumLanes-1:0] rank_next_q;
  rank_t                 base_next;

  assign base_next = group_multi_q ? first_lane_q + 1'b1 : base_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      rank_base_q[l] <= rank_t'(l) - base_q;
      rank_next_q[l] <= rank_t'(l) - base_next;
    end
  end

  // SNAPSHOT AND DECISION
  action_e action;
  logic    action_last_q;
  logic    snapshot_take;

  assign snapshot_take = init_done && action == ACT_NONE && !action_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_last_q <= 1'b0;
    end else begin
      action_last_q <= action != ACT_NONE;
    end
  end

  amp_seq_select #(
      .Lanes   (NumLanes),
      .TsBits  (TsBits),
      .RankBits(RankBits)
  ) u_select (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (snapshot_take),
      .head_valid    (head_valid),
      .head_ts       (head_ts),
      .watermark     (watermark),
      .live          (live),
      .may_rejoin    (cfg.lane_enable & heard),
      .rank_base     (rank_base_q),
      .rank_next     (rank_next_q),
      .group_active  (group_active_q),
      .last_ts       (last_ts_q),
      .time_limit_low(time_limit_low_q),
      .time_limit    (time_limit_q),
      .decide        (decide),
      .winner        (winner),
      .release_ok    (release_ok),
      .late          (late),
      .rejoin        (rejoin),
      .blocking      (blocking),
      .winner_at_last(winner_at_last)
  );

  // TIME EVENTS
  logic   [TsBits:0] boundary_q;  // one bit wider, so the last bucket has no next one
  stamp_t            bucket_mask_q;  // low bits of a bucket
  logic              point_valid;
  logic              point_due;
  stamp_t            point;

  always_ff @(posedge clk) begin
    bucket_mask_q <= ~({TsBits{1'b1}} << bucket_shift);
    boundary_q    <= {1'b0, last_ts_q | bucket_mask_q} + 1'b1;
  end

  amp_seq_time_point #(
      .Lanes (NumLanes),
      .TsBits(TsBits)
  ) u_time_point (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (snapshot_take),
      .drop          (action != ACT_NONE || |rejoin),
      .head_valid    (head_valid),
      .head_ts       (head_ts),
      .watermark     (watermark),
      .live          (live),
      .time_limit_low(time_limit_low_q),
      .time_limit    (time_limit_q),
      .boundary      (boundary_q),
      .point_valid   (point_valid),
      .point_due     (point_due),
      .point         (point)
  );

  // QUEUED EVENTS
  logic                                  adm_ready_raw;
  logic       [$clog2(AdminDepth+1)-1:0] adm_count;
  logic                                  adm_out_valid;
  logic                                  adm_out_ready;
  admin_cmd_t                            adm_out;
  logic       [            NumLanes-1:0] down_pending_q;
  logic       [            NumLanes-1:0] down_pick;

  amp_fifo #(
      .Width($bits(admin_cmd_t)),
      .Depth(AdminDepth)
  ) u_admin_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (adm_valid && init_done),
      .in_ready (adm_ready_raw),
      .in_data  (adm),
      .out_valid(adm_out_valid),
      .out_ready(adm_out_ready),
      .out_data (adm_out),
      .count    (adm_count)
  );

  assign adm_ready = adm_ready_raw && init_done;

  assign down_pick = down_pending_q & (~down_pending_q + 1'b1);

  // ACTION
  // One action per decision, in this priority: lane-down, admin, late reject, message, time.

  always_comb begin
    action = ACT_NONE;
    if (decide) begin
      if (ev_room && |down_pending_q) begin
        action = ACT_LANE_DOWN;
      end else if (ev_room && adm_out_valid) begin
        action = ACT_ADMIN;
      end else if (rej_room && |late) begin
        action = ACT_LATE;
      end else if (ev_room && |release_ok) begin
        action = ACT_MESSAGE;
      end else if (ev_room && !(|late) && point_valid && point_due && !(|rejoin)) begin
        action = ACT_TIME;
      end
    end
  end

  assign pop           = (action == ACT_LATE || action == ACT_MESSAGE) ? winner : '0;
  assign adm_out_ready = action == ACT_ADMIN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_pending_q <= '0;
    end else begin
      down_pending_q <= (down_pending_q & ~((action == ACT_LANE_DOWN) ? down_pick : '0)) |
          (death & cfg.cancel_on_disconnect);
    end
  end

  // WINNER PAYLOAD
  lane_msg_t winner_msg;
  lane_t     winner_lane;
  lane_t     down_lane;

  always_comb begin
    winner_msg  = '0;
    winner_lane = '0;
    down_lane   = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (winner[l]) begin
        winner_msg  = winner_msg | head_msg[l];
        winner_lane = winner_lane | lane_t'(l);
      end
      if (down_pick[l]) begin
        down_lane = down_lane | lane_t'(l);
      end
    end
  end

  // RELEASE STATE
  seq_t seq_q;
  logic event_out;

  assign event_out = action != ACT_NONE && action != ACT_LATE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q          <= seq_t'(1);
      last_ts_q      <= '0;
      group_active_q <= 1'b0;
      group_multi_q  <= 1'b0;
      base_q         <= '0;
      first_lane_q   <= '0;
    end else begin
      // Time events depend on the time bus, so they take no number, which leaves the numbering
      // of every other event a function of the ordered stream.
      if (event_out && action != ACT_TIME) begin
        seq_q <= seq_q + 1'b1;
      end
      if (action == ACT_MESSAGE) begin
        last_ts_q      <= winner_msg.ts[TsBits-1:0];
        group_active_q <= 1'b1;
        if (group_active_q && winner_at_last) begin
          group_multi_q <= 1'b1;
        end else begin
          base_q        <= base_next;
          first_lane_q  <= rank_t'(winner_lane);
          group_multi_q <= 1'b0;
        end
      end else if (action == ACT_TIME) begin
        last_ts_q      <= point;
        group_active_q <= 1'b0;
      end
    end
  end

  // EVENT OUTPUT
  event_t ev_in;

  always_comb begin
    ev_in     = '0;
    ev_in.seq = seq_q;
    ev_in.ts  = ts_t'(last_ts_q);
    unique case (action)
      ACT_LANE_DOWN: begin
        ev_in.kind = EV_LANE_DOWN;
        ev_in.lane = down_lane;
      end
      ACT_ADMIN: begin
        ev_in.kind  = EV_ADMIN;
        ev_in.admin = adm_out;
      end
      ACT_MESSAGE: begin
        ev_in.kind = EV_MESSAGE;
        ev_in.ts   = winner_msg.ts;
        ev_in.lane = winner_lane;
        ev_in.msg  = winner_msg;
      end
      ACT_TIME: begin
        ev_in.kind = EV_TIME;
        ev_in.seq  = '0;
        ev_in.ts   = ts_t'(point);
      end
      default: begin
      end
    endcase
  end

  logic [$clog2(OutputDepth+1)-1:0] ev_count;

  amp_fifo #(
      .Width($bits(event_t)),
      .Depth(OutputDepth)
  ) u_event_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_out),
      .in_ready (ev_room),
      .in_data  (ev_in),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (ev),
      .count    (ev_count)
  );

  // LATE REJECTS
  lane_reject_t rej_in;

  always_comb begin
    rej_in            = '0;
    rej_in.reason     = RSN_LATE;
    rej_in.lane       = winner_lane;
    rej_in.msg_type   = winner_msg.kind;
    rej_in.session    = 16'(winner_msg.session);
    rej_in.instrument = winner_msg.instrument;
    rej_in.ts         = winner_msg.ts;
    rej_in.coid       = winner_msg.coid;
  end

  logic [$clog2(OutputDepth+1)-1:0] rej_count;

  amp_fifo #(
      .Width($bits(lane_reject_t)),
      .Depth(OutputDepth)
  ) u_reject_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (action == ACT_LATE),
      .in_ready (rej_room),
      .in_data  (rej_in),
      .out_valid(rej_valid),
      .out_ready(rej_ready),
      .out_data (rej),
      .count    (rej_count)
  );

  // The skew bound belongs to the lane checkers, and the queue levels are read only by the bound
  // checks.
  logic unused_fields;
  assign unused_fields = ^{cfg.skew_bound, adm_count, ev_count, rej_count};

endmodule
