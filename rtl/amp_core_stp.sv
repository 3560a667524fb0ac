// Self-trade prevention decision for one resting order met by the fill loop.
module amp_core_stp
  import amp_pkg::*;
(
    input stp_mode_e stp_mode,
    input mrt_mode_e mrt_mode,
    input account_t  aggressor_account,
    input ts_t       entry_limit,        // latest eligible entry time
    input logic      limit_underflow,

    input account_t resting_account,
    input ts_t      resting_entry_ts,

    output logic cancel_resting,
    output logic cancel_aggressor
);

  logic self_trade;
  logic eligible;
  logic mode_resting;
  logic mode_aggressor;

  assign self_trade = stp_mode != STP_OFF && aggressor_account == resting_account;
  assign eligible = mrt_mode == MRT_OFF || (!limit_underflow && resting_entry_ts <= entry_limit);
  assign mode_resting = stp_mode == STP_RESTING || stp_mode == STP_BOTH;
  assign mode_aggressor = stp_mode == STP_AGGRESSOR || stp_mode == STP_BOTH;

  // STP never cancels a resting order that MRT still protects, so the aggressor goes instead
  assign cancel_resting = self_trade && mode_resting && eligible;
  assign cancel_aggressor = self_trade && (mode_aggressor || !eligible);

endmodule
