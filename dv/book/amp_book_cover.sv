// Cover points of the engine, sampled from the reference model around each event of the book testbench.
package amp_book_cover_pkg;
  import amp_pkg::*;
  import amp_ref_model_pkg::*;

  // message classes
  localparam int MessageLimit = 0;
  localparam int MessageIoc = 1;
  localparam int MessageFok = 2;
  localparam int MessageMarket = 3;
  localparam int MessageCancel = 4;
  localparam int MessageReplace = 5;
  localparam int MessageMassCancel = 6;

  // fill outcomes of a new order
  localparam int FillNone = 0;
  localparam int FillOne = 1;
  localparam int FillSeveralInLevel = 2;
  localparam int FillAcrossLevels = 3;
  localparam int FillFokKilled = 4;
  localparam int FillMarketRemainder = 5;

  // cancel outcomes
  localparam int CancelTaken = 0;
  localparam int CancelMrtReject = 1;
  localparam int CancelDeferred = 2;
  localparam int CancelPending = 3;
  localparam int CancelWheelFull = 4;
  localparam int CancelFired = 5;
  localparam int CancelTooLate = 6;

  // fates of a deferred cancel
  localparam int FateFired = 0;
  localparam int FateFiredAfterPartialFill = 1;
  localparam int FateLateAfterFill = 2;
  localparam int FateLateAfterRemoval = 3;

  // cancels whose order entered before the last wrap of the level stamps
  localparam int WrapYoung = 1;
  localparam int WrapEligible = 2;

  // replace kinds
  localparam int ReplaceReduceInPlace = 0;
  localparam int ReplaceRequeueSamePrice = 1;
  localparam int ReplaceNewPrice = 2;
  localparam int ReplaceAtFilled = 3;
  localparam int ReplaceBelowFilled = 4;

  // mass cancel level mixes
  localparam int MixAllEligible = 0;
  localparam int MixMixed = 1;
  localparam int MixAllYoung = 2;

  // directory outcomes of an add that finds both sets full
  localparam int DirectoryMoved = 0;
  localparam int DirectoryOverflow = 1;
  localparam int DirectoryLaneLimit = 2;

  class amp_book_cover;
    amp_ref_model model;

    // state taken before the event
    int first_report;
    trading_state_e state_before;
    amp_order target;  // order a cancel or replace names
    int unsigned target_filled;
    int unsigned target_qty;
    int target_price;
    bit sets_full;
    bit overflow_before;
    longint unsigned moves_before;
    amp_deferral fired[$];
    bit fired_resting[$];
    longint unsigned newest_entry[int];  // entry time of the newest order of each level
    int wheel_before;
    bit stp_pending;  // the aggressor meets an order of its own account
    stp_mode_e stp_mode;
    bit stp_protected;

    // ---------------------------------------------------------------------------
    // COVER POINTS
    // ---------------------------------------------------------------------------
    covergroup message_state_cg with function sample (int kind, trading_state_e trading_state);
      message: coverpoint kind {
        bins limit = {MessageLimit};
        bins ioc = {MessageIoc};
        bins fok = {MessageFok};
        bins market = {MessageMarket};
        bins cancel = {MessageCancel};
        bins replace = {MessageReplace};
        bins mass_cancel = {MessageMassCancel};
      }
      state: coverpoint trading_state {
        bins halted = {TS_HALTED};
        bins continuous = {TS_CONTINUOUS};
        bins auction = {TS_AUCTION};
      }
      message_x_state: cross message, state;
    endgroup

    covergroup fill_outcome_cg with function sample (int kind, int result);
      order_type: coverpoint kind {
        bins limit = {MessageLimit};
        bins ioc = {MessageIoc};
        bins fok = {MessageFok};
        bins market = {MessageMarket};
      }
      outcome: coverpoint result {
        bins no_fill = {FillNone};
        bins one_fill = {FillOne};
        bins several_in_level = {FillSeveralInLevel};
        bins across_levels = {FillAcrossLevels};
        bins fok_killed = {FillFokKilled};
        bins market_remainder = {FillMarketRemainder};
      }
      type_x_outcome: cross order_type, outcome;
    endgroup

    covergroup cancel_outcome_cg with function sample (mrt_mode_e mrt_mode, int result);
      mode: coverpoint mrt_mode {
        bins off = {MRT_OFF};
        bins reject = {MRT_REJECT};
        bins defer = {MRT_DEFER};
      }
      outcome: coverpoint result {
        bins taken = {CancelTaken};
        bins mrt_reject = {CancelMrtReject};
        bins deferred = {CancelDeferred};
        bins cancel_pending = {CancelPending};
        bins wheel_full = {CancelWheelFull};
        bins fired = {CancelFired};
        bins too_late = {CancelTooLate};
      }
      mode_x_outcome: cross mode, outcome;
    endgroup

    // age of the order at a cancel, against the dwell, and the level stamp wrap
    covergroup cancel_age_cg with function sample (mrt_mode_e mrt_mode, int age_past_dwell,
                                                   int wrap_case);
      mode: coverpoint mrt_mode {
        bins reject = {MRT_REJECT};
        bins defer = {MRT_DEFER};
      }
      age: coverpoint age_past_dwell {
        bins one_ns_before = {-1};
        bins at_dwell = {0};
      }
      mode_x_age: cross mode, age;
      wrap: coverpoint wrap_case {
        bins young_across_wrap = {WrapYoung};
        bins eligible_across_wrap = {WrapEligible};
      }
    endgroup

    covergroup deferral_cg with function sample (int fate);
      fate: coverpoint fate {
        bins fired = {FateFired};
        bins fired_after_partial_fill = {FateFiredAfterPartialFill};
        bins late_after_fill = {FateLateAfterFill};
        bins late_after_removal = {FateLateAfterRemoval};
      }
    endgroup

    // occupancy before each event and the due buckets it fires (0 when none)
    covergroup wheel_cg with function sample (int occupancy, int due_buckets);
      due_buckets: coverpoint due_buckets {
        bins one = {1};
        bins several = {[2:$]};
      }
      occupancy: coverpoint occupancy {
        bins empty = {0};
        bins one = {1};
        bins several = {[2 : WheelEntries - 1]};
        bins full = {WheelEntries};
      }
    endgroup

    covergroup replace_cg with function sample (int kind);
      kind: coverpoint kind {
        bins reduce_in_place = {ReplaceReduceInPlace};
        bins requeue_same_price = {ReplaceRequeueSamePrice};
        bins new_price = {ReplaceNewPrice};
        bins at_filled = {ReplaceAtFilled};
        bins below_filled = {ReplaceBelowFilled};
      }
    endgroup

    covergroup mass_level_cg with function sample (int level_mix, bit bitmap_set);
      mix: coverpoint level_mix {
        bins all_eligible = {MixAllEligible};
        bins mixed = {MixMixed};
        bins all_young = {MixAllYoung};
      }
      bitmap: coverpoint bitmap_set {
        bins clear = {0};
        bins set = {1};
      }
      mix_x_bitmap: cross mix, bitmap;
    endgroup

    covergroup directory_cg with function sample (int result);
      outcome: coverpoint result {
        bins moved = {DirectoryMoved};
        bins overflow = {DirectoryOverflow};
        bins lane_limit = {DirectoryLaneLimit};
      }
    endgroup

    covergroup stp_cg with function sample (stp_mode_e stp_mode, int kind, bit protected_order);
      mode: coverpoint stp_mode {
        bins off = {STP_OFF};
        bins resting = {STP_RESTING};
        bins aggressor = {STP_AGGRESSOR};
        bins both = {STP_BOTH};
      }
      aggressor: coverpoint kind {
        bins limit = {MessageLimit};
        bins ioc = {MessageIoc};
        bins fok = {MessageFok};
        bins market = {MessageMarket};
        bins replace = {MessageReplace};
      }
      resting: coverpoint protected_order {
        bins eligible = {0};
        bins protected_by_mrt = {1};
      }
      mode_x_aggressor_x_resting: cross mode, aggressor, resting;
    endgroup

    covergroup state_change_cg with function sample (trading_state_e from_state,
                                                     trading_state_e to_state, bit purge);
      from_state: coverpoint from_state {
        bins halted = {TS_HALTED};
        bins continuous = {TS_CONTINUOUS};
        bins auction = {TS_AUCTION};
      }
      to_state: coverpoint to_state {
        bins halted = {TS_HALTED};
        bins continuous = {TS_CONTINUOUS};
        bins auction = {TS_AUCTION};
      }
      purge: coverpoint purge {
        bins without = {0};
        bins with_purge = {1};
      }
      transition: cross from_state, to_state, purge;
    endgroup

    covergroup uncross_status_cg with function sample (int admin_status);
      status: coverpoint admin_status {
        bins ok = {CMT_OK};
        bins book_crossed = {CMT_BOOK_CROSSED};
      }
    endgroup

    function new(amp_ref_model model);
      this.model = model;
      message_state_cg = new();
      fill_outcome_cg = new();
      cancel_outcome_cg = new();
      cancel_age_cg = new();
      deferral_cg = new();
      wheel_cg = new();
      replace_cg = new();
      mass_level_cg = new();
      directory_cg = new();
      stp_cg = new();
      state_change_cg = new();
      uncross_status_cg = new();
    endfunction

    // ---------------------------------------------------------------------------
    // HELPERS
    // ---------------------------------------------------------------------------
    function int message_class(event_t ev);
      case (ev.msg.kind)
        MSG_CANCEL: return MessageCancel;
        MSG_REPLACE: return MessageReplace;
        MSG_MASS_CANCEL: return MessageMassCancel;
        default: begin
          case (ev.msg.order_type)
            ORD_IOC: return MessageIoc;
            ORD_FOK: return MessageFok;
            ORD_MARKET: return MessageMarket;
            default: return MessageLimit;
          endcase
        end
      endcase
    endfunction

    function longint unsigned bucket_of(longint unsigned ts);
      return ts >> model.bucket_shift;
    endfunction

    // The bitmap of a level is clear when no order entered it within the first bucket
    // distances that can still hold an ineligible order under the live dwell.
    function bit bitmap_set(int instrument, int key, longint unsigned ts);
      longint unsigned size = longint'(1) << model.bucket_shift;
      longint unsigned dwell = model.live[instrument].cfg.dwell;
      longint unsigned first_clear;
      if (!newest_entry.exists(key)) return 0;
      first_clear = 1 + (dwell - 1 + size - 1) / size;
      return bucket_of(ts) - bucket_of(newest_entry[key]) < first_clear;
    endfunction

    // First resting order of the aggressor's own account that the fill loop would reach.
    function bit first_own_order(event_t ev, int side, int account, int unsigned open,
                                 int limit_level, output amp_order met);
      int instrument = ev.msg.instrument;
      int other = 1 - side;
      int best = model.best_level(instrument, other);
      met = null;
      if (best < 0) return 0;
      for (int level = best; side == SIDE_BUY ? level <= limit_level : level >= limit_level;
           level += (side == SIDE_BUY) ? 1 : -1) begin
        int key = model.level_key(instrument, other, level);
        amp_level entry;
        if (!model.levels.exists(key)) continue;
        entry = model.levels[key];
        foreach (entry.orders[i]) begin
          amp_order resting = entry.orders[i];
          if (resting.account == account) begin
            met = resting;
            return 1;
          end
          if (resting.leaves() >= open) return 0;
          open -= resting.leaves();
        end
      end
      return 0;
    endfunction

    function void sample_stp(event_t ev);
      amp_order met;
      int side = ev.msg.side;
      int account = ev.msg.account;
      int unsigned open = ev.msg.qty;
      int limit_level;
      int instrument = ev.msg.instrument;
      if (ev.msg.kind == MSG_REPLACE) begin
        if (target == null) return;
        account = target.account;
        open = ev.msg.qty - target.filled;
      end
      if (ev.msg.kind == MSG_NEW && ev.msg.order_type == ORD_MARKET)
        limit_level = (side == SIDE_BUY) ? model.top_level(instrument) : 0;
      else limit_level = model.price_level(instrument, ev.msg.price);
      if (first_own_order(ev, side, account, open, limit_level, met)) begin
        stp_pending = 1;
        stp_mode = model.live[instrument].cfg.stp_mode;
        stp_protected = model.young_at(met, ev.ts);
      end
    endfunction

    function void sample_mass_levels(event_t ev);
      int eligible[int];
      int young[int];
      int instrument_of[int];
      foreach (model.orders[handle]) begin
        amp_order order = model.orders[handle];
        int key;
        if (order.lane != ev.lane || order.session != ev.msg.session || order.cancel_pending) continue;
        if (ev.msg.instrument != InstrAll && order.instrument != ev.msg.instrument) continue;
        if (ev.msg.side != SIDE_BOTH && order.side != ev.msg.side) continue;
        if (model.live[order.instrument].cfg.mrt_mode == MRT_OFF) continue;
        if (model.live[order.instrument].cfg.dwell == 0) continue;
        key = model.level_key(order.instrument, order.side, order.level);
        if (!eligible.exists(key)) begin
          eligible[key] = 0;
          young[key] = 0;
          instrument_of[key] = order.instrument;
        end
        if (model.young_at(order, ev.ts)) young[key]++;
        else eligible[key]++;
      end
      foreach (eligible[key]) begin
        int mix = (young[key] == 0) ? MixAllEligible : (eligible[key] == 0) ? MixAllYoung : MixMixed;
        mass_level_cg.sample(mix, bitmap_set(instrument_of[key], key, ev.ts));
      end
    endfunction

    // ---------------------------------------------------------------------------
    // BEFORE THE EVENT
    // ---------------------------------------------------------------------------
    function void sample_before(event_t ev);
      longint unsigned bucket = bucket_of(ev.ts);
      first_report = model.exp_rpt.size();
      target = null;
      sets_full = 0;
      stp_pending = 0;
      fired.delete();
      fired_resting.delete();

      // deferred cancels this event makes due
      if (bucket > bucket_of(model.engine_ts)) begin
        foreach (model.wheel[i]) begin
          if (model.wheel[i].due <= bucket) begin
            fired.push_back(model.wheel[i]);
            fired_resting.push_back(model.wheel[i].order.resting);
          end
        end
      end
      wheel_before = model.wheel.size();

      if (ev.kind == EV_ADMIN && ev.admin.instrument < NumInstruments)
        state_before = model.live[ev.admin.instrument].state;
      if (ev.kind != EV_MESSAGE) return;
      if (ev.msg.instrument < NumInstruments) begin
        state_before = model.live[ev.msg.instrument].state;
        message_state_cg.sample(message_class(ev), state_before);
      end

      case (ev.msg.kind)
        MSG_NEW: begin
          int set0 = model.key_set(ev.lane, ev.msg.session, ev.msg.coid, 0);
          int set1 = model.key_set(ev.lane, ev.msg.session, ev.msg.coid, 1);
          sets_full = model.ways_used(0, set0) == DirWays && model.ways_used(1, set1) == DirWays &&
              model.dir_find(ev.lane, ev.msg.session, ev.msg.coid) == null;
          overflow_before = model.cam_used[ev.lane];
          moves_before = model.dir_moves;
          if (ev.msg.instrument < NumInstruments && state_before == TS_CONTINUOUS &&
              model.is_open(ev.lane, ev.msg.session))
            sample_stp(ev);
        end
        MSG_CANCEL, MSG_REPLACE: begin
          target = model.dir_find(ev.lane, ev.msg.session, ev.msg.coid);
          if (target != null && (target.instrument != ev.msg.instrument || target.side != ev.msg.side))
            target = null;
          if (target != null) begin
            mrt_mode_e mode = model.live[target.instrument].cfg.mrt_mode;
            longint dwell = longint'(model.live[target.instrument].cfg.dwell);
            target_filled = target.filled;
            target_qty = target.qty;
            target_price = target.price;
            if (ev.msg.kind == MSG_CANCEL && mode != MRT_OFF && dwell != 0 && ev.ts >= target.entry_ts)
            begin
              longint age = longint'(ev.ts - target.entry_ts);
              bit across_wrap = (bucket_of(ev.ts) >> BucketStampWidth) !=
                  (bucket_of(target.entry_ts) >> BucketStampWidth);
              int wrap_case = !across_wrap ? 0 : (age < dwell) ? WrapYoung : WrapEligible;
              int offset = (age - dwell < -1 || age - dwell > 0) ? 1 : int'(age - dwell);
              cancel_age_cg.sample(mode, offset, wrap_case);
            end
            if (ev.msg.kind == MSG_REPLACE && state_before == TS_CONTINUOUS &&
                ev.msg.qty > target.filled && !(ev.msg.price == target.price && ev.msg.qty < target.qty))
              sample_stp(ev);
          end
        end
        MSG_MASS_CANCEL: if (model.is_open(ev.lane, ev.msg.session)) sample_mass_levels(ev);
        default: ;
      endcase
    endfunction

    // ---------------------------------------------------------------------------
    // AFTER THE EVENT
    // ---------------------------------------------------------------------------
    function void sample_after(event_t ev);
      int fills = 0;
      int fill_prices[$];
      int outcome = -1;
      int reject = RSN_NONE;
      bit acked = 0;
      bit deferred = 0;
      bit cancelled = 0;
      int distinct_due[$];

      // deferred cancels that fired ahead of the event
      foreach (fired[i]) begin
        amp_order order = fired[i].order;
        int fate;
        if (fired_resting[i]) fate = (order.filled != 0) ? FateFiredAfterPartialFill : FateFired;
        else fate = (order.filled >= order.qty) ? FateLateAfterFill : FateLateAfterRemoval;
        deferral_cg.sample(fate);
        cancel_outcome_cg.sample(model.live[order.instrument].cfg.mrt_mode,
                                 fired_resting[i] ? CancelFired : CancelTooLate);
        distinct_due.push_back(int'(fired[i].due));
      end
      distinct_due = distinct_due.unique();
      wheel_cg.sample(wheel_before, distinct_due.size());

      // reports of the event itself
      for (int r = first_report; r < model.exp_rpt.size(); r++) begin
        rpt_rec_t rec = model.exp_rpt[r];
        if (rec.event_seq != ev.seq) continue;
        case (rec.rtype)
          RPT_FILL: begin
            fills++;
            fill_prices.push_back(rec.price);
          end
          RPT_REJECT: reject = rec.reason;
          RPT_ACK_NEW, RPT_ACK_CANCEL, RPT_ACK_REPLACE: acked = 1;
          RPT_DEFERRED: deferred = 1;
          RPT_CANCELLED: begin
            if (rec.reason == RSN_FOK_KILL) outcome = FillFokKilled;
            if (rec.reason == RSN_MARKET_REMAIN) outcome = FillMarketRemainder;
            if (rec.reason == RSN_REPLACE_FILLED) cancelled = 1;
          end
          RPT_ADMIN: begin
            if (ev.kind == EV_ADMIN && ev.admin.op == ADM_STATE && ev.admin.instrument < NumInstruments) begin
              int status = int'(rec.aux[31:24]);
              if (ev.admin.state == TS_CONTINUOUS) uncross_status_cg.sample(status);
              if (status == CMT_OK)
                state_change_cg.sample(state_before, ev.admin.state, ev.admin.purge);
            end
          end
          default: ;
        endcase
      end
      fills = fills / 2;  // aggressor and resting side
      if (stp_pending && acked) stp_cg.sample(stp_mode, message_class(ev), stp_protected);
      fill_prices = fill_prices.unique();

      if (ev.kind != EV_MESSAGE) return;
      case (ev.msg.kind)
        MSG_NEW: begin
          if (acked && state_before == TS_CONTINUOUS) begin
            if (outcome < 0)
              outcome = (fills == 0) ? FillNone : (fills == 1) ? FillOne :
                  (fill_prices.size() == 1) ? FillSeveralInLevel : FillAcrossLevels;
            fill_outcome_cg.sample(message_class(ev), outcome);
          end
          if (sets_full) begin
            if (model.dir_moves != moves_before) directory_cg.sample(DirectoryMoved);
            else if (!overflow_before && model.cam_used[ev.lane]) directory_cg.sample(DirectoryOverflow);
            else if (reject == RSN_DIRECTORY_FULL) directory_cg.sample(DirectoryLaneLimit);
          end
          if (acked) begin
            amp_order order = model.dir_find(ev.lane, ev.msg.session, ev.msg.coid);
            if (order != null && order.entry_seq == ev.seq)
              newest_entry[model.level_key(order.instrument, order.side, order.level)] = ev.ts;
          end
        end
        MSG_CANCEL: begin
          if (target != null) begin
            mrt_mode_e mode = model.live[target.instrument].cfg.mrt_mode;
            if (acked) cancel_outcome_cg.sample(mode, CancelTaken);
            else if (deferred) cancel_outcome_cg.sample(mode, CancelDeferred);
            else if (reject == RSN_MRT) cancel_outcome_cg.sample(mode, CancelMrtReject);
            else if (reject == RSN_CANCEL_PENDING) cancel_outcome_cg.sample(mode, CancelPending);
            else if (reject == RSN_WHEEL_FULL) cancel_outcome_cg.sample(mode, CancelWheelFull);
          end
        end
        MSG_REPLACE: begin
          if (target != null && (acked || cancelled)) begin
            if (cancelled)
              replace_cg.sample((ev.msg.qty == target_filled) ? ReplaceAtFilled : ReplaceBelowFilled);
            else if (ev.msg.price != target_price) replace_cg.sample(ReplaceNewPrice);
            else if (ev.msg.qty < target_qty) replace_cg.sample(ReplaceReduceInPlace);
            else replace_cg.sample(ReplaceRequeueSamePrice);
          end
          if (acked && target != null && target.resting && target.entry_seq == ev.seq)
            newest_entry[model.level_key(target.instrument, target.side, target.level)] = ev.ts;
        end
        default: ;
      endcase
    endfunction

  endclass

endpackage
