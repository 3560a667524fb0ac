// Deferral pushes into the wheel, walk starts, event counters and the stage view of the update stages.
module amp_core_update_retire
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic advance,

    // stage registers
    input logic     valid_q[UpdateStages],
    input book_ev_t event_q[UpdateStages],

    // deferred cancels into the wheel
    input  bucket_shift_t bucket_shift,
    output logic          push_valid,
    output wheel_entry_t  push_entry,
    output bucket_t       push_due_bucket,

    // walks, started when their event leaves stage 9
    output logic        walk_start,
    output walk_cmd_t   walk_start_cmd,
    output vevent_t     walk_start_vev,
    output walk_count_e walk_count,

    output logic    count_event_done,
    output logic    count_reject,
    output reason_e count_reason,
    output logic    count_deferred,
    output logic    count_fired,
    output logic    count_fire_late,

    output logic   [UpdateStages-1:0] stage_valid,
    output logic   [UpdateStages-1:0] stage_book,
    output instr_t                    stage_instrument[UpdateStages],
    output logic   [UpdateStages-1:0] stage_replace,
    output logic   [UpdateStages-1:0] stage_defer
);

  // ---------------------------------------------------------------------------
  // WHEEL PUSH
  // ---------------------------------------------------------------------------
  // The due bucket is ceil((entry + dwell) / bucket), taken as
  // ((entry + dwell - 1) >> shift) + 1: add in stages 5 and 6, shift in 7,
  // increment and push in 8.
  bucket_t  due_shifted_q;
  book_ev_t push_event;

  always_ff @(posedge clk) begin
    if (advance) begin
      due_shifted_q <= event_q[1].due_sum >> bucket_shift;
    end
  end

  assign push_event      = event_q[2];
  assign push_valid      = valid_q[2] && advance && push_event.action == ACT_DEFER;
  assign push_due_bucket = due_shifted_q + 1'b1;

  always_comb begin
    push_entry            = '0;
    push_entry.handle     = push_event.dir.handle;
    push_entry.instrument = push_event.rec.instrument;
    push_entry.side       = push_event.rec.side;
    push_entry.entry_seq  = push_event.rec.entry_seq;
    push_entry.cancel_seq = push_event.vev.ev.seq;
    // A cancel message found the order by this same key, so the record's key
    // serves deferrals by message and by mass cancel alike.
    push_entry.lane       = push_event.rec.lane;
    push_entry.session    = push_event.rec.session;
    push_entry.coid       = push_event.rec.coid;
  end

  // ---------------------------------------------------------------------------
  // WALKS
  // ---------------------------------------------------------------------------
  book_ev_t last_event;
  logic     last_valid;

  assign last_event = event_q[UpdateStages-1];
  assign last_valid = valid_q[UpdateStages-1];

  always_comb begin
    walk_start                = 1'b0;
    walk_start_cmd            = '0;
    walk_start_cmd.lane       = last_event.vev.ev.lane;
    walk_start_cmd.session    = last_event.vev.ev.msg.session;
    walk_start_cmd.instrument = last_event.vev.ev.msg.instrument;
    walk_start_cmd.side       = last_event.vev.ev.msg.side;
    walk_start_cmd.seq        = last_event.vev.ev.seq;
    walk_start_cmd.ts         = last_event.vev.ev.ts;
    unique case (last_event.op)
      OP_MASS_CANCEL: begin
        walk_start          = last_event.action != ACT_REJECT;
        walk_start_cmd.kind = WALK_MASS;
      end
      OP_LANE_DOWN: begin
        walk_start          = 1'b1;
        walk_start_cmd.kind = WALK_LANE;
      end
      OP_ADMIN: begin
        walk_start_cmd.lane       = last_event.vev.ev.admin.lane[LaneWidth-1:0];
        walk_start_cmd.session    = last_event.vev.ev.admin.session;
        walk_start_cmd.instrument = last_event.vev.ev.admin.instrument;
        if (last_event.vev.ev.admin.op == ADM_SESSION_DOWN) begin
          walk_start          = last_event.vev.ev.admin.cancel;
          walk_start_cmd.kind = WALK_SESSION;
        end else begin
          walk_start = last_event.vev.ev.admin.op == ADM_STATE &&
                       last_event.vev.ev.admin.state == TS_HALTED &&
                       last_event.vev.ev.admin.purge;
          walk_start_cmd.kind = WALK_PURGE;
        end
        walk_start = walk_start && last_event.vev.admin_status == CMT_OK;
      end
      default: begin
        walk_start = 1'b0;
      end
    endcase
    walk_start = walk_start && last_valid;
  end

  logic unused_records;

  assign unused_records = ^{push_event, last_event};
  assign walk_start_vev = last_event.vev;
  assign walk_count     = last_valid && last_event.op == OP_HCANCEL ? last_event.hc_count
                                                                    : WALK_COUNT_NONE;

  // ---------------------------------------------------------------------------
  // COUNTERS AND SCOREBOARD VIEW
  // ---------------------------------------------------------------------------
  // Cancels by handle and walk ends are not events of the ordered stream.
  assign count_event_done = last_valid && last_event.op != OP_HCANCEL &&
                            last_event.op != OP_WALK_END;
  assign count_reject = last_valid && last_event.action == ACT_REJECT;
  assign count_reason = last_event.reason;
  assign count_deferred = push_valid;
  assign count_fired      = last_valid && last_event.op == OP_HCANCEL &&
                            last_event.hc_kind == HC_FIRE && last_event.action == ACT_CANCEL;
  assign count_fire_late = last_valid && last_event.action == ACT_LATE;

  always_comb begin
    for (int k = 0; k < UpdateStages; k++) begin
      stage_valid[k] = valid_q[k];
      stage_book[k]       = valid_q[k] && ((event_q[k].vev.ev.kind == EV_MESSAGE &&
                                            event_q[k].vev.reject == RSN_NONE &&
                                            (event_q[k].op == OP_NEW ||
                                             event_q[k].op == OP_CANCEL ||
                                             event_q[k].op == OP_REPLACE)) ||
                                           event_q[k].op == OP_HCANCEL);
      stage_instrument[k] = event_q[k].vev.instrument;
      stage_replace[k] = stage_book[k] && event_q[k].op == OP_REPLACE;
      stage_defer[k] = valid_q[k] && k < 3 && event_q[k].action == ACT_DEFER;
    end
  end

endmodule
