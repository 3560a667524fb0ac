// Live table entry and arithmetic constants of instrument control.
package amp_instr_pkg;

  import amp_pkg::*;

  // ---------------------------------------------------------------------------
  // ADMIN LIMITS
  // ---------------------------------------------------------------------------
  localparam bucket_shift_t BucketShiftReset = 5'd10;
  localparam bucket_shift_t BucketShiftMin = 5'd6;
  localparam bucket_shift_t BucketShiftMax = 5'd20;
  localparam int unsigned DwellBucketsMax = 15;

  // ---------------------------------------------------------------------------
  // LEVEL ARITHMETIC
  // ---------------------------------------------------------------------------
  // The price offset is shifted right until it keeps TickGuardBits bits below the
  // tick's leading one, so the reciprocal multiply is small and its estimate of
  // the level is never more than one too low.
  localparam int unsigned TickGuardBits = 2;
  localparam int unsigned TickOffsetWidth = LevelWidth + 1 + TickGuardBits;
  localparam int unsigned TickRecipFraction = TickOffsetWidth + 2;
  localparam int unsigned TickRecipWidth = TickRecipFraction + 1;
  localparam int unsigned TickShiftWidth = 5;
  localparam int unsigned TickWidth = PriceWidth - 1;  // a live tick is positive
  localparam int unsigned LotRecipWidth = QtyWidth;
  localparam int unsigned RecipDividendWidth = TickRecipFraction + TickWidth - TickGuardBits;
  localparam int unsigned ClearFromWidth = 5;
  localparam int unsigned ValidateStages = 7;  // pipeline registers ahead of the output queue

  // ---------------------------------------------------------------------------
  // LIVE ENTRY
  // ---------------------------------------------------------------------------
  typedef struct packed {
    level_t                    top_level;
    logic [TickShiftWidth-1:0] tick_shift;
    logic [TickRecipWidth-1:0] tick_recip;      // 2^(fraction + shift) / tick
    logic [LotRecipWidth-1:0]  lot_recip;       // 2^32 / lot, saturated
    logic [ClearFromWidth-1:0] mrt_clear_from;
  } instr_derived_t;

  typedef struct packed {
    trading_state_e state;
    instr_cfg_t     cfg;
    instr_derived_t derived;
  } instr_live_t;

  function automatic event_cfg_t live_event_cfg(instr_live_t live);
    event_cfg_t event_cfg;
    event_cfg.state          = live.state;
    event_cfg.band_low       = live.cfg.band_low;
    event_cfg.tick           = live.cfg.tick;
    event_cfg.top_level      = live.derived.top_level;
    event_cfg.mrt_mode       = live.cfg.mrt_mode;
    event_cfg.dwell          = live.cfg.dwell;
    event_cfg.mrt_clear_from = live.derived.mrt_clear_from;
    event_cfg.stp_mode       = live.cfg.stp_mode;
    return event_cfg;
  endfunction

endpackage
