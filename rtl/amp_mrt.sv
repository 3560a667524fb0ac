// Minimum resting time: order eligibility and level bitmap realignment.
module amp_mrt
  import amp_pkg::*;
(
    // bucket of the event entering the book stages
    input  ts_t           stamp_ts,
    input  bucket_shift_t bucket_shift,
    output bucket_stamp_t stamp,

    // age of the order, a stage of its own
    input  ts_t age_ts,
    input  ts_t age_entry_ts,
    output ts_t age,

    // eligibility from the registered age
    input  ts_t       check_age,
    input  dwell_t    check_dwell,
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
    output level_mrt_t                     old_aligned,

    output logic wheel_empty
);

  // ---------------------------------------------------------------------------
  // BUCKET STAMP
  // ---------------------------------------------------------------------------
  assign stamp = BucketStampWidth'(stamp_ts >> bucket_shift);

  // ---------------------------------------------------------------------------
  // ELIGIBILITY
  // ---------------------------------------------------------------------------
  assign age = age_ts - age_entry_ts;

  assign check_eligible = (check_mode == MRT_OFF) ||
                          (check_age[TsWidth-1:DwellWidth] != '0) ||
                          (check_age[DwellWidth-1:0] >= check_dwell);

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

  // ---------------------------------------------------------------------------
  // TIMER WHEEL
  // ---------------------------------------------------------------------------
  assign wheel_empty = 1'b1;

endmodule
