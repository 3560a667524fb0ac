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
    input  level_mrt_t                     new_stored,
    input  logic                           new_occupied,
    input  bucket_stamp_t                  new_stamp,
    input  logic          [           4:0] new_clear_from,
    input  logic          [EpochWidth-1:0] new_epoch,
    output level_mrt_t                     new_aligned,

    input  level_mrt_t                     old_stored,
    input  logic                           old_occupied,
    input  bucket_stamp_t                  old_stamp,
    input  logic          [           4:0] old_clear_from,
    input  logic          [EpochWidth-1:0] old_epoch,
    output level_mrt_t                     old_aligned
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
  // An empty level reads as a fresh record. A record of an older epoch reads
  // as all ones, because a commit may have raised the dwell since it was
  // written. Bit k survives only below mrt_clear_from, since an order of
  // bucket stamp-k is old enough at and above that bit.
  function automatic level_mrt_t realign(input level_mrt_t stored, input logic occupied,
                                         input bucket_stamp_t now, input logic [4:0] clear_from,
                                         input logic [EpochWidth-1:0] epoch);
    level_mrt_t                     aligned;
    bucket_stamp_t                  distance;
    logic          [MrtBuckets-1:0] bitmap;
    logic          [MrtBuckets-1:0] keep;

    distance = now - stored.stamp;
    if (!occupied) begin
      bitmap = '0;
    end else if (stored.epoch != epoch) begin
      bitmap = '1;
    end else if (distance >= BucketStampWidth'(MrtBuckets)) begin
      bitmap = '0;
    end else begin
      bitmap = stored.bitmap << distance[3:0];
    end

    keep           = MrtBuckets'((17'd1 << clear_from) - 17'd1);
    aligned.bitmap = bitmap & keep;
    aligned.stamp  = now;
    aligned.epoch  = epoch;
    return aligned;
  endfunction

  assign new_aligned = realign(new_stored, new_occupied, new_stamp, new_clear_from, new_epoch);
  assign old_aligned = realign(old_stored, old_occupied, old_stamp, old_clear_from, old_epoch);

endmodule
