// Checks of the sequencer's released stream against its accepted messages.
`ifndef SYNTHESIS
module amp_seq_stream_check
  import amp_pkg::*;
#(
    parameter int unsigned CountBits = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input seq_cfg_t cfg,
    input logic [NumLanes-1:0] lane_stall,
    input lane_health_t health[NumLanes],
    input logic [NumLanes-1:0] lane_msg_valid,
    input logic [NumLanes-1:0] lane_msg_ready,
    input lane_msg_t lane_msg[NumLanes],
    input logic ev_valid,
    input logic ev_ready,
    input event_t ev,
    input logic rej_valid,
    input logic rej_ready,
    input lane_reject_t rej,
    input lane_t track_lane,  // lane of the tracked message
    input logic [CountBits-1:0] track_index,  // its place among the lane's messages
    output logic order_ok,  // (timestamp, rank) order
    output logic seq_ok,  // consecutive sequence numbers, none on time events
    output logic time_ok,  // engine time never falls
    output logic lane_order_ok,  // a lane's messages leave once, in order
    output logic track_ok,  // the tracked message leaves as accepted
    output logic timeout_ok  // a silent lane leaves within the timeout
);

  localparam int unsigned RankBits = 3;
  localparam logic [CountBits-1:0] CountMax = '1;

  typedef logic [RankBits-1:0] rank_t;

  function automatic rank_t rank_of(lane_t lane, rank_t base);
    return rank_t'(lane) - base;
  endfunction

  logic ev_take;
  logic rej_take;
  logic message_take;

  assign ev_take      = ev_valid && ev_ready;
  assign rej_take     = rej_valid && rej_ready;
  assign message_take = ev_take && ev.kind == EV_MESSAGE;

  // RELEASED STREAM
  seq_t  seq_expect_q;
  ts_t   engine_time_q;
  logic  active_q;  // the last event was a message
  logic  multi_q;  // the open timestamp group holds two messages or more
  ts_t   last_ts_q;
  lane_t last_lane_q;
  rank_t base_q;
  rank_t first_q;

  assign seq_ok = !ev_take || ev.seq == ((ev.kind == EV_TIME) ? '0 : seq_expect_q);
  assign time_ok = !ev_take || ev.ts >= engine_time_q;
  assign order_ok = !message_take || !active_q || ev.ts > last_ts_q ||
      (ev.ts == last_ts_q && rank_of(
      ev.lane, base_q
  ) > rank_of(
      last_lane_q, base_q
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_expect_q  <= seq_t'(1);
      engine_time_q <= '0;
      active_q      <= 1'b0;
      multi_q       <= 1'b0;
      last_ts_q     <= '0;
      last_lane_q   <= '0;
      base_q        <= '0;
      first_q       <= '0;
    end else if (ev_take) begin
      if (ev.kind != EV_TIME) begin
        seq_expect_q <= ev.seq + 1'b1;
      end
      engine_time_q <= ev.ts;
      if (ev.kind == EV_TIME) begin
        active_q <= 1'b0;
      end else if (ev.kind == EV_MESSAGE) begin
        active_q    <= 1'b1;
        last_ts_q   <= ev.ts;
        last_lane_q <= ev.lane;
        if (active_q && ev.ts == last_ts_q) begin
          multi_q <= 1'b1;
        end else begin
          if (multi_q) begin
            base_q <= first_q + 1'b1;
          end
          first_q <= rank_t'(ev.lane);
          multi_q <= 1'b0;
        end
      end
    end
  end

  // PER-LANE ORDER
  // A lane's timestamps strictly increase, so a repeat or a fall means a duplicate or a swap.
  ts_t  [NumLanes-1:0] last_out_q;
  logic [NumLanes-1:0] out_seen_q;
  logic                ev_lane_ok;
  logic                rej_lane_ok;

  assign ev_lane_ok    = !message_take || !out_seen_q[ev.lane] || ev.ts > last_out_q[ev.lane];
  assign rej_lane_ok   = !rej_take || !out_seen_q[rej.lane] || rej.ts > last_out_q[rej.lane];
  assign lane_order_ok = ev_lane_ok && rej_lane_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seen_q <= '0;
      last_out_q <= '0;
    end else begin
      if (message_take) begin
        out_seen_q[ev.lane] <= 1'b1;
        last_out_q[ev.lane] <= ev.ts;
      end
      if (rej_take) begin
        out_seen_q[rej.lane] <= 1'b1;
        last_out_q[rej.lane] <= rej.ts;
      end
    end
  end

  // TRACKED MESSAGE
  // The message of the tracked lane accepted in place track_index must be the one that leaves in
  // that place, released or rejected late.
  logic [CountBits-1:0] accepted_q;
  logic [CountBits-1:0] out_q;
  ts_t                  tracked_ts_q;
  logic                 tracked_q;
  logic                 track_accept;
  logic                 track_out;
  ts_t                  out_ts;

  assign track_accept = lane_msg_valid[track_lane] && lane_msg_ready[track_lane] &&
      lane_msg[track_lane].kind != MSG_HEARTBEAT;
  assign track_out = (message_take && ev.lane == track_lane) || (rej_take && rej.lane == track_lane);
  assign out_ts = (message_take && ev.lane == track_lane) ? ev.ts : rej.ts;
  assign track_ok = !(track_out && out_q == track_index) || (tracked_q && out_ts == tracked_ts_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q   <= '0;
      out_q        <= '0;
      tracked_q    <= 1'b0;
      tracked_ts_q <= '0;
    end else begin
      if (track_accept && accepted_q != CountMax) begin
        accepted_q <= accepted_q + 1'b1;
        if (accepted_q == track_index) begin
          tracked_q    <= 1'b1;
          tracked_ts_q <= lane_msg[track_lane].ts;
        end
      end
      if (track_out && out_q != CountMax) begin
        out_q <= out_q + 1'b1;
      end
    end
  end

  // SILENT LANES
  // A lane that stays silent beyond the timeout must be out of the watermark test. The sequencer
  // compares its count with the timeout in force and takes the lane out a cycle later, so the
  // count is checked here against the timeout of the cycle before, and a timeout of 0 checks
  // nothing.
  logic [    NumLanes-1:0] lane_timeout_ok;
  logic [TimeoutWidth-1:0] timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= '0;
    end else begin
      timeout_q <= cfg.lane_timeout;
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_silence
    logic [TimeoutWidth:0] silent_q;
    logic                  silent;

    assign silent = init_done && cfg.lane_enable[l] && cfg.lane_timeout != '0 && health[l].live &&
        health[l].level == '0 && !(lane_msg_valid[l] && lane_msg_ready[l]) && !lane_stall[l];
    assign lane_timeout_ok[l] = timeout_q == '0 ||
        !(silent_q > (TimeoutWidth + 1)'(timeout_q)) || !health[l].live;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        silent_q <= '0;
      end else if (!silent) begin
        silent_q <= '0;
      end else if (!silent_q[TimeoutWidth]) begin
        silent_q <= silent_q + 1'b1;
      end
    end
  end

  assign timeout_ok = &lane_timeout_ok;

endmodule
`endif
