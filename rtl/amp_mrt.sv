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
    output level_mrt_t    old_aligned,

    // level of a mass cancel's order as read, clear when no bit under the mask is set
    input  level_mrt_t                     mass_stored,
    input  logic                           mass_occupied,
    input  bucket_stamp_t                  mass_stamp,
    input  logic          [MrtBuckets-1:0] mass_live_mask,
    output logic                           mass_clear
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
  // An empty level reads as a fresh record. Realignment only moves the bits
  // by the bucket distance, and the live dwell is applied when the bitmap is
  // read, so a commit never has to touch the level records. A distance that
  // aliases modulo the stamp width leaves extra bits set, which is safe.
  function automatic logic [MrtBuckets-1:0] realign(input level_mrt_t stored, input logic occupied,
                                                    input bucket_stamp_t now);
    bucket_stamp_t distance;

    distance = now - stored.stamp;
    if (!occupied || distance >= BucketStampWidth'(MrtBuckets)) begin
      return '0;
    end
    return stored.bitmap << distance[3:0];
  endfunction

  assign new_aligned = '{bitmap: realign(new_stored, new_occupied, new_stamp), stamp: new_stamp};
  assign old_aligned = '{bitmap: realign(old_stored, old_occupied, old_stamp), stamp: old_stamp};

  // ---------------------------------------------------------------------------
  // MASS CANCEL CHECK
  // ---------------------------------------------------------------------------
  logic [MrtBuckets-1:0] mass_bitmap;

  assign mass_bitmap = realign(mass_stored, mass_occupied, mass_stamp);
  assign mass_clear  = mass_occupied && (mass_bitmap & mass_live_mask) == '0;

endmodule
