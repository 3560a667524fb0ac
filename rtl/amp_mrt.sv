// Minimum resting time: order eligibility and level bitmap realignment.
module amp_mrt
  import amp_pkg::*;
(
    // bucket of the event entering the book stages
    input  ts_t           stamp_ts,
    input  bucket_shift_t bucket_shift,
    output bucket_stamp_t stamp,

    // latest entry time that is eligible, low half in one stage, high half in the next
    input  logic   [        DwellWidth-1:0] limit_low_ts,
    input  dwell_t                          limit_low_dwell,
    output logic   [          DwellWidth:0] limit_low,          // borrow and low half
    input  logic   [TsWidth-DwellWidth-1:0] limit_high_ts,
    input  logic                            limit_high_borrow,
    output logic   [          DwellWidth:0] limit_high,         // underflow and high half

    // eligibility of the order, the compare in a stage of its own
    input  ts_t       check_entry_ts,
    input  ts_t       check_limit,
    input  logic      check_underflow,
    input  mrt_mode_e check_mode,
    output logic      check_eligible,

    // level records, realigned to the event's bucket on every access
    input  level_mrt_t    new_stored,
    input  logic          new_occupied,
    input  bucket_stamp_t new_stamp,
    output level_mrt_t    new_aligned,

    input  level_mrt_t    old_stored,
    input  logic          old_occupied,
    input  bucket_stamp_t old_stamp,
    output level_mrt_t    old_aligned
);

  // ---------------------------------------------------------------------------
  // BUCKET STAMP
  // ---------------------------------------------------------------------------
  assign stamp = BucketStampWidth'(stamp_ts >> bucket_shift);

  // ---------------------------------------------------------------------------
  // ELIGIBILITY
  // ---------------------------------------------------------------------------
  // The age test runs as entry ts <= event ts - dwell, so the 64-bit subtract
  // happens early on event fields and the order record meets only a compare.
  assign limit_low = {1'b0, limit_low_ts} - {1'b0, limit_low_dwell};
  assign limit_high = {1'b0, limit_high_ts} - (DwellWidth + 1)'(limit_high_borrow);

  assign check_eligible = (check_mode == MRT_OFF) ||
                          (!check_underflow && check_entry_ts <= check_limit);

  // ---------------------------------------------------------------------------
  // REALIGNMENT
  // ---------------------------------------------------------------------------
  assign new_aligned.bitmap = mrt_realign(new_stored, new_occupied, new_stamp);
  assign new_aligned.stamp = new_stamp;
  assign old_aligned.bitmap = mrt_realign(old_stored, old_occupied, old_stamp);
  assign old_aligned.stamp = old_stamp;

endmodule
