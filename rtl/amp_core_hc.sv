// Cancels by handle: the wheel drain ahead of a later bucket, walks and their closing event.
module amp_core_hc
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input bucket_shift_t bucket_shift,

    // event held at issue
    input  logic    held_valid,
    input  bucket_t held_bucket,
    input  logic    admin_wait,   // admin command waiting in instrument control
    input  ts_t     admin_ts,
    output logic    hold,

    // events for the issue stage
    output logic     inject_valid,
    output book_ev_t inject_event,
    input  logic     inject_take,

    // book stages
    input logic barrier_active,   // an older barrier may still start a walk
    input logic defer_in_flight,  // an older event may still push into the wheel
    input logic stages_empty,

    // wheel
    output logic         adv_valid,
    output bucket_t      adv_bucket,
    input  logic         adv_done,
    input  logic         adv_busy,
    input  logic         wheel_empty,
    input  logic         fire_valid,
    output logic         fire_ready,
    input  wheel_entry_t fire_entry,
    input  bucket_t      fire_due_bucket,

    // live settings of a firing's instrument
    output logic       cfg_rd_en,
    output instr_t     cfg_rd_instrument,
    input  event_cfg_t cfg_rd_data,

    // walks
    input  logic        walk_start,
    input  walk_cmd_t   walk_start_cmd,
    input  vevent_t     walk_start_vev,
    input  walk_count_e walk_count,
    output logic        walk_active,
    output logic        cmd_valid,
    input  logic        cmd_ready,
    output walk_cmd_t   cmd,
    input  logic        hc_valid,
    output logic        hc_ready,
    input  hcancel_t    hc,
    input  logic        walk_done,

    output logic count_mass_cancel
);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_COMMAND,  // command waits for the walker
    WALK_RUN,
    WALK_CLOSE     // closing event waits for its issue slot
  } walk_state_e;

  // The message key is passed apart from the order, because a firing keeps the
  // full key of its deferred cancel for a late report, while a walk has only the
  // global session and no client order ID.
  function automatic book_ev_t hcancel_event(input hcancel_t order, input lane_t lane,
                                             input session_t session, input coid_t coid);
    book_ev_t result;
    logic     unused_fields;
    unused_fields                = ^order.session;
    result                       = '0;
    result.op                    = OP_HCANCEL;
    result.hc_kind               = order.kind;
    result.hc_entry_seq          = order.entry_seq;
    result.hc_filter             = order.session_filter;
    result.hc_reason             = order.reason;
    result.dir.hit               = 1'b1;
    result.dir.handle            = order.handle;
    result.vev.ev.kind           = EV_MESSAGE;
    result.vev.ev.seq            = order.seq;
    result.vev.ev.ts             = order.ts;
    result.vev.ev.lane           = lane;
    result.vev.ev.msg.kind       = MSG_CANCEL;
    result.vev.ev.msg.side       = side_scope_e'({1'b0, order.side});
    result.vev.ev.msg.instrument = instrument_field(order.instrument);
    result.vev.ev.msg.session    = session;
    result.vev.ev.msg.coid       = coid;
    result.vev.cfg               = order.cfg;
    result.vev.instrument        = order.instrument;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // ENGINE BUCKET
  // ---------------------------------------------------------------------------
  // The wheel is empty whenever the shift changes, so the bucket restarts at 0
  // and the next event moves it to its own bucket in the new unit.
  bucket_t       now_q;
  bucket_shift_t shift_q;
  logic          now_moves;
  logic          later;
  logic          draining_q;
  walk_state_e   walk_q;

  // The 64-bit compares are registered. A result counts only when neither
  // side changed since, and until then the held event waits.
  logic          held_later_q;
  logic          held_known_q;
  logic          held_later;

  // An admin command that waits for the quiet point takes effect in
  // instrument control, before it reaches the book stages, so its bucket is
  // taken from there when no event is held.
  logic          admin_seen_q;
  bucket_t       admin_bucket_q;
  logic          admin_later_q;
  logic          admin_known_q;
  logic          admin_later;
  logic          admin_pending;

  assign now_moves = adv_valid || shift_q != bucket_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_known_q  <= 1'b0;
      admin_seen_q  <= 1'b0;
      admin_known_q <= 1'b0;
    end else begin
      held_known_q  <= held_valid && (!now_moves || (adv_valid && held_valid));
      admin_seen_q  <= admin_wait;
      admin_known_q <= admin_seen_q && admin_wait && !now_moves;
    end
  end

  // An advance for the held event moves the bucket to the held event's own,
  // so that event is known not to be later without a new compare.
  always_ff @(posedge clk) begin
    held_later_q   <= held_bucket > now_q && !adv_valid;
    admin_bucket_q <= admin_ts >> bucket_shift;
    admin_later_q  <= admin_bucket_q > now_q;
  end

  assign held_later = held_valid && held_known_q && held_later_q;
  assign admin_later = admin_wait && admin_known_q && admin_later_q && !held_valid;
  assign admin_pending = admin_wait && !held_valid && (!admin_known_q || admin_later_q);

  assign later = held_later || admin_later;
  assign adv_valid  = later && !draining_q && walk_q == WALK_IDLE && !barrier_active &&
                      !defer_in_flight && !adv_busy;
  assign adv_bucket = held_valid ? held_bucket : admin_bucket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q      <= '0;
      shift_q    <= '0;
      draining_q <= 1'b0;
    end else begin
      shift_q <= bucket_shift;
      if (shift_q != bucket_shift) begin
        now_q <= '0;
      end else if (adv_valid) begin
        now_q <= adv_bucket;
      end
      if (adv_valid && !wheel_empty) begin
        draining_q <= 1'b1;
      end else if (adv_done) begin
        draining_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FIRINGS
  // ---------------------------------------------------------------------------
  // The instrument's live settings are read as a firing is taken, and arrive
  // with it in the holding register a cycle later.
  logic         fire_held_q;
  wheel_entry_t fire_q;
  ts_t          fire_ts_q;
  logic         fire_take;
  logic         fire_inject;
  logic         fire_issued;

  assign fire_inject = fire_held_q && walk_q == WALK_IDLE;
  assign fire_issued = fire_inject && inject_take;
  assign fire_ready  = draining_q && (!fire_held_q || fire_issued);
  assign fire_take   = fire_valid && fire_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_held_q <= 1'b0;
    end else if (fire_take) begin
      fire_held_q <= 1'b1;
    end else if (fire_issued) begin
      fire_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_take) begin
      fire_q    <= fire_entry;
      fire_ts_q <= fire_due_bucket << bucket_shift;
    end
  end

  assign cfg_rd_en         = fire_take;
  assign cfg_rd_instrument = fire_entry.instrument;

  hcancel_t fire_hc;
  book_ev_t fire_event;

  always_comb begin
    fire_hc            = '0;
    fire_hc.kind       = HC_FIRE;
    fire_hc.handle     = fire_q.handle;
    fire_hc.instrument = fire_q.instrument;
    fire_hc.side       = fire_q.side;
    fire_hc.entry_seq  = fire_q.entry_seq;
    fire_hc.seq        = fire_q.cancel_seq;
    fire_hc.ts         = fire_ts_q;
    fire_hc.reason     = RSN_DEFERRED;
    fire_hc.cfg        = cfg_rd_data;
  end

  assign fire_event = hcancel_event(fire_hc, fire_q.lane, fire_q.session, fire_q.coid);

  // ---------------------------------------------------------------------------
  // WALKS
  // ---------------------------------------------------------------------------
  walk_cmd_t    cmd_q;
  vevent_t      walk_vev_q;
  walk_counts_t counts_q;
  logic         done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= WALK_IDLE;
      done_q <= 1'b0;
    end else begin
      unique case (walk_q)
        WALK_IDLE: begin
          done_q <= 1'b0;
          if (walk_start) begin
            walk_q <= WALK_COMMAND;
          end
        end
        WALK_COMMAND: begin
          if (cmd_ready) begin
            walk_q <= WALK_RUN;
          end
        end
        WALK_RUN: begin
          if (walk_done) begin
            done_q <= 1'b1;
          end
          if (done_q && !hc_valid && stages_empty) begin
            walk_q <= WALK_CLOSE;
          end
        end
        default: begin
          if (inject_take) begin
            walk_q <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      cmd_q      <= walk_start_cmd;
      walk_vev_q <= walk_start_vev;
    end
  end

  // outcome counts of the walk's orders, as each leaves stage 9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_q <= '0;
    end else if (walk_start) begin
      counts_q <= '0;
    end else begin
      unique case (walk_count)
        WALK_COUNT_CANCELLED: counts_q.cancelled <= counts_q.cancelled + 1'b1;
        WALK_COUNT_DEFERRED:  counts_q.deferred <= counts_q.deferred + 1'b1;
        WALK_COUNT_KEPT:      counts_q.kept <= counts_q.kept + 1'b1;
        WALK_COUNT_SKIPPED:   counts_q.skipped <= counts_q.skipped + 1'b1;
        default:              counts_q <= counts_q;
      endcase
    end
  end

  assign walk_active = walk_q != WALK_IDLE;
  assign cmd_valid   = walk_q == WALK_COMMAND;
  assign cmd         = cmd_q;

  book_ev_t walk_event;
  book_ev_t close_event;

  assign walk_event = hcancel_event(
      hc,
      hc.session[GlobalSessionWidth-1:LaneSessionWidth],
      session_t'(hc.session[LaneSessionWidth-1:0]),
      '0
  );

  always_comb begin
    close_event             = '0;
    close_event.op          = OP_WALK_END;
    close_event.vev         = walk_vev_q;
    close_event.walk_kind   = cmd_q.kind;
    close_event.walk_counts = counts_q;
  end

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  always_comb begin
    inject_valid = 1'b0;
    inject_event = fire_event;
    if (walk_q == WALK_RUN) begin
      inject_valid = hc_valid;
      inject_event = walk_event;
    end else if (walk_q == WALK_CLOSE) begin
      inject_valid = 1'b1;
      inject_event = close_event;
    end else if (walk_q == WALK_IDLE) begin
      inject_valid = fire_held_q;
    end
  end

  assign hc_ready = walk_q == WALK_RUN && inject_take;
  assign hold = (held_valid && (!held_known_q || held_later_q)) || admin_pending || draining_q ||
                fire_held_q || walk_active;
  assign count_mass_cancel = walk_q == WALK_CLOSE && inject_take && cmd_q.kind == WALK_MASS;

endmodule
