// Issue register and scoreboard in front of the book stages.
module amp_core_issue
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // validated events
    input  logic          vev_valid,
    output logic          vev_ready,
    input  vevent_t       vev,
    input  bucket_shift_t bucket_shift,

    // cancels by handle and walk ends, ahead of the held event
    input  logic           inject_valid,
    input  book_ev_t       inject_event,
    output logic           inject_take,
    input  logic           hold,          // a drain or walk runs, the held event waits
    output logic           held_valid,
    output bucket_t        held_bucket,
    output logic     [1:0] phase,         // issue slots end in phase 3

    // uncross of a held state command, run while the stages are empty
    input  logic           uncross_wait,   // instrument control waits for the outcome
    output logic           uncross_start,
    output vevent_t        uncross_vev,
    input  logic           uncross_busy,
    input  logic           uncross_done,
    input  commit_status_e uncross_status,

    // best prices, still while the instrument has no event in flight
    input best_t                      best_bid [NumInstruments],
    input best_t                      best_ask [NumInstruments],
    input logic  [NumInstruments-1:0] best_busy,

    // events in the book stages
    input logic [BookStages-1:0] stage_book,  // event that reads or writes book state
    input instr_t stage_instrument[BookStages],
    input logic [LookupStages-1:0] stage_directory,  // event still owns its directory sets
    input dir_set_t stage_set0[LookupStages],
    input dir_set_t stage_set1[LookupStages],
    input lane_t stage_lane[LookupStages],
    input logic [LookupStages-1:0] stage_cam,  // event may free or take its lane's CAM place
    input logic [LookupStages-1:0] stage_hc,  // cancel by handle before its directory delete
    input logic [BookStages-1:0] stage_replace,
    input logic [NumInstruments-1:0] occ_pending,  // occupancy updates not yet in the best prices
    input logic [$clog2(BookStages+1)-1:0] stage_count,
    input logic freeze,

    // room in the queues behind the stages
    input logic [5:0] out_room,
    input logic [3:0] sess_room,
    input logic [3:0] free_room,
    input logic [3:0] occ_room,

    input logic cross_quiet,  // stages 0 to 6 empty, fill loop idle, frees done
    input logic issue_quiet,  // nothing in flight that a barrier must wait for
    input logic book_quiet,   // as issue_quiet, and the session unit idle

    output logic     issue_valid,
    output book_ev_t issue_event,
    output logic     barrier_active,
    output logic     book_idle
);

  // ---------------------------------------------------------------------------
  // ISSUE REGISTER
  // ---------------------------------------------------------------------------
  logic     held_valid_q;
  vevent_t  held_vev_q;
  core_op_e held_op_q;
  logic     held_rejected_q;
  level_t   held_limit_q;
  bucket_t  held_bucket_q;
  logic     fire;
  logic     fire_held;
  logic     fire_barrier;
  logic     accept;

  assign vev_ready = !held_valid_q;
  assign accept    = vev_valid && vev_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (accept) begin
      held_valid_q <= 1'b1;
    end else if (fire_held) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (uncross_done) begin
      held_vev_q.uncross      <= 1'b0;
      held_vev_q.admin_status <= uncross_status;
    end
    if (accept) begin
      held_vev_q      <= vev;
      held_op_q       <= core_op(vev.ev);
      held_rejected_q <= (vev.ev.kind == EV_MESSAGE) && (vev.reject != RSN_NONE);
      held_bucket_q   <= vev.ev.ts >> bucket_shift;
      if (vev.ev.msg.kind == MSG_NEW && vev.ev.msg.order_type == ORD_MARKET) begin
        held_limit_q <= vev.ev.msg.side[0] ? '0 : vev.cfg.top_level;
      end else begin
        held_limit_q <= vev.level;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CLASSIFICATION
  // ---------------------------------------------------------------------------
  logic  held_orders;  // new or replace that may cross
  logic  held_book;  // touches book state
  logic  held_side;
  best_t opposite_best;
  logic  held_cross;
  logic  held_barrier;

  assign held_side = held_vev_q.ev.msg.side[0];
  assign held_orders = !held_rejected_q && (held_op_q == OP_NEW || held_op_q == OP_REPLACE);
  assign held_book   = !held_rejected_q &&
                       (held_op_q == OP_NEW || held_op_q == OP_CANCEL || held_op_q == OP_REPLACE);
  assign opposite_best = held_side ? best_bid[held_vev_q.instrument]
                                   : best_ask[held_vev_q.instrument];

  // A buy crosses at or above the best ask, a sell at or below the best bid.
  // Orders of an instrument in call auction rest without matching.
  always_comb begin
    held_cross = 1'b0;
    if (held_orders && opposite_best.valid && held_vev_q.cfg.state != TS_AUCTION) begin
      held_cross = held_side ? (held_limit_q <= opposite_best.level)
                             : (held_limit_q >= opposite_best.level);
    end
  end

  assign held_barrier = held_cross ||
                        (!held_rejected_q && held_op_q == OP_MASS_CANCEL) ||
                        held_op_q == OP_ADMIN || held_op_q == OP_LANE_DOWN ||
                        held_op_q == OP_TIME;

  // ---------------------------------------------------------------------------
  // HAZARDS
  // ---------------------------------------------------------------------------
  logic instrument_busy;
  logic set_conflict;
  logic cam_conflict;

  always_comb begin
    instrument_busy = occ_pending[held_vev_q.instrument] || best_busy[held_vev_q.instrument];
    for (int k = 0; k < BookStages; k++) begin
      if (stage_book[k] && stage_instrument[k] == held_vev_q.instrument) begin
        instrument_busy = 1'b1;
      end
    end
  end

  // A cancel by handle learns its directory place only in stage 4, so every
  // directory user waits until it has passed the lookup stages.
  always_comb begin
    set_conflict = 1'b0;
    cam_conflict = 1'b0;
    for (int k = 0; k < LookupStages; k++) begin
      if (stage_directory[k] && (stage_set0[k] == held_vev_q.set0 ||
                                 stage_set1[k] == held_vev_q.set1)) begin
        set_conflict = 1'b1;
      end
      if (stage_hc[k]) begin
        set_conflict = 1'b1;
      end
      if (stage_cam[k] && stage_lane[k] == held_vev_q.ev.lane) begin
        cam_conflict = 1'b1;
      end
    end
    if (held_op_q != OP_NEW) begin
      cam_conflict = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ROOM
  // ---------------------------------------------------------------------------
  // Every event in flight may still push its full share into each queue, so
  // an event issues only when the queues hold room for all of them and itself.
  logic [$clog2(BookStages+1):0] events_after;
  logic room_ok;

  assign events_after = {1'b0, stage_count} + 1'b1;
  assign room_ok = (out_room >= 6'(ItemsPerEvent * events_after)) &&
                   (sess_room >= 4'(events_after)) &&
                   (free_room >= 4'(events_after)) &&
                   (occ_room >= 4'(2 * events_after));

  // ---------------------------------------------------------------------------
  // FIRE
  // ---------------------------------------------------------------------------
  logic [1:0] phase_q;
  logic       barrier_q;
  logic       simple_ok;

  assign simple_ok = (phase_q == 2'd3) && room_ok &&
                     (!held_book || (!instrument_busy && !set_conflict && !cam_conflict));

  // Consecutive cancels by handle need no interlock: the next one reads its
  // links in stage 3 and its level in stage 4, after the older one wrote them
  // in stages 6 and 7. Only a replace, which links its order behind a new
  // tail in stages 8 and 9, holds one back on its instrument.
  logic hc_busy;

  always_comb begin
    hc_busy = 1'b0;
    for (int k = 0; k < BookStages; k++) begin
      if (stage_replace[k] && stage_instrument[k] == inject_event.vev.instrument) begin
        hc_busy = 1'b1;
      end
    end
    if (inject_event.op != OP_HCANCEL) begin
      hc_busy = 1'b0;
    end
  end

  assign inject_take = inject_valid && !barrier_q && !uncross_busy && !freeze && phase_q == 2'd3 &&
                       room_ok && !hc_busy;

  // UNCROSS
  // A state command that owes an uncross starts it once the book is quiet and
  // waits until it is done. It then issues as a plain barrier with the
  // uncross status.
  logic held_uncross;

  assign held_uncross = held_valid_q && held_op_q == OP_ADMIN && held_vev_q.uncross;
  assign uncross_start = held_uncross && uncross_wait && !uncross_busy && !uncross_done &&
                         !barrier_q && !freeze && !hold && !inject_valid && issue_quiet;
  assign uncross_vev = held_vev_q;

  always_comb begin
    fire_held    = 1'b0;
    fire_barrier = 1'b0;
    if (held_valid_q && !barrier_q && !freeze && !hold && !inject_valid) begin
      if (held_uncross || uncross_busy) begin
        fire_held = 1'b0;
      end else if (held_book && instrument_busy) begin
        fire_held = 1'b0;
      end else if (held_barrier) begin
        fire_held    = (held_cross ? cross_quiet : issue_quiet) && room_ok;
        fire_barrier = fire_held;
      end else begin
        fire_held = simple_ok;
      end
    end
  end

  assign fire = fire_held || inject_take;

  // Simple events enter stage 0 on phase 0 only, so every event uses each
  // RAM port on its own phase and no two events meet on one port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 2'd0;
    end else if (fire_barrier) begin
      phase_q <= 2'd0;
    end else if (!freeze) begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // A crossing order holds later events until it leaves stage 6, where its
  // fill loop ends. Other barriers hold them until the book is quiet.
  logic barrier_cross_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_q       <= 1'b0;
      barrier_cross_q <= 1'b0;
    end else if (fire_barrier) begin
      barrier_q       <= 1'b1;
      barrier_cross_q <= held_cross;
    end else if (barrier_cross_q ? cross_quiet : (book_quiet && stage_count == '0)) begin
      barrier_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_idle <= 1'b0;
    end else begin
      book_idle <= book_quiet && !held_valid_q && !barrier_q && !accept && !fire && !hold &&
                   !inject_valid && !uncross_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 0 RECORD
  // ---------------------------------------------------------------------------
  always_comb begin
    issue_event             = '0;
    issue_event.op          = held_op_q;
    issue_event.crossing    = held_cross;
    issue_event.start_level = opposite_best.level;
    issue_event.limit_level = held_limit_q;
    issue_event.vev         = held_vev_q;
    issue_event.reason      = RSN_NONE;
    if (inject_take) begin
      issue_event = inject_event;
    end
  end

  assign phase          = phase_q;
  assign held_valid     = held_valid_q;
  assign held_bucket    = held_bucket_q;

  assign issue_valid    = fire;
  assign barrier_active = barrier_q;

endmodule
