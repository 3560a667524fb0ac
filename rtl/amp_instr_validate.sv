// Pipelined field checks, level index and directory hashes of every event.
module amp_instr_validate
  import amp_pkg::*;
  import amp_instr_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // accepted event with its live entry
    input  logic                                accept_s0,
    input  event_t                              ev_s0,
    input  instr_t                              instrument_s0,
    input  instr_live_t                         live_s0,
    input  commit_status_e                      admin_status_s0,
    input  logic                                uncross_s0,
    // validated event
    output logic                                out_valid,
    output vevent_t                             out_vev,
    output logic           [ValidateStages-1:0] stage_valid
);

  localparam int unsigned QtyBytes = QtyWidth / 8;
  localparam int unsigned TickBytes = 4;  // a 31-bit tick in four bytes
  localparam int unsigned TickProductWidth = LevelWidth + TickWidth;
  localparam int unsigned CompareWidth = TickProductWidth + 2;

  typedef logic signed [PriceWidth:0] offset_t;  // price minus band_low
  typedef logic signed [PriceWidth+1:0] offset_less_t;  // the offset minus one tick
  typedef logic [TickOffsetWidth-1:0] norm_offset_t;
  typedef logic [TickProductWidth-1:0] tick_product_t;
  typedef logic [QtyWidth-1:0] lot_word_t;
  typedef logic [2*QtyWidth-1:0] lot_wide_t;
  typedef logic [15:0] byte_product_t;
  typedef logic [17:0] diagonal_t;  // at most four byte products
  typedef logic [LevelWidth+7:0] tick_partial_t;
  typedef logic [LevelWidth+15:0] tick_pair_t;

  // fields that travel unchanged from stage 2 to the output
  typedef struct packed {
    event_t         ev;
    instr_t         instrument;
    event_cfg_t     cfg;
    price_t         ref_price;
    commit_status_e admin_status;
    logic           uncross;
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
  logic           uncross_s1;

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
      uncross_s1      <= uncross_s0;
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

  // Call auction takes limit orders and replaces, which rest without matching.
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
  assign carry_s1.ref_price    = live_s1.cfg.ref_price;
  assign carry_s1.admin_status = admin_status_s1;
  assign carry_s1.uncross      = uncross_s1;
  assign carry_s1.priced       = is_order_s1 && !market_s1;
  assign carry_s1.market       = market_s1;
  assign carry_s1.early_reject = early_reject_s1;
  assign carry_s1.set0         = '0;
  assign carry_s1.set1         = '0;

  // lot quotient: byte products of the quantity and the reciprocal
  byte_product_t lot_partial_s1[QtyBytes][QtyBytes];

  always_comb begin
    for (int unsigned i = 0; i < QtyBytes; i++) begin
      for (int unsigned j = 0; j < QtyBytes; j++) begin
        lot_partial_s1[i][j] = ev_s1.msg.qty[8*i+:8] * live_s1.derived.lot_recip[8*j+:8];
      end
    end
  end

  logic                               valid_s2;
  carry_t                             carry_s2;
  offset_t                            offset_s2;
  logic          [TickShiftWidth-1:0] tick_shift_s2;
  logic          [TickRecipWidth-1:0] tick_recip_s2;
  lot_word_t                          lot_s2;
  byte_product_t                      lot_partial_s2[QtyBytes][QtyBytes];

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      carry_s2       <= carry_s1;
      offset_s2      <= offset_t'(ev_s1.msg.price) - offset_t'(live_s1.cfg.band_low);
      tick_shift_s2  <= live_s1.derived.tick_shift;
      tick_recip_s2  <= live_s1.derived.tick_recip;
      lot_s2         <= live_s1.cfg.lot;
      lot_partial_s2 <= lot_partial_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: NORMALIZED OFFSET, LOT PRODUCT IN CARRY-SAVE FORM
  // ---------------------------------------------------------------------------
  carry_t carry_with_sets_s2;

  always_comb begin
    carry_with_sets_s2      = carry_s2;
    carry_with_sets_s2.set0 = set0_s2;
    carry_with_sets_s2.set1 = set1_s2;
  end

  // Diagonal k sums the byte products of weight 2^(8k). Diagonals three apart
  // do not overlap, so three rows hold them all and one carry-save step leaves two.
  diagonal_t lot_diagonal_s2[2*QtyBytes-1];
  lot_wide_t lot_row_s2     [           3];
  lot_wide_t lot_save_s2;
  lot_wide_t lot_carry_s2;

  always_comb begin
    for (int unsigned k = 0; k < 2 * QtyBytes - 1; k++) begin
      lot_diagonal_s2[k] = '0;
      for (int unsigned i = 0; i < QtyBytes; i++) begin
        for (int unsigned j = 0; j < QtyBytes; j++) begin
          if (i + j == k) begin
            lot_diagonal_s2[k] = lot_diagonal_s2[k] + diagonal_t'(lot_partial_s2[i][j]);
          end
        end
      end
    end
    for (int unsigned row = 0; row < 3; row++) begin
      lot_row_s2[row] = '0;
      for (int unsigned k = row; k < 2 * QtyBytes - 1; k += 3) begin
        lot_row_s2[row] = lot_row_s2[row] | (lot_wide_t'(lot_diagonal_s2[k]) << (8 * k));
      end
    end
  end

  assign lot_save_s2 = lot_row_s2[0] ^ lot_row_s2[1] ^ lot_row_s2[2];
  assign lot_carry_s2 = ((lot_row_s2[0] & lot_row_s2[1]) | (lot_row_s2[0] & lot_row_s2[2])
      | (lot_row_s2[1] & lot_row_s2[2])) << 1;

  logic                              valid_s3;
  carry_t                            carry_s3;
  offset_t                           offset_s3;
  offset_less_t                      offset_less_s3;
  norm_offset_t                      norm_offset_s3;
  logic         [TickRecipWidth-1:0] tick_recip_s3;
  lot_word_t                         lot_s3;
  lot_word_t                         qty_less_lot_s3;
  lot_wide_t                         lot_save_s3;
  lot_wide_t                         lot_carry_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      carry_s3        <= carry_with_sets_s2;
      offset_s3       <= offset_s2;
      offset_less_s3  <= offset_less_t'(offset_s2) - offset_less_t'(carry_s2.cfg.tick);
      norm_offset_s3  <= norm_offset_t'(offset_s2[PriceWidth-1:0] >> tick_shift_s2);
      tick_recip_s3   <= tick_recip_s2;
      lot_s3          <= lot_s2;
      qty_less_lot_s3 <= carry_s2.ev.msg.qty - lot_s2;
      lot_save_s3     <= lot_save_s2;
      lot_carry_s3    <= lot_carry_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: TICK QUOTIENT ESTIMATE, LOT PRODUCT LOW WORD
  // ---------------------------------------------------------------------------
  logic      [TickOffsetWidth+TickRecipWidth-1:0] tick_scaled_s3;
  lot_word_t                                      lot_low_unused_s3;
  logic                                           lot_low_carry_s3;

  assign tick_scaled_s3 = norm_offset_s3 * tick_recip_s3;
  assign {lot_low_carry_s3, lot_low_unused_s3} = {1'b0, lot_save_s3[QtyWidth-1:0]}
      + {1'b0, lot_carry_s3[QtyWidth-1:0]};

  logic         valid_s4;
  carry_t       carry_s4;
  offset_t      offset_s4;
  offset_less_t offset_less_s4;
  level_t       tick_quotient_s4;
  lot_word_t    lot_s4;
  lot_word_t    qty_less_lot_s4;
  lot_word_t    lot_save_high_s4;
  lot_word_t    lot_carry_high_s4;
  logic         lot_low_carry_s4;

  // Only the low level bits of the tick estimate are kept: in the band it is at most the top level.
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      carry_s4          <= carry_s3;
      offset_s4         <= offset_s3;
      offset_less_s4    <= offset_less_s3;
      tick_quotient_s4  <= level_t'(tick_scaled_s3 >> TickRecipFraction);
      lot_s4            <= lot_s3;
      qty_less_lot_s4   <= qty_less_lot_s3;
      lot_save_high_s4  <= lot_save_s3[2*QtyWidth-1:QtyWidth];
      lot_carry_high_s4 <= lot_carry_s3[2*QtyWidth-1:QtyWidth];
      lot_low_carry_s4  <= lot_low_carry_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: LOT QUOTIENT ESTIMATE, TICK MULTIPLY BACK BY BYTES
  // ---------------------------------------------------------------------------
  tick_partial_t tick_partial_s4[TickBytes];

  always_comb begin
    for (int unsigned j = 0; j < TickBytes; j++) begin
      tick_partial_s4[j] = tick_quotient_s4 * carry_s4.cfg.tick[8*j+:8];
    end
  end

  logic          valid_s5;
  carry_t        carry_s5;
  offset_t       offset_s5;
  offset_less_t  offset_less_s5;
  level_t        tick_quotient_s5;
  tick_partial_t tick_partial_s5  [TickBytes];
  lot_word_t     lot_s5;
  lot_word_t     qty_less_lot_s5;
  lot_word_t     lot_quotient_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      carry_s5         <= carry_s4;
      offset_s5        <= offset_s4;
      offset_less_s5   <= offset_less_s4;
      tick_quotient_s5 <= tick_quotient_s4;
      tick_partial_s5  <= tick_partial_s4;
      lot_s5           <= lot_s4;
      qty_less_lot_s5  <= qty_less_lot_s4;
      lot_quotient_s5  <= lot_save_high_s4 + lot_carry_high_s4 + lot_word_t'(lot_low_carry_s4);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: TICK PAIR SUMS, LOT MULTIPLY BACK BY BYTES
  // ---------------------------------------------------------------------------
  // Only the low word of the lot product is formed: the estimate times the lot
  // never exceeds the quantity, so byte products of weight 2^32 and above are zero.
  tick_pair_t    tick_pair_s5    [TickBytes/2];
  byte_product_t lot_back_part_s5[   QtyBytes] [QtyBytes];

  always_comb begin
    for (int unsigned pair = 0; pair < TickBytes / 2; pair++) begin
      tick_pair_s5[pair] = tick_pair_t'(tick_partial_s5[2*pair])
          + (tick_pair_t'(tick_partial_s5[2*pair+1]) << 8);
    end
    for (int unsigned i = 0; i < QtyBytes; i++) begin
      for (int unsigned j = 0; j < QtyBytes; j++) begin
        if (i + j < QtyBytes) begin
          lot_back_part_s5[i][j] = lot_quotient_s5[8*i+:8] * lot_s5[8*j+:8];
        end else begin
          lot_back_part_s5[i][j] = '0;
        end
      end
    end
  end

  logic          valid_s6;
  carry_t        carry_s6;
  offset_t       offset_s6;
  offset_less_t  offset_less_s6;
  level_t        tick_quotient_s6;
  tick_pair_t    tick_pair_s6     [TickBytes/2];
  lot_word_t     qty_less_lot_s6;
  byte_product_t lot_back_part_s6 [   QtyBytes] [QtyBytes];

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      carry_s6         <= carry_s5;
      offset_s6        <= offset_s5;
      offset_less_s6   <= offset_less_s5;
      tick_quotient_s6 <= tick_quotient_s5;
      tick_pair_s6     <= tick_pair_s5;
      qty_less_lot_s6  <= qty_less_lot_s5;
      lot_back_part_s6 <= lot_back_part_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 7: MULTIPLY-BACK SUMS
  // ---------------------------------------------------------------------------
  lot_word_t lot_product_s6;

  always_comb begin
    lot_product_s6 = '0;
    for (int unsigned i = 0; i < QtyBytes; i++) begin
      for (int unsigned j = 0; j < QtyBytes; j++) begin
        if (i + j < QtyBytes) begin
          lot_product_s6 = lot_product_s6 + (lot_word_t'(lot_back_part_s6[i][j]) << (8 * (i + j)));
        end
      end
    end
  end

  logic          valid_s7;
  carry_t        carry_s7;
  offset_t       offset_s7;
  offset_less_t  offset_less_s7;
  level_t        tick_quotient_s7;
  tick_product_t tick_product_s7;
  lot_word_t     qty_less_lot_s7;
  lot_word_t     lot_product_s7;

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      carry_s7 <= carry_s6;
      offset_s7 <= offset_s6;
      offset_less_s7 <= offset_less_s6;
      tick_quotient_s7 <= tick_quotient_s6;
      tick_product_s7  <= tick_product_t'(tick_pair_s6[0]) + (tick_product_t'(tick_pair_s6[1]) << 16);
      qty_less_lot_s7 <= qty_less_lot_s6;
      lot_product_s7 <= lot_product_s6;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT: COMPARES AND REJECT REASON
  // ---------------------------------------------------------------------------
  // The estimates are exact or one low, so a multiple matches the offset itself
  // or the offset less one step.
  typedef logic signed [CompareWidth-1:0] compare_t;

  logic    tick_exact_s7;
  logic    tick_one_low_s7;
  logic    lot_ok_s7;
  reason_e reject_s7;
  level_t  level_s7;

  assign tick_exact_s7 = compare_t'(tick_product_s7) == compare_t'(offset_s7);
  assign tick_one_low_s7 = compare_t'(tick_product_s7) == compare_t'(offset_less_s7);
  assign lot_ok_s7 = lot_product_s7 == carry_s7.ev.msg.qty || lot_product_s7 == qty_less_lot_s7;

  always_comb begin
    if (carry_s7.early_reject != RSN_NONE) begin
      reject_s7 = carry_s7.early_reject;
    end else if (carry_s7.priced && !(tick_exact_s7 || tick_one_low_s7)) begin
      reject_s7 = RSN_TICK;
    end else if ((carry_s7.priced || carry_s7.market) && !lot_ok_s7) begin
      reject_s7 = RSN_LOT;
    end else begin
      reject_s7 = RSN_NONE;
    end
  end

  always_comb begin
    if (carry_s7.priced) begin
      level_s7 = tick_quotient_s7 + level_t'(tick_one_low_s7);
    end else if (carry_s7.market && carry_s7.ev.msg.side == SIDE_BUY) begin
      level_s7 = carry_s7.cfg.top_level;
    end else begin
      level_s7 = '0;
    end
  end

  assign out_valid            = valid_s7;
  assign out_vev.ev           = carry_s7.ev;
  assign out_vev.cfg          = carry_s7.cfg;
  assign out_vev.instrument   = carry_s7.instrument;
  assign out_vev.level        = level_s7;
  assign out_vev.reject       = reject_s7;
  assign out_vev.set0         = carry_s7.set0;
  assign out_vev.set1         = carry_s7.set1;
  assign out_vev.admin_status = carry_s7.admin_status;
  assign out_vev.uncross      = carry_s7.uncross;
  assign out_vev.ref_price    = carry_s7.ref_price;

  // ---------------------------------------------------------------------------
  // STAGE VALID BITS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  assign stage_valid = {valid_s7, valid_s6, valid_s5, valid_s4, valid_s3, valid_s2, valid_s1};

endmodule
