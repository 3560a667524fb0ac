// Sequenced state, commit and bucket-shift commands of instrument control.
module amp_instr_admin
  import amp_pkg::*;
  import amp_instr_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // command at the head of the event stream
    input  logic                                cmd_valid,
    input  admin_op_e                           cmd_op,
    input  instr_field_t                        cmd_instrument,
    input  trading_state_e                      cmd_state,
    input  bucket_shift_t                       cmd_shift,
    input  logic                                cmd_taken,
    output logic                                cmd_hold,
    output commit_status_e                      cmd_status,
    output logic                                cmd_uncross,
    // uncross of a state command into continuous
    output logic                                uncross_wait,
    input  logic                                uncross_done,
    input  commit_status_e                      uncross_status,
    input  logic                                uncross_ref_valid,
    input  price_t                              uncross_ref_price,
    // quiet point
    input  logic                                pipe_empty,
    input  logic                                book_idle,
    input  logic           [NumInstruments-1:0] instr_empty,
    input  logic                                wheel_empty,
    // table reads for the command's instrument and for walks
    input  instr_live_t                         live_entry,
    input  instr_cfg_t                          shadow_entry,
    output instr_t                              walk_instrument,
    input  dwell_t                              walk_dwell,
    // table writes
    output logic                                commit_wr_en,
    output instr_cfg_t                          commit_wr_cfg,
    output instr_derived_t                      commit_wr_derived,
    output logic                                state_wr_en,
    output instr_t                              state_wr_instrument,
    output trading_state_e                      state_wr_state,
    output logic                                ref_wr_en,
    output instr_t                              ref_wr_instrument,
    output price_t                              ref_wr_price,
    output logic                                clear_wr_en,
    output instr_t                              clear_wr_instrument,
    output logic           [ClearFromWidth-1:0] clear_wr_value,
    // results
    output bucket_shift_t                       bucket_shift,
    output commit_status_e                      last_commit_status,
    output instr_field_t                        last_commit_instrument
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WAIT,
    ST_STATE,
    ST_STATE_WRITE,
    ST_CAPTURE,
    ST_PREPARE,
    ST_SPAN,
    ST_DIVIDE,
    ST_DECIDE,
    ST_SHIFT_CHECK,
    ST_SHIFT_APPLY,
    ST_DONE,
    ST_UNCROSS
  } admin_state_e;

  localparam int unsigned DeriveStages = 3;
  localparam int unsigned WalkCountWidth = $clog2(NumInstruments + DeriveStages + 1);
  localparam int unsigned SpanWidth = PriceWidth + 1;
  localparam int unsigned SpanHalf = PriceWidth / 2;
  localparam int unsigned DwellLimitWidth = DwellWidth + 5;

  typedef logic [DwellLimitWidth-1:0] dwell_limit_t;

  admin_state_e state_q;
  logic         held_op;
  logic         instrument_ok;
  instr_t       instrument;

  assign held_op = cmd_valid
      && (cmd_op == ADM_STATE || cmd_op == ADM_COMMIT || cmd_op == ADM_BUCKET_SHIFT);
  assign instrument_ok = cmd_instrument < instr_field_t'(NumInstruments);
  assign instrument = instr_t'(cmd_instrument);

  // ---------------------------------------------------------------------------
  // DWELL DERIVATION
  // ---------------------------------------------------------------------------
  // mrt_clear_from is the smallest k >= 1 with (k - 1) * bucket + 1 >= dwell.
  logic                               derive_valid_d0;
  instr_t                             derive_instrument_d0;
  dwell_t                             derive_dwell_d0;
  bucket_shift_t                      derive_shift;

  logic                               derive_valid_d1;
  instr_t                             derive_instrument_d1;
  dwell_t                             derive_dwell_d1;
  logic                               derive_valid_d2;
  instr_t                             derive_instrument_d2;
  logic                               derive_zero_d2;
  logic                               derive_too_long_d2;
  dwell_t                             derive_less_one_d2;
  logic                               derive_valid_d3;
  instr_t                             derive_instrument_d3;
  logic                               derive_too_long_d3;
  logic          [ClearFromWidth-1:0] derive_clear_from_d3;

  // The limit and mask of the shift are registered: the shift holds still for
  // the whole command, and a variable shift ahead of a wide compare is too slow.
  dwell_limit_t                       dwell_limit_q;
  dwell_t                             bucket_mask_q;
  bucket_shift_t                      derive_shift_q;
  dwell_t                             buckets_d2;
  logic          [ClearFromWidth-1:0] clear_from_d2;

  always_ff @(posedge clk) begin
    dwell_limit_q  <= dwell_limit_t'(DwellBucketsMax) << derive_shift;
    bucket_mask_q  <= (dwell_t'(1) << derive_shift) - 1'b1;
    derive_shift_q <= derive_shift;
  end

  assign buckets_d2 = derive_less_one_d2 >> derive_shift_q;

  always_comb begin
    if (derive_zero_d2) begin
      clear_from_d2 = ClearFromWidth'(1);
    end else if (buckets_d2 >= dwell_t'(MrtBuckets - 1)) begin
      clear_from_d2 = ClearFromWidth'(MrtBuckets);
    end else begin
      clear_from_d2 = ClearFromWidth'(buckets_d2) + ClearFromWidth'(1)
          + ClearFromWidth'((derive_less_one_d2 & bucket_mask_q) != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_valid_d1 <= 1'b0;
      derive_valid_d2 <= 1'b0;
      derive_valid_d3 <= 1'b0;
    end else begin
      derive_valid_d1 <= derive_valid_d0;
      derive_valid_d2 <= derive_valid_d1;
      derive_valid_d3 <= derive_valid_d2;
    end
  end

  always_ff @(posedge clk) begin
    if (derive_valid_d0) begin
      derive_instrument_d1 <= derive_instrument_d0;
      derive_dwell_d1      <= derive_dwell_d0;
    end
    if (derive_valid_d1) begin
      derive_instrument_d2 <= derive_instrument_d1;
      derive_zero_d2       <= derive_dwell_d1 == '0;
      derive_too_long_d2   <= dwell_limit_t'(derive_dwell_d1) > dwell_limit_q;
      derive_less_one_d2   <= derive_dwell_d1 - 1'b1;
    end
    if (derive_valid_d2) begin
      derive_instrument_d3 <= derive_instrument_d2;
      derive_too_long_d3   <= derive_too_long_d2;
      derive_clear_from_d3 <= clear_from_d2;
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT CAPTURE AND DIVIDERS
  // ---------------------------------------------------------------------------
  instr_cfg_t                       shadow_q;
  instr_live_t                      live_q;
  logic                             instrument_ok_q;
  logic        [     SpanWidth-1:0] span_q;
  logic        [        SpanHalf:0] span_low_q;  // low half of the span and its borrow
  logic        [TickShiftWidth-1:0] tick_shift_q;
  logic        [ClearFromWidth-1:0] clear_from_q;
  logic                             dwell_too_long_q;

  // leading one of the tick, then the normalization shift
  logic        [TickShiftWidth-1:0] tick_msb;
  logic        [TickShiftWidth-1:0] tick_shift;

  always_comb begin
    tick_msb = '0;
    for (int unsigned bit_index = 0; bit_index < TickWidth; bit_index++) begin
      if (shadow_q.tick[bit_index]) begin
        tick_msb = TickShiftWidth'(bit_index);
      end
    end
  end

  assign tick_shift = (tick_msb > TickShiftWidth'(TickGuardBits))
      ? tick_msb - TickShiftWidth'(TickGuardBits) : '0;

  localparam int unsigned LotDividendWidth = QtyWidth + 1;

  logic                          divide_start;
  logic                          span_busy;
  logic                          tick_busy;
  logic                          lot_busy;
  logic [        PriceWidth-1:0] span_quotient;
  logic [        PriceWidth-1:0] span_remainder;
  logic [RecipDividendWidth-1:0] tick_dividend;
  logic [    TickRecipWidth-1:0] tick_quotient;
  logic [        PriceWidth-1:0] tick_remainder_unused;
  logic [  LotDividendWidth-1:0] lot_quotient;
  logic [          QtyWidth-1:0] lot_remainder_unused;

  assign tick_dividend = RecipDividendWidth'(1) << (TickRecipFraction + 32'(tick_shift_q));

  amp_instr_recip #(
      .DividendWidth(PriceWidth),
      .DivisorWidth (PriceWidth)
  ) u_span_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start(divide_start),
      .dividend(span_q[PriceWidth-1:0]),
      .divisor(shadow_q.tick),
      .busy(span_busy),
      .quotient(span_quotient),
      .remainder(span_remainder)
  );

  amp_instr_recip #(
      .DividendWidth(RecipDividendWidth),
      .DivisorWidth (PriceWidth),
      .QuotientWidth(TickRecipWidth)
  ) u_tick_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start(divide_start),
      .dividend(tick_dividend),
      .divisor(shadow_q.tick),
      .busy(tick_busy),
      .quotient(tick_quotient),
      .remainder(tick_remainder_unused)
  );

  amp_instr_recip #(
      .DividendWidth(LotDividendWidth),
      .DivisorWidth (QtyWidth)
  ) u_lot_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start(divide_start),
      .dividend(LotDividendWidth'(1) << QtyWidth),
      .divisor(shadow_q.lot),
      .busy(lot_busy),
      .quotient(lot_quotient),
      .remainder(lot_remainder_unused)
  );

  // ---------------------------------------------------------------------------
  // WALK OVER THE LIVE TABLE
  // ---------------------------------------------------------------------------
  logic [WalkCountWidth-1:0] walk_issue_q;
  logic                      walk_issuing;
  logic                      walk_drained;
  logic                      walk_too_long_q;

  assign walk_issuing    = (state_q == ST_SHIFT_CHECK || state_q == ST_SHIFT_APPLY)
      && walk_issue_q < WalkCountWidth'(NumInstruments);
  assign walk_instrument = instr_t'(walk_issue_q);
  assign walk_drained = walk_issue_q == WalkCountWidth'(NumInstruments + DeriveStages);

  // ---------------------------------------------------------------------------
  // UNCROSS HAND-OFF
  // ---------------------------------------------------------------------------
  // A state command into continuous leaves with the uncross flag and the state
  // unchanged. Every later event waits here until the book reports the
  // uncross done and the command has left the pipeline, and only then is the
  // state written.
  logic           uncross_q;
  logic           uncross_seen_q;
  commit_status_e uncross_status_q;
  logic           uncross_ref_valid_q;
  price_t         uncross_ref_price_q;
  instr_t         uncross_instrument_q;
  logic           uncross_apply;

  assign uncross_apply = state_q == ST_UNCROSS && uncross_seen_q && pipe_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncross_seen_q <= 1'b0;
    end else if (state_q != ST_UNCROSS) begin
      uncross_seen_q <= 1'b0;
    end else if (uncross_done) begin
      uncross_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_STATE) begin
      uncross_instrument_q <= instrument;
    end
    if (state_q == ST_UNCROSS && uncross_done && !uncross_seen_q) begin
      uncross_status_q    <= uncross_status;
      uncross_ref_valid_q <= uncross_ref_valid;
      uncross_ref_price_q <= uncross_ref_price;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  logic           commit_ok;
  commit_status_e commit_status;
  commit_status_e state_status;
  commit_status_e shift_status;
  logic           shape_changed;
  logic           shift_in_range;
  commit_status_e status_q;

  assign shift_in_range = cmd_shift >= BucketShiftMin && cmd_shift <= BucketShiftMax;

  always_comb begin
    if (!instrument_ok) begin
      state_status = CMT_BAD_INSTRUMENT;
    end else if (cmd_state != TS_HALTED && cmd_state != TS_CONTINUOUS && cmd_state != TS_AUCTION)
    begin
      state_status = CMT_BAD_STATE;
    end else if (cmd_state != TS_HALTED && live_entry.cfg.tick < price_t'(1)) begin
      state_status = CMT_BAD_TICK;
    end else begin
      state_status = CMT_OK;
    end
  end

  assign shape_changed = shadow_q.tick != live_q.cfg.tick
      || shadow_q.band_low != live_q.cfg.band_low
      || shadow_q.band_high != live_q.cfg.band_high;

  always_comb begin
    if (!instrument_ok_q) begin
      commit_status = CMT_BAD_INSTRUMENT;
    end else if (live_q.state != TS_HALTED) begin
      commit_status = CMT_NOT_HALTED;
    end else if (shadow_q.tick < price_t'(1)) begin
      commit_status = CMT_BAD_TICK;
    end else if (shadow_q.lot == '0) begin
      commit_status = CMT_BAD_LOT;
    end else if (span_q[SpanWidth-1] || span_remainder != '0) begin
      commit_status = CMT_BAD_BAND;
    end else if (span_quotient > PriceWidth'(MaxLevelSpan)) begin
      commit_status = CMT_BAND_TOO_WIDE;
    end else if (dwell_too_long_q) begin
      commit_status = CMT_DWELL_TOO_LONG;
    end else if (shape_changed && !instr_empty[instrument]) begin
      commit_status = CMT_BOOK_NOT_EMPTY;
    end else begin
      commit_status = CMT_OK;
    end
  end

  assign commit_ok = commit_status == CMT_OK;

  always_comb begin
    if (!shift_in_range) begin
      shift_status = CMT_BAD_SHIFT;
    end else if (!(&instr_empty)) begin
      shift_status = CMT_BOOK_NOT_EMPTY;
    end else if (!wheel_empty) begin
      shift_status = CMT_WHEEL_NOT_EMPTY;
    end else if (walk_too_long_q) begin
      shift_status = CMT_DWELL_TOO_LONG;
    end else begin
      shift_status = CMT_OK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                <= ST_IDLE;
      status_q               <= CMT_OK;
      walk_issue_q           <= '0;
      walk_too_long_q        <= 1'b0;
      bucket_shift           <= BucketShiftReset;
      last_commit_status     <= CMT_OK;
      last_commit_instrument <= '0;
      uncross_q              <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (held_op) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (pipe_empty && book_idle) begin
            walk_issue_q    <= '0;
            walk_too_long_q <= 1'b0;
            case (cmd_op)
              ADM_STATE:  state_q <= ST_STATE;
              ADM_COMMIT: state_q <= ST_CAPTURE;
              default:    state_q <= ST_SHIFT_CHECK;
            endcase
          end
        end
        ST_STATE: begin
          status_q <= state_status;
          uncross_q <= state_status == CMT_OK && cmd_state == TS_CONTINUOUS &&
                       live_entry.state != TS_CONTINUOUS;
          state_q <= ST_STATE_WRITE;
        end
        ST_STATE_WRITE: begin
          state_q <= ST_DONE;
        end
        ST_CAPTURE: begin
          state_q <= ST_PREPARE;
        end
        ST_PREPARE: begin
          state_q <= ST_SPAN;
        end
        ST_SPAN: begin
          state_q <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          if (!span_busy && !tick_busy && !lot_busy && !divide_start) begin
            state_q <= ST_DECIDE;
          end
        end
        ST_DECIDE: begin
          status_q               <= commit_status;
          last_commit_status     <= commit_status;
          last_commit_instrument <= cmd_instrument;
          state_q                <= ST_DONE;
        end
        ST_SHIFT_CHECK: begin
          if (walk_drained) begin
            walk_issue_q <= '0;
            if (shift_status == CMT_OK) begin
              state_q <= ST_SHIFT_APPLY;
            end else begin
              status_q <= shift_status;
              state_q  <= ST_DONE;
            end
          end else begin
            walk_issue_q <= walk_issue_q + 1'b1;
            if (derive_valid_d3 && derive_too_long_d3) begin
              walk_too_long_q <= 1'b1;
            end
          end
        end
        ST_SHIFT_APPLY: begin
          if (walk_drained) begin
            bucket_shift <= cmd_shift;
            status_q     <= CMT_OK;
            state_q      <= ST_DONE;
          end else begin
            walk_issue_q <= walk_issue_q + 1'b1;
          end
        end
        ST_DONE: begin
          if (cmd_taken) begin
            state_q <= uncross_q ? ST_UNCROSS : ST_IDLE;
          end
        end
        ST_UNCROSS: begin
          if (uncross_seen_q && pipe_empty) begin
            state_q   <= ST_IDLE;
            uncross_q <= 1'b0;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // commit working registers
  always_ff @(posedge clk) begin
    if (state_q == ST_CAPTURE) begin
      shadow_q        <= shadow_entry;
      live_q          <= live_entry;
      instrument_ok_q <= instrument_ok;
    end
    if (state_q == ST_PREPARE) begin
      span_low_q <= {1'b0, shadow_q.band_high[SpanHalf-1:0]} - {1'b0, shadow_q.band_low[SpanHalf-1:0]};
      tick_shift_q <= tick_shift;
    end
    // The span is subtracted in two halves over two cycles, because the band
    // registers also feed the shape compare and a full subtract misses the clock.
    if (state_q == ST_SPAN) begin
      span_q <= {
        {shadow_q.band_high[PriceWidth-1], shadow_q.band_high[PriceWidth-1:SpanHalf]}
            - {shadow_q.band_low[PriceWidth-1], shadow_q.band_low[PriceWidth-1:SpanHalf]}
            - (SpanWidth - SpanHalf)'(span_low_q[SpanHalf]),
        span_low_q[SpanHalf-1:0]
      };
    end
    if (derive_valid_d3 && state_q == ST_DIVIDE) begin
      clear_from_q     <= derive_clear_from_d3;
      dwell_too_long_q <= derive_too_long_d3;
    end
  end

  // the live entry is captured whole, its derived fields are not needed
  logic live_derived_unused;

  assign live_derived_unused = ^live_q.derived;

  // The dividers start the cycle after PREPARE, once the span and shift are registered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_start <= 1'b0;
    end else begin
      divide_start <= state_q == ST_SPAN;
    end
  end

  // derivation inputs: the shadow dwell of a commit, or one live dwell per walk step
  always_comb begin
    derive_valid_d0      = 1'b0;
    derive_instrument_d0 = walk_instrument;
    derive_dwell_d0      = walk_dwell;
    derive_shift         = cmd_shift;
    if (state_q == ST_PREPARE) begin
      derive_valid_d0      = 1'b1;
      derive_instrument_d0 = instrument;
      derive_dwell_d0      = shadow_q.dwell;
    end else if (walk_issuing) begin
      derive_valid_d0 = 1'b1;
    end
    if (state_q != ST_SHIFT_CHECK && state_q != ST_SHIFT_APPLY) begin
      derive_shift = bucket_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // TABLE WRITES AND HANDSHAKE
  // ---------------------------------------------------------------------------
  assign commit_wr_en = state_q == ST_DECIDE && commit_ok;
  assign commit_wr_cfg = shadow_q;
  assign commit_wr_derived.top_level = level_t'(span_quotient);
  assign commit_wr_derived.tick_shift = tick_shift_q;
  assign commit_wr_derived.tick_recip = tick_quotient;
  assign commit_wr_derived.lot_recip = lot_quotient[QtyWidth] ? '1
      : lot_quotient[LotRecipWidth-1:0];
  assign commit_wr_derived.mrt_clear_from = clear_from_q;

  assign state_wr_en = (state_q == ST_STATE_WRITE && status_q == CMT_OK && !uncross_q) ||
                       (uncross_apply && uncross_status_q == CMT_OK);
  assign state_wr_instrument = state_q == ST_UNCROSS ? uncross_instrument_q : instrument;
  assign state_wr_state = state_q == ST_UNCROSS ? TS_CONTINUOUS : cmd_state;
  assign ref_wr_en = uncross_apply && uncross_ref_valid_q;
  assign ref_wr_instrument = uncross_instrument_q;
  assign ref_wr_price = uncross_ref_price_q;

  assign clear_wr_en = state_q == ST_SHIFT_APPLY && derive_valid_d3;
  assign clear_wr_instrument = derive_instrument_d3;
  assign clear_wr_value = derive_clear_from_d3;

  assign cmd_hold = (held_op && state_q != ST_DONE) || state_q == ST_UNCROSS;
  assign cmd_status = held_op ? status_q : CMT_OK;
  assign cmd_uncross = held_op && uncross_q;
  assign uncross_wait = state_q == ST_UNCROSS;

endmodule
