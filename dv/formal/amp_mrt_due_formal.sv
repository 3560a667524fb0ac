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

  due_input_t pushed;
  wide_t      eligible_at;  // entry time plus dwell
  wide_t      due_wide;
  wide_t      due_start;
  wide_t      before_start;
  wide_t      reference;
  wide_t      wrapped;
  bucket_t    event_bucket;
  logic       dwell_legal;
  logic       in_range;
  logic       ineligible;

  assign pushed = shadow_q[Shadows-1];
  assign eligible_at = wide_t'(pushed.entry_ts) + wide_t'(pushed.dwell);
  assign due_wide = wide_t'(push_due_bucket);
  assign due_start = due_wide << bucket_shift;
  assign before_start = (due_wide - wide_t'(1)) << bucket_shift;
  assign reference = wide_ceiling(eligible_at, bucket_shift);
  assign wrapped = wide_t'(ts_t'(eligible_at - wide_t'(1)) >> bucket_shift) + wide_t'(1);
  assign event_bucket = pushed.event_ts >> bucket_shift;

  // A zero dwell never defers, and commit refuses more than 15 buckets.
  assign dwell_legal = pushed.dwell != '0 &&
                       wide_t'(pushed.dwell) <= (wide_t'(WheelSlots - 1) << bucket_shift);
  assign in_range = eligible_at <= (wide_t'(1) << TsWidth);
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
    if (checked && dwell_legal && in_range) begin
      due_formula : assert (due_wide == reference);
      due_covers_dwell : assert (due_start >= eligible_at);
      due_first_boundary : assert (before_start < eligible_at);
    end
    if (checked && dwell_legal && in_range && ineligible) begin
      due_after_event : assert (push_due_bucket > event_bucket);
      due_within_wheel : assert (push_due_bucket <= event_bucket + bucket_t'(WheelSlots));
    end

    // Past 2^64 the sum wraps and the cancel falls due in a bucket near 0.
    if (checked && dwell_legal && !in_range) begin
      due_wraps : assert (due_wide == wrapped);
    end

    if (checked) begin
      deferral_carries : cover (dwell_legal && in_range && ineligible && carries);
      deferral_wraps : cover (dwell_legal && !in_range);
    end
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

  always_comb begin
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
