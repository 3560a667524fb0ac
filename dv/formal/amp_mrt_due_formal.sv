// Proof harness of the due bucket that the book stages push into the wheel for a deferred cancel.
module amp_mrt_due_formal
  import amp_pkg::*;
  import amp_instr_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input bucket_shift_t shift_pick,

    // issue and directory hold
    input logic     advance_hold,  // stops the lookup stages as a directory hold does
    input logic     issue_valid,
    input book_ev_t issue_event,

    // lookup stage inputs
    input logic          dir_resp_valid,
    input dir_resp_t     dir_resp,
    input logic          open_rd_data,
    input order_rec_t    rec_rdata,
    input order_qty_t    qty_rdata,
    input handle_ptr_t   lnext_rdata,
    input handle_ptr_t   lprev_rdata,
    input logic          alloc_valid,
    input level_ptr_t    ptr_rdata,
    input logic          ptr_rd_occupied,
    input agg_qty_t      agg_rdata,
    input level_mrt_t    mrt_rdata,
    input bucket_stamp_t mrt_stamp,
    input logic          mrt_check_eligible,
    input level_mrt_t    mrt_new_aligned,
    input logic          wheel_full,

    // minimum resting time unit
    input logic [DwellWidth:0] mrt_limit_low,
    input logic [DwellWidth:0] mrt_limit_high,

    // update stage inputs
    input logic         fill_done,
    input fill_result_t fill_result,
    input level_mrt_t   mrt_old_aligned,
    input logic         mrt_mass_clear,
    input handle_t      alloc_handle
);

  // ---------------------------------------------------------------------------
  // RESET AND SHIFT
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // A shift change is refused while any order rests, and a deferral names a
  // resting order, so the shift is one value for the whole proof.
  bucket_shift_t bucket_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket_shift <= shift_pick;
    end
  end

  always_comb begin
    assume (bucket_shift >= BucketShiftMin && bucket_shift <= BucketShiftMax);
  end

  // A cancel by key always comes from a message, so it reads its order
  // whenever the directory finds it.
  always_comb begin
    assume (!issue_valid || issue_event.op != OP_CANCEL || issue_event.vev.ev.kind == EV_MESSAGE);
  end

  // ---------------------------------------------------------------------------
  // BOOK STAGES 0 TO 9
  // ---------------------------------------------------------------------------
  logic         advance;
  logic         decided_valid;
  book_ev_t     decided_event;
  logic         push_valid;
  wheel_entry_t push_entry;
  bucket_t      push_due_bucket;

  amp_core_stage_lookup u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .advance           (advance && !advance_hold),
      .issue_valid       (issue_valid),
      .issue_event       (issue_event),
      .dir_resp_valid    (dir_resp_valid),
      .dir_resp          (dir_resp),
      .open_rd_data      (open_rd_data),
      .rec_rdata         (rec_rdata),
      .qty_rdata         (qty_rdata),
      .lnext_rdata       (lnext_rdata),
      .lprev_rdata       (lprev_rdata),
      .alloc_valid       (alloc_valid),
      .ptr_rdata         (ptr_rdata),
      .ptr_rd_occupied   (ptr_rd_occupied),
      .agg_rdata         (agg_rdata),
      .mrt_rdata         (mrt_rdata),
      .mrt_stamp         (mrt_stamp),
      .mrt_limit_low     (mrt_limit_low),
      .mrt_limit_high    (mrt_limit_high),
      .mrt_check_eligible(mrt_check_eligible),
      .mrt_new_aligned   (mrt_new_aligned),
      .wheel_full        (wheel_full),
      .bucket_shift      (bucket_shift),
      .decided_valid     (decided_valid),
      .decided_event     (decided_event)
  );

  amp_core_stage_update u_update (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance        (advance),
      .decided_valid  (decided_valid && !advance_hold),
      .decided_event  (decided_event),
      .fill_done      (fill_done),
      .fill_result    (fill_result),
      .ptr_rdata      (ptr_rdata),
      .ptr_rd_occupied(ptr_rd_occupied),
      .agg_rdata      (agg_rdata),
      .mrt_rdata      (mrt_rdata),
      .mrt_old_aligned(mrt_old_aligned),
      .mrt_mass_clear (mrt_mass_clear),
      .alloc_handle   (alloc_handle),
      .bucket_shift   (bucket_shift),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .push_due_bucket(push_due_bucket)
  );

  // ---------------------------------------------------------------------------
  // SHADOW OF STAGES 6 TO 8
  // ---------------------------------------------------------------------------
  // Entry time, dwell and event time as the decision saw them, moved with the
  // stage registers, so the pushed bucket is compared with its own inputs.
  localparam int unsigned Shadows = 3;

  typedef struct packed {
    ts_t    entry_ts;
    dwell_t dwell;
    ts_t    event_ts;
  } due_input_t;

  due_input_t shadow_q[Shadows];
  logic [1:0] filled_q;  // stages of the shadow that hold a decision

  always_ff @(posedge clk) begin
    if (advance) begin
      shadow_q[0] <= '{
          entry_ts: decided_event.rec.entry_ts,
          dwell: decided_event.vev.cfg.dwell,
          event_ts: decided_event.vev.ev.ts
      };
      for (int stage = 1; stage < Shadows; stage++) begin
        shadow_q[stage] <= shadow_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (advance && filled_q != 2'(Shadows)) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // Sums are 66 bits wide, so nothing wraps in the reference.
  localparam int unsigned WideWidth = TsWidth + 2;

  typedef logic [WideWidth-1:0] wide_t;

  function automatic wide_t wide_ceiling(input wide_t sum, input bucket_shift_t shift);
    return (sum + (wide_t'(1) << shift) - wide_t'(1)) >> shift;
  endfunction

  // The last bucket of 64-bit time starts at 2^64 - 2^shift.
  wide_t last_start;

  assign last_start = (wide_t'(1) << TsWidth) - (wide_t'(1) << bucket_shift);

  function automatic logic past_end(input ts_t entry_ts, input dwell_t dwell, input wide_t last);
    return wide_t'(entry_ts) + wide_t'(dwell) > last;
  endfunction

  function automatic due_end_t end_low(input dwell_t dwell, input bucket_shift_t shift);
    return due_end_t'((wide_t'(1) << TsWidth) - (wide_t'(1) << shift) - wide_t'(dwell) + 1'b1);
  endfunction

  due_input_t pushed;
  wide_t      eligible_at;  // entry time plus dwell
  wide_t      due_wide;
  wide_t      due_start;
  wide_t      before_start;
  wide_t      reference;
  bucket_t    event_bucket;
  bucket_t    last_bucket;
  logic       dwell_legal;
  logic       ineligible;

  assign pushed = shadow_q[Shadows-1];
  assign eligible_at = wide_t'(pushed.entry_ts) + wide_t'(pushed.dwell);
  assign due_wide = wide_t'(push_due_bucket);
  assign due_start = due_wide << bucket_shift;
  assign before_start = (due_wide - wide_t'(1)) << bucket_shift;
  assign reference = wide_ceiling(eligible_at, bucket_shift);
  assign event_bucket = pushed.event_ts >> bucket_shift;
  assign last_bucket = bucket_t'(last_start >> bucket_shift);

  // A zero dwell never defers, and commit refuses more than 15 buckets.
  assign dwell_legal = pushed.dwell != '0 &&
                       wide_t'(pushed.dwell) <= (wide_t'(WheelSlots - 1) << bucket_shift);
  assign ineligible = pushed.event_ts >= pushed.entry_ts &&
                      pushed.event_ts - pushed.entry_ts < ts_t'(pushed.dwell);

  // ---------------------------------------------------------------------------
  // DUE BUCKET
  // ---------------------------------------------------------------------------
  logic checked;
  logic carries;  // entry time plus dwell carries into the high half

  assign checked = rst_n && push_valid && filled_q == 2'(Shadows);
  assign carries = eligible_at[TsWidth-1:DwellWidth] !=
                   wide_t'(pushed.entry_ts[TsWidth-1:DwellWidth]);

  always_comb begin
    if (checked) begin
      due_before_end : assert (eligible_at <= last_start);
    end
    if (checked && dwell_legal) begin
      due_formula : assert (due_wide == reference);
      due_covers_dwell : assert (due_start >= eligible_at);
      due_first_boundary : assert (before_start < eligible_at);
      due_start_fits : assert (push_due_bucket <= last_bucket);
    end
    if (checked && dwell_legal && ineligible) begin
      due_after_event : assert (push_due_bucket > event_bucket);
      due_within_wheel : assert (push_due_bucket <= event_bucket + bucket_t'(WheelSlots));
    end

    if (checked) begin
      deferral_carries : cover (dwell_legal && ineligible && carries);
      deferral_last_bucket : cover (dwell_legal && eligible_at == last_start);
    end
  end

  // ---------------------------------------------------------------------------
  // DECISION PAST THE END OF TIME
  // ---------------------------------------------------------------------------
  logic found_q;  // the event in stage 5 read its order in stage 4
  logic decided_past_end;
  logic decided_blocked;  // ineligible in defer mode, past the end of time
  logic decided_cancel;  // a cancel that passed every check ahead of MRT
  logic decided_mass;  // an order of a mass cancel that is not skipped

  always_ff @(posedge clk) begin
    if (advance && !advance_hold) begin
      found_q <= u_lookup.order_found_4;
    end
  end

  assign decided_past_end = past_end(
      decided_event.rec.entry_ts, decided_event.vev.cfg.dwell, last_start
  );
  assign decided_blocked = decided_valid && decided_past_end && !decided_event.eligible &&
                           decided_event.vev.cfg.mrt_mode == MRT_DEFER;
  assign decided_cancel = decided_event.op == OP_CANCEL && !decided_event.closed &&
                          decided_event.vev.reject == RSN_NONE && decided_event.dir.hit &&
                          !decided_event.mismatch && !decided_event.qty.cancel_pending;
  assign decided_mass = decided_event.op == OP_HCANCEL && decided_event.hc_kind == HC_MASS &&
                        !(decided_event.hc_filter && u_lookup.other_session) &&
                        !decided_event.qty.cancel_pending;

  always_comb begin
    if (decided_valid && decided_event.action == ACT_DEFER) begin
      past_end_not_deferred : assert (!decided_past_end);
    end
    if (decided_blocked && decided_cancel) begin
      past_end_rejected :
      assert (decided_event.action == ACT_REJECT && decided_event.reason == RSN_MRT);
    end
    if (decided_blocked && decided_mass) begin
      past_end_kept :
      assert (decided_event.action == ACT_NONE && decided_event.hc_count == WALK_COUNT_KEPT);
    end

    past_end_cancel : cover (decided_blocked && decided_cancel);
    past_end_mass : cover (decided_blocked && decided_mass);
  end

  // ---------------------------------------------------------------------------
  // STAGE INVARIANTS
  // ---------------------------------------------------------------------------
  logic [DwellWidth:0] low_sum_6;
  logic [DwellWidth:0] low_held_6;
  ts_t                 sum_7;
  ts_t                 shifted_8;

  assign low_sum_6 = {1'b0, shadow_q[0].entry_ts[DwellWidth-1:0]} + {1'b0, shadow_q[0].dwell} -
                     (DwellWidth + 1)'(1);
  assign low_held_6 = {u_update.event_q[0].due_carry, u_update.event_q[0].due_sum[DwellWidth-1:0]};
  assign sum_7 = shadow_q[1].entry_ts + ts_t'(shadow_q[1].dwell) - ts_t'(1);
  assign shifted_8 = (shadow_q[2].entry_ts + ts_t'(shadow_q[2].dwell) - ts_t'(1)) >> bucket_shift;

  for (genvar stage = 0; stage < LookupStages; stage++) begin : g_lookup_stage
    always_comb begin
      if (u_lookup.valid_q[stage] && u_lookup.event_q[stage].op == OP_CANCEL) begin
        stage_cancel_message : assert (u_lookup.event_q[stage].vev.ev.kind == EV_MESSAGE);
      end
    end
  end

  for (genvar stage = 0; stage < Shadows; stage++) begin : g_update_stage
    always_comb begin
      if (rst_n && filled_q > 2'(stage) && u_update.valid_q[stage] &&
          u_update.event_q[stage].action == ACT_DEFER) begin
        stage_deferral_before_end :
        assert (!past_end(shadow_q[stage].entry_ts, shadow_q[stage].dwell, last_start));
      end
    end
  end

  always_comb begin
    if (u_lookup.valid_q[4]) begin
      stage_4_end :
      assert (u_lookup.event_q[4].due_end_low == end_low(
          u_lookup.event_q[4].vev.cfg.dwell, bucket_shift
      ));
    end
    if (u_lookup.valid_q[5] && found_q) begin
      stage_5_past_end :
      assert (u_lookup.event_q[5].due_past_end == past_end(
          u_lookup.event_q[5].rec.entry_ts, u_lookup.event_q[5].vev.cfg.dwell, last_start
      ));
    end
    if (u_lookup.valid_q[5] && (u_lookup.event_q[5].op == OP_HCANCEL ||
                                (u_lookup.event_q[5].op == OP_CANCEL &&
                                 u_lookup.event_q[5].vev.reject == RSN_NONE &&
                                 u_lookup.event_q[5].dir.hit))) begin
      stage_5_found : assert (found_q);
    end

    if (rst_n && filled_q >= 2'd1) begin
      stage_6_low : assert (low_held_6 == low_sum_6);
      stage_6_high :
      assert (u_update.event_q[0].due_sum[TsWidth-1:DwellWidth] ==
              shadow_q[0].entry_ts[TsWidth-1:DwellWidth]);
    end

    // A zero dwell with a zero low half borrows instead, and never defers.
    if (rst_n && filled_q >= 2'd2 && shadow_q[1].dwell != '0) begin
      stage_7_sum : assert (u_update.event_q[1].due_sum == sum_7);
    end
    if (rst_n && filled_q >= 2'd3 && shadow_q[2].dwell != '0) begin
      stage_8_shifted : assert (u_update.u_retire.due_shifted_q == shifted_8);
    end
  end

endmodule
