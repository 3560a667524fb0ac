// Pipelined field checks, level index and directory hashes of every event.
module amp_instr_validate
  import amp_pkg::*;
  import amp_instr_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    // accepted event with its live entry
    input  logic                 accept_s0,
    input  event_t               ev_s0,
    input  instr_t               instrument_s0,
    input  instr_live_t          live_s0,
    input  commit_status_e       admin_status_s0,
    // validated event
    output logic                 out_valid,
    output vevent_t              out_vev,
    output logic           [5:0] stage_valid
);

  localparam int unsigned HalfWidth = QtyWidth / 2;
  localparam int unsigned TickProductWidth = LevelWidth + TickWidth;
  localparam int unsigned CompareWidth = TickProductWidth + 2;

  typedef logic signed [PriceWidth:0] offset_t;  // price minus band_low
  typedef logic signed [PriceWidth+1:0] offset_less_t;  // the offset minus one tick
  typedef logic [TickOffsetWidth-1:0] norm_offset_t;
  typedef logic [TickProductWidth-1:0] tick_product_t;
  typedef logic [QtyWidth-1:0] lot_word_t;

  // fields that travel unchanged from stage 2 to the output
  typedef struct packed {
    event_t         ev;
    instr_t         instrument;
    event_cfg_t     cfg;
    commit_status_e admin_status;
    logic           priced;        // band and tick apply
    logic           market;
    reason_e        early_reject;  // state, quantity or band reject
    dir_set_t       set0;
    dir_set_t       set1;
  } carry_t;

  // ---------------------------------------------------------------------------
  // STAGE 1: EVENT AND LIVE ENTRY
  // ---------------------------------------------------------------------------
  logic           valid_s1;
  event_t         ev_s1;
  instr_t         instrument_s1;
  instr_live_t    live_s1;
  commit_status_e admin_status_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= accept_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      ev_s1           <= ev_s0;
      instrument_s1   <= instrument_s0;
      live_s1         <= live_s0;
      admin_status_s1 <= admin_status_s0;
    end
  end

  // DIRECTORY HASHES
  dir_key_t key_s0;
  dir_set_t set0_s2;
  dir_set_t set1_s2;

  assign key_s0 = dir_key(3'(ev_s0.lane), ev_s0.msg.session, ev_s0.msg.coid);

  amp_dir_hash #(
      .Poly(DirHashPoly0)
  ) u_hash0 (
      .clk(clk),
      .key_valid_s0(accept_s0),
      .key_s0(key_s0),
      .partial_valid_s1(valid_s1),
      .set_s2(set0_s2)
  );

  amp_dir_hash #(
      .Poly(DirHashPoly1)
  ) u_hash1 (
      .clk(clk),
      .key_valid_s0(accept_s0),
      .key_s0(key_s0),
      .partial_valid_s1(valid_s1),
      .set_s2(set1_s2)
  );

  // ---------------------------------------------------------------------------
  // STAGE 2: DECODE, QUANTITY AND BAND CHECKS, OFFSET
  // ---------------------------------------------------------------------------
  logic    is_new_s1;
  logic    is_order_s1;
  logic    market_s1;
  logic    state_fail_s1;
  logic    band_fail_s1;
  reason_e early_reject_s1;
  carry_t  carry_s1;

  assign is_new_s1   = ev_s1.kind == EV_MESSAGE && ev_s1.msg.kind == MSG_NEW;
  assign is_order_s1 = is_new_s1 || (ev_s1.kind == EV_MESSAGE && ev_s1.msg.kind == MSG_REPLACE);
  assign market_s1   = is_new_s1 && ev_s1.msg.order_type == ORD_MARKET;

  always_comb begin
    case (live_s1.state)
      TS_CONTINUOUS: state_fail_s1 = 1'b0;
      TS_AUCTION:    state_fail_s1 = is_new_s1 && ev_s1.msg.order_type != ORD_LIMIT;
      default:       state_fail_s1 = 1'b1;
    endcase
  end

  assign band_fail_s1 = ev_s1.msg.price < live_s1.cfg.band_low
      || ev_s1.msg.price > live_s1.cfg.band_high;

  always_comb begin
    early_reject_s1 = RSN_NONE;
    if (is_order_s1) begin
      if (state_fail_s1) begin
        early_reject_s1 = RSN_STATE;
      end else if (ev_s1.msg.qty == '0) begin
        early_reject_s1 = RSN_QTY_ZERO;
      end else if (ev_s1.msg.qty > live_s1.cfg.max_qty) begin
        early_reject_s1 = RSN_QTY_MAX;
      end else if (!market_s1 && band_fail_s1) begin
        early_reject_s1 = RSN_PRICE_BAND;
      end
    end
  end

  assign carry_s1.ev           = ev_s1;
  assign carry_s1.instrument   = instrument_s1;
  assign carry_s1.cfg          = live_event_cfg(live_s1);
  assign carry_s1.admin_status = admin_status_s1;
  assign carry_s1.priced       = is_order_s1 && !market_s1;
  assign carry_s1.market       = market_s1;
  assign carry_s1.early_reject = early_reject_s1;
  assign carry_s1.set0         = '0;
  assign carry_s1.set1         = '0;

  // lot quotient, partial products of quantity times reciprocal
  lot_word_t lot_recip_s1;
  lot_word_t lot_ll_s1;
  lot_word_t lot_lh_s1;
  lot_word_t lot_hl_s1;
  lot_word_t lot_hh_s1;

  assign lot_recip_s1 = live_s1.derived.lot_recip;
  assign lot_ll_s1 = ev_s1.msg.qty[HalfWidth-1:0] * lot_recip_s1[HalfWidth-1:0];
  assign lot_lh_s1 = ev_s1.msg.qty[HalfWidth-1:0] * lot_recip_s1[QtyWidth-1:HalfWidth];
  assign lot_hl_s1 = ev_s1.msg.qty[QtyWidth-1:HalfWidth] * lot_recip_s1[HalfWidth-1:0];
  assign lot_hh_s1 = ev_s1.msg.qty[QtyWidth-1:HalfWidth] * lot_recip_s1[QtyWidth-1:HalfWidth];

  logic                           valid_s2;
  carry_t                         carry_s2;
  offset_t                        offset_s2;
  logic      [TickShiftWidth-1:0] tick_shift_s2;
  logic      [TickRecipWidth-1:0] tick_recip_s2;
  lot_word_t                      lot_s2;
  lot_word_t                      qty_less_lot_s2;
  lot_word_t                      lot_ll_s2;
  lot_word_t                      lot_lh_s2;
  lot_word_t                      lot_hl_s2;
  lot_word_t                      lot_hh_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      carry_s2        <= carry_s1;
      offset_s2       <= offset_t'(ev_s1.msg.price) - offset_t'(live_s1.cfg.band_low);
      tick_shift_s2   <= live_s1.derived.tick_shift;
      tick_recip_s2   <= live_s1.derived.tick_recip;
      lot_s2          <= live_s1.cfg.lot;
      qty_less_lot_s2 <= ev_s1.msg.qty - live_s1.cfg.lot;
      lot_ll_s2       <= lot_ll_s1;
      lot_lh_s2       <= lot_lh_s1;
      lot_hl_s2       <= lot_hl_s1;
      lot_hh_s2       <= lot_hh_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: NORMALIZED OFFSET, LOT MIDDLE SUM
  // ---------------------------------------------------------------------------
  carry_t carry_with_sets_s2;

  always_comb begin
    carry_with_sets_s2      = carry_s2;
    carry_with_sets_s2.set0 = set0_s2;
    carry_with_sets_s2.set1 = set1_s2;
  end

  logic                              valid_s3;
  carry_t                            carry_s3;
  offset_t                           offset_s3;
  offset_less_t                      offset_less_s3;
  norm_offset_t                      norm_offset_s3;
  logic         [TickRecipWidth-1:0] tick_recip_s3;
  lot_word_t                         lot_s3;
  lot_word_t                         qty_less_lot_s3;
  logic         [    2*QtyWidth-1:0] lot_outer_s3;  // high and low partial products side by side
  logic         [        QtyWidth:0] lot_middle_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      carry_s3        <= carry_with_sets_s2;
      offset_s3       <= offset_s2;
      offset_less_s3  <= offset_less_t'(offset_s2) - offset_less_t'(carry_s2.cfg.tick);
      norm_offset_s3  <= norm_offset_t'(offset_s2[PriceWidth-1:0] >> tick_shift_s2);
      tick_recip_s3   <= tick_recip_s2;
      lot_s3          <= lot_s2;
      qty_less_lot_s3 <= qty_less_lot_s2;
      lot_outer_s3    <= {lot_hh_s2, lot_ll_s2};
      lot_middle_s3   <= {1'b0, lot_lh_s2} + {1'b0, lot_hl_s2};
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: QUOTIENT ESTIMATES
  // ---------------------------------------------------------------------------
  logic      [TickOffsetWidth+TickRecipWidth-1:0] tick_scaled_s3;
  lot_word_t                                      lot_quotient_s3;
  lot_word_t                                      lot_fraction_unused_s3;

  assign tick_scaled_s3 = norm_offset_s3 * tick_recip_s3;
  assign {lot_quotient_s3, lot_fraction_unused_s3} = lot_outer_s3
      + ({(QtyWidth - 1)'(0), lot_middle_s3} << HalfWidth);

  logic         valid_s4;
  carry_t       carry_s4;
  offset_t      offset_s4;
  offset_less_t offset_less_s4;
  level_t       tick_quotient_s4;
  lot_word_t    lot_s4;
  lot_word_t    qty_less_lot_s4;
  lot_word_t    lot_quotient_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  // Only the low level bits of the tick estimate are kept: in the band it is at most the top level.
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      carry_s4         <= carry_s3;
      offset_s4        <= offset_s3;
      offset_less_s4   <= offset_less_s3;
      tick_quotient_s4 <= level_t'(tick_scaled_s3 >> TickRecipFraction);
      lot_s4           <= lot_s3;
      qty_less_lot_s4  <= qty_less_lot_s3;
      lot_quotient_s4  <= lot_quotient_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: MULTIPLY BACK, PARTIAL PRODUCTS
  // ---------------------------------------------------------------------------
  logic [TickWidth-1:0] tick_s4;

  assign tick_s4 = carry_s4.cfg.tick[TickWidth-1:0];

  logic                                              valid_s5;
  carry_t                                            carry_s5;
  offset_t                                           offset_s5;
  offset_less_t                                      offset_less_s5;
  level_t                                            tick_quotient_s5;
  logic         [          LevelWidth+HalfWidth-1:0] tick_back_low_s5;
  logic         [LevelWidth+TickWidth-HalfWidth-1:0] tick_back_high_s5;
  lot_word_t                                         qty_less_lot_s5;
  lot_word_t                                         lot_back_low_s5;
  logic         [                     HalfWidth-1:0] lot_back_cross0_s5;
  logic         [                     HalfWidth-1:0] lot_back_cross1_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  // Only the low word of the lot product is formed: the estimate times the lot never exceeds the quantity.
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      carry_s5 <= carry_s4;
      offset_s5 <= offset_s4;
      offset_less_s5 <= offset_less_s4;
      tick_quotient_s5 <= tick_quotient_s4;
      tick_back_low_s5 <= tick_quotient_s4 * tick_s4[HalfWidth-1:0];
      tick_back_high_s5 <= tick_quotient_s4 * tick_s4[TickWidth-1:HalfWidth];
      qty_less_lot_s5 <= qty_less_lot_s4;
      lot_back_low_s5 <= lot_quotient_s4[HalfWidth-1:0] * lot_s4[HalfWidth-1:0];
      lot_back_cross0_s5 <= HalfWidth'(lot_quotient_s4[HalfWidth-1:0] * lot_s4[QtyWidth-1:HalfWidth]);
      lot_back_cross1_s5 <= HalfWidth'(lot_quotient_s4[QtyWidth-1:HalfWidth] * lot_s4[HalfWidth-1:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: MULTIPLY BACK, SUMS
  // ---------------------------------------------------------------------------
  logic          valid_s6;
  carry_t        carry_s6;
  offset_t       offset_s6;
  offset_less_t  offset_less_s6;
  level_t        tick_quotient_s6;
  tick_product_t tick_product_s6;
  lot_word_t     qty_less_lot_s6;
  lot_word_t     lot_product_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      carry_s6 <= carry_s5;
      offset_s6 <= offset_s5;
      offset_less_s6 <= offset_less_s5;
      tick_quotient_s6 <= tick_quotient_s5;
      tick_product_s6  <= tick_product_t'(tick_back_low_s5)
          + (tick_product_t'(tick_back_high_s5) << HalfWidth);
      qty_less_lot_s6 <= qty_less_lot_s5;
      lot_product_s6 <= lot_back_low_s5 + {lot_back_cross0_s5 + lot_back_cross1_s5, HalfWidth'(0)};
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT: COMPARES AND REJECT REASON
  // ---------------------------------------------------------------------------
  // The estimates are exact or one low, so a multiple matches the offset itself
  // or the offset less one step.
  typedef logic signed [CompareWidth-1:0] compare_t;

  logic    tick_exact_s6;
  logic    tick_one_low_s6;
  logic    lot_ok_s6;
  reason_e reject_s6;
  level_t  level_s6;

  assign tick_exact_s6 = compare_t'(tick_product_s6) == compare_t'(offset_s6);
  assign tick_one_low_s6 = compare_t'(tick_product_s6) == compare_t'(offset_less_s6);
  assign lot_ok_s6 = lot_product_s6 == carry_s6.ev.msg.qty || lot_product_s6 == qty_less_lot_s6;

  always_comb begin
    if (carry_s6.early_reject != RSN_NONE) begin
      reject_s6 = carry_s6.early_reject;
    end else if (carry_s6.priced && !(tick_exact_s6 || tick_one_low_s6)) begin
      reject_s6 = RSN_TICK;
    end else if ((carry_s6.priced || carry_s6.market) && !lot_ok_s6) begin
      reject_s6 = RSN_LOT;
    end else begin
      reject_s6 = RSN_NONE;
    end
  end

  always_comb begin
    if (carry_s6.priced) begin
      level_s6 = tick_quotient_s6 + level_t'(tick_one_low_s6);
    end else if (carry_s6.market && carry_s6.ev.msg.side == SIDE_BUY) begin
      level_s6 = carry_s6.cfg.top_level;
    end else begin
      level_s6 = '0;
    end
  end

  assign out_valid            = valid_s6;
  assign out_vev.ev           = carry_s6.ev;
  assign out_vev.cfg          = carry_s6.cfg;
  assign out_vev.instrument   = carry_s6.instrument;
  assign out_vev.level        = level_s6;
  assign out_vev.reject       = reject_s6;
  assign out_vev.set0         = carry_s6.set0;
  assign out_vev.set1         = carry_s6.set1;
  assign out_vev.admin_status = carry_s6.admin_status;

  assign stage_valid          = {valid_s6, valid_s5, valid_s4, valid_s3, valid_s2, valid_s1};

endmodule
