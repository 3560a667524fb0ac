// Stimulus, expectations and tests of the engine testbench, run against the reference model.
package amp_book_pkg;
  import amp_pkg::*;
  import amp_ref_model_pkg::*;

  class amp_book_env;
    virtual amp_book_if vif;
    amp_ref_model model;
    amp_book_cover_pkg::amp_book_cover cover_points;

    // ---------------------------------------------------------------------------
    // SETTINGS
    // ---------------------------------------------------------------------------
    string test_name;
    int unsigned seed;
    longint unsigned watchdog_cycles;  // cycles without a transfer while work is pending
    longint unsigned max_cycles;
    int unsigned ready_percent;
    int unsigned gap_percent;
    bit stall_bursts;
    longint unsigned ts_base;  // engine time and sequence number of the first event, given in hex
    longint unsigned seq_base;
    int              random_events;
    bit              keep_going;  // log mismatches and carry on instead of stopping
    bit              verbose;
    bit              pressure;  // review cases under output backpressure

    // ---------------------------------------------------------------------------
    // BOOKKEEPING
    // ---------------------------------------------------------------------------

    // items still owed by one event
    typedef struct {
      longint unsigned seq;
      int              reports;
      int              md;
    } owed_t;

    event_t ev_queue[$];
    owed_t owed[$];
    string ev_text[longint unsigned];
    longint unsigned accept_cycle[longint unsigned];
    longint unsigned first_cycle[longint unsigned];
    longint unsigned done_cycle[longint unsigned];

    longint unsigned now_ts;
    longint unsigned ts_step;
    bit pinned;
    longint unsigned pinned_ts;
    longint unsigned seq_next;
    int unsigned admin_tag;
    int last_reports;  // model reports of the event sent last
    int last_md;
    longint unsigned last_seq;
    int              wheel_pending;  // deferred cancels the model has not fired yet
    int              session_account[int];  // accounts shared between sessions, by lane * 1024 + session
    bit              walk_event[longint unsigned];  // events whose walk closes a group per order

    longint unsigned cycle = 0;
    longint unsigned idle_cycles = 0;
    longint unsigned items_seen = 0;
    longint unsigned events_accepted = 0;
    longint unsigned count_events = 0;
    longint unsigned count_fills = 0;
    longint unsigned count_rejects = 0;
    longint unsigned count_relocations = 0;
    int unsigned stall_left = 0;
    int errors = 0;
    string first_error;

    // one order as a test remembers it
    typedef struct {
      int              lane;
      int              session;
      int              instrument;
      int              side;
      longint unsigned coid;
      int              price;
    } order_ref_t;

    // ---------------------------------------------------------------------------
    // VERDICT
    // ---------------------------------------------------------------------------
    function void show_history(longint unsigned seq);
      $display("events up to seq %0d:", seq);
      for (longint unsigned s = (seq > 12) ? seq - 11 : 1; s <= seq; s++)
      if (ev_text.exists(s)) $display("  %s", ev_text[s]);
    endfunction

    function void abort(string reason);
      if (errors == 0) $display("ERROR: %s", reason);
      $display("TEST FAILED: %s", reason);
      $fatal(1, "%s", reason);
    endfunction

    function void mismatch(string reason, longint unsigned seq);
      errors++;
      $display("ERROR: %s", reason);
      show_history(seq);
      if (errors == 1) first_error = reason;
      if (!keep_going || errors >= 20) abort(first_error);
    endfunction

    // checks of what the model predicts, so that a directed case tests what it says
    function void expect_true(bit condition, string label);
      if (!condition) abort($sformatf("test expectation failed: %s", label));
    endfunction

    // ---------------------------------------------------------------------------
    // EVENT TEXT
    // ---------------------------------------------------------------------------
    function string ev_string(event_t e);
      case (e.kind)
        EV_ADMIN:
        return $sformatf(
            "seq %0d ts %0d admin %s tag %0d instr %0d state %0d lane %0d session %0d shift %0d",
            e.seq,
            e.ts,
            e.admin.op.name(),
            e.admin.tag,
            e.admin.instrument,
            e.admin.state,
            e.admin.lane,
            e.admin.session,
            e.admin.shift
        );
        EV_TIME: return $sformatf("seq %0d ts %0d time", e.seq, e.ts);
        EV_LANE_DOWN: return $sformatf("seq %0d ts %0d lane down %0d", e.seq, e.ts, e.lane);
        default:
        return $sformatf(
            "seq %0d ts %0d %s lane %0d session %0d instr %0d side %0d %s coid %0h price %0d qty %0d",
            e.seq,
            e.ts,
            e.msg.kind.name(),
            e.lane,
            e.msg.session,
            e.msg.instrument,
            e.msg.side,
            e.msg.order_type.name(),
            e.msg.coid,
            e.msg.price,
            e.msg.qty
        );
      endcase
    endfunction

    function string rpt_letter(byte unsigned rtype);
      case (rtype)
        RPT_ACK_NEW: return "A";
        RPT_ACK_CANCEL: return "X";
        RPT_ACK_REPLACE: return "R";
        RPT_FILL: return "F";
        RPT_CANCELLED: return "C";
        RPT_REJECT: return "J";
        RPT_DEFERRED: return "D";
        RPT_DEFER_LATE: return "Z";
        RPT_MASS_SUMMARY: return "S";
        RPT_ADMIN: return "M";
        default: return "?";
      endcase
    endfunction

    function string md_letter(byte unsigned mtype);
      case (mtype)
        MD_LEVEL: return "L";
        MD_TRADE: return "T";
        MD_STATE: return "S";
        default:  return "?";
      endcase
    endfunction

    // ---------------------------------------------------------------------------
    // OUTPUT MONITOR
    // ---------------------------------------------------------------------------
    function rpt_rec_t rpt_seen(report_t r);
      rpt_rec_t rec = '{default: 0};
      rec.rtype = r.rtype;
      rec.reason = r.reason;
      rec.side = byte'(r.side);
      rec.order_type = byte'(r.order_type);
      rec.instrument = r.instrument;
      rec.lane = byte'(r.lane);
      rec.session = shortint'(r.session);
      rec.event_seq = longint'(r.event_seq);
      rec.ts = r.ts;
      rec.coid = r.coid;
      rec.price = r.price;
      rec.qty = r.qty;
      rec.leaves = r.leaves;
      rec.filled = r.filled;
      rec.match_id = r.match_id;
      rec.aux = r.aux;
      return rec;
    endfunction

    function md_rec_t md_seen(md_t m);
      md_rec_t rec = '{default: 0};
      rec.mtype = m.mtype;
      rec.side = byte'(m.side);
      rec.instrument = m.instrument;
      rec.state = byte'(m.state);
      rec.event_seq = longint'(m.event_seq);
      rec.price = m.price;
      rec.qty = longint'(m.qty);
      rec.count = m.count;
      return rec;
    endfunction

    function void take_item(book_out_t item);
      longint unsigned seq;
      string diff;
      items_seen++;
      if ($isunknown(item)) begin
        mismatch($sformatf("book item with unknown bits: %p", item), last_seq);
        return;
      end
      seq = item.is_md ? longint'(item.md.event_seq) : longint'(item.report.event_seq);
      if (owed.size() == 0) begin
        mismatch($sformatf(
                 "book item not expected: %s",
                 item.is_md ? md_string(
                     md_seen(item.md)
                 ) : rpt_string(
                     rpt_seen(item.report)
                 )
                 ), seq);
        return;
      end
      if (seq != owed[0].seq) begin
        mismatch($sformatf(
                 "book item of event seq %0d while seq %0d owes %0d reports and %0d md: %s",
                 seq,
                 owed[0].seq,
                 owed[0].reports,
                 owed[0].md,
                 item.is_md ? md_string(
                     md_seen(item.md)
                 ) : rpt_string(
                     rpt_seen(item.report)
                 )
                 ), owed[0].seq);
        return;
      end
      if (!first_cycle.exists(seq)) first_cycle[seq] = cycle;

      if (item.is_md) begin
        md_rec_t expected;
        md_rec_t seen = md_seen(item.md);
        if (owed[0].md == 0) begin
          mismatch($sformatf("extra market data for %s: %s", ev_text[seq], md_string(seen)), seq);
          return;
        end
        expected = model.exp_md.pop_front();
        seen.stream_seq = expected.stream_seq;
        diff = md_diff(expected, seen);
        if (diff != "")
          mismatch($sformatf(
                   "market data for %s differs in%s\n  expected %s\n  seen     %s",
                   ev_text[seq],
                   diff,
                   md_string(
                       expected
                   ),
                   md_string(
                       seen
                   )
                   ), seq);
        owed[0].md--;
        if (verbose) $display("%0d: md %s", cycle, md_string(seen));
      end else begin
        rpt_rec_t expected;
        rpt_rec_t seen = rpt_seen(item.report);
        if (owed[0].reports == 0) begin
          mismatch($sformatf("extra report for %s: %s", ev_text[seq], rpt_string(seen)), seq);
          return;
        end
        expected = model.exp_rpt.pop_front();
        seen.stream_seq = expected.stream_seq;
        diff = rpt_diff(expected, seen, 1'b0, 0);
        if (diff != "")
          mismatch($sformatf(
                   "report for %s differs in%s\n  expected %s\n  seen     %s",
                   ev_text[seq],
                   diff,
                   rpt_string(
                       expected
                   ),
                   rpt_string(
                       seen
                   )
                   ), seq);
        owed[0].reports--;
        if (verbose) $display("%0d: report %s", cycle, rpt_string(seen));
      end

      // Each order of a walk closes a group of its own: a level message, a DEFERRED report, or
      // the ADMIN report and state message ahead of an admin command's walk.
      if (item.last && owed[0].reports + owed[0].md != 0 && walk_event.exists(seq) &&
          (item.is_md || item.report.rtype inside {RPT_DEFERRED, RPT_ADMIN})) begin
      end else if (item.last != (owed[0].reports + owed[0].md == 0))
        mismatch($sformatf("last is %0d on an item of %s with %0d items still owed", item.last,
                           ev_text[seq], owed[0].reports + owed[0].md), seq);
      if (owed[0].reports + owed[0].md == 0) begin
        done_cycle[seq] = cycle;
        void'(owed.pop_front());
      end
    endfunction

    function logic next_ready();
      if (stall_left != 0) begin
        stall_left--;
        return 1'b0;
      end
      if (stall_bursts && $urandom_range(1999) == 0) stall_left = $urandom_range(800, 100);
      return $urandom_range(99) < ready_percent;
    endfunction

    // ---------------------------------------------------------------------------
    // SENDING EVENTS
    // ---------------------------------------------------------------------------
    function void at(longint unsigned ts);
      pinned = 1'b1;
      pinned_ts = ts;
    endfunction

    function longint unsigned message_ts();
      if (pinned) begin
        pinned = 1'b0;
        if (pinned_ts < now_ts)
          abort($sformatf("test error: time %0d is before %0d", pinned_ts, now_ts));
        now_ts = pinned_ts;
      end else begin
        now_ts += ts_step;
      end
      return now_ts;
    endfunction

    function bit is_fire(rpt_rec_t rec);
      return rec.rtype == RPT_DEFER_LATE || (rec.rtype == RPT_CANCELLED && rec.reason == RSN_DEFERRED);
    endfunction

    // The model runs at once, and the engine's items are owed in the same order. Deferred cancels
    // that the event makes due come first, each on its own with the number of its cancel message.
    function void send(event_t e);
      longint unsigned reports_before = model.rpt_seq;
      longint unsigned md_before = model.md_seq;
      int first_rpt = model.exp_rpt.size();
      int fire_reports = 0;
      int fire_md = 0;
      e.seq = seq_t'(seq_next);
      seq_next++;
      ev_text[e.seq] = ev_string(e);
      if ((e.kind == EV_MESSAGE && e.msg.kind == MSG_MASS_CANCEL) || e.kind == EV_LANE_DOWN ||
          (e.kind == EV_ADMIN && ((e.admin.op == ADM_STATE && e.admin.purge) ||
                                  (e.admin.op == ADM_SESSION_DOWN && e.admin.cancel))))
        walk_event[e.seq] = 1'b1;
      cover_points.sample_before(e);
      model.engine_event(e, 1'b0);
      cover_points.sample_after(e);
      last_reports = int'(model.rpt_seq - reports_before);
      last_md = int'(model.md_seq - md_before);
      last_seq = e.seq;
      for (int r = first_rpt; r < model.exp_rpt.size(); r++) begin
        rpt_rec_t rec = model.exp_rpt[r];
        if (rec.rtype == RPT_DEFERRED) wheel_pending++;
        if (is_fire(rec)) wheel_pending--;
        if (fire_reports == r - first_rpt && is_fire(rec)) begin
          int md = (rec.rtype == RPT_CANCELLED) ? 1 : 0;
          owed.push_back('{seq: rec.event_seq, reports: 1, md: md});
          fire_reports++;
          fire_md += md;
        end
      end
      if (last_reports + last_md != fire_reports + fire_md)
        owed.push_back('{seq: e.seq, reports: last_reports - fire_reports, md: last_md - fire_md
                       });
      ev_queue.push_back(e);
      if (verbose) $display("send %s", ev_text[e.seq]);
    endfunction

    function account_t account_of(int lane, int session);
      if (session_account.exists(lane * 1024 + session))
        return account_t'(session_account[lane*1024+session]);
      return account_t'(lane * 1024 + session + 1);
    endfunction

    // the second session trades under the account of the first
    function void share_account(int lane, int session, int owner_lane, int owner_session);
      session_account[lane*1024+session] = account_of(owner_lane, owner_session);
    endfunction

    function event_t message(msg_type_e kind, int lane, int session, int instrument, int side,
                             order_type_e order_type, longint unsigned coid, int price,
                             int unsigned qty);
      event_t e = '0;
      e.kind = EV_MESSAGE;
      e.lane = lane_t'(lane);
      e.ts = message_ts();
      e.msg.kind = kind;
      e.msg.order_type = order_type;
      e.msg.side = side_scope_e'(side);
      e.msg.instrument = instr_field_t'(instrument);
      e.msg.session = session_t'(session);
      e.msg.account = account_of(lane, session);
      e.msg.ts = e.ts;
      e.msg.coid = coid;
      e.msg.price = price_t'(price);
      e.msg.qty = qty_t'(qty);
      return e;
    endfunction

    function void add(int lane, int session, int instrument, int side, order_type_e order_type,
                      longint unsigned coid, int price, int unsigned qty);
      send(message(MSG_NEW, lane, session, instrument, side, order_type, coid, price, qty));
    endfunction

    function void cancel(int lane, int session, int instrument, int side, longint unsigned coid);
      send(message(MSG_CANCEL, lane, session, instrument, side, ORD_LIMIT, coid, 0, 0));
    endfunction

    function void replace(int lane, int session, int instrument, int side, longint unsigned coid,
                          int price, int unsigned qty);
      send(message(MSG_REPLACE, lane, session, instrument, side, ORD_LIMIT, coid, price, qty));
    endfunction

    function void mass_cancel(int lane, int session, int instrument, int side);
      send(message(MSG_MASS_CANCEL, lane, session, instrument, side, ORD_LIMIT, 0, 0, 0));
    endfunction

    // Admin and lane-down events carry the last released timestamp, which advance_to moves on.
    function void advance_to(longint unsigned ts);
      at(ts);
      void'(message_ts());
    endfunction

    function void admin(admin_op_e op, int instrument, trading_state_e state, int lane, int session,
                        int shift, bit purge = 1'b0, bit cancel = 1'b0);
      event_t e = '0;
      e.kind = EV_ADMIN;
      e.ts = now_ts;
      e.admin.op = op;
      e.admin.tag = TagWidth'(admin_tag);
      admin_tag++;
      e.admin.instrument = instr_field_t'(instrument);
      e.admin.state = state;
      e.admin.lane = 3'(lane);
      e.admin.session = session_t'(session);
      e.admin.shift = bucket_shift_t'(shift);
      e.admin.purge = purge;
      e.admin.cancel = cancel;
      send(e);
    endfunction

    function void lane_down(int lane);
      event_t e = '0;
      e.kind = EV_LANE_DOWN;
      e.ts   = now_ts;
      e.lane = lane_t'(lane);
      send(e);
    endfunction

    function void time_event(longint unsigned ts);
      event_t e = '0;
      e.kind = EV_TIME;
      at(ts);
      e.ts = message_ts();
      send(e);
    endfunction

    function void set_state(int instrument, trading_state_e state);
      admin(ADM_STATE, instrument, state, 0, 0, 0);
    endfunction

    function void open_session(int lane, int session);
      admin(ADM_SESSION_UP, 0, TS_HALTED, lane, session, 0);
    endfunction

    function void close_session(int lane, int session, bit cancel = 1'b0);
      admin(ADM_SESSION_DOWN, 0, TS_HALTED, lane, session, 0, 1'b0, cancel);
    endfunction

    function void halt_and_purge(int instrument);
      admin(ADM_STATE, instrument, TS_HALTED, 0, 0, 0, 1'b1);
    endfunction

    function int price_of(int instrument, int level);
      return model.level_price(instrument, level);
    endfunction

    // ---------------------------------------------------------------------------
    // EXPECTATIONS OF THE MODEL
    // ---------------------------------------------------------------------------
    function rpt_rec_t last_rpt(int index);
      return model.exp_rpt[model.exp_rpt.size()-last_reports+index];
    endfunction

    function md_rec_t last_md_item(int index);
      return model.exp_md[model.exp_md.size()-last_md+index];
    endfunction

    // report letters, a slash, then market-data letters
    function string last_kinds();
      string text = "";
      for (int i = 0; i < last_reports; i++) text = {text, rpt_letter(last_rpt(i).rtype)};
      text = {text, "/"};
      for (int i = 0; i < last_md; i++) text = {text, md_letter(last_md_item(i).mtype)};
      return text;
    endfunction

    function void expect_kinds(string label, string kinds);
      expect_true(last_kinds() == kinds, $sformatf(
                  "%s: model gives %s, expected %s", label, last_kinds(), kinds));
    endfunction

    function void expect_reject(string label, reason_e reason);
      expect_kinds(label, "J/");
      expect_true(
          last_rpt(0).reason == reason, $sformatf(
          "%s: model rejects with %0d, expected %s", label, last_rpt(0).reason, reason.name()));
    endfunction

    function void expect_status(string label, commit_status_e status);
      rpt_rec_t rec = last_rpt(0);
      expect_true(last_reports == 1 && rec.rtype == RPT_ADMIN && rec.aux[31:24] == status,
                  $sformatf(
                  "%s: model admin status %0d, expected %s", label, rec.aux[31:24], status.name()));
    endfunction

    // report index: quantity, leaves and filled
    function void expect_qty(string label, int index, int unsigned qty, int unsigned leaves,
                             int unsigned filled);
      rpt_rec_t rec = last_rpt(index);
      expect_true(rec.qty == qty && rec.leaves == leaves && rec.filled == filled, $sformatf(
                  "%s: model report %0d has qty %0d leaves %0d filled %0d, expected %0d %0d %0d",
                  label,
                  index,
                  rec.qty,
                  rec.leaves,
                  rec.filled,
                  qty,
                  leaves,
                  filled
                  ));
    endfunction

    function void expect_cancelled(string label, reason_e reason, int unsigned qty);
      rpt_rec_t rec = last_rpt(last_reports - 1);
      expect_true(
          rec.rtype == RPT_CANCELLED && rec.reason == reason && rec.qty == qty && rec.leaves == 0,
          $sformatf(
          "%s: model ends with %s, expected CANCELLED %s qty %0d",
          label,
          rpt_string(
              rec
          ),
          reason.name(),
          qty
          ));
    endfunction

    function longint unsigned bucket_of(longint unsigned ts);
      return ts >> model.bucket_shift;
    endfunction

    function longint unsigned bucket_ts(longint unsigned bucket);
      return bucket << model.bucket_shift;
    endfunction

    // start of the bucket in which a cancel deferred on an order of that entry time takes effect
    function longint unsigned due_ts(longint unsigned entry_ts, int unsigned dwell);
      return bucket_ts((entry_ts + dwell + (longint'(1) << model.bucket_shift) - 1) >>
                       model.bucket_shift);
    endfunction

    // report index: a deferred cancel that took effect, or that found its order gone
    function void expect_fire(string label, int index, longint unsigned coid, bit late,
                              longint unsigned due, longint unsigned cancel_seq);
      rpt_rec_t rec = last_rpt(index);
      bit kind_ok = late ? rec.rtype == RPT_DEFER_LATE : rec.rtype == RPT_CANCELLED && rec.reason == RSN_DEFERRED;
      string text = $sformatf("%s: model report %0d is %s", label, index, rpt_string(rec));
      text = {
        text, $sformatf(", expected the cancel of %0h from seq %0d at %0d", coid, cancel_seq, due)
      };
      expect_true(kind_ok && rec.coid == coid && rec.ts == due && rec.event_seq == cancel_seq,
                  text);
    endfunction

    function void expect_stp(string label, int index, longint unsigned coid);
      rpt_rec_t rec = last_rpt(index);
      string text = $sformatf("%s: model report %0d is %s", label, index, rpt_string(rec));
      text = {text, $sformatf(", expected an STP cancel of %0h", coid)};
      expect_true(rec.rtype == RPT_CANCELLED && rec.reason == RSN_STP && rec.coid == coid, text);
    endfunction

    function void expect_summary(string label, reason_e reason, int cancelled, int deferred,
                                 int kept, int skipped);
      rpt_rec_t rec = last_rpt(last_reports - 1);
      bit counts_ok = rec.aux == cancelled && rec.qty == deferred && rec.leaves == kept && rec.filled == skipped;
      string text = $sformatf("%s: model ends with %s", label, rpt_string(rec));
      text = {
        text,
        $sformatf(
            ", expected %s %0d %0d %0d %0d", reason.name(), cancelled, deferred, kept, skipped
        )
      };
      expect_true(rec.rtype == RPT_MASS_SUMMARY && rec.reason == reason && counts_ok, text);
    endfunction

    // client order IDs of the orders the last event's walk cancelled or deferred, in report order
    function void expect_walk(string label, longint unsigned coids[$]);
      longint unsigned seen[$];
      string text = "";
      bit same;
      for (int i = 0; i < last_reports; i++) begin
        rpt_rec_t rec = last_rpt(i);
        if ((rec.rtype == RPT_CANCELLED || rec.rtype == RPT_DEFERRED) && rec.event_seq == last_seq)
          seen.push_back(rec.coid);
      end
      same = (seen.size() == coids.size());
      foreach (seen[i]) begin
        text = {text, $sformatf(" %0h", seen[i])};
        if (same && seen[i] != coids[i]) same = 1'b0;
      end
      expect_true(same, $sformatf("%s: model walks%s", label, text));
    endfunction

    // ---------------------------------------------------------------------------
    // REGISTER SIDE
    // ---------------------------------------------------------------------------
    task drain();
      do @(posedge vif.clk); while (ev_queue.size() != 0 || vif.ev_valid || owed.size() != 0);
      repeat (8) @(posedge vif.clk);
    endtask

    // Live state after a drain, against the model.
    task check_state(string label);
      drain();
      if (vif.live_orders !== count_t'(model.orders.num()))
        mismatch($sformatf(
                 "%s: vif.live_orders %0d, model %0d", label, vif.live_orders, model.orders.num()),
                 last_seq);
      for (int l = 0; l < NumLanes; l++)
        if (vif.cam_used[l] !== model.cam_used[l])
          mismatch(
              $sformatf(
              "%s: vif.cam_used[%0d] is %b, model %b", label, l, vif.cam_used[l], model.cam_used[l]
              ), last_seq);
      for (int i = 0; i < NumInstruments; i++)
        if (vif.instr_state[i] !== model.live[i].state)
          mismatch($sformatf(
                   "%s: instrument %0d state %0d, model %0d",
                   label,
                   i,
                   vif.instr_state[i],
                   model.live[i].state
                   ), last_seq);
      if (vif.bucket_shift !== bucket_shift_t'(model.bucket_shift))
        mismatch($sformatf(
                 "%s: bucket shift %0d, model %0d", label, vif.bucket_shift, model.bucket_shift),
                 last_seq);
      if (model.exp_rpt.size() != 0 || model.exp_md.size() != 0)
        mismatch($sformatf(
                 "%s: %0d reports and %0d md expected but never seen",
                 label,
                 model.exp_rpt.size(),
                 model.exp_md.size()
                 ), last_seq);
    endtask

    // shadow words in register order: tick, lot, band low, band high, maximum quantity, reference price,
    // dwell, modes
    function logic [31:0] shadow_word(instr_cfg_t cfg, int field);
      case (field)
        0: return cfg.tick;
        1: return cfg.lot;
        2: return cfg.band_low;
        3: return cfg.band_high;
        4: return cfg.max_qty;
        5: return cfg.ref_price;
        6: return cfg.dwell;
        default: return {26'b0, cfg.stp_mode, 2'b00, cfg.mrt_mode};
      endcase
    endfunction

    // The engine must be drained first, so that no commit is in flight.
    task write_shadow(int instrument, instr_cfg_t cfg);
      for (int f = 0; f < 8; f++) begin
        @(posedge vif.clk);
        vif.shadow_wr.valid <= 1'b1;
        vif.shadow_wr.instrument <= instr_t'(instrument);
        vif.shadow_wr.field <= 4'(f);
        vif.shadow_wr.data <= shadow_word(cfg, f);
      end
      @(posedge vif.clk);
      vif.shadow_wr.valid <= 1'b0;
      model.write_shadow(instrument, cfg);
      for (int f = 0; f < 8; f++) begin
        @(posedge vif.clk);
        vif.shadow_rd_en <= 1'b1;
        vif.shadow_rd_instrument <= instr_t'(instrument);
        vif.shadow_rd_field <= 4'(f);
        @(posedge vif.clk);
        vif.shadow_rd_en <= 1'b0;
        @(posedge vif.clk);
        if (vif.shadow_rd_data !== shadow_word(cfg, f))
          mismatch($sformatf(
                   "shadow read of instrument %0d field %0d gives %08h, written %08h",
                   instrument,
                   f,
                   vif.shadow_rd_data,
                   shadow_word(
                       cfg, f
                   )
                   ), last_seq);
      end
    endtask

    function instr_cfg_t make_cfg(int tick, int lot, int band_low, int levels, int unsigned max_qty,
                                  int unsigned dwell, mrt_mode_e mrt_mode);
      instr_cfg_t cfg = '0;
      cfg.tick = tick;
      cfg.lot = lot;
      cfg.band_low = band_low;
      cfg.band_high = band_low + (levels - 1) * tick;
      cfg.max_qty = max_qty;
      cfg.ref_price = band_low;
      cfg.dwell = dwell;
      cfg.mrt_mode = mrt_mode;
      cfg.stp_mode = STP_OFF;
      return cfg;
    endfunction

    function instr_cfg_t plain_cfg();
      return make_cfg(1, 1, 1000, NumLevels, 1_000_000, 0, MRT_OFF);
    endfunction

    // level and price are the same number
    function instr_cfg_t open_cfg();
      return make_cfg(1, 1, 0, NumLevels, 1000, 0, MRT_OFF);
    endfunction

    task commit(int instrument, instr_cfg_t cfg, commit_status_e status);
      drain();
      write_shadow(instrument, cfg);
      admin(ADM_COMMIT, instrument, TS_HALTED, 0, 0, 0);
      expect_status($sformatf("commit of instrument %0d", instrument), status);
      check_commit_status(instrument, status);
    endtask

    task check_commit_status(int instrument, commit_status_e status);
      drain();
      if (vif.last_commit_status !== status ||
          vif.last_commit_instrument !== instr_field_t'(instrument))
        mismatch($sformatf(
                 "commit of instrument %0d: last commit status %0d of instrument %0d, expected %s",
                 instrument,
                 vif.last_commit_status,
                 vif.last_commit_instrument,
                 status.name()
                 ), last_seq);
    endtask

    task start_instrument(int instrument, instr_cfg_t cfg);
      commit(instrument, cfg, CMT_OK);
      set_state(instrument, TS_CONTINUOUS);
      expect_status($sformatf("instrument %0d to continuous", instrument), CMT_OK);
    endtask

    // ---------------------------------------------------------------------------
    // RESET
    // ---------------------------------------------------------------------------
    task reset_engine();
      vif.rst_n = 1'b0;
      vif.shadow_wr = '0;
      vif.shadow_rd_en = 1'b0;
      vif.shadow_rd_instrument = '0;
      vif.shadow_rd_field = '0;
      ev_queue.delete();
      owed.delete();
      session_account.delete();
      wheel_pending = 0;
      model.reset();
      now_ts   = ts_base;
      seq_next = seq_base;
      pinned   = 1'b0;
      repeat (5) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      do @(posedge vif.clk); while (vif.sweep_done !== 1'b1);
      if (vif.ev_ready === 1'bx || vif.out_valid !== 1'b0)
        mismatch(
            $sformatf(
            "after the sweep vif.ev_ready is %b and vif.out_valid %b", vif.ev_ready, vif.out_valid),
            0);
    endtask

    // ===========================================================================
    // DIRECTED TESTS
    // ===========================================================================
    localparam int Buy = 0;
    localparam int Sell = 1;

    // ---------------------------------------------------------------------------
    // ORDER TYPES
    // ---------------------------------------------------------------------------
    task test_types();
      instr_cfg_t wide;
      start_instrument(0, plain_cfg());
      start_instrument(1, make_cfg(5, 10, -1000, 201, 1_000_000, 0, MRT_OFF));
      wide = make_cfg(1, 1, 500, 64, 32'hFFFF_FFFF, 0, MRT_OFF);
      start_instrument(2, wide);
      open_session(0, 1);
      open_session(0, 2);
      open_session(1, 2);

      // limit, partial fill on one level
      add(0, 1, 0, Sell, ORD_LIMIT, 'h11, price_of(0, 300), 100);
      expect_kinds("resting ask", "A/L");
      add(1, 2, 0, Buy, ORD_LIMIT, 'h21, price_of(0, 300), 60);
      expect_kinds("limit partly filling the ask", "AFF/TL");
      expect_qty("aggressor fill", 1, 60, 0, 60);
      expect_true(last_rpt(1).match_id == 1 && last_rpt(2).match_id == 1 && last_rpt(1
                  ).price == price_of(0, 300) && last_md_item(0).count == 1 && last_md_item(0
                  ).side == Buy && last_md_item(0).qty == 60,
                  "first fill has match ID 1 in both reports and the trade");
      expect_true(last_md_item(1).mtype == MD_LEVEL && last_md_item(1).side == Sell && last_md_item(
                  1).qty == 40 && last_md_item(1).count == 1 && last_md_item(1).price == price_of(
                  0, 300), "level after the fill");
      expect_qty("resting fill", 2, 60, 40, 60);
      add(1, 2, 0, Buy, ORD_LIMIT, 'h22, price_of(0, 300), 100);
      expect_kinds("limit filling and resting", "AFF/TLL");
      expect_qty("aggressor after fill", 1, 40, 60, 40);
      add(0, 2, 0, Sell, ORD_LIMIT, 'h12, price_of(0, 299), 60);
      expect_kinds("sell at a better price than the bid", "AFF/TL");

      // limit over several levels, two orders on one level, remainder rests
      add(0, 1, 0, Sell, ORD_LIMIT, 'h13, price_of(0, 301), 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h14, price_of(0, 302), 20);
      add(0, 2, 0, Sell, ORD_LIMIT, 'h15, price_of(0, 302), 15);
      expect_true(last_md_item(0).qty == 35 && last_md_item(0).count == 2, "level of two orders");
      add(0, 1, 0, Sell, ORD_LIMIT, 'h16, price_of(0, 303), 30);
      add(1, 2, 0, Buy, ORD_LIMIT, 'h23, price_of(0, 302), 50);
      expect_kinds("limit over two levels", "AFFFFFF/TLTTLL");
      expect_qty("remainder", 5, 15, 5, 45);

      // sell limit over several bid levels
      add(0, 1, 0, Buy, ORD_LIMIT, 'h17, price_of(0, 250), 10);
      add(0, 2, 0, Buy, ORD_LIMIT, 'h18, price_of(0, 249), 10);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h19, price_of(0, 248), 10);
      add(1, 2, 0, Sell, ORD_LIMIT, 'h24, price_of(0, 249), 40);
      expect_kinds("sell limit over the bids, its own bid first", "AFFFFFF/TLTLTLL");
      add(0, 2, 0, Buy, ORD_LIMIT, 'h70, price_of(0, 249), 15);
      expect_kinds("buy taking the resting sell", "AFF/TL");
      cancel(0, 1, 0, Sell, 'h16);
      expect_kinds("cancel of the last ask", "X/L");
      cancel(0, 1, 0, Buy, 'h19);
      expect_kinds("cancel of the last bid", "X/L");

      // IOC
      add(0, 1, 0, Sell, ORD_LIMIT, 'h1A, price_of(0, 310), 30);
      add(0, 2, 0, Sell, ORD_LIMIT, 'h1B, price_of(0, 311), 30);
      add(1, 2, 0, Buy, ORD_IOC, 'h25, price_of(0, 310), 50);
      expect_kinds("IOC partly filled", "AFFC/TL");
      expect_cancelled("IOC remainder", RSN_IOC_REMAINDER, 20);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h71, price_of(0, 312), 10);
      add(1, 2, 0, Buy, ORD_IOC, 'h26, price_of(0, 320), 50);
      expect_kinds("IOC over levels", "AFFFFC/TLTL");
      add(1, 2, 0, Buy, ORD_IOC, 'h27, price_of(0, 200), 50);
      expect_kinds("IOC without a cross", "AC/");
      expect_cancelled("IOC without a cross", RSN_IOC_REMAINDER, 50);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h1C, price_of(0, 240), 25);
      add(1, 2, 0, Sell, ORD_IOC, 'h28, price_of(0, 240), 25);
      expect_kinds("IOC filled exactly", "AFF/TL");

      // FOK
      add(0, 1, 0, Sell, ORD_LIMIT, 'h1D, price_of(0, 330), 10);
      add(0, 2, 0, Sell, ORD_LIMIT, 'h1E, price_of(0, 331), 20);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h1F, price_of(0, 332), 30);
      add(1, 2, 0, Buy, ORD_FOK, 'h29, price_of(0, 332), 61);
      expect_kinds("FOK one short", "AC/");
      expect_cancelled("FOK kill", RSN_FOK_KILL, 61);
      add(1, 2, 0, Buy, ORD_FOK, 'h2A, price_of(0, 331), 40);
      expect_kinds("FOK with the deeper level out of its limit", "AC/");
      add(1, 2, 0, Buy, ORD_FOK, 'h2B, price_of(0, 332), 60);
      expect_kinds("FOK exactly filled over three levels", "AFFFFFF/TLTLTL");
      add(1, 2, 0, Buy, ORD_FOK, 'h2C, price_of(0, 400), 5);
      expect_kinds("FOK on an empty side", "AC/");
      add(0, 1, 0, Buy, ORD_LIMIT, 'h30, price_of(0, 230), 40);
      add(0, 2, 0, Buy, ORD_LIMIT, 'h31, price_of(0, 230), 40);
      add(1, 2, 0, Sell, ORD_FOK, 'h2D, price_of(0, 230), 50);
      expect_kinds("sell FOK over two orders", "AFFFF/TTL");

      // market
      add(0, 1, 0, Sell, ORD_LIMIT, 'h32, price_of(0, 340), 10);
      add(0, 2, 0, Sell, ORD_LIMIT, 'h33, price_of(0, 500), 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h34, price_of(0, 511), 10);
      add(1, 2, 0, Buy, ORD_MARKET, 'h2E, 0, 50);
      expect_kinds("market buy with a remainder", "AFFFFFFC/TLTLTL");
      expect_cancelled("market remainder", RSN_MARKET_REMAIN, 20);
      add(1, 2, 0, Sell, ORD_MARKET, 'h2F, -77, 20);
      expect_kinds("market sell partly taking a level", "AFF/TL");
      add(1, 2, 0, Buy, ORD_MARKET, 'h40, 32'h7FFF_FFFF, 5);
      expect_kinds("market into an empty side", "AC/");
      expect_cancelled("market on an empty side", RSN_MARKET_REMAIN, 5);

      // price before time, then time within a level
      add(0, 1, 0, Sell, ORD_LIMIT, 'h35, price_of(0, 360), 10);
      add(0, 2, 0, Sell, ORD_LIMIT, 'h36, price_of(0, 360), 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h37, price_of(0, 359), 10);
      add(1, 2, 0, Buy, ORD_LIMIT, 'h41, price_of(0, 360), 25);
      expect_kinds("price then time priority", "AFFFFFF/TLTTL");
      expect_true(last_rpt(2).coid == 'h37 && last_rpt(4).coid == 'h35 && last_rpt(6).coid == 'h36,
                  "fill order by price then time");

      // negative prices, tick 5, lot 10
      add(0, 1, 1, Buy, ORD_LIMIT, 'h50, price_of(1, 20), 100);
      add(0, 2, 1, Buy, ORD_LIMIT, 'h51, price_of(1, 21), 30);
      add(1, 2, 1, Sell, ORD_IOC, 'h52, price_of(1, 19), 200);
      expect_kinds("IOC over negative prices", "AFFFFC/TLTL");
      add(1, 2, 1, Sell, ORD_MARKET, 'h53, 0, 10);
      expect_kinds("market sell on an empty side", "AC/");

      // aggregates past 32 bits
      add(0, 1, 2, Sell, ORD_LIMIT, 'h60, price_of(2, 40), 32'hF000_0000);
      add(0, 2, 2, Sell, ORD_LIMIT, 'h61, price_of(2, 40), 32'hF000_0000);
      add(0, 1, 2, Sell, ORD_LIMIT, 'h62, price_of(2, 40), 32'hFFFF_FFFF);
      expect_true(last_md_item(0).qty == 64'h2_DFFF_FFFF, "48-bit level aggregate");
      add(1, 2, 2, Buy, ORD_LIMIT, 'h63, price_of(2, 40), 32'hFFFF_FFF0);
      expect_kinds("large fill", "AFFFF/TTL");
      add(1, 2, 2, Buy, ORD_MARKET, 'h64, 0, 32'hFFFF_FFFF);
      expect_kinds("large market buy", "AFFFF/TTL");
      check_state("order types");
    endtask

    // ---------------------------------------------------------------------------
    // ENGINE REJECTS
    // ---------------------------------------------------------------------------
    task test_rejects();
      start_instrument(0, make_cfg(5, 10, 1000, 512, 5000, 0, MRT_OFF));
      commit(1, make_cfg(1, 1, 0, 100, 100, 0, MRT_OFF), CMT_OK);
      open_session(2, 5);

      // closed session first, for every order message
      add(2, 6, 0, Buy, ORD_LIMIT, 'h1, 1000, 10);
      expect_reject("new of a closed session", RSN_SESSION_CLOSED);
      cancel(2, 6, 0, Buy, 'h1);
      expect_reject("cancel of a closed session", RSN_SESSION_CLOSED);
      replace(2, 6, 0, Buy, 'h1, 1000, 0);
      expect_reject("replace of a closed session before its bad quantity", RSN_SESSION_CLOSED);
      add(2, 6, 1, Buy, ORD_LIMIT, 'h1, 1000, 0);
      expect_reject("closed session before the state", RSN_SESSION_CLOSED);

      // state
      add(2, 5, 1, Buy, ORD_LIMIT, 'h2, 5, 0);
      expect_reject("new while halted before its zero quantity", RSN_STATE);
      replace(2, 5, 1, Buy, 'h2, 5, 10);
      expect_reject("replace while halted", RSN_STATE);
      add(2, 5, 2, Buy, ORD_LIMIT, 'h2, 5, 10);
      expect_reject("new on an instrument never committed", RSN_STATE);

      // quantity, band, tick, lot
      add(2, 5, 0, Buy, ORD_LIMIT, 'h3, 900, 0);
      expect_reject("zero quantity before the band", RSN_QTY_ZERO);
      expect_true(last_rpt(0).price == 900 && last_rpt(0).qty == 0 && last_rpt(0
                  ).leaves == 0 && last_rpt(0).coid == 'h3 && last_rpt(0).lane == 2 && last_rpt(0
                  ).session == 5 && last_rpt(0).ts == now_ts && last_rpt(0).event_seq == last_seq,
                  "reject echoes the message");
      add(2, 5, 0, Buy, ORD_LIMIT, 'h3, 900, 5010);
      expect_reject("quantity over the maximum before the band", RSN_QTY_MAX);
      add(2, 5, 0, Buy, ORD_MARKET, 'h3, 0, 5010);
      expect_reject("market quantity over the maximum", RSN_QTY_MAX);
      add(2, 5, 0, Buy, ORD_LIMIT, 'h3, 995, 15);
      expect_reject("price below the band before the lot", RSN_PRICE_BAND);
      add(2, 5, 0, Sell, ORD_LIMIT, 'h3, 1000 + 511 * 5 + 5, 10);
      expect_reject("price above the band", RSN_PRICE_BAND);
      add(2, 5, 0, Sell, ORD_LIMIT, 'h3, 1003, 15);
      expect_reject("price off the tick before the lot", RSN_TICK);
      add(2, 5, 0, Sell, ORD_LIMIT, 'h3, 1000 + 511 * 5, 15);
      expect_reject("quantity off the lot", RSN_LOT);
      add(2, 5, 0, Sell, ORD_MARKET, 'h3, 7, 15);
      expect_reject("market quantity off the lot", RSN_LOT);
      add(2, 5, 0, Sell, ORD_LIMIT, 'h3, 1000 + 511 * 5, 5000);
      expect_kinds("band edge and quantity maximum accepted", "A/L");
      add(2, 5, 0, Buy, ORD_MARKET, 'h4, -123456, 10);
      expect_kinds("market price outside the band is not checked", "AFF/TL");

      // IDs
      add(2, 5, 0, Buy, ORD_LIMIT, 'h5, 1000, 10);
      add(2, 5, 0, Sell, ORD_LIMIT, 'h5, 1500, 10);
      expect_reject("duplicate ID of a resting order", RSN_DUPLICATE_ID);
      add(2, 5, 0, Buy, ORD_IOC, 'h5, 1000, 10);
      expect_reject("duplicate ID of an IOC", RSN_DUPLICATE_ID);
      open_session(3, 5);
      add(3, 5, 0, Buy, ORD_LIMIT, 'h5, 1000, 10);
      expect_kinds("same ID on another lane", "A/L");
      open_session(2, 7);
      add(2, 7, 0, Buy, ORD_LIMIT, 'h5, 1000, 10);
      expect_kinds("same ID in another session", "A/L");
      add(2, 5, 0, Buy, ORD_MARKET, 'h4, 0, 10);
      expect_kinds("ID of a filled order used again", "AFF/TL");
      cancel(2, 5, 0, Buy, 'h77);
      expect_reject("cancel of an unknown ID", RSN_UNKNOWN_ID);
      replace(2, 5, 0, Buy, 'h77, 1000, 10);
      expect_reject("replace of an unknown ID", RSN_UNKNOWN_ID);
      replace(2, 5, 0, Buy, 'h77, 1001, 10);
      expect_reject("replace of an unknown ID with a bad tick", RSN_TICK);
      replace(2, 5, 0, Buy, 'h5, 1000, 0);
      expect_reject("replace to zero", RSN_QTY_ZERO);
      replace(2, 5, 0, Buy, 'h5, 1000, 5005);
      expect_reject("replace over the maximum", RSN_QTY_MAX);
      replace(2, 5, 0, Buy, 'h5, 990, 10);
      expect_reject("replace below the band", RSN_PRICE_BAND);
      replace(2, 5, 0, Buy, 'h5, 1000, 11);
      expect_reject("replace off the lot", RSN_LOT);
      cancel(2, 5, 0, Sell, 'h5);
      expect_reject("cancel on the wrong side", RSN_MISMATCH);
      cancel(2, 5, 1, Buy, 'h5);
      expect_reject("cancel on the wrong instrument", RSN_MISMATCH);
      replace(2, 5, 0, Sell, 'h5, 1000, 20);
      expect_reject("replace on the wrong side", RSN_MISMATCH);
      cancel(2, 5, 0, Buy, 'h5);
      expect_kinds("cancel", "X/L");
      cancel(2, 5, 0, Buy, 'h5);
      expect_reject("second cancel", RSN_UNKNOWN_ID);
      add(2, 5, 0, Sell, ORD_LIMIT, 'h6, 1005, 20);
      add(3, 5, 0, Buy, ORD_LIMIT, 'h8, 1005, 20);
      cancel(2, 5, 0, Sell, 'h6);
      expect_reject("cancel after the last fill", RSN_UNKNOWN_ID);

      // a time event gives nothing
      time_event(now_ts + 50_000);
      expect_kinds("time event", "/");

      // halted instrument: cancels pass, session close keeps the orders
      add(2, 5, 0, Buy, ORD_LIMIT, 'h9, 1010, 10);
      add(2, 5, 0, Buy, ORD_LIMIT, 'hA, 1010, 10);
      set_state(0, TS_HALTED);
      expect_kinds("halt", "M/S");
      cancel(2, 5, 0, Buy, 'h9);
      expect_kinds("cancel while halted", "X/L");
      add(2, 5, 0, Buy, ORD_LIMIT, 'hB, 1010, 10);
      expect_reject("new while halted", RSN_STATE);
      set_state(0, TS_CONTINUOUS);
      close_session(2, 5);
      cancel(2, 5, 0, Buy, 'hA);
      expect_reject("cancel after the session closed", RSN_SESSION_CLOSED);
      open_session(2, 5);
      cancel(2, 5, 0, Buy, 'hA);
      expect_kinds("cancel after the session opened again", "X/L");
      check_state("rejects");
    endtask

    // ---------------------------------------------------------------------------
    // ADMIN COMMANDS
    // ---------------------------------------------------------------------------
    task test_admin();
      instr_cfg_t cfg;

      // state
      set_state(0, TS_CONTINUOUS);
      expect_status("continuous with no live tick", CMT_BAD_TICK);
      expect_true(last_rpt(0).aux == {8'(CMT_BAD_TICK), 4'b0, 4'(ADM_STATE), 16'(admin_tag - 1)},
                  "admin report aux");
      set_state(0, TS_HALTED);
      expect_kinds("halt of a halted instrument", "M/S");
      set_state(NumInstruments, TS_HALTED);
      expect_status("state of an instrument out of range", CMT_BAD_INSTRUMENT);
      set_state(255, TS_CONTINUOUS);
      expect_status("state of instrument 255", CMT_BAD_INSTRUMENT);

      // commit checks in order
      commit(NumInstruments, plain_cfg(), CMT_BAD_INSTRUMENT);
      cfg = plain_cfg();
      cfg.tick = 0;
      cfg.lot = 0;
      commit(0, cfg, CMT_BAD_TICK);
      cfg = plain_cfg();
      cfg.lot = 0;
      cfg.band_high = cfg.band_low - 1;
      commit(0, cfg, CMT_BAD_LOT);
      cfg = plain_cfg();
      cfg.band_high = cfg.band_low - 1;
      commit(0, cfg, CMT_BAD_BAND);
      cfg = make_cfg(4, 1, -100, 10, 100, 0, MRT_OFF);
      cfg.band_high = cfg.band_high + 2;
      commit(0, cfg, CMT_BAD_BAND);
      cfg = make_cfg(3, 1, -100, 513, 100, 0, MRT_OFF);
      commit(0, cfg, CMT_BAND_TOO_WIDE);
      cfg = make_cfg(3, 1, -100, 512, 100, 15 * 1024 + 1, MRT_REJECT);
      commit(0, cfg, CMT_DWELL_TOO_LONG);
      cfg.dwell = 15 * 1024;
      commit(0, cfg, CMT_OK);
      set_state(0, trading_state_e'(3));
      expect_status("state 3", CMT_BAD_STATE);
      set_state(0, TS_AUCTION);
      expect_kinds("call auction", "M/S");
      set_state(0, TS_CONTINUOUS);
      expect_kinds("continuous", "M/S");
      commit(0, cfg, CMT_NOT_HALTED);
      cfg = make_cfg(1, 1, 0, 512, 1000, 0, MRT_OFF);
      commit(1, cfg, CMT_OK);
      set_state(1, TS_CONTINUOUS);
      set_state(NumInstruments - 1, TS_CONTINUOUS);
      expect_status("continuous on the last instrument with no tick", CMT_BAD_TICK);

      // settings that need an empty book
      open_session(4, 9);
      add(4, 9, 1, Buy, ORD_LIMIT, 'h1, 100, 10);
      set_state(1, TS_HALTED);
      cfg.max_qty = 2000;
      commit(1, cfg, CMT_OK);
      add(4, 9, 1, Buy, ORD_LIMIT, 'h2, 100, 1500);
      expect_reject("new while halted after a commit", RSN_STATE);
      cfg.tick = 2;
      cfg.band_high = 1022;
      commit(1, cfg, CMT_BOOK_NOT_EMPTY);
      cfg = make_cfg(1, 1, 0, 512, 2000, 0, MRT_OFF);
      cfg.band_high = 510;
      commit(1, cfg, CMT_BOOK_NOT_EMPTY);
      cfg = make_cfg(1, 1, 1, 512, 2000, 0, MRT_OFF);
      commit(1, cfg, CMT_BOOK_NOT_EMPTY);
      cfg = make_cfg(1, 5, 0, 512, 2000, 800, MRT_REJECT);
      commit(1, cfg, CMT_OK);
      set_state(1, TS_CONTINUOUS);
      add(4, 9, 1, Buy, ORD_LIMIT, 'h2, 100, 1500);
      expect_kinds("new under the committed maximum", "A/L");
      add(4, 9, 1, Buy, ORD_LIMIT, 'h3, 100, 12);
      expect_reject("lot of the new commit", RSN_LOT);

      // bucket shift
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 5);
      expect_status("bucket shift 5", CMT_BAD_SHIFT);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 21);
      expect_status("bucket shift 21", CMT_BAD_SHIFT);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 11);
      expect_status("bucket shift with orders resting", CMT_BOOK_NOT_EMPTY);
      at(now_ts + 1000);
      cancel(4, 9, 1, Buy, 'h1);
      expect_kinds("cancel after the dwell", "X/L");
      cancel(4, 9, 1, Buy, 'h2);
      expect_kinds("cancel after the dwell", "X/L");
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 9);
      expect_status("bucket shift under a dwell of 15 buckets", CMT_DWELL_TOO_LONG);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 20);
      expect_status("bucket shift 20", CMT_OK);
      set_state(0, TS_HALTED);
      cfg = make_cfg(3, 1, -100, 512, 100, 15 << 20, MRT_REJECT);
      commit(0, cfg, CMT_OK);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 6);
      expect_status("bucket shift 6 under a long dwell", CMT_DWELL_TOO_LONG);
      cfg.dwell = 15 << 6;
      commit(0, cfg, CMT_OK);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 6);
      expect_status("bucket shift 6", CMT_OK);
      cfg.dwell = (15 << 6) + 1;
      commit(0, cfg, CMT_DWELL_TOO_LONG);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 10);
      expect_status("bucket shift 10", CMT_OK);
      check_state("admin statuses");

      // add then halt and a tick commit back to back, once free running and once under backpressure
      for (int round = 0; round < 2; round++) begin
        int instrument = 2 + round;
        drain();
        gap_percent = 0;
        ready_percent = (round == 0) ? 100 : 5;
        cfg = plain_cfg();
        write_shadow(instrument, cfg);
        admin(ADM_COMMIT, instrument, TS_HALTED, 0, 0, 0);
        set_state(instrument, TS_CONTINUOUS);
        add(4, 9, instrument, Sell, ORD_LIMIT, 'h100 + round, 1200, 10);
        set_state(instrument, TS_HALTED);
        admin(ADM_COMMIT, instrument, TS_HALTED, 0, 0, 0);
        expect_status("commit of the same tick right behind an add and a halt", CMT_OK);
        set_state(instrument, TS_CONTINUOUS);
        drain();
        cfg.tick = 2;
        cfg.band_high = cfg.band_low + 2 * 300;
        write_shadow(instrument, cfg);
        add(4, 9, instrument, Sell, ORD_LIMIT, 'h110 + round, 1201, 10);
        set_state(instrument, TS_HALTED);
        admin(ADM_COMMIT, instrument, TS_HALTED, 0, 0, 0);
        expect_status("tick commit right behind an add and a halt", CMT_BOOK_NOT_EMPTY);
        cancel(4, 9, instrument, Sell, 'h100 + round);
        cancel(4, 9, instrument, Sell, 'h110 + round);
        admin(ADM_COMMIT, instrument, TS_HALTED, 0, 0, 0);
        expect_status("tick commit right behind the last cancel", CMT_OK);
        set_state(instrument, TS_CONTINUOUS);
        add(4, 9, instrument, Sell, ORD_LIMIT, 'h120 + round, 1201, 10);
        expect_reject("price of the old tick right behind the commit", RSN_TICK);
        add(4, 9, instrument, Sell, ORD_LIMIT, 'h120 + round, 1202, 10);
        expect_kinds("price of the new tick", "A/L");
        add(4, 9, instrument, Buy, ORD_LIMIT, 'h130 + round, 1202, 10);
        expect_kinds("fill at the new tick", "AFF/TL");
        set_state(instrument, TS_HALTED);
        cancel(4, 9, instrument, Buy, 'h130 + round);
        expect_reject("cancel after its order filled", RSN_UNKNOWN_ID);
      end
      ready_percent = 70;
      check_state("admin back to back");
    endtask

    // ---------------------------------------------------------------------------
    // REPLACE
    // ---------------------------------------------------------------------------
    task test_replace();
      start_instrument(0, plain_cfg());
      open_session(0, 1);
      open_session(0, 2);
      open_session(1, 1);

      // below or at the filled quantity
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC1, price_of(0, 300), 100);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD1, price_of(0, 300), 30);
      replace(0, 1, 0, Sell, 'hC1, price_of(0, 300), 20);
      expect_kinds("replace below the filled quantity", "C/L");
      expect_cancelled("replace below the filled quantity", RSN_REPLACE_FILLED, 70);
      cancel(0, 1, 0, Sell, 'hC1);
      expect_reject("cancel after the replace cancelled it", RSN_UNKNOWN_ID);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC2, price_of(0, 300), 100);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD2, price_of(0, 300), 40);
      replace(0, 1, 0, Sell, 'hC2, price_of(0, 310), 40);
      expect_cancelled("replace to the filled quantity at a new price", RSN_REPLACE_FILLED, 60);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC2, price_of(0, 300), 10);
      expect_kinds("ID of a replace-cancelled order used again", "A/L");
      cancel(0, 1, 0, Sell, 'hC2);

      // same price and less quantity keeps the place
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC3, price_of(0, 301), 50);
      add(0, 2, 0, Sell, ORD_LIMIT, 'hE1, price_of(0, 301), 50);
      replace(0, 1, 0, Sell, 'hC3, price_of(0, 301), 30);
      expect_kinds("replace keeping priority", "R/L");
      expect_qty("replace keeping priority", 0, 30, 30, 0);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD3, price_of(0, 301), 40);
      expect_true(last_rpt(2).coid == 'hC3 && last_rpt(2).qty == 30, "kept place fills first");
      cancel(0, 2, 0, Sell, 'hE1);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC4, price_of(0, 302), 50);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD4, price_of(0, 302), 10);
      add(0, 2, 0, Sell, ORD_LIMIT, 'hE2, price_of(0, 302), 50);
      replace(0, 1, 0, Sell, 'hC4, price_of(0, 302), 30);
      expect_qty("partly filled replace keeping priority", 0, 30, 20, 10);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD5, price_of(0, 302), 25);
      expect_true(last_rpt(2).coid == 'hC4 && last_rpt(2).qty == 20 && last_rpt(4).coid == 'hE2,
                  "partly filled order keeps its place");
      cancel(0, 2, 0, Sell, 'hE2);

      // same price, more or equal quantity loses the place
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC5, price_of(0, 303), 50);
      add(0, 2, 0, Sell, ORD_LIMIT, 'hE3, price_of(0, 303), 50);
      replace(0, 1, 0, Sell, 'hC5, price_of(0, 303), 60);
      expect_kinds("replace raising the quantity", "R/L");
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD6, price_of(0, 303), 55);
      expect_true(last_rpt(2).coid == 'hE3 && last_rpt(4).coid == 'hC5, "raised order goes behind");
      cancel(0, 1, 0, Sell, 'hC5);
      add(0, 2, 0, Sell, ORD_LIMIT, 'hE4, price_of(0, 304), 50);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC6, price_of(0, 304), 50);
      replace(0, 2, 0, Sell, 'hE4, price_of(0, 304), 50);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD7, price_of(0, 304), 10);
      expect_true(last_rpt(2).coid == 'hC6, "replace to the same quantity goes behind");

      // price change moves the order
      add(0, 2, 0, Sell, ORD_LIMIT, 'hE5, price_of(0, 306), 50);
      replace(0, 1, 0, Sell, 'hC6, price_of(0, 306), 45);
      expect_kinds("replace to another price", "R/LL");
      expect_true(last_md_item(0).price == price_of(0, 304) && last_md_item(1).price == price_of(
                  0, 306), "old level then new level");
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD8, price_of(0, 306), 60);
      expect_true(last_rpt(2).coid == 'hE4, "level 304 first");

      // replace that trades as a limit order
      add(0, 1, 0, Buy, ORD_LIMIT, 'hC7, price_of(0, 200), 40);
      replace(0, 1, 0, Buy, 'hC7, price_of(0, 306), 200);
      expect_kinds("replace crossing and resting", "RFFFF/TTLLL");
      replace(0, 1, 0, Buy, 'hC7, price_of(0, 306), 100);
      expect_kinds("replace below the leaves after fills", "R/L");
      add(0, 2, 0, Sell, ORD_LIMIT, 'hE6, price_of(0, 320), 500);
      replace(0, 1, 0, Buy, 'hC7, price_of(0, 320), 130);
      expect_kinds("replace moving across the spread and filling", "RFF/TLL");
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC8, price_of(0, 400), 30);
      add(0, 2, 0, Buy, ORD_LIMIT, 'hE7, price_of(0, 250), 20);
      replace(0, 1, 0, Sell, 'hC8, price_of(0, 250), 20);
      expect_kinds("sell replace filled completely on entry", "RFF/TLL");
      cancel(0, 1, 0, Sell, 'hC8);
      expect_reject("cancel of a replace filled on entry", RSN_UNKNOWN_ID);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC8, price_of(0, 400), 30);
      expect_kinds("ID of a replace filled on entry used again", "A/L");

      // validation of replace
      set_state(0, TS_HALTED);
      replace(0, 1, 0, Sell, 'hC8, price_of(0, 401), 30);
      expect_reject("replace while halted", RSN_STATE);
      set_state(0, TS_CONTINUOUS);
      replace(0, 1, 0, Sell, 'hC8, price_of(0, 511) + 1, 30);
      expect_reject("replace out of the band", RSN_PRICE_BAND);
      replace(0, 1, 0, Buy, 'hC8, price_of(0, 401), 30);
      expect_reject("replace on the wrong side", RSN_MISMATCH);
      replace(0, 1, 0, Sell, 'hC8, price_of(0, 401), 31);
      expect_kinds("replace", "R/LL");
      add(0, 1, 0, Sell, ORD_LIMIT, 'hC9, price_of(0, 310), 50);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD9, price_of(0, 310), 20);
      cancel(0, 1, 0, Sell, 'hC9);
      expect_qty("cancel of a partly filled order", 0, 30, 0, 20);
      check_state("replace");
    endtask

    // ---------------------------------------------------------------------------
    // MINIMUM RESTING TIME
    // ---------------------------------------------------------------------------
    task test_dwell();
      longint unsigned t;
      start_instrument(2, make_cfg(1, 1, 0, 512, 1000, 1536, MRT_REJECT));
      start_instrument(0, make_cfg(1, 1, 0, 512, 1000, 3000, MRT_REJECT));
      start_instrument(1, plain_cfg());
      start_instrument(3, make_cfg(1, 1, 0, 512, 1000, 15 * 1024, MRT_REJECT));
      start_instrument(4, make_cfg(1, 1, 0, 512, 1000, 1, MRT_REJECT));
      open_session(0, 1);
      open_session(1, 1);

      // 1,536 ns dwell, entry at 2,047 ns: a bit for that bucket must not clear at 3,072 ns
      at(2047);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h1, 100, 10);
      at(3072);
      cancel(0, 1, 2, Buy, 'h1);
      expect_reject("cancel 1,025 ns after entry under a 1,536 ns dwell", RSN_MRT);
      at(3582);
      cancel(0, 1, 2, Buy, 'h1);
      expect_reject("cancel one ns before the dwell", RSN_MRT);
      at(3583);
      cancel(0, 1, 2, Buy, 'h1);
      expect_kinds("cancel at exactly the dwell", "X/L");

      // cancel and replace at the dwell and one ns before
      t = 10_000;
      at(t);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h2, 300, 50);
      at(t + 2999);
      cancel(0, 1, 0, Sell, 'h2);
      expect_reject("cancel one ns before the dwell", RSN_MRT);
      at(t + 3000);
      cancel(0, 1, 0, Sell, 'h2);
      expect_kinds("cancel at exactly the dwell", "X/L");
      t = 20_000;
      at(t);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h3, 300, 50);
      at(t + 2999);
      replace(0, 1, 0, Sell, 'h3, 300, 40);
      expect_reject("replace one ns before the dwell", RSN_MRT);
      at(t + 3000);
      replace(0, 1, 0, Sell, 'h3, 300, 40);
      expect_kinds("replace at exactly the dwell", "R/L");
      at(t + 3001);
      replace(0, 1, 0, Sell, 'h3, 300, 30);
      expect_kinds("replace keeping the entry time", "R/L");
      at(t + 3002);
      replace(0, 1, 0, Sell, 'h3, 301, 30);
      expect_kinds("replace moving the order", "R/LL");
      at(t + 3002 + 2999);
      cancel(0, 1, 0, Sell, 'h3);
      expect_reject("cancel one ns before the dwell from the moving replace", RSN_MRT);
      at(t + 3002 + 3000);
      cancel(0, 1, 0, Sell, 'h3);
      expect_kinds("cancel at the dwell from the moving replace", "X/L");

      // orders of different ages on one level
      t = 30_000;
      at(t);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h4, 200, 10);
      at(t + 2000);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h5, 200, 10);
      at(t + 3000);
      cancel(0, 1, 0, Buy, 'h4);
      expect_kinds("old order on a level with a young one", "X/L");
      at(t + 3001);
      cancel(0, 1, 0, Buy, 'h5);
      expect_reject("young order", RSN_MRT);
      at(t + 4999);
      cancel(0, 1, 0, Buy, 'h5);
      expect_reject("young order one ns before", RSN_MRT);
      at(t + 5000);
      cancel(0, 1, 0, Buy, 'h5);
      expect_kinds("young order at the dwell", "X/L");

      // fills are never blocked
      t = 40_000;
      at(t);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h6, 320, 50);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h7, 320, 20);
      expect_kinds("fill of a young order", "AFF/TL");
      at(t + 100);
      cancel(0, 1, 0, Sell, 'h6);
      expect_reject("cancel of a young partly filled order", RSN_MRT);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h8, 320, 30);
      expect_kinds("young order filled completely", "AFF/TL");
      at(t + 3000);
      cancel(0, 1, 0, Sell, 'h6);
      expect_reject("cancel after the last fill", RSN_UNKNOWN_ID);

      // no dwell check when off, longest dwell, one ns dwell
      add(0, 1, 1, Buy, ORD_LIMIT, 'h9, 1100, 10);
      cancel(0, 1, 1, Buy, 'h9);
      expect_kinds("cancel with MRT off", "X/L");
      t = 100_000;
      at(t);
      add(0, 1, 3, Buy, ORD_LIMIT, 'hA, 100, 10);
      at(t + 15 * 1024 - 1);
      cancel(0, 1, 3, Buy, 'hA);
      expect_reject("cancel one ns before the longest dwell", RSN_MRT);
      at(t + 15 * 1024);
      cancel(0, 1, 3, Buy, 'hA);
      expect_kinds("cancel at the longest dwell", "X/L");
      add(0, 1, 4, Buy, ORD_LIMIT, 'hB, 100, 10);
      cancel(0, 1, 4, Buy, 'hB);
      expect_kinds("cancel at a one ns dwell", "X/L");

      // a dwell raised by commit applies to resting orders
      t = 200_000;
      at(t);
      add(0, 1, 4, Buy, ORD_LIMIT, 'hC, 100, 10);
      set_state(4, TS_HALTED);
      commit(4, make_cfg(1, 1, 0, 512, 1000, 5000, MRT_REJECT), CMT_OK);
      set_state(4, TS_CONTINUOUS);
      at(t + 4999);
      cancel(0, 1, 4, Buy, 'hC);
      expect_reject("cancel under a raised dwell", RSN_MRT);
      at(t + 5000);
      cancel(0, 1, 4, Buy, 'hC);
      expect_kinds("cancel at the raised dwell", "X/L");
      check_state("dwell");
    endtask

    // ---------------------------------------------------------------------------
    // BUCKET STAMP WRAP
    // ---------------------------------------------------------------------------
    // The level stamps hold 16 bits of the bucket number, so they wrap every 2^16 buckets.
    task wrap_cases(int shift, int unsigned dwell_short, int unsigned dwell_long);
      longint unsigned wrap = longint'(1) << (shift + BucketStampWidth);
      longint unsigned base = (now_ts / wrap + 1) * wrap;
      string tag = $sformatf("shift %0d", shift);

      // entry before the wrap, cancels after it
      at(base - 300);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h1, 100, 10);
      time_event(base + 1);
      at(base - 300 + dwell_short - 1);
      cancel(0, 1, 0, Buy, 'h1);
      expect_reject({tag, ": across the wrap one ns before the dwell"}, RSN_MRT);
      at(base - 300 + dwell_short);
      cancel(0, 1, 0, Buy, 'h1);
      expect_kinds({tag, ": across the wrap at the dwell"}, "X/L");

      // entry right after the wrap
      at(base + dwell_short + 10);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h2, 100, 10);
      at(now_ts + dwell_short - 1);
      cancel(0, 1, 0, Buy, 'h2);
      expect_reject({tag, ": entry after the wrap, one ns before"}, RSN_MRT);
      at(now_ts + 1);
      cancel(0, 1, 0, Buy, 'h2);
      expect_kinds({tag, ": entry after the wrap, at the dwell"}, "X/L");

      // an old order and a young one on one level across the wrap
      at(2 * base - dwell_long + 100);
      add(0, 1, 1, Sell, ORD_LIMIT, 'h3, 300, 10);
      at(2 * base + 50);
      add(0, 1, 1, Sell, ORD_LIMIT, 'h4, 300, 10);
      at(2 * base + 100);
      cancel(0, 1, 1, Sell, 'h3);
      expect_kinds({tag, ": old order across the wrap"}, "X/L");
      cancel(0, 1, 1, Sell, 'h4);
      expect_reject({tag, ": young order after the wrap"}, RSN_MRT);
      at(2 * base + 50 + dwell_long);
      cancel(0, 1, 1, Sell, 'h4);
      expect_kinds({tag, ": young order at the dwell"}, "X/L");

      // a stamp that comes round to the same value a whole wrap later
      at(3 * base + 200);
      add(0, 1, 1, Buy, ORD_LIMIT, 'h5, 200, 10);
      time_event(3 * base + 200 + wrap / 2);
      at(3 * base + 200 + wrap + 10);
      cancel(0, 1, 1, Buy, 'h5);
      expect_kinds({tag, ": cancel one whole wrap later"}, "X/L");
      at(now_ts + 1);
      add(0, 1, 1, Buy, ORD_LIMIT, 'h6, 200, 10);
      add(0, 1, 1, Buy, ORD_LIMIT, 'h7, 200, 10);
      at(now_ts + 2 * wrap);
      cancel(0, 1, 1, Buy, 'h6);
      expect_kinds({tag, ": cancel two wraps later"}, "X/L");
      at(now_ts + wrap + 1);
      add(0, 1, 1, Buy, ORD_LIMIT, 'h8, 200, 10);
      cancel(0, 1, 1, Buy, 'h8);
      expect_reject({tag, ": young order beside an old one, same stamp"}, RSN_MRT);
      cancel(0, 1, 1, Buy, 'h7);
      expect_kinds({tag, ": old order beside a young one, same stamp"}, "X/L");
      at(now_ts + dwell_long);
      cancel(0, 1, 1, Buy, 'h8);
      expect_kinds({tag, ": young order at the dwell, same stamp"}, "X/L");
    endtask

    task test_wrap();
      instr_cfg_t cfg_short = make_cfg(1, 1, 0, 512, 1000, 1000, MRT_REJECT);
      instr_cfg_t cfg_long = make_cfg(1, 1, 0, 512, 1000, 15000, MRT_REJECT);
      start_instrument(0, cfg_short);
      start_instrument(1, cfg_long);
      open_session(0, 1);
      wrap_cases(10, 1000, 15000);
      check_state("wrap at shift 10");

      // a long dwell stops the shift, then shift 6
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 6);
      expect_status("shift 6 under a 15,000 ns dwell", CMT_DWELL_TOO_LONG);
      set_state(0, TS_HALTED);
      set_state(1, TS_HALTED);
      cfg_short.dwell = 900;
      cfg_long.dwell  = 15 << 6;
      commit(0, cfg_short, CMT_OK);
      commit(1, cfg_long, CMT_OK);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 6);
      expect_status("shift 6", CMT_OK);
      set_state(0, TS_CONTINUOUS);
      set_state(1, TS_CONTINUOUS);
      wrap_cases(6, 900, 15 << 6);
      check_state("wrap at shift 6");

      // shift 20
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 20);
      expect_status("shift 20", CMT_OK);
      set_state(0, TS_HALTED);
      set_state(1, TS_HALTED);
      cfg_short.dwell = 3 << 20;
      cfg_long.dwell  = 15 << 20;
      commit(0, cfg_short, CMT_OK);
      commit(1, cfg_long, CMT_OK);
      set_state(0, TS_CONTINUOUS);
      set_state(1, TS_CONTINUOUS);
      wrap_cases(20, 3 << 20, 15 << 20);
      check_state("wrap at shift 20");
    endtask

    // ---------------------------------------------------------------------------
    // FULL HASH SET
    // ---------------------------------------------------------------------------
    task test_dirfull();
      int set0 = 1234 % DirSetsPerBank;
      int set1 = 4321 % DirSetsPerBank;
      longint unsigned key_a[12];
      longint unsigned key_b[4];
      start_instrument(0, plain_cfg());
      open_session(2, 3);
      open_session(5, 1);
      open_session(6, 0);
      foreach (key_a[k]) key_a[k] = coid_for_sets(2, 3, set0, set1, k + 1);
      foreach (key_b[k]) key_b[k] = coid_for_sets(5, 1, set0, set1, k + 1);
      foreach (key_a[k]) begin
        dir_key_t key = dir_key(3'd2, session_t'(3), key_a[k]);
        expect_true(dir_hash(key, DirHashPoly0) == dir_set_t'(set0) && dir_hash(key, DirHashPoly1
                    ) == dir_set_t'(set1), "built key lands in the chosen sets");
      end

      // both sets, then the lane's overflow entry, then full
      for (int k = 0; k < 8; k++) begin
        add(2, 3, 0, Sell, ORD_LIMIT, key_a[k], price_of(0, 300 + k), 10);
        expect_kinds("order into the shared sets", "A/L");
      end
      expect_true(model.ways_used(0, set0) == 4 && model.ways_used(1, set1) == 4, "both sets full");
      add(2, 3, 0, Sell, ORD_LIMIT, key_a[8], price_of(0, 320), 10);
      expect_kinds("order into the lane's overflow entry", "A/L");
      expect_true(model.cam_used[2], "overflow entry of lane 2 used");
      add(2, 3, 0, Sell, ORD_LIMIT, key_a[9], price_of(0, 321), 10);
      expect_reject("both sets and the overflow entry full", RSN_DIRECTORY_FULL);
      // Every resident shares both sets with the add, so each one's other set is full too.
      expect_true(model.dir_probes == 2 && model.dir_moves == 0, "no relocation target free");
      add(2, 3, 0, Buy, ORD_IOC, key_a[9], price_of(0, 100), 10);
      expect_reject("IOC into a full directory place", RSN_DIRECTORY_FULL);
      add(2, 3, 0, Sell, ORD_LIMIT, key_a[8], price_of(0, 321), 10);
      expect_reject("duplicate of the overflow entry", RSN_DUPLICATE_ID);
      add(2, 3, 0, Sell, ORD_LIMIT, key_a[3], price_of(0, 321), 10);
      expect_reject("duplicate of a way", RSN_DUPLICATE_ID);
      check_state("lane 2 overflow entry in use");

      // a second lane uses its own overflow entry
      add(5, 1, 0, Sell, ORD_LIMIT, key_b[0], price_of(0, 330), 10);
      expect_kinds("second lane into its overflow entry", "A/L");
      add(5, 1, 0, Sell, ORD_LIMIT, key_b[1], price_of(0, 331), 10);
      expect_reject("second lane full", RSN_DIRECTORY_FULL);
      check_state("lanes 2 and 5 overflow entries in use");

      // the overflow entry is found by cancel and replace and freed by them
      replace(2, 3, 0, Sell, key_a[8], price_of(0, 322), 20);
      expect_kinds("replace of the overflow order", "R/LL");
      cancel(2, 3, 0, Sell, key_a[8]);
      expect_kinds("cancel of the overflow order", "X/L");
      add(2, 3, 0, Sell, ORD_LIMIT, key_a[9], price_of(0, 290), 10);
      expect_kinds("overflow entry taken again", "A/L");
      add(6, 0, 0, Buy, ORD_LIMIT, 'h99, price_of(0, 290), 10);
      expect_kinds("fill of the overflow order", "AFF/TL");
      check_state("overflow entry freed by a fill");
      add(2, 3, 0, Sell, ORD_LIMIT, key_a[10], price_of(0, 324), 10);
      expect_kinds("overflow entry after the fill", "A/L");
      add(2, 3, 0, Buy, ORD_LIMIT, key_a[11], price_of(0, 100), 10);
      expect_reject("full again", RSN_DIRECTORY_FULL);
      add(6, 0, 0, Buy, ORD_LIMIT, 'h9A, price_of(0, 400), 10);
      expect_kinds("fill of the best way order", "AFF/TL");
      add(5, 1, 0, Sell, ORD_LIMIT, key_b[1], price_of(0, 332), 10);
      expect_kinds("second lane into the way a fill freed", "A/L");
      add(5, 1, 0, Sell, ORD_LIMIT, key_b[2], price_of(0, 333), 10);
      expect_reject("second lane full again", RSN_DIRECTORY_FULL);
      add(6, 0, 0, Buy, ORD_LIMIT, 'h9B, price_of(0, 200), 10);
      replace(2, 3, 0, Sell, key_a[10], price_of(0, 200), 10);
      expect_kinds("overflow order replaced to cross", "RFF/TLL");
      add(2, 3, 0, Sell, ORD_LIMIT, key_a[11], price_of(0, 340), 10);
      expect_kinds("overflow entry freed by a replace that filled", "A/L");
      check_state("full hash set");
    endtask

    // ---------------------------------------------------------------------------
    // DIRECTORY CAPACITY (DR-2) AND STORE FULL
    // ---------------------------------------------------------------------------
    // an order of a random lane, session, instrument and side with a new random ID
    function order_ref_t fresh_ref();
      order_ref_t r;
      r.lane = $urandom_range(NumLanes - 1);
      r.session = $urandom_range(3) * 300 + r.lane;
      r.instrument = $urandom_range(NumInstruments - 1);
      r.side = $urandom_range(1);
      do r.coid = {$urandom, $urandom}; while (model.dir_find(r.lane, r.session, r.coid) != null);
      return r;
    endfunction

    task test_capacity();
      order_ref_t orders[$];
      int cam_peak = 0;

      for (int i = 0; i < NumInstruments; i++)
        start_instrument(i, make_cfg(1, 1, 0, 512, 1000, 0, MRT_OFF));
      for (int l = 0; l < NumLanes; l++) for (int s = 0; s < 4; s++) open_session(l, s * 300 + l);
      drain();

      for (int n = 0; n < NumOrders; n++) begin
        order_ref_t r = fresh_ref();
        int used = 0;
        add(r.lane, r.session, r.instrument, r.side, ORD_LIMIT, r.coid,
            (r.side == Buy) ? $urandom_range(255) : $urandom_range(511, 256), $urandom_range(100, 1
            ));
        expect_kinds($sformatf("random add %0d", n), "A/L");
        orders.push_back(r);
        foreach (model.cam_used[l]) used += model.cam_used[l];
        if (used > cam_peak) cam_peak = used;
        if (n % 4096 == 4095) begin
          while (ev_queue.size() >= 256) @(posedge vif.clk);
          $display("%0d adds sent, %0d overflow entries used in the model at most", n + 1,
                   cam_peak);
        end
      end
      expect_true(model.orders.num() == NumOrders, "store full in the model");
      check_state("store full");

      add(0, 0, 0, Buy, ORD_LIMIT, 'h1234, 10, 10);
      expect_reject("add with every handle in use", RSN_STORE_FULL);
      add(0, 0, 0, Buy, ORD_IOC, 'h1235, 10, 10);
      expect_reject("IOC with every handle in use", RSN_STORE_FULL);
      add(orders[0].lane, orders[0].session, 0, Buy, ORD_LIMIT, orders[0].coid, 10, 10);
      expect_reject("duplicate ID with every handle in use", RSN_DUPLICATE_ID);

      // free some handles, use them again
      for (int n = 0; n < 300; n++) begin
        int pick = $urandom_range(orders.size() - 1);
        order_ref_t r = orders[pick];
        orders.delete(pick);
        cancel(r.lane, r.session, r.instrument, r.side, r.coid);
        expect_kinds("cancel in a full store", "X/L");
      end
      for (int n = 0; n < 300; n++) begin
        order_ref_t r = fresh_ref();
        add(r.lane, r.session, r.instrument, r.side, ORD_LIMIT, r.coid,
            (r.side == Buy) ? $urandom_range(255) : $urandom_range(511, 256), 10);
        expect_kinds("add into freed handles", "A/L");
      end
      add(1, 301, 5, Sell, ORD_LIMIT, 'h5678, 300, 10);
      expect_reject("store full again", RSN_STORE_FULL);
      $display("directory: no DIRECTORY_FULL in %0d adds, at most %0d overflow entries in use",
               NumOrders + 300, cam_peak);
      expect_true(!model.reason_count.exists(RSN_DIRECTORY_FULL), "no DIRECTORY_FULL in the model");
      check_state("capacity");
    endtask

    // ---------------------------------------------------------------------------
    // RELOCATION BY CROSSING ADDS
    // ---------------------------------------------------------------------------
    // Set a of bank 0 holds orders whose bank 1 set is x, set b of bank 1 orders
    // whose bank 0 set is y, and x and y start full. Crossing adds of pair (a, b)
    // then find both sets full, hold with their fill loop primed and move an
    // order into x or y once a way there is free.
    task test_relocate();
      int a = 101;
      int b = 202;
      int c = 303;
      int x = 404;
      int y = 505;
      int w = 606;
      longint unsigned cx[8];
      longint unsigned ax[4];
      longint unsigned yw[8];
      longint unsigned yb[4];
      longint unsigned ab[4];
      longint unsigned moves;
      start_instrument(0, plain_cfg());
      open_session(2, 3);
      open_session(4, 1);
      foreach (cx[k]) cx[k] = coid_for_sets(2, 3, c, x, k + 1);
      foreach (ax[k]) ax[k] = coid_for_sets(2, 3, a, x, k + 1);
      foreach (yw[k]) yw[k] = coid_for_sets(2, 3, y, w, k + 1);
      foreach (yb[k]) yb[k] = coid_for_sets(2, 3, y, b, k + 1);
      foreach (ab[k]) ab[k] = coid_for_sets(4, 1, a, b, k + 1);
      foreach (cx[k]) add(2, 3, 0, Sell, ORD_LIMIT, cx[k], price_of(0, 400 + k), 10);
      foreach (ax[k]) add(2, 3, 0, Sell, ORD_LIMIT, ax[k], price_of(0, 410 + k), 10);
      foreach (yw[k]) add(2, 3, 0, Sell, ORD_LIMIT, yw[k], price_of(0, 420 + k), 10);
      foreach (yb[k]) add(2, 3, 0, Sell, ORD_LIMIT, yb[k], price_of(0, 430 + k), 10);
      expect_true(model.ways_used(0, a) == 4 && model.ways_used(1, b) == 4 && model.ways_used(1, x
                  ) == 4 && model.ways_used(0, y) == 4, "sets a, b, x and y full");

      // a limit buy that fills one order and rests, after a way of x opened
      cancel(2, 3, 0, Sell, cx[1]);
      cancel(2, 3, 0, Sell, 'hDEAD);
      expect_reject("lookup between the cancel and the add", RSN_UNKNOWN_ID);
      moves = model.dir_moves;
      add(4, 1, 0, Buy, ORD_LIMIT, ab[0], price_of(0, 400), 15);
      expect_true(model.dir_moves == moves + 1, "limit add moved an order into x");
      expect_true(model.dir_find(4, 1, ab[0]) != null, "limit add rests in the freed way");
      check_state("limit add after a move");

      // FOK, IOC and market adds that move an order and do not rest, each
      // followed by a resting buy of pair (a, b) that takes the way they left
      for (int k = 1; k < 4; k++) begin
        cancel(2, 3, 0, Sell, yw[2*k-2]);
        cancel(2, 3, 0, Sell, 'hDEAD);
        moves = model.dir_moves;
        case (k)
          1: add(4, 1, 0, Buy, ORD_FOK, ab[k], price_of(0, 402), 20);
          2: add(4, 1, 0, Buy, ORD_IOC, ab[k], price_of(0, 405), 30);
          default: add(4, 1, 0, Buy, ORD_MARKET, ab[k], 0, 5);
        endcase
        expect_true(model.dir_moves == moves + 1, $sformatf("crossing add %0d moved an order", k));
        expect_true(model.ways_used(0, a) + model.ways_used(1, b) == 7,
                    "the way a crossing add left stays free");
        add(4, 1, 0, Buy, ORD_LIMIT, coid_for_sets(4, 1, a, b, 10 + k), price_of(0, 100), 10);
        expect_kinds("buy into the way a crossing add left", "A/L");
        check_state($sformatf("crossing add %0d after a move", k));
      end
    endtask

    // ---------------------------------------------------------------------------
    // DIRECTORY TURNOVER
    // ---------------------------------------------------------------------------
    // The book stays a few orders short of full while orders with random IDs
    // leave and arrive, until at least 50 adds have found both of their sets
    // full. One add in ten is an IOC that crosses, so some holds come with the
    // fill loop primed. No add may be refused with DIRECTORY_FULL.
    task test_turnover();
      order_ref_t orders[$];
      int unsigned turnover = 0;
      int unsigned crossing = 0;

      for (int i = 0; i < NumInstruments; i++)
        start_instrument(i, make_cfg(1, 1, 0, 512, 1000, 0, MRT_OFF));
      for (int l = 0; l < NumLanes; l++) for (int s = 0; s < 4; s++) open_session(l, s * 300 + l);
      drain();

      while (model.dir_probes < 50 && turnover < 400_000) begin
        order_ref_t r = fresh_ref();
        if (model.orders.num() >= NumOrders - 16) begin
          int pick = $urandom_range(orders.size() - 1);
          order_ref_t gone = orders[pick];
          orders.delete(pick);
          if (model.dir_find(gone.lane, gone.session, gone.coid) != null)
            cancel(gone.lane, gone.session, gone.instrument, gone.side, gone.coid);
          turnover++;
        end else if (turnover > 0 && $urandom_range(9) == 0) begin
          add(r.lane, r.session, r.instrument, r.side, ORD_IOC, r.coid, (r.side == Buy) ? 300 : 200,
              $urandom_range(20, 1));
          crossing++;
        end else begin
          add(r.lane, r.session, r.instrument, r.side, ORD_LIMIT, r.coid,
              (r.side == Buy) ? $urandom_range(255) : $urandom_range(511, 256), $urandom_range(
              100, 1));
          expect_kinds("add near a full book", "A/L");
          orders.push_back(r);
        end
        if (ev_queue.size() >= 256) while (ev_queue.size() >= 64) @(posedge vif.clk);
      end
      drain();
      $display(
          "turnover: %0d orders replaced, %0d crossing IOCs, %0d adds found both sets full, %0d moved an entry",
          turnover, crossing, model.dir_probes, model.dir_moves);
      expect_true(model.dir_probes >= 50, "at least 50 adds found both sets full");
      expect_true(!model.reason_count.exists(RSN_DIRECTORY_FULL),
                  "no DIRECTORY_FULL while handles remain");
      expect_true(count_relocations == model.dir_moves,
                  "relocation pulses match the model's moves");
      check_state("turnover");
    endtask

    // ---------------------------------------------------------------------------
    // DIRECTORY DELETES (DR-3)
    // ---------------------------------------------------------------------------
    task test_deletes();
      int set0 = 77;
      int set1 = 4000 % DirSetsPerBank;
      longint unsigned key[10];
      longint unsigned t;
      start_instrument(0, plain_cfg());
      start_instrument(1, make_cfg(1, 1, 0, 512, 1000, 5000, MRT_REJECT));
      open_session(3, 2);
      open_session(4, 0);
      foreach (key[k]) key[k] = coid_for_sets(3, 2, set0, set1, k + 1);

      // the fill deletes way 0 of bank 0, then the rest cancel by ID; then a middle way
      for (int round = 0; round < 3; round++) begin
        int best = (round == 0) ? 0 : (round == 1) ? 4 : 5;
        for (int k = 0; k < 9; k++) begin
          add(3, 2, 0, Sell, ORD_LIMIT, key[k], price_of(0, (k == best) ? 300 : 310 + k), 10 + k);
          expect_kinds("order into a full set", "A/L");
        end
        expect_true(model.ways_used(0, set0) == 4 && model.ways_used(1, set1
                    ) == 4 && model.cam_used[3], "sets and overflow entry full");
        add(4, 0, 0, Buy, ORD_LIMIT, 'h500 + round, price_of(0, 300), 10 + best);
        expect_kinds("fill deleting one way", "AFF/TL");
        for (int k = 0; k < 9; k++) begin
          if (k == best) continue;
          cancel(3, 2, 0, Sell, key[k]);
          expect_kinds($sformatf("cancel %0d after the fill", k), "X/L");
        end
        check_state($sformatf("full set round %0d", round));
      end

      // a partial fill leaves the entry, the full fill of a neighbour does not clobber it
      for (int k = 0; k < 8; k++) add(3, 2, 0, Sell, ORD_LIMIT, key[k], price_of(0, 300 + k), 10);
      add(4, 0, 0, Buy, ORD_LIMIT, 'h510, price_of(0, 301), 15);
      expect_kinds("fill of one order and part of the next", "AFFFF/TLTL");
      for (int k = 1; k < 8; k++) begin
        cancel(3, 2, 0, Sell, key[k]);
        expect_kinds($sformatf("cancel %0d after the partial fill", k), "X/L");
      end

      // MRT reject keeps the entry, even in a full set
      t = now_ts + 100;
      at(t);
      for (int k = 0; k < 9; k++) add(3, 2, 1, Buy, ORD_LIMIT, key[k], price_of(1, 100 + k), 10);
      at(t + 1000);
      for (int k = 0; k < 9; k++) begin
        cancel(3, 2, 1, Buy, key[k]);
        expect_reject("cancel before the dwell", RSN_MRT);
      end
      replace(3, 2, 1, Buy, key[2], price_of(1, 90), 10);
      expect_reject("replace before the dwell", RSN_MRT);
      add(4, 0, 1, Sell, ORD_LIMIT, 'h520, price_of(1, 108), 5);
      expect_kinds("fill of a young order", "AFF/TL");
      at(t + 5000 + 8);
      for (int k = 0; k < 9; k++) begin
        cancel(3, 2, 1, Buy, key[k]);
        expect_kinds("cancel after the dwell", "X/L");
      end
      check_state("deletes");
    endtask

    // ---------------------------------------------------------------------------
    // BACK-TO-BACK EVENTS ON ONE ORDER OR LEVEL
    // ---------------------------------------------------------------------------
    task test_hazards();
      int set0 = 999;
      int set1 = 3000 % DirSetsPerBank;
      start_instrument(0, plain_cfg());
      start_instrument(1, plain_cfg());
      open_session(0, 1);
      open_session(1, 1);
      drain();
      gap_percent = 0;
      for (int round = 0; round < 2; round++) begin
        longint unsigned base = 'h100 * (round + 1);
        longint unsigned key[9];
        longint unsigned spare = coid_for_sets(0, 1, set0, set1, 100 * round + 50);
        ready_percent = (round == 0) ? 100 : 35;

        // one order: add, replace, cancel in a row
        add(0, 1, 0, Buy, ORD_LIMIT, base + 1, price_of(0, 100), 10);
        cancel(0, 1, 0, Buy, base + 1);
        expect_kinds("cancel right behind its add", "X/L");
        add(0, 1, 0, Buy, ORD_LIMIT, base + 1, price_of(0, 100), 10);
        expect_kinds("ID used again right behind its cancel", "A/L");
        add(0, 1, 0, Buy, ORD_LIMIT, base + 1, price_of(0, 101), 10);
        expect_reject("duplicate right behind the add", RSN_DUPLICATE_ID);
        replace(0, 1, 0, Buy, base + 1, price_of(0, 102), 20);
        replace(0, 1, 0, Buy, base + 1, price_of(0, 102), 15);
        expect_kinds("replace keeping priority right behind a moving replace", "R/L");
        replace(0, 1, 0, Buy, base + 1, price_of(0, 100), 15);
        cancel(0, 1, 0, Buy, base + 1);
        expect_qty("cancel right behind two replaces", 0, 15, 0, 0);

        // fill, then a cancel or replace of the same order
        add(0, 1, 0, Sell, ORD_LIMIT, base + 2, price_of(0, 300), 10);
        add(1, 1, 0, Buy, ORD_LIMIT, base + 3, price_of(0, 300), 10);
        cancel(0, 1, 0, Sell, base + 2);
        expect_reject("cancel right behind the fill", RSN_UNKNOWN_ID);
        add(0, 1, 0, Sell, ORD_LIMIT, base + 2, price_of(0, 300), 10);
        add(1, 1, 0, Buy, ORD_IOC, base + 4, price_of(0, 300), 4);
        replace(0, 1, 0, Sell, base + 2, price_of(0, 300), 4);
        expect_cancelled("replace to the filled quantity right behind the fill", RSN_REPLACE_FILLED,
                         6);
        add(0, 1, 0, Sell, ORD_LIMIT, base + 2, price_of(0, 300), 10);
        expect_kinds("ID used again right behind the replace cancel", "A/L");
        add(1, 1, 0, Buy, ORD_IOC, base + 5, price_of(0, 300), 3);
        add(1, 1, 0, Buy, ORD_IOC, base + 6, price_of(0, 300), 3);
        add(1, 1, 0, Buy, ORD_IOC, base + 7, price_of(0, 300), 3);
        expect_qty("third fill in a row on one order", 2, 3, 1, 9);
        add(1, 1, 0, Buy, ORD_FOK, base + 8, price_of(0, 300), 2);
        expect_kinds("FOK larger than what three fills left", "AC/");
        add(1, 1, 0, Buy, ORD_FOK, base + 9, price_of(0, 300), 1);
        expect_kinds("FOK taking the last unit", "AFF/TL");

        // best price moves between events
        add(0, 1, 0, Buy, ORD_LIMIT, base + 10, price_of(0, 200), 10);
        cancel(0, 1, 0, Buy, base + 10);
        add(1, 1, 0, Sell, ORD_IOC, base + 11, price_of(0, 200), 10);
        expect_kinds("IOC at a best bid just cancelled", "AC/");
        add(0, 1, 0, Buy, ORD_LIMIT, base + 12, price_of(0, 200), 10);
        add(0, 1, 0, Buy, ORD_LIMIT, base + 13, price_of(0, 199), 10);
        add(1, 1, 0, Sell, ORD_FOK, base + 14, price_of(0, 199), 20);
        expect_kinds("FOK over two levels just added", "AFFFF/TLTL");
        add(0, 1, 0, Sell, ORD_LIMIT, base + 15, price_of(0, 320), 10);
        add(1, 1, 0, Buy, ORD_MARKET, base + 16, 0, 10);
        add(1, 1, 0, Buy, ORD_MARKET, base + 17, 0, 10);
        expect_kinds("market right behind the sweep of the only ask", "AC/");
        add(0, 1, 0, Sell, ORD_LIMIT, base + 18, price_of(0, 330), 10);
        add(0, 1, 0, Buy, ORD_LIMIT, base + 19, price_of(0, 250), 10);
        replace(0, 1, 0, Buy, base + 19, price_of(0, 330), 10);
        expect_kinds("replace crossing an ask just added", "RFF/TLL");
        add(0, 1, 0, Sell, ORD_LIMIT, base + 20, price_of(0, 330), 10);
        replace(0, 1, 0, Sell, base + 20, price_of(0, 331), 10);
        add(1, 1, 0, Buy, ORD_LIMIT, base + 21, price_of(0, 330), 10);
        expect_kinds("buy at a level a replace just left", "A/L");
        cancel(1, 1, 0, Buy, base + 21);
        cancel(0, 1, 0, Sell, base + 20);

        // a full set opens up for one add
        foreach (key[k]) key[k] = coid_for_sets(0, 1, set0, set1, 100 * round + k + 1);
        for (int k = 0; k < 9; k++) add(0, 1, 1, Sell, ORD_LIMIT, key[k], price_of(1, 300 + k), 10);
        add(0, 1, 1, Sell, ORD_LIMIT, base + 22, price_of(1, 400), 10);
        expect_true(model.cam_used[0], "sets and overflow entry of lane 0 full");
        add(0, 1, 1, Sell, ORD_LIMIT, spare, price_of(1, 400), 10);
        expect_reject("full sets and overflow entry", RSN_DIRECTORY_FULL);
        cancel(0, 1, 1, Sell, key[2]);
        add(0, 1, 1, Sell, ORD_LIMIT, spare, price_of(1, 401), 10);
        expect_kinds("add right behind the cancel that freed a way", "A/L");
        add(1, 1, 1, Buy, ORD_LIMIT, base + 23, price_of(1, 300), 10);
        add(0, 1, 1, Sell, ORD_LIMIT, key[2], price_of(1, 402), 10);
        expect_kinds("add right behind the fill that freed a way", "A/L");
        cancel(0, 1, 1, Sell, spare);
        for (int k = 1; k < 9; k++) cancel(0, 1, 1, Sell, key[k]);
        cancel(0, 1, 1, Sell, base + 22);

        // state change between adds
        add(0, 1, 0, Buy, ORD_LIMIT, base + 24, price_of(0, 100), 10);
        set_state(0, TS_HALTED);
        add(0, 1, 0, Buy, ORD_LIMIT, base + 25, price_of(0, 100), 10);
        expect_reject("add right behind the halt", RSN_STATE);
        cancel(0, 1, 0, Buy, base + 24);
        set_state(0, TS_CONTINUOUS);
        add(0, 1, 0, Buy, ORD_LIMIT, base + 25, price_of(0, 100), 10);
        expect_kinds("add right behind the restart", "A/L");
        close_session(0, 1);
        replace(0, 1, 0, Buy, base + 25, price_of(0, 101), 10);
        expect_reject("replace right behind the session close", RSN_SESSION_CLOSED);
        open_session(0, 1);
        cancel(0, 1, 0, Buy, base + 25);
        expect_kinds("cancel right behind the session open", "X/L");
        check_state($sformatf("hazards round %0d", round));
      end
    endtask

    // ---------------------------------------------------------------------------
    // SESSION LISTS (DR-7)
    // ---------------------------------------------------------------------------
    task test_sessions();
      for (int i = 0; i < 4; i++) start_instrument(i, plain_cfg());
      open_session(1, 7);
      open_session(2, 8);
      open_session(1, 9);
      drain();
      gap_percent   = 0;
      ready_percent = 100;

      for (int round = 0; round < 2; round++) begin
        longint unsigned base = 'h1000 * (round + 1);
        if (round == 1) ready_percent = 30;

        // list O, X, Q, R; cancels of X and Q back to back
        for (int i = 0; i < 4; i++) add(1, 7, i, Buy, ORD_LIMIT, base + i, price_of(i, 100), 10);
        cancel(1, 7, 1, Buy, base + 1);
        expect_kinds("cancel X", "X/L");
        cancel(1, 7, 2, Buy, base + 2);
        expect_kinds("cancel Q next to X", "X/L");
        add(1, 7, 1, Buy, ORD_LIMIT, base + 4, price_of(1, 101), 10);
        cancel(1, 7, 3, Buy, base + 3);
        expect_kinds("cancel of the old tail after an add", "X/L");
        cancel(1, 7, 1, Buy, base + 4);
        cancel(1, 7, 0, Buy, base + 0);
        expect_kinds("cancel of the head", "X/L");

        // fill sweep over adjacent orders of one session
        add(1, 7, 0, Sell, ORD_LIMIT, base + 16, price_of(0, 300), 10);
        add(1, 7, 0, Sell, ORD_LIMIT, base + 17, price_of(0, 300), 10);
        add(1, 7, 0, Sell, ORD_LIMIT, base + 18, price_of(0, 301), 10);
        add(1, 7, 0, Sell, ORD_LIMIT, base + 19, price_of(0, 301), 10);
        add(1, 7, 0, Sell, ORD_LIMIT, base + 20, price_of(0, 302), 10);
        add(1, 7, 0, Sell, ORD_LIMIT, base + 21, price_of(0, 303), 10);
        add(2, 8, 0, Buy, ORD_LIMIT, base + 22, price_of(0, 302), 45);
        expect_kinds("sweep over five orders", "AFFFFFFFFFF/TTLTTLTL");
        cancel(1, 7, 0, Sell, base + 20);
        expect_kinds("cancel of the partly filled survivor", "X/L");
        cancel(1, 7, 0, Sell, base + 21);
        expect_kinds("cancel of the untouched survivor", "X/L");
        cancel(1, 7, 0, Sell, base + 17);
        expect_reject("cancel of a swept order", RSN_UNKNOWN_ID);
        add(1, 7, 0, Sell, ORD_LIMIT, base + 16, price_of(0, 305), 10);
        cancel(1, 7, 0, Sell, base + 16);
        expect_kinds("ID of a swept order used again", "X/L");

        // sweep taking every other order of the session list
        for (int k = 0; k < 8; k++)
        add(1, 7, k % 2, Sell, ORD_LIMIT, base + 32 + k, price_of(k % 2, 300 + k / 2), 10);
        add(1, 9, 0, Buy, ORD_LIMIT, base + 48, price_of(0, 302), 25);
        expect_kinds("sweep over alternate list entries", "AFFFFFF/TLTLTL");
        for (int k = 1; k < 8; k += 2) begin
          cancel(1, 7, 1, Sell, base + 32 + k);
          expect_kinds("cancel on the other instrument", "X/L");
        end
        cancel(1, 7, 0, Sell, base + 38);
        expect_kinds("cancel of the last survivor", "X/L");
        replace(1, 7, 0, Sell, base + 34, price_of(0, 310), 10);
        expect_reject("replace of a swept order", RSN_UNKNOWN_ID);
        cancel(1, 7, 0, Sell, base + 36);
        expect_kinds("cancel of the partly swept order", "X/L");

        // two sessions interleaved, replaces and cancels back to back
        for (int k = 0; k < 6; k++) begin
          add(1, 7, k % 4, Buy, ORD_LIMIT, base + 64 + k, price_of(k % 4, 50), 10);
          add(1, 9, k % 4, Buy, ORD_LIMIT, base + 64 + k, price_of(k % 4, 50), 10);
        end
        for (int k = 0; k < 6; k++)
        replace(1, 7, k % 4, Buy, base + 64 + k, price_of(k % 4, 51), 20);
        for (int k = 5; k >= 0; k--) cancel(1, 9, k % 4, Buy, base + 64 + k);
        for (int k = 0; k < 6; k += 2) cancel(1, 7, k % 4, Buy, base + 64 + k);
        add(2, 8, 0, Sell, ORD_IOC, base + 80, price_of(0, 0), 100);
        add(2, 8, 1, Sell, ORD_IOC, base + 81, price_of(1, 0), 100);
        for (int k = 1; k < 6; k += 2) cancel(1, 7, k % 4, Buy, base + 64 + k);
        check_state($sformatf("sessions round %0d", round));
      end
    endtask

    // ---------------------------------------------------------------------------
    // DEFERRED CANCELS
    // ---------------------------------------------------------------------------
    function instr_cfg_t defer_cfg(int unsigned dwell);
      return make_cfg(1, 1, 0, 512, 1000, dwell, MRT_DEFER);
    endfunction

    function instr_cfg_t with_stp(instr_cfg_t cfg, stp_mode_e mode);
      cfg.stp_mode = mode;
      return cfg;
    endfunction

    // cancel of a young order that the model defers; gives the cancel's sequence number
    function longint unsigned defer(int lane, int session, int instrument, int side,
                                    longint unsigned coid);
      cancel(lane, session, instrument, side, coid);
      expect_kinds($sformatf("cancel of young order %0h", coid), "D/");
      return last_seq;
    endfunction

    task test_defer();
      rpt_rec_t rec;
      longint unsigned t;
      longint unsigned b;
      longint unsigned due;
      longint unsigned late_due;
      longint unsigned seqs[8];
      start_instrument(0, defer_cfg(3000));
      start_instrument(1, open_cfg());
      start_instrument(2, defer_cfg(15 * 1024));
      open_session(0, 1);
      open_session(1, 1);

      // at the dwell the cancel acts, one ns before it waits for its due bucket
      t = bucket_ts(bucket_of(now_ts) + 4) + 100;
      at(t);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h1, 300, 50);
      at(t + 3000);
      cancel(0, 1, 0, Sell, 'h1);
      expect_kinds("cancel at exactly the dwell", "X/L");
      t = bucket_ts(bucket_of(now_ts) + 2) + 5;
      at(t);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h2, 300, 50);
      at(t + 100);
      replace(0, 1, 0, Sell, 'h2, 300, 40);
      expect_reject("young replace in defer mode", RSN_MRT);
      at(t + 2999);
      seqs[0] = defer(0, 1, 0, Sell, 'h2);
      rec = last_rpt(0);
      expect_true(rec.reason == 0 && rec.qty == 50 && rec.price == 300 && rec.coid == 'h2,
                  "DEFERRED carries the fields of ACK_CANCEL");
      due = due_ts(t, 3000);
      expect_true(t + 3000 < due, "eligible before the due bucket");

      // the order is eligible but its cancel waits
      at(t + 3000);
      cancel(0, 1, 0, Sell, 'h2);
      expect_reject("cancel of an eligible order with a cancel pending", RSN_CANCEL_PENDING);
      replace(0, 1, 0, Sell, 'h2, 300, 40);
      expect_reject("replace with a cancel pending", RSN_CANCEL_PENDING);
      replace(0, 1, 0, Buy, 'h2, 300, 40);
      expect_reject("replace on the wrong side with a cancel pending", RSN_MISMATCH);
      replace(0, 1, 0, Sell, 'h2, 300, 0);
      expect_reject("replace to zero with a cancel pending", RSN_QTY_ZERO);
      cancel(0, 1, 1, Sell, 'h2);
      expect_reject("cancel on the wrong instrument with a cancel pending", RSN_MISMATCH);
      at(due - 1);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h3, 301, 20);
      expect_kinds("add in the bucket before the due one", "A/L");
      at(due);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h4, 302, 20);
      expect_kinds("add at the start of the due bucket", "CA/LL");
      expect_fire("deferred cancel ahead of the add", 0, 'h2, 0, due, seqs[0]);
      expect_qty("deferred cancel", 0, 50, 0, 0);
      at(due + 3000);
      cancel(0, 1, 0, Sell, 'h3);
      cancel(0, 1, 0, Sell, 'h4);
      expect_kinds("cancel of an old order", "X/L");

      // the order fills first: completely, then in part
      t = bucket_ts(bucket_of(now_ts) + 2) + 10;
      at(t);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h5, 310, 40);
      seqs[0] = defer(0, 1, 0, Sell, 'h5);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h6, 311, 40);
      seqs[1] = defer(0, 1, 0, Sell, 'h6);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h7, 310, 40);
      expect_kinds("fill of an order with a cancel pending", "AFF/TL");
      add(1, 1, 0, Buy, ORD_IOC, 'h8, 311, 15);
      expect_kinds("part fill of an order with a cancel pending", "AFF/TL");
      due = due_ts(t, 3000);
      expect_true(due_ts(t + 20, 3000) == due, "both cancels due in one bucket");
      time_event(due);
      expect_kinds("late and taking cancels in deferral order", "ZC/L");
      expect_fire("cancel of a filled order", 0, 'h5, 1, due, seqs[0]);
      rec = last_rpt(0);
      expect_true(rec.lane == 0 && rec.session == 1 && rec.instrument == 0 && rec.side == Sell,
                  "DEFER_LATE names the cancel and the order's instrument and side");
      expect_fire("cancel of a part-filled order", 1, 'h6, 0, due, seqs[1]);
      expect_qty("cancel of a part-filled order", 1, 25, 0, 15);
      cancel(0, 1, 0, Sell, 'h6);
      expect_reject("cancel after the deferred cancel", RSN_UNKNOWN_ID);

      // one jump of engine time makes three buckets due
      b = bucket_of(now_ts) + 3;
      t = bucket_ts(b);
      at(t + 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h10, 320, 10);
      at(t + 1030);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h11, 321, 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h12, 322, 10);
      seqs[0] = defer(0, 1, 0, Sell, 'h12);
      seqs[1] = defer(0, 1, 0, Sell, 'h11);
      seqs[2] = defer(0, 1, 0, Sell, 'h10);
      at(t + 2100);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h13, 323, 10);
      seqs[3] = defer(0, 1, 0, Sell, 'h13);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h14, 200, 10);
      seqs[4] = defer(0, 1, 0, Buy, 'h14);
      add(1, 1, 0, Sell, ORD_IOC, 'h15, 200, 10);
      expect_kinds("fill of the bid with a cancel pending", "AFF/TL");
      expect_true(due_ts(t + 10, 3000) == bucket_ts(b + 3), "first cancel due three buckets on");
      expect_true(due_ts(t + 1030, 3000) == bucket_ts(b + 4), "next two due four buckets on");
      expect_true(due_ts(t + 2100, 3000) == bucket_ts(b + 5), "last two due five buckets on");
      at(bucket_ts(b + 8) + 5);
      add(1, 1, 1, Buy, ORD_LIMIT, 'h16, 100, 10);
      expect_kinds("add after a jump over three due buckets", "CCCCZA/LLLLL");
      expect_fire("oldest due bucket first", 0, 'h10, 0, bucket_ts(b + 3), seqs[2]);
      expect_fire("deferral order within a bucket", 1, 'h12, 0, bucket_ts(b + 4), seqs[0]);
      expect_fire("deferral order within a bucket", 2, 'h11, 0, bucket_ts(b + 4), seqs[1]);
      expect_fire("third bucket", 3, 'h13, 0, bucket_ts(b + 5), seqs[3]);
      expect_fire("third bucket, order filled", 4, 'h14, 1, bucket_ts(b + 5), seqs[4]);
      cancel(1, 1, 1, Buy, 'h16);

      // time events alone
      t = now_ts + 7;
      at(t);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h20, 330, 10);
      seqs[0] = defer(0, 1, 0, Sell, 'h20);
      due = due_ts(t, 3000);
      time_event(due - 1);
      expect_kinds("time event one ns before the due bucket", "/");
      time_event(due);
      expect_kinds("time event at the due bucket", "C/L");
      expect_fire("deferred cancel made due by a time event", 0, 'h20, 0, due, seqs[0]);
      time_event(due + 5000);
      expect_kinds("time event with an empty wheel", "/");

      // dwell of 15 buckets, entry just after a boundary: due 16 buckets on, in the deferral's own slot
      b = bucket_of(now_ts) + 2;
      at(bucket_ts(b) + 1);
      add(0, 1, 2, Sell, ORD_LIMIT, 'h30, 300, 10);
      at(bucket_ts(b) + 2);
      seqs[0] = defer(0, 1, 2, Sell, 'h30);
      expect_true(due_ts(bucket_ts(b) + 1, 15 * 1024) == bucket_ts(b + 16),
                  "due one wheel turn on");
      for (int k = 1; k < 16; k++) begin
        time_event(bucket_ts(b + k) + 500);
        expect_kinds($sformatf("time event %0d buckets after the deferral", k), "/");
      end
      at(bucket_ts(b + 15) + 1000);
      cancel(0, 1, 2, Sell, 'h30);
      expect_reject("cancel at the end of the fifteenth bucket", RSN_CANCEL_PENDING);
      at(bucket_ts(b + 16));
      add(1, 1, 1, Buy, ORD_LIMIT, 'h31, 100, 10);
      expect_kinds("add at the start of the sixteenth bucket", "CA/LL");
      expect_fire("cancel one wheel turn on", 0, 'h30, 0, bucket_ts(b + 16), seqs[0]);
      cancel(1, 1, 1, Buy, 'h31);

      // the same, reached by single jumps of 15, 16 and 17 buckets
      for (int jump = 15; jump <= 17; jump++) begin
        b = bucket_of(now_ts) + 2;
        at(bucket_ts(b) + 1);
        add(0, 1, 2, Buy, ORD_LIMIT, 'h40 + jump, 100, 10);
        at(bucket_ts(b) + 2);
        seqs[0] = defer(0, 1, 2, Buy, 'h40 + jump);
        time_event(bucket_ts(b + jump) + 1023 * (jump == 15));
        if (jump == 15) begin
          expect_kinds("jump to the last ns of the fifteenth bucket", "/");
          time_event(bucket_ts(b + 16));
        end
        expect_kinds($sformatf("jump of %0d buckets", jump), "C/L");
        expect_fire("cancel one wheel turn on", 0, 'h40 + jump, 0, bucket_ts(b + 16), seqs[0]);
      end

      // entry in the last ns of a bucket, cancel just after the next boundary
      b = bucket_of(now_ts) + 2;
      at(bucket_ts(b) - 1);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h50, 101, 10);
      at(bucket_ts(b) + 1);
      seqs[0] = defer(0, 1, 2, Buy, 'h50);
      due = due_ts(bucket_ts(b) - 1, 15 * 1024);
      expect_true(due == bucket_ts(b + 15), "due fifteen buckets on");
      time_event(due - 1);
      expect_kinds("one ns before the due bucket", "/");
      time_event(due);
      expect_kinds("start of the due bucket", "C/L");
      expect_fire("cancel fifteen buckets on", 0, 'h50, 0, due, seqs[0]);

      // bucket shift with a cancel waiting and the book empty (DR-6)
      t = now_ts + 3;
      at(t);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h60, 340, 10);
      seqs[0]  = defer(0, 1, 0, Sell, 'h60);
      late_due = due_ts(t, 3000);
      add(1, 1, 0, Buy, ORD_IOC, 'h61, 340, 10);
      expect_kinds("fill of the only resting order", "AFF/TL");
      expect_true(model.orders.num() == 0 && wheel_pending == 1, "book empty, one cancel waiting");
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 5);
      expect_status("bucket shift 5 with a cancel waiting", CMT_BAD_SHIFT);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 11);
      expect_status("bucket shift with a cancel waiting", CMT_WHEEL_NOT_EMPTY);
      add(1, 1, 1, Buy, ORD_LIMIT, 'h62, 100, 10);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 11);
      expect_status("bucket shift with an order resting and a cancel waiting", CMT_BOOK_NOT_EMPTY);
      cancel(1, 1, 1, Buy, 'h62);
      check_state("bucket shift refused");
      advance_to(late_due);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 11);
      expect_kinds("bucket shift stamped in the due bucket", "ZM/");
      expect_fire("cancel due before the bucket shift", 0, 'h60, 1, late_due, seqs[0]);
      expect_true((last_rpt(1).aux >> 24) == CMT_OK, "bucket shift after the wheel emptied");
      check_state("bucket shift 11");

      // a deferral under 2,048 ns buckets
      t = now_ts + 5;
      at(t);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h63, 150, 10);
      seqs[0] = defer(0, 1, 0, Buy, 'h63);
      due = due_ts(t, 3000);
      expect_true(due % 2048 == 0, "due at a 2,048 ns boundary");
      time_event(due - 1);
      expect_kinds("one ns before the due bucket of shift 11", "/");
      time_event(due);
      expect_kinds("due bucket of shift 11", "C/L");
      expect_fire("cancel under shift 11", 0, 'h63, 0, due, seqs[0]);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 10);
      expect_status("bucket shift back to 10", CMT_OK);
      check_state("defer");
    endtask

    // ---------------------------------------------------------------------------
    // WHEEL TURNS AND THE BUCKET STAMP WRAP
    // ---------------------------------------------------------------------------
    // eight buckets before a stamp wrap, at least that many buckets ahead
    function longint unsigned next_wrap(longint unsigned wrap_buckets, int ahead);
      longint unsigned b = (bucket_of(now_ts) / wrap_buckets + 1) * wrap_buckets - 8;
      if (b < bucket_of(now_ts) + ahead) b += wrap_buckets;
      return b;
    endfunction

    task test_defer_wrap();
      longint unsigned wrap_buckets = longint'(1) << BucketStampWidth;
      longint unsigned b;
      longint unsigned due;
      longint unsigned seqs[17];
      longint unsigned dues[17];
      int jumps[3] = '{65536, 65537, 65535};
      int steps[3] = '{7, 8, 15};
      string fired;
      string levels;
      start_instrument(0, defer_cfg(3000));
      start_instrument(1, open_cfg());
      start_instrument(2, defer_cfg(15 * 1024));
      start_instrument(3, defer_cfg(1000));
      open_session(0, 1);
      open_session(1, 1);

      // entry before the stamp wrap, due after it
      b = (bucket_of(now_ts) / wrap_buckets + 1) * wrap_buckets;
      at(bucket_ts(b) - 300);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h1, 300, 10);
      at(bucket_ts(b) - 200);
      seqs[0] = defer(0, 1, 0, Sell, 'h1);
      due = due_ts(bucket_ts(b) - 300, 3000);
      expect_true(due == bucket_ts(b + 3), "due three buckets after the wrap");
      time_event(bucket_ts(b) + 1);
      expect_kinds("time event just after the wrap", "/");
      time_event(due - 2);
      expect_kinds("two ns before the due bucket", "/");
      at(due - 1);
      add(1, 1, 1, Buy, ORD_LIMIT, 'h2, 100, 10);
      expect_kinds("add in the bucket before the due one", "A/L");
      at(due);
      cancel(1, 1, 1, Buy, 'h2);
      expect_kinds("cancel at the due bucket after the wrap", "CX/LL");
      expect_fire("cancel across the wrap", 0, 'h1, 0, due, seqs[0]);

      // one wheel turn that straddles the next wrap
      b = next_wrap(wrap_buckets, 1);
      at(bucket_ts(b) + 1);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h3, 100, 10);
      at(bucket_ts(b) + 2);
      seqs[0] = defer(0, 1, 2, Buy, 'h3);
      foreach (steps[k]) begin
        time_event(bucket_ts(b + steps[k]));
        expect_kinds("time event before the due bucket, across the wrap", "/");
      end
      time_event(bucket_ts(b + 16));
      expect_kinds("due bucket after the wrap", "C/L");
      expect_fire("cancel of a 15-bucket dwell across the wrap", 0, 'h3, 0, bucket_ts(b + 16),
                  seqs[0]);

      // jumps of a whole stamp wrap and one bucket either side
      foreach (jumps[k]) begin
        b = bucket_of(now_ts) + 1;
        at(bucket_ts(b) + 10);
        add(0, 1, 0, Buy, ORD_LIMIT, 'h10 + k, 100, 10);
        seqs[0] = defer(0, 1, 0, Buy, 'h10 + k);
        due = due_ts(bucket_ts(b) + 10, 3000);
        time_event(bucket_ts(b + jumps[k]) + 5);
        expect_kinds($sformatf("jump of %0d buckets", jumps[k]), "C/L");
        expect_fire("cancel after a long jump", 0, 'h10 + k, 0, due, seqs[0]);
      end

      // one cancel due in every slot, deferred in reverse due order, made due by one jump
      b = next_wrap(wrap_buckets, 15);
      for (int k = 14; k >= 0; k--) begin
        at(bucket_ts(b - k) + 1);
        add(0, 1, 2, Sell, ORD_LIMIT, 'h100 + k, 400 + k, 10);
        dues[k] = due_ts(bucket_ts(b - k) + 1, 15 * 1024);
      end
      add(0, 1, 3, Sell, ORD_LIMIT, 'h120, 400, 10);
      dues[15] = due_ts(now_ts, 1000);
      expect_true(dues[15] == bucket_ts(b + 1) && dues[0] == bucket_ts(b + 16
                  ) && dues[14] == bucket_ts(b + 2), "dues one to sixteen buckets ahead");
      for (int k = 0; k < 15; k++) seqs[k] = defer(0, 1, 2, Sell, 'h100 + k);
      seqs[15] = defer(0, 1, 3, Sell, 'h120);
      at(bucket_ts(b + 40));
      add(1, 1, 1, Buy, ORD_LIMIT, 'h121, 100, 10);
      fired  = "";
      levels = "";
      for (int k = 0; k < 16; k++) begin
        fired  = {fired, "C"};
        levels = {levels, "L"};
      end
      expect_kinds("jump over a full wheel turn", {fired, "A/", levels, "L"});
      expect_fire("first slot", 0, 'h120, 0, dues[15], seqs[15]);
      for (int k = 0; k < 15; k++)
        expect_fire("slot in due order", 15 - k, 'h100 + k, 0, dues[k], seqs[k]);
      cancel(1, 1, 1, Buy, 'h121);

      // a slot used again on the next turn
      b = bucket_of(now_ts) + 1;
      at(bucket_ts(b) + 1);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h130, 100, 10);
      at(bucket_ts(b) + 2);
      seqs[0] = defer(0, 1, 2, Buy, 'h130);
      at(bucket_ts(b + 16) + 1);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h131, 101, 10);
      expect_kinds("add in the due bucket", "CA/LL");
      expect_fire("first turn", 0, 'h130, 0, bucket_ts(b + 16), seqs[0]);
      at(bucket_ts(b + 16) + 2);
      seqs[1] = defer(0, 1, 2, Buy, 'h131);
      for (int k = 17; k < 32; k += 7) begin
        time_event(bucket_ts(b + k));
        expect_kinds("same slot, next turn not due yet", "/");
      end
      time_event(bucket_ts(b + 32) - 1);
      expect_kinds("same slot, one ns before the next turn", "/");
      time_event(bucket_ts(b + 32));
      expect_kinds("same slot, next turn", "C/L");
      expect_fire("second turn", 0, 'h131, 0, bucket_ts(b + 32), seqs[1]);
      check_state("defer wrap");
    endtask

    // ---------------------------------------------------------------------------
    // HANDLE REUSED BEFORE THE DEFERRED CANCEL
    // ---------------------------------------------------------------------------
    // Every handle but the freed one is in use, so the next add must take it, whatever the free list order.
    task fill_store(int target, int instrument);
      while (model.orders.num() < target) begin
        order_ref_t r;
        r.lane = $urandom_range(NumLanes - 1);
        r.session = $urandom_range(3) * 300 + r.lane;
        r.side = $urandom_range(1);
        do r.coid = {$urandom, $urandom}; while (model.dir_find(r.lane, r.session, r.coid) != null);
        r.price =
            price_of(instrument, (r.side == Buy) ? $urandom_range(255) : $urandom_range(511, 256));
        add(r.lane, r.session, instrument, r.side, ORD_LIMIT, r.coid, r.price, $urandom_range(100, 1
            ));
        expect_true(last_kinds() == "A/L" || last_rpt(0).reason == RSN_DIRECTORY_FULL,
                    "filler add");
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
    endtask

    task test_defer_reuse();
      longint unsigned t;
      longint unsigned due;
      longint unsigned seqs[2];
      ready_percent = 100;
      gap_percent   = 0;
      start_instrument(0, plain_cfg());
      start_instrument(1, defer_cfg(15 * 1024));
      for (int l = 0; l < NumLanes; l++) for (int s = 0; s < 4; s++) open_session(l, s * 300 + l);
      open_session(0, 2);
      open_session(1, 2);
      open_session(2, 2);
      add(1, 2, 1, Buy, ORD_LIMIT, 'hF1, price_of(1, 100), 100);
      add(1, 2, 1, Buy, ORD_LIMIT, 'hF2, price_of(1, 101), 100);
      ts_step = 1;
      fill_store(NumOrders - 2, 0);
      check_state("store two short of full");

      t = now_ts + 20 * 1024;
      at(t);
      add(0, 2, 1, Sell, ORD_LIMIT, 'hA1, price_of(1, 200), 30);
      add(0, 2, 1, Sell, ORD_LIMIT, 'hA2, price_of(1, 201), 30);
      expect_true(model.orders.num() == NumOrders, "store full");
      seqs[0] = defer(0, 2, 1, Sell, 'hA1);
      seqs[1] = defer(0, 2, 1, Sell, 'hA2);
      due = due_ts(t, 15 * 1024);
      expect_true(due_ts(t + 1, 15 * 1024) == due, "both cancels due in one bucket");

      // a replace fills the first, a new order of another key takes its handle
      replace(1, 2, 1, Buy, 'hF1, price_of(1, 200), 130);
      expect_kinds("replace filling an order with a cancel pending", "RFF/TLLL");
      add(2, 2, 0, Buy, ORD_LIMIT, 'hB1, price_of(0, 5), 10);
      expect_kinds("add into the only free handle", "A/L");

      // the same for the second, the new order under the old key
      replace(1, 2, 1, Buy, 'hF2, price_of(1, 201), 130);
      expect_kinds("replace filling the second order", "RFF/TLLL");
      add(0, 2, 1, Sell, ORD_LIMIT, 'hA2, price_of(1, 300), 20);
      expect_kinds("key of the filled order used again in its handle", "A/L");
      expect_true(model.orders.num() == NumOrders, "store full again");
      check_state("handles reused");

      time_event(due);
      expect_kinds("both deferred cancels find their handles reused", "ZZ/");
      expect_fire("handle reused by another key", 0, 'hA1, 1, due, seqs[0]);
      expect_fire("handle reused by the same key", 1, 'hA2, 1, due, seqs[1]);
      expect_true(model.dir_find(0, 2, 'hA2) != null && model.dir_find(2, 2, 'hB1) != null,
                  "new orders stay");
      at(now_ts + 15 * 1024);
      cancel(0, 2, 1, Sell, 'hA2);
      expect_kinds("cancel of the order in the reused handle", "X/L");
      cancel(2, 2, 0, Buy, 'hB1);
      expect_kinds("cancel of the other order in a reused handle", "X/L");
      check_state("defer reuse");
    endtask

    // ---------------------------------------------------------------------------
    // FULL WHEEL
    // ---------------------------------------------------------------------------
    task test_wheel_full();
      order_ref_t young[$];
      longint unsigned t;
      longint unsigned due;
      longint unsigned first_cancel;
      longint unsigned last_cancel;
      int skipped = 0;
      real per_fire;
      ready_percent = 100;
      gap_percent   = 0;
      for (int i = 0; i < 4; i++) start_instrument(i, defer_cfg(15 * 1024));
      for (int l = 0; l < NumLanes; l++) open_session(l, 2);
      add(0, 2, 0, Buy, ORD_LIMIT, 'hE0, price_of(0, 10), 10);
      drain();

      // 4,097 young orders, then a cancel of each
      t = bucket_ts(bucket_of(now_ts) + 20);
      at(t);
      ts_step = 1;
      for (int n = 0; n <= WheelEntries; n++) begin
        order_ref_t r;
        r.lane = n % NumLanes;
        r.session = 2;
        r.instrument = (n / NumLanes) % 4;
        r.side = n % 2;
        r.coid = 'h1000 + n;
        r.price = price_of(r.instrument, (r.side == Buy) ? n % 200 : 300 + n % 200);
        add(r.lane, r.session, r.instrument, r.side, ORD_LIMIT, r.coid, r.price, 1 + n % 50);
        young.push_back(r);
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
      foreach (young[n]) begin
        cancel(young[n].lane, young[n].session, young[n].instrument, young[n].side, young[n].coid);
        if (n < WheelEntries) expect_kinds("cancel into the wheel", "D/");
        else expect_reject("cancel with 4,096 cancels waiting", RSN_WHEEL_FULL);
        if (n == 0) first_cancel = last_seq;
        if (n == WheelEntries - 1) last_cancel = last_seq;
        if (young[n].lane == 0 && young[n].instrument == 0 && n < WheelEntries) skipped++;
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
      expect_true(wheel_pending == WheelEntries, "wheel full in the model");
      expect_true(young[WheelEntries].lane == 0 && young[WheelEntries].instrument == 0,
                  "the refused order belongs to the mass cancel below");
      check_state("wheel full");

      // a mass cancel finds the wheel full: the old order goes, the young one stays
      mass_cancel(0, 2, 0, SIDE_BOTH);
      expect_kinds("mass cancel with the wheel full", "CS/L");
      expect_summary("mass cancel with the wheel full", RSN_MASS_CANCEL, 1, 0, 1, skipped);
      check_state("mass cancel with the wheel full");

      // every cancel fires on one time event
      time_event(bucket_ts(bucket_of(now_ts) + 40));
      expect_true(last_reports == WheelEntries && last_md == WheelEntries,
                  "every deferred cancel fires");
      expect_fire("first cancel deferred", 0, young[0].coid, 0, due_ts(t, 15 * 1024), first_cancel);
      due = due_ts(t + WheelEntries - 1, 15 * 1024);
      expect_fire("last cancel deferred", WheelEntries - 1, young[WheelEntries-1].coid, 0, due,
                  last_cancel);
      drain();
      per_fire = real'(done_cycle[last_cancel] - done_cycle[first_cancel]) / real'(WheelEntries - 1);
      $display("MEASURE wheel_fire_cycles_per_cancel %.2f", per_fire);
      cancel(0, 2, 0, young[WheelEntries].side, young[WheelEntries].coid);
      expect_kinds("cancel of the order the full wheel refused, now old", "X/L");
      check_state("wheel drained");
      if (per_fire > 4.1)
        abort($sformatf("%.2f cycles per fired cancel, one issue slot is 4", per_fire));
    endtask

    // ---------------------------------------------------------------------------
    // SELF-TRADE PREVENTION
    // ---------------------------------------------------------------------------
    // Lane 0 session 1 trades, lane 2 session 5 rests under the same account, lane 1 session 1 under another.
    task stp_sessions();
      open_session(0, 1);
      open_session(1, 1);
      open_session(2, 5);
      share_account(2, 5, 0, 1);
    endtask

    // Cancel what still rests on an instrument, after its dwell and any deferred cancel have passed.
    task clear_instrument(int instrument);
      amp_order left[$];
      foreach (model.orders[handle])
        if (model.orders[handle].instrument == instrument) left.push_back(model.orders[handle]);
      if (left.size() == 0) return;
      at(now_ts + model.live[instrument].cfg.dwell + 2 * (longint'(1) << model.bucket_shift));
      foreach (left[k])
        if (model.dir_find(left[k].lane, left[k].session, left[k].coid) == left[k])
          cancel(left[k].lane, left[k].session, instrument, left[k].side, left[k].coid);
      expect_true(!instrument_busy(instrument), "instrument cleared");
    endtask

    function bit instrument_busy(int instrument);
      foreach (model.orders[handle]) if (model.orders[handle].instrument == instrument) return 1'b1;
      return 1'b0;
    endfunction

    // two resting orders on one level, then a FOK of the first account
    task fok_case(int i, bit twin_first, int unsigned qty, longint unsigned coid, string label,
                  string kinds);
      add(twin_first ? 2 : 1, twin_first ? 5 : 1, i, Sell, ORD_LIMIT, coid, 303, 10);
      add(twin_first ? 1 : 2, twin_first ? 1 : 5, i, Sell, ORD_LIMIT, coid + 1, 303, 10);
      add(0, 1, i, Buy, ORD_FOK, coid + 2, 303, qty);
      expect_kinds(label, kinds);
      if (kinds == "AC/") expect_cancelled(label, RSN_FOK_KILL, qty);
      clear_instrument(i);
    endtask

    // each case gives its expected kinds by STP mode: off, cancel resting, cancel aggressor, cancel both
    task stp_round(int i, stp_mode_e mode);
      string one_level[4] = '{"AFFFFFF/TTTL", "AFFCFF/TTLL", "AFFC/TL", "AFFCC/TL"};
      string two_levels[4] = '{"AFFFF/TLTL", "ACFF/LTLL", "AC/", "ACC/L"};
      string fok_twin_first[4] = '{"AFF/TL", "ACFF/TL", "AC/", "AC/"};
      string fok_twin_short[4] = '{"AFFFF/TTL", "AC/", "AC/", "AC/"};
      string fok_other_first[4] = '{"AFF/TL", "AFF/TL", "AFF/TL", "AFF/TL"};
      string fok_other_short[4] = '{"AFFFF/TTL", "AC/", "AC/", "AC/"};
      string replace_kinds[4] = '{"RFFFF/TTLL", "RFFC/TLLL", "RFFC/TLL", "RFFCC/TLL"};
      string tag = $sformatf("instrument %0d, STP %s", i, mode.name());
      longint unsigned c = 'h1000 * (i + 1);

      // one level: other, same account, other
      add(1, 1, i, Sell, ORD_LIMIT, c + 1, 300, 10);
      add(2, 5, i, Sell, ORD_LIMIT, c + 2, 300, 10);
      add(1, 1, i, Sell, ORD_LIMIT, c + 3, 300, 10);
      add(0, 1, i, Buy, ORD_LIMIT, c + 4, 300, 25);
      expect_kinds({tag, ": one level"}, one_level[mode]);
      if (mode != STP_OFF)
        expect_stp({tag, ": one level"}, 3, (mode == STP_AGGRESSOR) ? c + 4 : c + 2);
      if (mode == STP_BOTH) expect_stp({tag, ": aggressor after the resting order"}, 4, c + 4);
      if (mode == STP_AGGRESSOR) expect_qty({tag, ": aggressor remainder"}, 3, 15, 0, 10);
      clear_instrument(i);

      // across levels: same account first, other behind it
      add(2, 5, i, Sell, ORD_LIMIT, c + 5, 301, 10);
      add(1, 1, i, Sell, ORD_LIMIT, c + 6, 302, 10);
      add(0, 1, i, Buy, ORD_LIMIT, c + 7, 302, 15);
      expect_kinds({tag, ": two levels"}, two_levels[mode]);
      clear_instrument(i);

      // FOK: the check leaves out what STP would cancel and stops where it would cancel the aggressor
      fok_case(i, 1'b1, 20, c + 8, {tag, ": FOK short of volume, same account first"},
               fok_twin_short[mode]);
      fok_case(i, 1'b1, 10, c + 11, {tag, ": FOK, same account first"}, fok_twin_first[mode]);
      fok_case(i, 1'b0, 15, c + 12, {tag, ": FOK short of volume, other first"},
               fok_other_short[mode]);
      fok_case(i, 1'b0, 10, c + 14, {tag, ": FOK, other first"}, fok_other_first[mode]);

      // a crossing replace uses the account stored with the order, not the one its message carries
      add(0, 1, i, Buy, ORD_LIMIT, c + 16, 290, 20);
      add(1, 1, i, Sell, ORD_LIMIT, c + 17, 300, 10);
      add(2, 5, i, Sell, ORD_LIMIT, c + 18, 300, 10);
      share_account(0, 1, 1, 1);
      replace(0, 1, i, Buy, c + 16, 300, 20);
      session_account.delete(1);
      expect_kinds({tag, ": crossing replace"}, replace_kinds[mode]);
      if (mode != STP_OFF)
        expect_stp({tag, ": crossing replace"}, 3, (mode == STP_AGGRESSOR) ? c + 16 : c + 18);
      clear_instrument(i);
    endtask

    // Resting orders of the same account that MRT still protects (DR-8).
    task stp_young_round(int i, stp_mode_e mode);
      string tag = $sformatf("instrument %0d, STP %s, young", i, mode.name());
      string eligible_later[4] = '{"", "ACFF/TLL", "AC/", "ACC/L"};
      longint unsigned c = 'h1000 * (i + 1);
      longint unsigned t;
      int unsigned dwell = model.live[i].cfg.dwell;

      // a young order of the same account first on the level
      t = now_ts + 10;
      at(t);
      add(2, 5, i, Sell, ORD_LIMIT, c + 1, 300, 10);
      add(1, 1, i, Sell, ORD_LIMIT, c + 2, 300, 10);
      add(0, 1, i, Buy, ORD_LIMIT, c + 3, 300, 15);
      expect_kinds({tag, ": young resting order first"}, "AC/");
      expect_stp({tag, ": aggressor cancelled instead"}, 1, c + 3);
      add(0, 1, i, Buy, ORD_FOK, c + 4, 300, 10);
      expect_kinds({tag, ": FOK stopped by a young resting order"}, "AC/");
      expect_cancelled({tag, ": FOK stopped by a young resting order"}, RSN_FOK_KILL, 10);
      at(t + dwell);
      add(0, 1, i, Buy, ORD_LIMIT, c + 5, 300, 15);
      expect_kinds({tag, ": same order once eligible"}, eligible_later[mode]);
      clear_instrument(i);

      // an eligible fill, then a young order of the same account
      t = now_ts + 10;
      at(t);
      add(1, 1, i, Sell, ORD_LIMIT, c + 6, 301, 10);
      at(t + dwell);
      add(2, 5, i, Sell, ORD_LIMIT, c + 7, 301, 10);
      add(0, 1, i, Buy, ORD_LIMIT, c + 8, 301, 15);
      expect_kinds({tag, ": fill, then a young resting order"}, "AFFC/TL");
      expect_stp({tag, ": aggressor cancelled after the fill"}, 3, c + 8);
      clear_instrument(i);

      // an eligible order of the same account, then a young one
      t = now_ts + 10;
      at(t);
      add(2, 5, i, Sell, ORD_LIMIT, c + 9, 302, 10);
      at(t + dwell);
      add(2, 5, i, Sell, ORD_LIMIT, c + 10, 302, 10);
      add(0, 1, i, Buy, ORD_LIMIT, c + 11, 302, 20);
      expect_kinds({tag, ": eligible then young"}, (mode == STP_AGGRESSOR) ? "AC/" : "ACC/L");
      if (mode != STP_AGGRESSOR) begin
        expect_stp({tag, ": eligible order cancelled"}, 1, c + 9);
        expect_stp({tag, ": aggressor stopped by the young one"}, 2, c + 11);
      end
      clear_instrument(i);
    endtask

    task test_stp();
      longint unsigned t;
      longint unsigned due;
      longint unsigned cancel_seq;
      for (int i = 0; i < 4; i++) start_instrument(i, with_stp(open_cfg(), stp_mode_e'(i)));
      start_instrument(4, with_stp(make_cfg(1, 1, 0, 512, 1000, 5000, MRT_REJECT), STP_RESTING));
      start_instrument(5, with_stp(make_cfg(1, 1, 0, 512, 1000, 5000, MRT_REJECT), STP_AGGRESSOR));
      start_instrument(6, with_stp(defer_cfg(5000), STP_BOTH));
      start_instrument(7, with_stp(defer_cfg(5000), STP_RESTING));
      stp_sessions();

      add(0, 1, 0, Sell, ORD_LIMIT, 'h1, 300, 10);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h2, 300, 10);
      expect_kinds("same session, STP off", "AFF/TL");
      for (int i = 0; i < 4; i++) stp_round(i, stp_mode_e'(i));
      check_state("STP modes");
      stp_young_round(4, STP_RESTING);
      stp_young_round(5, STP_AGGRESSOR);
      stp_young_round(6, STP_BOTH);
      check_state("STP against young orders");

      // a resting order with a deferred cancel: protected while young, cancelled by STP once eligible
      t = bucket_ts(bucket_of(now_ts) + 2) + 100;
      at(t);
      add(2, 5, 7, Sell, ORD_LIMIT, 'h71, 305, 10);
      cancel_seq = defer(2, 5, 7, Sell, 'h71);
      due = due_ts(t, 5000);
      expect_true(t + 5000 < due, "eligible before the due bucket");
      add(0, 1, 7, Buy, ORD_IOC, 'h72, 305, 10);
      expect_kinds("STP against a young order with a cancel pending", "AC/");
      at(t + 5000);
      add(0, 1, 7, Buy, ORD_IOC, 'h73, 305, 10);
      expect_kinds("STP against an eligible order with a cancel pending", "ACC/L");
      expect_stp("resting order with a cancel pending", 1, 'h71);
      expect_cancelled("IOC remainder after the STP cancel", RSN_IOC_REMAINDER, 10);
      time_event(due);
      expect_kinds("deferred cancel of an order STP removed", "Z/");
      expect_fire("deferred cancel of an order STP removed", 0, 'h71, 1, due, cancel_seq);
      check_state("stp");
    endtask

    // ---------------------------------------------------------------------------
    // WALKS: MASS CANCEL, SESSION DOWN, PURGE, LANE DOWN
    // ---------------------------------------------------------------------------
    // Session 0/1 walks, lane 1 session 1 holds orders beside it.
    task walk_choice();
      // instrument 0 holds fewer orders than the session: its levels are walked
      add(0, 1, 0, Buy, ORD_LIMIT, 'h201, price_of(0, 100), 10);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h202, price_of(0, 102), 10);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h2F0, price_of(0, 102), 10);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h203, price_of(0, 101), 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h204, price_of(0, 300), 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h205, price_of(0, 299), 10);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h206, price_of(0, 102), 10);
      for (int k = 0; k < 10; k++)
        add(0, 1, 1, Buy, ORD_LIMIT, 'h210 + k, price_of(1, 100 + k), 10);
      mass_cancel(0, 1, 0, SIDE_BOTH);
      expect_kinds("level walk", "CCCCCCS/LLLLLL");
      expect_walk("level walk", '{'h202, 'h206, 'h203, 'h201, 'h205, 'h204});
      expect_summary("level walk", RSN_MASS_CANCEL, 6, 0, 0, 0);
      expect_true(last_rpt(0).reason == RSN_MASS_CANCEL && last_rpt(0).leaves == 0,
                  "mass cancel reason");

      // one side: fewer orders on the named side than the session holds, but not on both sides
      for (int k = 0; k < 20; k++)
        add(1, 1, 2, Sell, ORD_LIMIT, 'h2A0 + k, price_of(2, 300 + k), 10);
      for (int k = 0; k < 3; k++) add(1, 1, 2, Buy, ORD_LIMIT, 'h2C0 + k, price_of(2, 90 + k), 10);
      add(0, 1, 2, Sell, ORD_LIMIT, 'h223, price_of(2, 299), 10);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h221, price_of(2, 100), 10);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h222, price_of(2, 101), 10);
      mass_cancel(0, 1, 2, Buy);
      expect_walk("level walk of the buy side", '{'h222, 'h221});
      expect_summary("level walk of the buy side", RSN_MASS_CANCEL, 2, 0, 0, 0);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h221, price_of(2, 100), 10);
      add(0, 1, 2, Buy, ORD_LIMIT, 'h222, price_of(2, 101), 10);
      mass_cancel(0, 1, 2, SIDE_BOTH);
      expect_walk("session walk of both sides", '{'h223, 'h221, 'h222});
      expect_summary("session walk of both sides", RSN_MASS_CANCEL, 3, 0, 0, 0);

      // as many orders on the instrument as in the session: session walk; one fewer: level walk
      for (int round = 0; round < 2; round++) begin
        add(0, 1, 3, Buy, ORD_LIMIT, 'h231, price_of(3, 100), 10);
        add(0, 1, 3, Buy, ORD_LIMIT, 'h232, price_of(3, 101), 10);
        for (int k = 0; k < 10 - round; k++)
        add(1, 1, 3, Sell, ORD_LIMIT, 'h2E0 + k, price_of(3, 300 + k), 10);
        expect_true(model.orders.num() == 46 - round, "orders counted for the walk choice");
        mass_cancel(0, 1, 3, SIDE_BOTH);
        if (round == 0) expect_walk("equal counts: session walk", '{'h231, 'h232});
        else expect_walk("one order fewer: level walk", '{'h232, 'h231});
        for (int k = 0; k < 10 - round; k++) cancel(1, 1, 3, Sell, 'h2E0 + k);
      end

      // the session's orders of instrument 1 equal the instrument's, entry order
      mass_cancel(0, 1, 1, SIDE_BOTH);
      expect_walk("session walk of instrument 1",
                  '{'h210, 'h211, 'h212, 'h213, 'h214, 'h215, 'h216, 'h217, 'h218, 'h219});
      mass_cancel(1, 1, 255, SIDE_BOTH);
      expect_summary("mass cancel of every instrument", RSN_MASS_CANCEL, 24, 0, 0, 0);
      mass_cancel(1, 1, 255, SIDE_BOTH);
      expect_kinds("mass cancel with nothing to cancel", "S/");
      expect_summary("mass cancel with nothing to cancel", RSN_MASS_CANCEL, 0, 0, 0, 0);
      check_state("walk choice");
    endtask

    // instrument 5 reject, 6 defer, 7 reject with a short dwell; dwells of 5,000 ns
    task walk_mrt();
      longint unsigned t;
      longint unsigned due;
      longint unsigned mass_seq;
      longint unsigned cancel_seq;

      // every instrument, each order under its own instrument's settings
      t = now_ts + 10;
      at(t);
      add(0, 1, 0, Buy, ORD_LIMIT, 'h301, price_of(0, 100), 10);
      add(0, 1, 5, Buy, ORD_LIMIT, 'h302, price_of(5, 100), 10);
      add(0, 1, 6, Buy, ORD_LIMIT, 'h303, price_of(6, 100), 10);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h3F0, price_of(0, 100), 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h304, price_of(0, 300), 10);
      at(t + 2000);
      mass_cancel(0, 1, 255, SIDE_BOTH);
      expect_kinds("mass cancel of every instrument, mixed settings", "CDCS/LL");
      expect_walk("mass cancel of every instrument", '{'h301, 'h303, 'h304});
      expect_summary("mass cancel of every instrument", RSN_MASS_CANCEL, 2, 1, 1, 0);
      expect_true(last_rpt(1).reason == RSN_MASS_CANCEL, "DEFERRED of a mass cancel");
      mass_seq = last_seq;
      due = due_ts(t + 20, 5000);

      // orders with a deferred cancel are skipped (DR-14)
      mass_cancel(0, 1, 6, SIDE_BOTH);
      expect_kinds("mass cancel over a deferred cancel", "S/");
      expect_summary("mass cancel over a deferred cancel", RSN_MASS_CANCEL, 0, 0, 0, 1);
      mass_cancel(0, 1, 255, SIDE_BOTH);
      expect_summary("young and deferred", RSN_MASS_CANCEL, 0, 0, 1, 1);
      time_event(due);
      expect_kinds("deferred cancel of the mass cancel", "C/L");
      expect_fire("deferred cancel of the mass cancel", 0, 'h303, 0, due, mass_seq);
      mass_cancel(0, 1, 5, SIDE_BOTH);
      expect_summary("order of instrument 5 at its dwell", RSN_MASS_CANCEL, 1, 0, 0, 0);

      // a cancel deferred before a mass cancel of its level (DR-14)
      t = bucket_ts(bucket_of(now_ts) + 1) + 10;
      at(t);
      add(0, 1, 6, Buy, ORD_LIMIT, 'h311, price_of(6, 110), 10);
      add(1, 1, 6, Buy, ORD_LIMIT, 'h3F1, price_of(6, 110), 10);
      add(0, 1, 6, Buy, ORD_LIMIT, 'h312, price_of(6, 110), 10);
      cancel_seq = defer(0, 1, 6, Buy, 'h311);
      mass_cancel(0, 1, 6, Buy);
      expect_kinds("mass cancel of a level with a deferred cancel", "DS/");
      expect_walk("mass cancel of a level with a deferred cancel", '{'h312});
      expect_summary("mass cancel of a level with a deferred cancel", RSN_MASS_CANCEL, 0, 1, 0, 1);
      mass_seq = last_seq;
      due = due_ts(t + 20, 5000);
      expect_true(due_ts(t, 5000) == due, "both due in one bucket");
      time_event(due);
      expect_kinds("both deferred cancels", "CC/LL");
      expect_fire("cancel message first", 0, 'h311, 0, due, cancel_seq);
      expect_fire("mass cancel second", 1, 'h312, 0, due, mass_seq);

      // a commit raises the dwell of a level whose young bits were cleared under the short one (DR-6)
      t = now_ts + 10;
      at(t);
      add(0, 1, 7, Buy, ORD_LIMIT, 'h321, price_of(7, 120), 10);
      at(t + 6000);
      add(0, 1, 7, Buy, ORD_LIMIT, 'h322, price_of(7, 120), 10);
      at(t + 6500);
      add(1, 1, 7, Buy, ORD_LIMIT, 'h3F2, price_of(7, 120), 10);
      at(t + 6700);
      cancel(1, 1, 7, Buy, 'h3F2);
      expect_kinds("cancel after the short dwell", "X/L");
      set_state(7, TS_HALTED);
      commit(7, make_cfg(1, 1, 0, 512, 1000, 5000, MRT_REJECT), CMT_OK);
      set_state(7, TS_CONTINUOUS);
      at(t + 7500);
      mass_cancel(0, 1, 7, SIDE_BOTH);
      expect_kinds("mass cancel after the dwell was raised", "CS/L");
      expect_walk("mass cancel after the dwell was raised", '{'h321});
      expect_summary("mass cancel after the dwell was raised", RSN_MASS_CANCEL, 1, 0, 1, 0);
      at(t + 11_000);
      mass_cancel(0, 1, 7, SIDE_BOTH);
      expect_walk("mass cancel at the raised dwell", '{'h322});

      // one level mixing old and young orders, in reject and in defer mode
      for (int i = 5; i <= 6; i++) begin
        longint unsigned c = 'h100 * i;
        t = bucket_ts(bucket_of(now_ts) + 1) + 10;
        at(t);
        add(0, 1, i, Sell, ORD_LIMIT, c + 1, price_of(i, 330), 10);
        add(1, 1, i, Sell, ORD_LIMIT, c + 2, price_of(i, 330), 10);
        add(0, 1, i, Sell, ORD_LIMIT, c + 3, price_of(i, 330), 10);
        at(t + 5000);
        add(0, 1, i, Sell, ORD_LIMIT, c + 4, price_of(i, 330), 10);
        add(1, 1, i, Sell, ORD_LIMIT, c + 5, price_of(i, 330), 10);
        add(0, 1, i, Sell, ORD_LIMIT, c + 6, price_of(i, 330), 10);
        at(t + 5300);
        mass_cancel(0, 1, i, SIDE_BOTH);
        if (i == 5) begin
          expect_kinds("mixed level, reject mode", "CCS/LL");
          expect_walk("mixed level, reject mode", '{c + 1, c + 3});
          expect_summary("mixed level, reject mode", RSN_MASS_CANCEL, 2, 0, 2, 0);
        end else begin
          expect_kinds("mixed level, defer mode", "CCDDS/LL");
          expect_walk("mixed level, defer mode", '{c + 1, c + 3, c + 4, c + 6});
          expect_summary("mixed level, defer mode", RSN_MASS_CANCEL, 2, 2, 0, 0);
          mass_seq = last_seq;
          due = due_ts(t + 5020, 5000);
          expect_true(due_ts(t + 5000, 5000) == due, "young orders due in one bucket");
          time_event(due);
          expect_kinds("deferred cancels of the mixed level", "CC/LL");
          expect_fire("first young order", 0, c + 4, 0, due, mass_seq);
          expect_fire("second young order", 1, c + 6, 0, due, mass_seq);
        end
        clear_instrument(i);
      end
      check_state("walks under MRT");
    endtask

    task walk_session_down();
      longint unsigned t;
      longint unsigned cancel_seq;
      open_session(4, 7);
      t = now_ts + 10;
      at(t);
      add(4, 7, 6, Buy, ORD_LIMIT, 'h401, price_of(6, 140), 10);
      cancel_seq = defer(4, 7, 6, Buy, 'h401);
      add(4, 7, 0, Sell, ORD_LIMIT, 'h402, price_of(0, 320), 10);
      add(4, 7, 5, Buy, ORD_LIMIT, 'h403, price_of(5, 140), 10);
      add(4, 7, 0, Buy, ORD_LIMIT, 'h404, price_of(0, 100), 10);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h4F0, price_of(0, 100), 10);
      close_session(4, 7, 1'b1);
      expect_kinds("session down with cancel", "MCCCC/LLLL");
      expect_walk("session down with cancel", '{'h401, 'h402, 'h403, 'h404});
      expect_true(last_rpt(1).reason == RSN_DISCONNECT && last_rpt(4).reason == RSN_DISCONNECT,
                  "session down cancels give DISCONNECT");
      add(4, 7, 0, Buy, ORD_LIMIT, 'h405, price_of(0, 100), 10);
      expect_reject("add after the session went down", RSN_SESSION_CLOSED);
      mass_cancel(4, 7, 255, SIDE_BOTH);
      expect_reject("mass cancel of a closed session", RSN_SESSION_CLOSED);
      time_event(due_ts(t, 5000));
      expect_kinds("deferred cancel after session down", "Z/");
      expect_fire("deferred cancel after session down", 0, 'h401, 1, due_ts(t, 5000), cancel_seq);
      open_session(4, 7);
      add(4, 7, 0, Buy, ORD_LIMIT, 'h406, price_of(0, 100), 10);
      close_session(4, 7);
      expect_kinds("session down without cancel", "M/");
      open_session(4, 7);
      mass_cancel(4, 7, 0, Buy);
      expect_walk("mass cancel after the session opened again", '{'h406});
      cancel(1, 1, 0, Buy, 'h4F0);
      check_state("session down");
    endtask

    task walk_purge();
      longint unsigned t;
      longint unsigned cancel_seq;
      open_session(4, 7);
      t = now_ts + 10;
      at(t);
      add(0, 1, 6, Buy, ORD_LIMIT, 'h501, price_of(6, 100), 10);
      add(1, 1, 6, Buy, ORD_LIMIT, 'h502, price_of(6, 102), 10);
      add(0, 1, 6, Buy, ORD_LIMIT, 'h503, price_of(6, 102), 10);
      add(4, 7, 6, Buy, ORD_LIMIT, 'h504, price_of(6, 101), 10);
      add(1, 1, 6, Sell, ORD_LIMIT, 'h505, price_of(6, 300), 10);
      add(0, 1, 6, Sell, ORD_LIMIT, 'h506, price_of(6, 299), 10);
      add(1, 1, 6, Sell, ORD_LIMIT, 'h507, price_of(6, 299), 10);
      cancel_seq = defer(0, 1, 6, Buy, 'h503);
      admin(ADM_STATE, 6, TS_CONTINUOUS, 0, 0, 0, 1'b1);
      expect_kinds("purge flag without a change to halted", "M/S");
      halt_and_purge(6);
      expect_kinds("halt with purge", "MCCCCCCC/SLLLLLLL");
      expect_walk("halt with purge", '{'h502, 'h503, 'h504, 'h501, 'h506, 'h507, 'h505});
      expect_true(last_rpt(1).reason == RSN_PURGE && last_rpt(7).reason == RSN_PURGE,
                  "purge reason");
      time_event(due_ts(t + 20, 5000));
      expect_kinds("deferred cancel after the purge", "Z/");
      expect_fire("deferred cancel after the purge", 0, 'h503, 1, due_ts(t + 20, 5000), cancel_seq);
      set_state(6, TS_CONTINUOUS);
      check_state("purge");
    endtask

    task walk_lane_down();
      rpt_rec_t summary;
      longint unsigned t;
      longint unsigned cancel_seq;
      open_session(3, 7);
      open_session(3, 900);
      open_session(3, 2);
      open_session(5, 2);
      t = now_ts + 10;
      at(t);
      add(3, 7, 0, Buy, ORD_LIMIT, 'h601, price_of(0, 100), 10);
      add(3, 900, 0, Sell, ORD_LIMIT, 'h602, price_of(0, 300), 10);
      add(3, 2, 1, Buy, ORD_LIMIT, 'h603, price_of(1, 100), 10);
      add(5, 2, 0, Buy, ORD_LIMIT, 'h6F0, price_of(0, 100), 10);
      add(3, 7, 5, Buy, ORD_LIMIT, 'h604, price_of(5, 150), 10);
      add(3, 2, 6, Buy, ORD_LIMIT, 'h605, price_of(6, 150), 10);
      cancel_seq = defer(3, 2, 6, Buy, 'h605);
      add(3, 900, 0, Buy, ORD_LIMIT, 'h606, price_of(0, 99), 10);
      lane_down(3);
      expect_kinds("lane down", "CCCCCCS/LLLLLL");
      expect_walk("lane down", '{'h603, 'h605, 'h601, 'h604, 'h602, 'h606});
      expect_summary("lane down", RSN_DISCONNECT, 6, 0, 0, 0);
      summary = last_rpt(6);
      expect_true(last_rpt(0).reason == RSN_DISCONNECT, "lane-down cancels give DISCONNECT");
      expect_true(
          summary.lane == 3 && summary.session == 0 && summary.coid == 0 && summary.instrument == 0,
          "lane-down summary carries the lane");
      time_event(due_ts(t + 50, 5000));
      expect_kinds("deferred cancel after lane down", "Z/");
      expect_fire("deferred cancel after lane down", 0, 'h605, 1, due_ts(t + 50, 5000), cancel_seq);
      lane_down(3);
      expect_kinds("lane down with no orders", "S/");
      expect_summary("lane down with no orders", RSN_DISCONNECT, 0, 0, 0, 0);
      expect_true(model.dir_find(5, 2, 'h6F0) != null, "other lane keeps its order");
      cancel(5, 2, 0, Buy, 'h6F0);
      check_state("lane down");
    endtask

    // Walks right behind adds and cancels of neighbouring orders of one session list (DR-7).
    task walk_back_to_back();
      open_session(6, 3);
      drain();
      gap_percent = 0;
      for (int round = 0; round < 2; round++) begin
        longint unsigned c = 'h700 + 'h40 * round;
        ready_percent = (round == 0) ? 100 : 30;
        for (int k = 0; k < 6; k++)
        add(6, 3, k % 3, Buy, ORD_LIMIT, c + k, price_of(k % 3, 100 + k), 10);
        cancel(6, 3, 2, Buy, c + 2);
        mass_cancel(6, 3, 255, SIDE_BOTH);
        expect_walk("mass cancel right behind adds and a cancel", '{c, c + 1, c + 3, c + 4, c + 5});
        for (int k = 0; k < 6; k++)
        add(6, 3, k % 3, Sell, ORD_LIMIT, c + 8 + k, price_of(k % 3, 300 + k), 10);
        cancel(6, 3, 1, Sell, c + 12);
        lane_down(6);
        expect_walk("lane down right behind adds and a cancel",
                    '{c + 8, c + 9, c + 10, c + 11, c + 13});
        open_session(6, 3);
        for (int k = 0; k < 4; k++) add(6, 3, 0, Buy, ORD_LIMIT, c + 16 + k, price_of(0, 100), 10);
        mass_cancel(6, 3, 0, Buy);
        add(6, 3, 0, Buy, ORD_LIMIT, c + 16, price_of(0, 100), 10);
        expect_kinds("add of a walked ID right behind the walk", "A/L");
        close_session(6, 3, 1'b1);
        expect_walk("session down right behind an add", '{c + 16});
        open_session(6, 3);
        check_state($sformatf("walks back to back, round %0d", round));
      end
      ready_percent = 70;
    endtask

    task test_walks();
      start_instrument(0, plain_cfg());
      start_instrument(1, plain_cfg());
      start_instrument(2, plain_cfg());
      start_instrument(3, plain_cfg());
      start_instrument(5, make_cfg(1, 1, 0, 512, 1000, 5000, MRT_REJECT));
      start_instrument(6, defer_cfg(5000));
      start_instrument(7, make_cfg(1, 1, 0, 512, 1000, 100, MRT_REJECT));
      open_session(0, 1);
      open_session(1, 1);
      walk_choice();
      walk_mrt();
      walk_session_down();
      walk_purge();
      walk_lane_down();
      walk_back_to_back();
    endtask

    // Level walks pass over orders of another session of the same lane and of the same session
    // number on another lane, and a late deferred cancel reports the key it was deferred under.
    task test_walk_keys();
      rpt_rec_t rec;
      longint unsigned t;
      longint unsigned due;
      longint unsigned mass_seq;
      longint unsigned cancel_seq;
      start_instrument(0, plain_cfg());
      start_instrument(1, defer_cfg(3000));
      open_session(1, 2);
      open_session(1, 3);
      open_session(0, 2);

      // mixed keys on the walked levels
      add(1, 2, 0, Buy, ORD_LIMIT, 'hA1, price_of(0, 100), 10);
      add(1, 3, 0, Buy, ORD_LIMIT, 'hB1, price_of(0, 100), 10);
      add(0, 2, 0, Buy, ORD_LIMIT, 'hC1, price_of(0, 101), 10);
      add(1, 2, 0, Buy, ORD_LIMIT, 'hA2, price_of(0, 101), 10);
      for (int k = 0; k < 4; k++) add(1, 2, 0, Sell, ORD_LIMIT, 'hA8 + k, price_of(0, 300 + k), 10);
      mass_cancel(1, 2, 0, Buy);
      expect_walk("level walk among other keys", '{'hA2, 'hA1});
      expect_summary("level walk among other keys", RSN_MASS_CANCEL, 2, 0, 0, 0);
      cancel(1, 3, 0, Buy, 'hB1);
      expect_kinds("order of another session of the lane stays", "X/L");
      cancel(0, 2, 0, Buy, 'hC1);
      expect_kinds("order of the same session number on another lane stays", "X/L");

      // a deferral by message and one by the walk, both late after a fill
      t = bucket_ts(bucket_of(now_ts) + 2) + 10;
      at(t);
      add(1, 2, 1, Sell, ORD_LIMIT, 'hD1, price_of(1, 300), 10);
      add(1, 3, 1, Sell, ORD_LIMIT, 'hE1, price_of(1, 300), 10);
      add(0, 2, 1, Sell, ORD_LIMIT, 'hF1, price_of(1, 300), 10);
      cancel_seq = defer(1, 3, 1, Sell, 'hE1);
      mass_cancel(1, 2, 1, Sell);
      expect_kinds("young order of the walking session", "DS/");
      expect_walk("young order of the walking session", '{'hD1});
      expect_summary("young order of the walking session", RSN_MASS_CANCEL, 0, 1, 0, 0);
      mass_seq = last_seq;
      add(0, 2, 1, Buy, ORD_IOC, 'hF9, price_of(1, 300), 20);
      due = due_ts(t, 3000);
      expect_true(due_ts(t + 20, 3000) == due, "both cancels due in one bucket");
      time_event(due);
      expect_kinds("both deferred cancels late", "ZZ/");
      expect_fire("cancel message first", 0, 'hE1, 1, due, cancel_seq);
      rec = last_rpt(0);
      expect_true(rec.lane == 1 && rec.session == 3 && rec.instrument == 1 && rec.side == Sell,
                  "DEFER_LATE of the message names its lane and session");
      expect_fire("walk second", 1, 'hD1, 1, due, mass_seq);
      rec = last_rpt(1);
      expect_true(rec.lane == 1 && rec.session == 2 && rec.instrument == 1 && rec.side == Sell,
                  "DEFER_LATE of the walk names the order's lane and session");
      cancel(0, 2, 1, Sell, 'hF1);
      expect_kinds("order of another lane stays", "X/L");
      check_state("walk keys");
    endtask

    // A session holds every handle but one on instrument 0 and one order on instrument 1 (DR-12).
    task test_dr12();
      longint unsigned mass_seq;
      longint unsigned next_seq;
      longint unsigned stall;
      longint unsigned walk;
      int held;
      ready_percent = 100;
      gap_percent   = 0;
      start_instrument(0, plain_cfg());
      start_instrument(1, plain_cfg());
      open_session(2, 3);
      open_session(4, 4);
      ts_step = 1;
      while (model.orders.num() < NumOrders - 1) begin
        int side = $urandom_range(1);
        longint unsigned coid;
        int price;
        do coid = {$urandom, $urandom}; while (model.dir_find(2, 3, coid) != null);
        price = price_of(0, (side == Buy) ? $urandom_range(255) : $urandom_range(511, 256));
        add(2, 3, 0, side, ORD_LIMIT, coid, price, $urandom_range(100, 1));
        expect_true(last_kinds() == "A/L" || last_rpt(0).reason == RSN_DIRECTORY_FULL,
                    "add of the large session");
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
      add(2, 3, 1, Buy, ORD_LIMIT, 'hB, price_of(1, 100), 10);
      expect_kinds("the one order on instrument 1", "A/L");
      check_state("store full");

      // the mass cancel and an event right behind it
      held = model.orders.num();
      mass_cancel(2, 3, 1, SIDE_BOTH);
      expect_kinds("mass cancel of the one order", "CS/L");
      mass_seq = last_seq;
      add(4, 4, 1, Sell, ORD_LIMIT, 'hC, price_of(1, 300), 10);
      next_seq = last_seq;
      drain();
      stall = accept_cycle[next_seq] - accept_cycle[mass_seq];
      $display("MEASURE dr12_mass_cancel_one_order_stall_cycles %0d", stall);
      $display("MEASURE dr12_mass_cancel_one_order_done_cycles %0d",
               done_cycle[mass_seq] - accept_cycle[mass_seq]);

      // the long walk, for comparison
      mass_cancel(2, 3, 0, SIDE_BOTH);
      expect_summary("mass cancel of the large session", RSN_MASS_CANCEL, held - 1, 0, 0, 0);
      mass_seq = last_seq;
      add(4, 4, 1, Sell, ORD_LIMIT, 'hD, price_of(1, 300), 10);
      next_seq = last_seq;
      drain();
      walk = accept_cycle[next_seq] - accept_cycle[mass_seq];
      $display("MEASURE dr12_mass_cancel_%0d_orders_stall_cycles %0d", held - 1, walk);
      $display("MEASURE dr12_walk_cycles_per_order %.2f", real'(walk) / real'(held - 1));
      check_state("dr12");
    endtask

    // ---------------------------------------------------------------------------
    // CALL AUCTION
    // ---------------------------------------------------------------------------
    task open_auction(int instrument, instr_cfg_t cfg);
      commit(instrument, cfg, CMT_OK);
      set_state(instrument, TS_AUCTION);
      expect_kinds($sformatf("instrument %0d to call auction", instrument), "M/S");
    endtask

    // Into continuous, with the status the model gives. The book crosses afterwards exactly when
    // the status is BOOK_CROSSED, and only OK changes the state.
    function int to_continuous(int instrument, string label);
      rpt_rec_t admin_rec;
      int status;
      trading_state_e previous = model.live[instrument].state;
      set_state(instrument, TS_CONTINUOUS);
      admin_rec = last_rpt(last_reports - 1);
      status = admin_rec.aux[31:24];
      expect_true(admin_rec.rtype == RPT_ADMIN, {label, ": the admin report comes last"});
      expect_true((status == CMT_BOOK_CROSSED) == model.crossed(instrument), $sformatf(
                  "%s: status %0d with the book %scrossed",
                  label,
                  status,
                  model.crossed(
                      instrument
                  ) ? "" : "not "
                  ));
      expect_true(model.live[instrument].state == ((status == CMT_OK) ? TS_CONTINUOUS : previous), {
                  label, ": state after the uncross"});
      return status;
    endfunction

    function void expect_uncross_price(string label, int price);
      expect_true(last_rpt(0).rtype == RPT_FILL && int'(last_rpt(0).price) == price, $sformatf(
                  "%s: model uncrosses with %s, expected a fill at %0d",
                  label,
                  rpt_string(
                      last_rpt(0)
                  ),
                  price
                  ));
    endfunction

    function void expect_uncross(int instrument, string label, string kinds, int price);
      void'(to_continuous(instrument, label));
      expect_kinds(label, kinds);
      expect_uncross_price(label, price);
    endfunction

    // DR-5: a bid of account A at 101 and asks of account A at 99 and of account X at 100.
    // Kinds by STP mode (off, cancel resting, cancel aggressor, cancel both) for asks entered
    // first and for the bid entered first.
    task dr5_round(int i, stp_mode_e mode, bit bid_first, bit young);
      string asks_first_kinds[4] = '{"FFM/TLLS", "CFFM/LTLLS", "CM/LS", "CCM/LLS"};
      string bid_first_kinds[4] = '{"FFM/TLLS", "CM/LS", "CFFM/LTLLS", "CCM/LLS"};
      string kinds = bid_first ? bid_first_kinds[mode] : asks_first_kinds[mode];
      string tag = $sformatf(
          "DR-5 on instrument %0d, STP %s, %s first%s",
          i,
          mode.name(),
          bid_first ? "bid" : "asks",
          young ? ", young" : ""
      );
      longint unsigned c = 'h5000 + 'h10 * i;
      longint unsigned entered;
      instr_cfg_t cfg = young ? make_cfg(1, 1, 0, 512, 1000, 5000, MRT_REJECT) : open_cfg();
      int status;

      open_auction(i, with_stp(cfg, mode));
      if (bid_first) add(0, 1, i, Buy, ORD_LIMIT, c + 1, 101, 10);
      add(2, 5, i, Sell, ORD_LIMIT, c + 2, 99, 10);
      add(1, 1, i, Sell, ORD_LIMIT, c + 3, 100, 10);
      if (!bid_first) add(0, 1, i, Buy, ORD_LIMIT, c + 1, 101, 10);
      expect_true(model.crossed(i), {tag, ": crossed in the auction"});
      entered = now_ts;

      // The admin event is stamped past the dwell, but MRT in the uncross goes by the last
      // message, so young orders stay protected.
      if (young) advance_to(entered + 6000);
      status = to_continuous(i, tag);
      if (young && mode != STP_OFF) begin
        expect_kinds(tag, "M/");
        expect_true(status == CMT_BOOK_CROSSED, {tag, ": BOOK_CROSSED"});

        // halted keeps the crossed book; a message past the dwell lets the next uncross through
        set_state(i, TS_HALTED);
        expect_kinds({tag, ": halted"}, "M/S");
        expect_true(model.crossed(i), {tag, ": still crossed while halted"});
        add(1, 1, NumInstruments - 1, Sell, ORD_LIMIT, c + 4, 500, 1);
        status = to_continuous(i, {tag, ", from halted"});
      end
      expect_kinds(tag, kinds);
      expect_true(status == CMT_OK, {tag, ": OK"});
      check_state(tag);
    endtask

    task test_auction_dr5();
      stp_sessions();
      start_instrument(NumInstruments - 1, open_cfg());
      for (int young = 0; young < 2; young++)
        for (int bid_first = 0; bid_first < 2; bid_first++)
          for (int mode = 0; mode < 4; mode++)
            dr5_round(8 * young + 4 * bid_first + mode, stp_mode_e'(mode), bid_first, young);
    endtask

    // Each price rule decides one case alone, then the state rules of call auction.
    task test_auction_rules();
      instr_cfg_t cfg;
      stp_sessions();

      // orders that would match at once are rejected
      open_auction(0, open_cfg());
      add(0, 1, 0, Buy, ORD_IOC, 'h10, 160, 10);
      expect_reject("IOC in call auction", RSN_STATE);
      add(0, 1, 0, Buy, ORD_FOK, 'h11, 160, 10);
      expect_reject("FOK in call auction", RSN_STATE);
      add(0, 1, 0, Sell, ORD_MARKET, 'h12, 0, 10);
      expect_reject("market order in call auction", RSN_STATE);

      // rule 1: volume 30 only at 160
      add(1, 1, 0, Buy, ORD_LIMIT, 'h20, 160, 30);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h21, 150, 10);
      expect_kinds("crossing ask rests", "A/L");
      add(2, 5, 0, Sell, ORD_LIMIT, 'h22, 160, 20);
      expect_uncross(0, "rule 1", "FFFFM/TLTLLS", 160);

      // rule 2: volume 20 at 150 to 152, imbalance 0 only at 151
      set_state(0, TS_AUCTION);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h30, 152, 20);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h31, 150, 10);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h32, 150, 20);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h33, 152, 10);
      expect_uncross(0, "rule 2", "FFM/TLLS", 151);
      expect_true(model.live[0].cfg.ref_price == 151, "reference price after rule 2");

      // rule 3: volume and imbalance 10 from 150 to 160, reference 155
      set_state(0, TS_AUCTION);
      cancel(1, 1, 0, Buy, 'h31);
      expect_kinds("cancel in call auction", "X/L");
      cancel(0, 1, 0, Sell, 'h33);
      set_state(0, TS_HALTED);
      cfg = open_cfg();
      cfg.ref_price = 155;
      commit(0, cfg, CMT_OK);
      set_state(0, TS_AUCTION);
      add(1, 1, 0, Buy, ORD_LIMIT, 'h40, 160, 20);
      add(0, 1, 0, Sell, ORD_LIMIT, 'h41, 150, 10);
      expect_uncross(0, "rule 3", "FFM/TLLS", 155);

      // rule 4: tick 2, 150 and 152 tie on the first three rules around a reference of 151
      cfg = make_cfg(2, 1, 0, 256, 1000, 0, MRT_OFF);
      cfg.ref_price = 151;
      open_auction(1, cfg);
      add(1, 1, 1, Buy, ORD_LIMIT, 'h50, 152, 20);
      add(0, 1, 1, Sell, ORD_LIMIT, 'h51, 150, 20);
      expect_uncross(1, "rule 4", "FFM/TLLS", 150);

      // one side empty, then no cross: no fills and the reference stays
      set_state(1, TS_AUCTION);
      add(1, 1, 1, Buy, ORD_LIMIT, 'h52, 152, 5);
      void'(to_continuous(1, "one side empty"));
      expect_kinds("one side empty", "M/S");
      set_state(1, TS_AUCTION);
      add(0, 1, 1, Sell, ORD_LIMIT, 'h53, 160, 5);
      void'(to_continuous(1, "no cross"));
      expect_kinds("no cross", "M/S");
      expect_true(model.live[1].cfg.ref_price == 150,
                  "reference price after uncrosses without fills");

      // a replace rests crossed without matching, and the uncross finds it
      set_state(1, TS_AUCTION);
      replace(1, 1, 1, Buy, 'h52, 170, 5);
      expect_kinds("crossing replace in call auction", "R/LL");
      void'(to_continuous(1, "replace"));
      expect_kinds("replace", "FFM/TLLS");

      // Orders younger than the dwell fill and a young cancel is refused as in continuous. The
      // young bid and ask of one account are passed over, so the second pass changes nothing.
      cfg = with_stp(make_cfg(1, 1, 0, 512, 1000, 5000, MRT_REJECT), STP_RESTING);
      open_auction(2, cfg);
      add(1, 1, 2, Buy, ORD_LIMIT, 'h60, 200, 10);
      add(0, 1, 2, Sell, ORD_LIMIT, 'h61, 190, 15);
      add(2, 5, 2, Buy, ORD_LIMIT, 'h62, 195, 10);
      cancel(0, 1, 2, Sell, 'h61);
      expect_reject("young cancel in call auction", RSN_MRT);
      expect_true(to_continuous(2, "young orders") == CMT_BOOK_CROSSED,
                  "young orders: BOOK_CROSSED");
      expect_kinds("young orders", "FFM/TLL");
      expect_uncross_price("young orders", 190);
      expect_true(model.live[2].cfg.ref_price == 190,
                  "reference price after fills and BOOK_CROSSED");

      // a halt keeps a crossed book, refuses orders and takes cancels
      open_auction(3, open_cfg());
      add(1, 1, 3, Buy, ORD_LIMIT, 'h70, 120, 10);
      add(0, 1, 3, Sell, ORD_LIMIT, 'h71, 110, 10);
      add(0, 1, 3, Sell, ORD_LIMIT, 'h72, 115, 10);
      set_state(3, TS_HALTED);
      expect_kinds("halt of a crossed book", "M/S");
      add(0, 1, 3, Sell, ORD_LIMIT, 'h73, 115, 10);
      expect_reject("new order while halted", RSN_STATE);
      cancel(0, 1, 3, Sell, 'h72);
      expect_kinds("cancel while halted", "X/L");
      expect_true(model.crossed(3), "crossed while halted");
      expect_uncross(3, "from halted", "FFM/TLLS", 110);
      check_state("auction rules");
    endtask

    // Time from the accept of the state command to its last item, against the scan of
    // 2n + 12 cycles for n levels with a margin, and 6 cycles a fill.
    task uncross_time(int instrument, int ask_level, int bid_level);
      int levels = bid_level - ask_level + 1;
      longint unsigned seq;
      longint unsigned cycles;
      int fills;
      add(0, 1, instrument, Sell, ORD_LIMIT, 'h100 + coid_count, ask_level, 10);
      add(1, 1, instrument, Buy, ORD_LIMIT, 'h200 + coid_count, bid_level, 10);
      coid_count++;
      drain();
      void'(to_continuous(instrument, $sformatf("%0d levels", levels)));
      fills = 0;
      for (int r = 0; r < last_reports; r++) if (last_rpt(r).rtype == RPT_FILL) fills++;
      fills = fills / 2;
      seq   = last_seq;
      drain();
      cycles = done_cycle[seq] - accept_cycle[seq];
      $display("MEASURE uncross_cycles_%0d_levels %0d", levels, cycles);
      if (cycles > 2 * levels + 64 + 6 * fills)
        abort($sformatf(
              "uncross of %0d levels took %0d cycles, bound %0d",
              levels,
              cycles,
              2 * levels + 64 + 6 * fills
              ));
    endtask

    task test_auction_time();
      ready_percent = 100;
      gap_percent   = 0;
      stp_sessions();
      open_auction(0, open_cfg());
      uncross_time(0, 0, NumLevels - 1);
      set_state(0, TS_AUCTION);
      uncross_time(0, 300, 301);
      check_state("uncross time");
    endtask

    // The event just ahead of the state command changes a best price, so the command and its
    // uncross follow while that change is still on its way through the ladder. The asks at 100
    // and 105 and the bid at 110 cross before it.
    task settle_round(int instrument, int kind);
      longint unsigned c = 'h7000 + 'h10 * instrument;
      string tag;
      open_auction(instrument, open_cfg());
      add(0, 1, instrument, Sell, ORD_LIMIT, c + 1, 100, 10);
      add(0, 1, instrument, Sell, ORD_LIMIT, c + 2, 105, 5);
      add(1, 1, instrument, Buy, ORD_LIMIT, c + 3, 110, 20);
      drain();
      case (kind)
        0: begin
          tag = "best ask cleared";
          cancel(0, 1, instrument, Sell, c + 1);
        end
        1: begin
          tag = "best bid raised";
          add(2, 5, instrument, Buy, ORD_LIMIT, c + 4, 120, 5);
        end
        2: begin
          tag = "only bid cancelled";
          cancel(1, 1, instrument, Buy, c + 3);
        end
        3: begin
          tag = "best ask replaced";
          replace(0, 1, instrument, Sell, c + 1, 108, 10);
        end
        default: begin
          tag = "other instrument";
          add(1, 1, NumInstruments - 1, Sell, ORD_LIMIT, c + 5, 500, 1);
        end
      endcase
      tag = $sformatf("%s on instrument %0d", tag, instrument);
      expect_true(model.crossed(instrument) == (kind != 2), {tag, ": cross ahead of the uncross"});
      void'(to_continuous(instrument, tag));
    endtask

    task test_auction_settle();
      gap_percent = 0;
      stp_sessions();
      start_instrument(NumInstruments - 1, open_cfg());
      for (int round = 0; round < 2; round++) begin
        ready_percent = (round == 0) ? 100 : 30;
        for (int kind = 0; kind < 5; kind++) settle_round(5 * round + kind, kind);
      end
      check_state("uncross behind a best-price change");
    endtask

    // ===========================================================================
    // REVIEW CASES
    // ===========================================================================
    // Events go back to back. Under pressure the output also stalls across the critical events, so
    // that they wait inside the engine together.
    function void review_traffic();
      gap_percent   = 0;
      ready_percent = pressure ? 30 : 100;
      stall_bursts  = pressure;
    endfunction

    function void hold_output();
      if (pressure) stall_left = 300;
    endfunction

    task throttle();
      if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
    endtask

    // level messages of the last event from index first: one per cancelled quantity, each with one
    // order fewer and that quantity less
    function void expect_level_steps(string label, int first, int count, longint unsigned qty,
                                     int unsigned cancelled[$]);
      foreach (cancelled[k]) begin
        md_rec_t rec = last_md_item(first + k);
        string   text = $sformatf("%s: model level message %0d is %s", label, k, md_string(rec));
        count--;
        qty -= cancelled[k];
        text = {text, $sformatf(", expected count %0d quantity %0d", count, qty)};
        expect_true(rec.mtype == MD_LEVEL && rec.count == count && rec.qty == qty, text);
      end
    endfunction

    // instrument 3 defers with a dwell of one bucket, instrument 7 has no MRT
    task review_defer_setup();
      review_traffic();
      start_instrument(3, defer_cfg(1024));
      start_instrument(7, open_cfg());
      open_session(0, 1);
      open_session(1, 1);
    endtask

    function string repeat_letter(string letter, int times);
      string text = "";
      repeat (times) text = {text, letter};
      return text;
    endfunction

    // ---------------------------------------------------------------------------
    // DEFERRAL RIGHT BEFORE THE NEXT BUCKET
    // ---------------------------------------------------------------------------
    task test_review_bucket();
      string opening[4] = '{"add", "cancel", "time event", "admin"};
      longint unsigned base;
      longint unsigned seq;
      review_defer_setup();
      foreach (opening[kind]) begin
        string label = $sformatf("%s opening the due bucket", opening[kind]);
        base = (kind == 0) ? 0 : bucket_ts(bucket_of(now_ts) + 4);
        if (kind == 1) add(1, 1, 7, Sell, ORD_LIMIT, 'h70, 300, 10);
        drain();

        // order in bucket 0, cancel deferred in bucket 1, due bucket 2 opened by the next event
        hold_output();
        at(base + 1000);
        add(0, 1, 3, Buy, ORD_LIMIT, 'h10 + kind, 100, 10);
        at(base + 1030);
        seq = defer(0, 1, 3, Buy, 'h10 + kind);
        expect_true(due_ts(base + 1000, 1024) == base + 2048, "cancel due in bucket 2");
        case (kind)
          0: begin
            at(base + 2050);
            add(1, 1, 7, Sell, ORD_LIMIT, 'h20, 300, 10);
            expect_kinds(label, "CA/LL");
          end
          1: begin
            at(base + 2050);
            cancel(1, 1, 7, Sell, 'h70);
            expect_kinds(label, "CX/LL");
          end
          2: begin
            time_event(base + 2048);
            expect_kinds(label, "C/L");
          end
          default: begin
            advance_to(base + 2050);
            set_state(7, TS_CONTINUOUS);
            expect_kinds(label, "CM/LS");
          end
        endcase
        expect_fire(label, 0, 'h10 + kind, 0, base + 2048, seq);
        if (kind == 0) cancel(1, 1, 7, Sell, 'h20);
        check_state(label);
      end
    endtask

    // The wheel is one place short of full, the deferral takes that place, and the event opening the
    // due bucket is a cancel that needs the place the firing frees.
    task test_review_bucket_full();
      longint unsigned base;
      longint unsigned seq;
      longint unsigned fillers_due;
      review_traffic();
      start_instrument(2, defer_cfg(15 * 1024));
      start_instrument(3, defer_cfg(1024));
      for (int l = 0; l < NumLanes; l++) open_session(l, 2);
      ts_step = 1;
      for (int n = 0; n < WheelEntries - 1; n++) begin
        int side = n % 2;
        add(n % NumLanes, 2, 2, side, ORD_LIMIT, 'h1000 + n, (side == Buy) ? n % 200 : 300 + n % 200, 1 + n % 50);
        throttle();
      end
      for (int n = 0; n < WheelEntries - 1; n++) begin
        void'(defer(n % NumLanes, 2, 2, n % 2, 'h1000 + n));
        throttle();
      end
      fillers_due = due_ts(1, 15 * 1024);
      expect_true(wheel_pending == WheelEntries - 1, "wheel one place short of full");
      check_state("wheel one place short of full");

      base = bucket_ts(bucket_of(now_ts) + 1);
      expect_true(base + 2050 < fillers_due, "filler cancels due after the case");
      at(base + 1000);
      add(0, 2, 3, Buy, ORD_LIMIT, 'h10, 100, 10);
      add(1, 2, 2, Sell, ORD_LIMIT, 'h11, 400, 10);
      add(2, 2, 2, Sell, ORD_LIMIT, 'h12, 401, 10);
      drain();
      hold_output();
      at(base + 1030);
      seq = defer(0, 2, 3, Buy, 'h10);
      expect_true(wheel_pending == WheelEntries, "deferral takes the last place");
      at(base + 2050);
      cancel(1, 2, 2, Sell, 'h11);
      expect_kinds("cancel opening the due bucket of a full wheel", "CD/L");
      expect_fire("cancel opening the due bucket of a full wheel", 0, 'h10, 0, base + 2048, seq);
      cancel(2, 2, 2, Sell, 'h12);
      expect_reject("cancel with the freed place taken again", RSN_WHEEL_FULL);
      check_state("full wheel across the bucket");

      time_event(bucket_ts(bucket_of(now_ts) + 40));
      expect_true(last_reports == WheelEntries, "every waiting cancel fires");
      at(now_ts + 20 * 1024);
      cancel(2, 2, 2, Sell, 'h12);
      expect_kinds("cancel of the order the full wheel refused", "X/L");
    endtask

    // ---------------------------------------------------------------------------
    // FIRING THAT FREES A CLIENT ORDER ID
    // ---------------------------------------------------------------------------
    // Lane 1 session 5 uses ID 77 again right behind the deferral that makes the cancel of its old
    // order due: on another instrument, on the same level, then with both directory sets full.
    task test_review_reuse();
      int set0 = model.key_set(1, 5, 77, 0);
      int set1 = model.key_set(1, 5, 77, 1);
      longint unsigned filler[8];
      longint unsigned base;
      longint unsigned seq;
      string label;
      review_traffic();
      start_instrument(3, defer_cfg(2048));
      start_instrument(4, open_cfg());
      start_instrument(5, open_cfg());
      open_session(1, 5);
      foreach (filler[k]) begin
        filler[k] = coid_for_sets(1, 5, set0, set1, k + 1);
        expect_true(filler[k] != 77, "filler key differs from ID 77");
      end

      for (int round = 0; round < 3; round++) begin
        int instrument = (round == 0) ? 4 : 3;
        int slot;
        longint unsigned probes;
        amp_order entry;
        label = $sformatf("ID 77 again on instrument %0d%s", instrument, (round == 2) ? ", sets full" : "");
        base  = (round == 0) ? 0 : bucket_ts(bucket_of(now_ts) + 2);
        at(base);
        add(1, 5, 3, Buy, ORD_LIMIT, 77, 100, 10);
        entry = model.dir_find(1, 5, 77);
        slot  = entry.dir_slot;
        if (round == 2) begin
          foreach (filler[k]) add(1, 5, 5, Sell, ORD_LIMIT, filler[k], 300 + k, 10);
          expect_true(model.ways_used(0, set0) == DirWays && model.ways_used(1, set1) == DirWays && model.cam_used[1],
                      "both sets of ID 77 and the overflow entry of lane 1 full");
        end
        drain();

        hold_output();
        at(base + 100);
        seq = defer(1, 5, 3, Buy, 77);
        expect_true(due_ts(base, 2048) == base + 2048, "cancel due in bucket 2");
        probes = model.dir_probes;
        at(base + 2100);
        add(1, 5, instrument, Buy, ORD_LIMIT, 77, 100, 20);
        expect_kinds(label, "CA/LL");
        expect_fire(label, 0, 77, 0, base + 2048, seq);
        entry = model.dir_find(1, 5, 77);
        expect_true(entry.dir_slot == slot && model.dir_probes == probes, "new order takes the way the firing freed");
        check_state(label);

        clear_instrument(instrument);
        if (round == 2) clear_instrument(5);
        check_state($sformatf("%s, cleared", label));
      end
    endtask

    // ---------------------------------------------------------------------------
    // ADMIN COMMANDS RIGHT BEHIND A WALK
    // ---------------------------------------------------------------------------
    task test_review_admin_walk();
      instr_cfg_t mrt_off = defer_cfg(15 * 1024);
      longint unsigned entry;
      longint unsigned mass_seq;
      longint unsigned cancel_seq;
      int on_instrument = 0;
      review_traffic();
      start_instrument(3, open_cfg());
      start_instrument(4, defer_cfg(15 * 1024));
      start_instrument(5, open_cfg());
      start_instrument(6, defer_cfg(5000));
      open_session(2, 9);
      open_session(3, 4);

      // session 2/9 holds 40 orders on instrument 3, then O on instrument 4 beside 40 of session 3/4
      at(bucket_ts(bucket_of(now_ts) + 1));
      for (int k = 0; k < 40; k++) add(3, 4, 4, k % 2, ORD_LIMIT, 'h400 + k, (k % 2 == Buy) ? 100 + k : 300 + k, 10);
      for (int k = 0; k < 40; k++) add(2, 9, 3, k % 2, ORD_LIMIT, 'h300 + k, (k % 2 == Buy) ? 100 + k : 300 + k, 10);
      add(2, 9, 4, Buy, ORD_LIMIT, 'h4FF, 90, 10);
      entry = now_ts;
      set_state(4, TS_HALTED);
      foreach (model.orders[handle]) if (model.orders[handle].instrument == 4) on_instrument++;
      expect_true(on_instrument == 41, "instrument 4 holds as many orders as the session, so the session walks");
      mrt_off.mrt_mode = MRT_OFF;
      drain();
      write_shadow(4, mrt_off);

      // mass cancel walking 40 orders of instrument 3 to reach O, then the commit
      hold_output();
      at(entry + 500);
      mass_cancel(2, 9, 4, SIDE_BOTH);
      expect_kinds("mass cancel of the young order", "DS/");
      expect_summary("mass cancel of the young order", RSN_MASS_CANCEL, 0, 1, 0, 0);
      mass_seq = last_seq;
      admin(ADM_COMMIT, 4, TS_HALTED, 0, 0, 0);
      expect_status("commit right behind the walk", CMT_OK);
      check_commit_status(4, CMT_OK);
      cancel(2, 9, 4, Buy, 'h4FF);
      expect_reject("cancel of O after MRT went off", RSN_CANCEL_PENDING);
      time_event(due_ts(entry, 15 * 1024) - 1);
      expect_kinds("bucket before the due one", "/");
      time_event(due_ts(entry, 15 * 1024));
      expect_kinds("deferred cancel of the mass cancel", "C/L");
      expect_fire("deferred cancel of the mass cancel", 0, 'h4FF, 0, due_ts(entry, 15 * 1024), mass_seq);
      mass_cancel(2, 9, 3, SIDE_BOTH);
      expect_summary("clear instrument 3", RSN_MASS_CANCEL, 40, 0, 0, 0);
      set_state(4, TS_CONTINUOUS);
      check_state("commit behind a mass cancel");

      // a purge that leaves an order elsewhere, with a STATE and a BUCKET_SHIFT right behind it
      add(2, 9, 5, Buy, ORD_LIMIT, 'h500, 100, 10);
      drain();
      hold_output();
      halt_and_purge(4);
      expect_kinds("purge of 40 orders", {"M", repeat_letter("C", 40), "/S", repeat_letter("L", 40)});
      set_state(4, TS_CONTINUOUS);
      expect_kinds("state change right behind the purge", "M/S");
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 11);
      expect_status("bucket shift right behind the purge, another order resting", CMT_BOOK_NOT_EMPTY);
      add(3, 4, 4, Buy, ORD_LIMIT, 'h480, 100, 10);
      expect_kinds("add right behind the restart", "A/L");
      cancel(3, 4, 4, Buy, 'h480);
      cancel(2, 9, 5, Buy, 'h500);
      check_state("state behind a purge");

      // a purge that empties the book
      for (int k = 0; k < 20; k++) add(3, 4, 4, k % 2, ORD_LIMIT, 'h440 + k, (k % 2 == Buy) ? 100 + k : 300 + k, 10);
      drain();
      hold_output();
      halt_and_purge(4);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 11);
      expect_status("bucket shift right behind the purge that emptied the book", CMT_OK);
      set_state(4, TS_CONTINUOUS);
      expect_kinds("state change behind the bucket shift", "M/S");
      check_state("bucket shift behind a purge");
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 10);
      expect_status("bucket shift back to 10", CMT_OK);

      // a purge of an order whose cancel waits
      add(2, 9, 6, Sell, ORD_LIMIT, 'h600, 300, 10);
      entry = now_ts;
      cancel_seq = defer(2, 9, 6, Sell, 'h600);
      drain();
      hold_output();
      halt_and_purge(6);
      expect_kinds("purge of an order with a deferred cancel", "MC/SL");
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 11);
      expect_status("bucket shift right behind the purge, a cancel waiting", CMT_WHEEL_NOT_EMPTY);
      time_event(due_ts(entry, 5000));
      expect_kinds("deferred cancel after the purge", "Z/");
      expect_fire("deferred cancel after the purge", 0, 'h600, 1, due_ts(entry, 5000), cancel_seq);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 11);
      expect_status("bucket shift with the wheel empty", CMT_OK);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, 10);
      expect_status("bucket shift back to 10", CMT_OK);
      check_state("bucket shift behind a purge with a cancel waiting");
    endtask

    // ---------------------------------------------------------------------------
    // DWELL CHANGED WHILE A CANCEL WAITS
    // ---------------------------------------------------------------------------
    task test_review_dwell();
      longint unsigned base;
      longint unsigned seq;
      review_defer_setup();

      // raised from 1,024 to 15,360 ns: due in bucket 1, made due by an add, then by a time event
      for (int round = 0; round < 2; round++) begin
        string label = $sformatf("raised dwell, %s in bucket 1", (round == 0) ? "add" : "time event");
        base = (round == 0) ? 0 : bucket_ts(bucket_of(now_ts) + 2);
        at(base);
        add(0, 1, 3, Buy, ORD_LIMIT, 'h10 + round, 100, 10);
        at(base + 100);
        seq = defer(0, 1, 3, Buy, 'h10 + round);
        expect_true(due_ts(base, 1024) == base + 1024 && due_ts(base, 15 * 1024) == base + 15 * 1024,
                    "due in bucket 1 under the old dwell, 15 under the new");
        set_state(3, TS_HALTED);
        commit(3, defer_cfg(15 * 1024), CMT_OK);
        hold_output();
        if (round == 0) begin
          at(base + 1030);
          add(1, 1, 7, Sell, ORD_LIMIT, 'h20, 300, 10);
          expect_kinds(label, "CA/LL");
        end else begin
          time_event(base + 1024);
          expect_kinds(label, "C/L");
        end
        expect_fire(label, 0, 'h10 + round, 0, base + 1024, seq);
        if (round == 0) cancel(1, 1, 7, Sell, 'h20);
        check_state(label);
        commit(3, defer_cfg(1024), CMT_OK);
        set_state(3, TS_CONTINUOUS);
      end

      // lowered from 15,360 to 1,024 ns: the cancel still waits for bucket 15
      set_state(3, TS_HALTED);
      commit(3, defer_cfg(15 * 1024), CMT_OK);
      set_state(3, TS_CONTINUOUS);
      base = bucket_ts(bucket_of(now_ts) + 2);
      at(base);
      add(0, 1, 3, Sell, ORD_LIMIT, 'h30, 300, 10);
      at(base + 100);
      seq = defer(0, 1, 3, Sell, 'h30);
      set_state(3, TS_HALTED);
      commit(3, defer_cfg(1024), CMT_OK);
      hold_output();
      time_event(base + 1024);
      expect_kinds("lowered dwell, bucket 1", "/");
      time_event(base + 15 * 1024 - 1);
      expect_kinds("lowered dwell, end of bucket 14", "/");
      time_event(base + 15 * 1024);
      expect_kinds("lowered dwell, bucket 15", "C/L");
      expect_fire("lowered dwell", 0, 'h30, 0, base + 15 * 1024, seq);
      check_state("lowered dwell");
    endtask

    // ---------------------------------------------------------------------------
    // WALKS OVER ADJACENT ORDERS OF ONE LEVEL
    // ---------------------------------------------------------------------------
    task test_review_level();
      int unsigned quantities[$];
      int unsigned mine[$];
      longint unsigned coids[$];
      longint unsigned total;
      longint unsigned seq;
      real per_cancel;
      int purge_size[2] = '{20, 40};
      longint unsigned purge_cycles[2];
      string walk_name[2] = '{"session", "level"};
      review_traffic();
      start_instrument(6, open_cfg());
      start_instrument(7, open_cfg());
      open_session(0, 1);
      open_session(1, 1);

      // purge of one level of 20 orders from two sessions, then of 40 for the cost of each further order
      foreach (purge_size[round]) begin
        string label = $sformatf("purge of one level of %0d orders", purge_size[round]);
        quantities.delete();
        coids.delete();
        total = 0;
        for (int k = 0; k < purge_size[round]; k++) begin
          add(k % 2, 1, 6, Buy, ORD_LIMIT, 'h500 + 'h100 * round + k, 100, 10 + k);
          quantities.push_back(10 + k);
          coids.push_back('h500 + 'h100 * round + k);
          total += 10 + k;
        end
        drain();
        hold_output();
        halt_and_purge(6);
        seq = last_seq;
        expect_kinds(label, {"M", repeat_letter("C", purge_size[round]), "/S", repeat_letter("L", purge_size[round])});
        expect_walk(label, coids);
        expect_level_steps(label, 1, purge_size[round], total, quantities);
        drain();
        purge_cycles[round] = done_cycle[seq] - accept_cycle[seq];
        set_state(6, TS_CONTINUOUS);
        check_state(label);
      end
      per_cancel = real'(purge_cycles[0]) / real'(purge_size[0]);
      if (!pressure) $display("MEASURE review_purge_level_cycles_per_order %.2f", per_cancel);
      per_cancel = real'(purge_cycles[1] - purge_cycles[0]) / real'(purge_size[1] - purge_size[0]);
      if (!pressure) $display("MEASURE review_purge_level_cycles_per_further_order %.2f", per_cancel);

      // mass cancel of every other order of a level, walked by the session list, then by the level
      foreach (walk_name[round]) begin
        string label = $sformatf("mass cancel of alternate orders, %s walk", walk_name[round]);
        longint unsigned c = 'h600 + 'h40 * round;
        quantities.delete();
        mine.delete();
        coids.delete();
        total = 0;
        for (int k = 0; k < 20; k++) begin
          add(k % 2, 1, 6, Sell, ORD_LIMIT, c + k, 300, 10 + k);
          total += 10 + k;
          if (k % 2 == 0) begin
            mine.push_back(10 + k);
            coids.push_back(c + k);
          end
        end
        if (round == 1) for (int k = 0; k < 11; k++) add(0, 1, 7, Buy, ORD_LIMIT, c + 'h20 + k, 100 + k, 10);
        drain();
        hold_output();
        mass_cancel(0, 1, 6, SIDE_BOTH);
        seq = last_seq;
        expect_kinds(label, {repeat_letter("C", 10), "S/", repeat_letter("L", 10)});
        expect_walk(label, coids);
        expect_summary(label, RSN_MASS_CANCEL, 10, 0, 0, 0);
        expect_level_steps(label, 0, 20, total, mine);
        drain();
        per_cancel = real'(done_cycle[seq] - accept_cycle[seq]) / 10.0;
        if (!pressure)
          $display("MEASURE review_alternate_%s_walk_cycles_per_cancel %.2f", walk_name[round], per_cancel);
        mass_cancel(1, 1, 6, SIDE_BOTH);
        expect_summary("clear the other session's orders", RSN_MASS_CANCEL, 10, 0, 0, 0);
        if (round == 1) mass_cancel(0, 1, 7, SIDE_BOTH);
        check_state(label);
      end
    endtask

    // ===========================================================================
    // RANDOM TRAFFIC
    // ===========================================================================
    order_ref_t      recent            [$];
    int              random_instruments[$];
    int              random_lanes      [$];
    int              random_sessions   [$];
    longint unsigned coid_count;
    int              halted_until[int];
    int              random_spread          = 16;  // levels an add may land on around the middle
    int              random_cross           = 3;  // of which this many cross the middle

    task random_setup();
      random_instruments = '{0, 1, 2, NumInstruments - 1};
      start_instrument(0, make_cfg(1, 1, -100, 512, 1000, 0, MRT_OFF));
      start_instrument(1, make_cfg(5, 10, -1000, 200, 100_000, 800, MRT_REJECT));
      start_instrument(2, make_cfg(25, 100, 0, 512, 50_000, 5000, MRT_REJECT));
      start_instrument(NumInstruments - 1, make_cfg(
                       1, 1, 32'h7FFF_FC00, 512, 32'hFFFF_FFFF, 0, MRT_OFF));
      random_lanes = '{0, 0, 3, 3, 7, 7, 7};
      random_sessions = '{0, 1023, 5, 17, 0, 17, 1023};
      foreach (random_lanes[k]) open_session(random_lanes[k], random_sessions[k]);
      recent.delete();
      halted_until.delete();
    endtask

    function void random_add();
      int k = $urandom_range(random_lanes.size() - 1);
      int instrument = random_instruments[$urandom_range(random_instruments.size()-1)];
      int side = $urandom_range(1);
      instr_cfg_t cfg = model.live[instrument].cfg;
      int top = model.top_level(instrument);
      int mid = top / 2;
      int offset = int'($urandom_range(random_spread)) - random_cross;
      int level = (side == Buy) ? mid - offset : mid + 1 + offset;
      int price = price_of(instrument, level);
      int unsigned qty = cfg.lot * $urandom_range(25, 1);
      int pick = $urandom_range(99);
      order_type_e order_type = (pick < 70) ? ORD_LIMIT : (pick < 82) ? ORD_IOC : (pick < 92) ? ORD_FOK : ORD_MARKET;
      order_ref_t r;
      case ($urandom_range(
          199
      ))
        0: qty = 0;
        1: qty = cfg.max_qty + cfg.lot;
        2: price = cfg.band_high + cfg.tick;
        3: price = cfg.band_low - cfg.tick;
        4: if (cfg.tick > 1) price = price + 1;
        5: if (cfg.lot > 1) qty = qty + 1;
        default: ;
      endcase
      r.lane = random_lanes[k];
      r.session = random_sessions[k];
      r.instrument = instrument;
      r.side = side;
      r.price = price;
      coid_count++;
      r.coid = {32'(r.lane * 1024 + r.session), 32'(coid_count)};
      if ($urandom_range(49) == 0 && recent.size() != 0) begin
        order_ref_t old = recent[$urandom_range(recent.size()-1)];
        r.lane = old.lane;
        r.session = old.session;
        r.coid = old.coid;
      end
      add(r.lane, r.session, r.instrument, r.side, order_type, r.coid, price, qty);
      recent.push_back(r);
      if (recent.size() > 300) void'(recent.pop_front());
    endfunction

    // a resting order of the model, or null
    function amp_order pick_live();
      int index = 0;
      int target;
      if (model.orders.num() == 0) return null;
      target = $urandom_range(model.orders.num() - 1);
      foreach (model.orders[handle]) begin
        if (index == target) return model.orders[handle];
        index++;
      end
      return null;
    endfunction

    // Mostly a resting order, sometimes one that may be gone.
    function void random_cancel_or_replace(bit is_replace);
      order_ref_t r = recent[$urandom_range(recent.size()-1)];
      amp_order live = pick_live();
      int instrument;
      int side;
      instr_cfg_t cfg;
      int pick = $urandom_range(99);
      if (live != null && $urandom_range(3) != 0) begin
        r.lane = live.lane;
        r.session = live.session;
        r.instrument = live.instrument;
        r.side = live.side;
        r.coid = live.coid;
        r.price = live.price;
      end
      instrument = r.instrument;
      side = r.side;
      cfg = model.live[instrument].cfg;
      if ($urandom_range(29) == 0) side = 1 - side;
      if ($urandom_range(39) == 0)
        instrument = random_instruments[$urandom_range(random_instruments.size()-1)];
      if (!is_replace) begin
        cancel(r.lane, r.session, instrument, side, r.coid);
      end else begin
        int price = r.price;
        int unsigned qty = cfg.lot * $urandom_range(25, 1);
        if (pick >= 60) begin
          int mid = model.top_level(r.instrument) / 2;
          int offset = int'($urandom_range(random_spread)) - random_cross;
          price = price_of(r.instrument, (r.side == Buy) ? mid - offset : mid + 1 + offset);
        end
        replace(r.lane, r.session, instrument, side, r.coid, price, qty);
      end
    endfunction

    // a cancel or replace of a resting order at its dwell or one ns before
    function void random_dwell_edge();
      amp_order live = pick_live();
      longint unsigned due;
      if (live == null || model.live[live.instrument].cfg.mrt_mode == MRT_OFF) begin
        random_cancel_or_replace(1'b0);
        return;
      end
      due = live.entry_ts + model.live[live.instrument].cfg.dwell - $urandom_range(1);
      if (due > now_ts) at(due);
      if ($urandom_range(1)) cancel(live.lane, live.session, live.instrument, live.side, live.coid);
      else
        replace(live.lane, live.session, live.instrument, live.side, live.coid, live.price,
                model.live[live.instrument].cfg.lot * $urandom_range(25, 1));
    endfunction

    task random_traffic(int events);
      int resume[$];
      for (int n = 0; n < events; n++) begin
        int pick = $urandom_range(999);
        ts_step = ($urandom_range(9) == 0) ? $urandom_range(20_000, 1) : $urandom_range(400, 1);

        // instruments that were halted come back
        resume.delete();
        foreach (halted_until[i]) if (halted_until[i] <= n) resume.push_back(i);
        foreach (resume[k]) begin
          set_state(resume[k], TS_CONTINUOUS);
          halted_until.delete(resume[k]);
        end

        if (pick < 480 || recent.size() == 0) random_add();
        else if (pick < 720) random_cancel_or_replace(1'b0);
        else if (pick < 940) random_cancel_or_replace(1'b1);
        else if (pick < 960) time_event(now_ts + $urandom_range(3000, 1));
        else if (pick < 965) begin
          int instrument = random_instruments[$urandom_range(random_instruments.size()-1)];
          if (!halted_until.exists(instrument)) begin
            set_state(instrument, TS_HALTED);
            halted_until[instrument] = n + $urandom_range(20, 3);
          end
        end else if (pick < 975) begin
          int k = $urandom_range(random_lanes.size() - 1);
          close_session(random_lanes[k], random_sessions[k]);
          random_add();
          random_cancel_or_replace(1'b0);
          open_session(random_lanes[k], random_sessions[k]);
        end else if (pick < 978) begin
          // settings other than tick and band may change under a resting book
          int instrument = random_instruments[$urandom_range(random_instruments.size()-1)];
          instr_cfg_t cfg = model.live[instrument].cfg;
          cfg.max_qty = cfg.lot * $urandom_range(60, 20);
          if (cfg.mrt_mode != MRT_OFF) cfg.dwell = $urandom_range(6000, 1);
          if (model.live[instrument].state == TS_CONTINUOUS) set_state(instrument, TS_HALTED);
          commit(instrument, cfg, CMT_OK);
          if (!halted_until.exists(instrument)) set_state(instrument, TS_CONTINUOUS);
        end else begin
          random_dwell_edge();
        end
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
      foreach (halted_until[i]) set_state(i, TS_CONTINUOUS);
      halted_until.delete();
    endtask

    // busy: backpressure and idle input; fast: neither; hot: fast on a few levels of one instrument
    task test_random(string flavor);
      ready_percent = (flavor == "busy") ? 60 : 100;
      gap_percent   = (flavor == "busy") ? 15 : 0;
      stall_bursts  = (flavor == "busy");
      random_setup();
      if (flavor == "hot") begin
        random_instruments = '{0};
        random_spread = 4;
        random_cross = 2;
      end
      random_traffic(random_events);
      check_state("random");
      $display("random: %0d events, %0d fills, %0d reports, %0d market data", seq_next - seq_base,
               model.fills_done, model.rpt_seq, model.md_seq);
      foreach (model.reason_count[reason]) begin
        reason_e name = reason_e'(reason);
        $display("  reason %0d %s: %0d", reason, name.name(), model.reason_count[reason]);
      end
    endtask

    // Reset with events and items in flight, then traffic again from a fresh model.
    task test_reset();
      ready_percent = 50;
      gap_percent   = 10;
      random_setup();
      random_traffic(300);
      repeat ($urandom_range(40, 5)) @(posedge vif.clk);
      $display("reset with %0d events queued and %0d owing items", ev_queue.size(), owed.size());
      reset_engine();
      random_setup();
      random_traffic(600);
      check_state("after the reset");
    endtask

    // Defer mode and STP on some instruments, sessions sharing accounts, walks now and then.
    task random_walk_setup();
      random_setup();
      start_instrument(3, with_stp(defer_cfg(4000), STP_RESTING));
      start_instrument(4, with_stp(defer_cfg(15 * 1024), STP_BOTH));
      start_instrument(5, with_stp(make_cfg(1, 1, 0, 512, 1000, 3000, MRT_REJECT), STP_AGGRESSOR));
      set_state(1, TS_HALTED);
      commit(1, with_stp(model.live[1].cfg, STP_BOTH), CMT_OK);
      set_state(1, TS_CONTINUOUS);
      random_instruments = '{0, 1, 2, 3, 4, 5, NumInstruments - 1};
      share_account(3, 5, 0, 0);
      share_account(7, 17, 3, 17);
      share_account(7, 1023, 0, 1023);
    endtask

    function void random_walk();
      int k = $urandom_range(random_lanes.size() - 1);
      int pick = $urandom_range(99);
      if (pick < 60) begin
        int instrument = random_instruments[$urandom_range(random_instruments.size()-1)];
        if ($urandom_range(3) == 0) instrument = 255;
        mass_cancel(random_lanes[k], random_sessions[k], instrument, $urandom_range(2));
      end else if (pick < 75) begin
        int instrument = random_instruments[$urandom_range(random_instruments.size()-1)];
        if (model.live[instrument].state == TS_CONTINUOUS && !halted_until.exists(instrument)) begin
          halt_and_purge(instrument);
          halted_until[instrument] = $urandom_range(20, 3);
        end
      end else if (pick < 92) begin
        close_session(random_lanes[k], random_sessions[k], 1'b1);
        random_add();
        open_session(random_lanes[k], random_sessions[k]);
      end else begin
        lane_down(random_lanes[k]);
      end
    endfunction

    task test_random_walks(string flavor);
      ready_percent = (flavor == "busy") ? 60 : 100;
      gap_percent   = (flavor == "busy") ? 15 : 0;
      stall_bursts  = (flavor == "busy");
      random_walk_setup();
      for (int n = 0; n < random_events; n += 40) begin
        random_traffic(40);
        if ($urandom_range(1) == 0) random_walk();
      end
      check_state("random walks");
      $display("random walks: %0d events, %0d fills, %0d reports, %0d market data",
               seq_next - seq_base, model.fills_done, model.rpt_seq, model.md_seq);
      foreach (model.reason_count[reason]) begin
        reason_e name = reason_e'(reason);
        $display("  reason %0d %s: %0d", reason, name.name(), model.reason_count[reason]);
      end
    endtask

    `include "amp_book_end_tests.svh"

    // ===========================================================================
    // MEASUREMENTS
    // ===========================================================================
    // The mix runs over the first +instruments=N instruments, all of them by default. The
    // target of 8 cycles holds for the mix over every instrument.
    task test_throughput();
      order_ref_t live[$];
      int measured = 8000;
      int instruments = NumInstruments;
      longint unsigned first_seq;
      longint unsigned last_seq_measured;
      real per_event;
      real accept_rate;
      void'($value$plusargs("instruments=%d", instruments));
      if (instruments < 1 || instruments > NumInstruments)
        abort($sformatf("+instruments=%0d outside 1 to %0d", instruments, NumInstruments));
      ready_percent = 100;
      gap_percent   = 0;
      for (int i = 0; i < NumInstruments; i++)
        start_instrument(i, make_cfg(1, 1, 0, 512, 1000, 0, MRT_OFF));
      for (int l = 0; l < NumLanes; l++) open_session(l, 1);
      ts_step = 20;
      for (int n = 0; n < 3000; n++) begin
        order_ref_t r;
        r.lane = $urandom_range(NumLanes - 1);
        r.session = 1;
        r.instrument = $urandom_range(instruments - 1);
        r.side = $urandom_range(1);
        r.price = (r.side == Buy) ? $urandom_range(240) : $urandom_range(511, 271);
        r.coid = n;
        add(r.lane, r.session, r.instrument, r.side, ORD_LIMIT, r.coid, r.price, $urandom_range(
            50, 1));
        live.push_back(r);
      end
      drain();

      // 60% add, 30% cancel, 10% replace, none crossing
      for (int n = 0; n < measured; n++) begin
        int pick = $urandom_range(9);
        if (pick < 6) begin
          order_ref_t r;
          r.lane = $urandom_range(NumLanes - 1);
          r.session = 1;
          r.instrument = $urandom_range(instruments - 1);
          r.side = $urandom_range(1);
          r.price = (r.side == Buy) ? $urandom_range(240) : $urandom_range(511, 271);
          r.coid = 100_000 + n;
          add(r.lane, r.session, r.instrument, r.side, ORD_LIMIT, r.coid, r.price, $urandom_range(
              50, 1));
          live.push_back(r);
        end else if (pick < 9) begin
          int k = $urandom_range(live.size() - 1);
          cancel(live[k].lane, live[k].session, live[k].instrument, live[k].side, live[k].coid);
          live.delete(k);
        end else begin
          int k = $urandom_range(live.size() - 1);
          live[k].price = (live[k].side == Buy) ? $urandom_range(240) : $urandom_range(511, 271);
          replace(live[k].lane, live[k].session, live[k].instrument, live[k].side, live[k].coid,
                  live[k].price, $urandom_range(50, 1));
        end
        expect_true(last_reports == 1, "non-crossing event gives one report");
        if (n == 0) first_seq = last_seq;
      end
      last_seq_measured = last_seq;
      drain();
      per_event = real'(done_cycle[last_seq_measured] - accept_cycle[first_seq]) / real'(measured);
      accept_rate = real'(accept_cycle[last_seq_measured] - accept_cycle[first_seq]) / real'(measured - 1);
      $display(
          "throughput over %0d instrument%s: %.2f cycles per event from first accept to last item, %.2f between accepts (%s)",
          instruments, (instruments == 1) ? "" : "s", per_event, accept_rate, (instruments == NumInstruments) ? "target 8" : "no target");
      check_state("throughput");
      if (instruments == NumInstruments && per_event > 8.0)
        abort($sformatf("throughput %.2f cycles per event, target 8", per_event));
    endtask

    // latency of an aggressor that fills that many resting orders, on one level or one level each
    task fill_latency(int fills, bit spread, output longint unsigned done,
                      output longint unsigned first);
      longint unsigned seq;
      drain();
      for (int k = 0; k < fills; k++)
        add(0, 1, 0, Sell, ORD_LIMIT, 'h10_000 + coid_count + k, price_of(0, spread ? 300 + k : 300
            ), 10);
      coid_count += fills;
      drain();
      add(1, 1, 0, Buy, ORD_LIMIT, 'h20_000 + coid_count, price_of(0, spread ? 300 + fills - 1 : 300
          ), 10 * fills);
      coid_count++;
      expect_true(last_reports == 1 + 2 * fills, "every resting order filled");
      seq = last_seq;
      drain();
      done  = done_cycle[seq] - accept_cycle[seq];
      first = first_cycle[seq] - accept_cycle[seq];
    endtask

    task test_fill_rate();
      longint unsigned done_one;
      longint unsigned done_many;
      longint unsigned first_one;
      longint unsigned first_many;
      real per_fill[2];
      string layout[2] = '{"on one level", "one per level"};
      int many = 17;
      ready_percent = 100;
      gap_percent   = 0;
      start_instrument(0, plain_cfg());
      open_session(0, 1);
      open_session(1, 1);
      for (int spread = 0; spread < 2; spread++) begin
        fill_latency(1, spread, done_one, first_one);
        fill_latency(many, spread, done_many, first_many);
        per_fill[spread] = real'(done_many - done_one) / real'(many - 1);
        $display("fills %s: one fill %0d cycles to the first item and %0d to the last,",
                 layout[spread], first_one, done_one);
        $display("fills %s: %0d fills %0d to the last, %.2f per further fill (target 6)",
                 layout[spread], many, done_many, per_fill[spread]);
      end
      check_state("fill rate");
      if (per_fill[0] > 6.0 || per_fill[1] > 6.0)
        abort($sformatf("%.2f and %.2f cycles per further fill, target 6", per_fill[0], per_fill[1]
              ));
    endtask

    // Latency of an aggressor that meets that many resting orders, every third one but the last of its own
    // account under STP cancel resting.
    task stp_latency(int items, bit spread, output longint unsigned done);
      int fills = 0;
      longint unsigned seq;
      drain();
      for (int k = 0; k < items; k++) begin
        bit twin = (k % 3 == 1) && (k != items - 1);
        int price = price_of(0, spread ? 300 + k : 300);
        add(twin ? 2 : 1, twin ? 5 : 1, 0, Sell, ORD_LIMIT, 'h10_000 + coid_count + k, price, 10);
        if (!twin) fills++;
      end
      coid_count += items;
      drain();
      add(0, 1, 0, Buy, ORD_LIMIT, 'h20_000 + coid_count, price_of(0, spread ? 300 + items - 1 : 300
          ), 10 * fills);
      coid_count++;
      expect_true(last_reports == 1 + 2 * fills + (items - fills),
                  "every resting order filled or cancelled");
      seq = last_seq;
      drain();
      done = done_cycle[seq] - accept_cycle[seq];
    endtask

    task test_stp_rate();
      longint unsigned done_one;
      longint unsigned done_many;
      real per_item[2];
      string layout[2] = '{"one_level", "one_per_level"};
      int many = 17;
      ready_percent = 100;
      gap_percent   = 0;
      start_instrument(0, with_stp(plain_cfg(), STP_RESTING));
      stp_sessions();
      for (int spread = 0; spread < 2; spread++) begin
        stp_latency(1, spread, done_one);
        stp_latency(many, spread, done_many);
        per_item[spread] = real'(done_many - done_one) / real'(many - 1);
        $display("MEASURE stp_fill_rate_%s_cycles_per_item %.2f", layout[spread], per_item[spread]);
      end
      check_state("stp rate");
      if (per_item[0] > 6.0 || per_item[1] > 6.0)
        abort($sformatf(
              "%.2f and %.2f cycles per further fill or STP cancel, target 6",
              per_item[0],
              per_item[1]
              ));
    endtask

    book_out_t held_out;
    logic      held;

    // ---------------------------------------------------------------------------
    // CYCLE PROCESS
    // ---------------------------------------------------------------------------
    // Monitor, driver and watchdog run in one process, so that they see one cycle count.
    task run_cycles();
      forever begin
        @(posedge vif.clk);
        monitor_step();
        sample_cycle();
        driver_step();
        watchdog_step();
        cycle++;
      end
    endtask

    task monitor_step();
      if (!vif.rst_n || !vif.sweep_done) begin
        vif.out_ready <= 1'b0;
        held = 1'b0;
        return;
      end
      if (held && (!vif.out_valid || vif.book_out !== held_out))
        mismatch("book output changed or dropped valid while stalled", last_seq);
      if (vif.out_valid && vif.out_ready) take_item(vif.book_out);
      held = vif.out_valid && !vif.out_ready;
      held_out = vif.book_out;
      vif.out_ready <= next_ready();
      if (vif.count.event_done) count_events++;
      if (vif.count.fill) count_fills++;
      if (vif.count.reject) count_rejects++;
      if (vif.dir_relocated) count_relocations++;
    endtask

    // measurements of an extended environment, in the monitor's cycle
    virtual function void sample_cycle();
    endfunction

    task driver_step();
      if (!vif.rst_n) begin
        vif.ev_valid <= 1'b0;
        vif.ev <= '0;
        return;
      end
      if (vif.ev_valid && vif.ev_ready) begin
        accept_cycle[vif.ev.seq] = cycle;
        events_accepted++;
      end
      if (!vif.ev_valid || vif.ev_ready) begin
        if (vif.sweep_done && ev_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
          vif.ev <= ev_queue.pop_front();
          vif.ev_valid <= 1'b1;
        end else begin
          vif.ev_valid <= 1'b0;
        end
      end
    endtask

    task watchdog_step();
      if ((vif.ev_valid && vif.ev_ready) || (vif.out_valid && vif.out_ready) || !vif.rst_n)
        idle_cycles = 0;
      else if (ev_queue.size() != 0 || vif.ev_valid || owed.size() != 0) idle_cycles++;
      if (idle_cycles > watchdog_cycles) begin
        if (owed.size() != 0) show_history(owed[0].seq);
        abort($sformatf(
              "watchdog: no transfer for %0d cycles, %0d events queued, %0d events owe items",
              idle_cycles,
              ev_queue.size(),
              owed.size()
              ));
      end
      if (cycle > max_cycles)
        abort($sformatf("watchdog: the test did not end in %0d cycles", max_cycles));
    endtask

    `include "amp_book_cover_tests.svh"

    // tests of an extended environment
    virtual task run_extra(string name, output bit found);
      found = 1'b0;
    endtask

    task run();
      if (!$value$plusargs("test=%s", test_name)) test_name = "types";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 50_000;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
      if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
      if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
      if (!$value$plusargs("ts_base=%h", ts_base)) ts_base = 0;
      if (!$value$plusargs("seq_base=%h", seq_base)) seq_base = 1;
      if (!$value$plusargs("events=%d", random_events)) random_events = 4000;
      keep_going = $test$plusargs("keep_going");
      verbose = $test$plusargs("verbose");
      pressure = $test$plusargs("pressure");
      stall_bursts = 1'b0;
      void'($urandom(seed));
      $display("book test %s, seed %0d, %0d instruments, %0d orders", test_name, seed,
               NumInstruments, NumOrders);

      ts_step = 10;
      admin_tag = 1;
      coid_count = 0;
      reset_engine();

      case (test_name)
        "types": test_types();
        "rejects": test_rejects();
        "admin": test_admin();
        "replace": test_replace();
        "dwell": test_dwell();
        "wrap": test_wrap();
        "dirfull": test_dirfull();
        "capacity": test_capacity();
        "turnover": test_turnover();
        "relocate": test_relocate();
        "deletes": test_deletes();
        "sessions": test_sessions();
        "hazards": test_hazards();
        "random": test_random("busy");
        "random_fast": test_random("fast");
        "random_hot": test_random("hot");
        "reset": test_reset();
        "throughput": test_throughput();
        "fill_rate": test_fill_rate();
        "defer": test_defer();
        "defer_wrap": test_defer_wrap();
        "defer_reuse": test_defer_reuse();
        "wheel_full": test_wheel_full();
        "stp": test_stp();
        "stp_rate": test_stp_rate();
        "walks": test_walks();
        "walk_keys": test_walk_keys();
        "dr12": test_dr12();
        "random_walks": test_random_walks("busy");
        "random_walks_fast": test_random_walks("fast");
        "auction_dr5": test_auction_dr5();
        "auction_rules": test_auction_rules();
        "auction_time": test_auction_time();
        "auction_settle": test_auction_settle();
        "review_bucket": test_review_bucket();
        "review_bucket_full": test_review_bucket_full();
        "review_reuse": test_review_reuse();
        "review_admin_walk": test_review_admin_walk();
        "review_dwell": test_review_dwell();
        "review_level": test_review_level();
        "mrt_end": test_mrt_end();
        "mrt_end_full": test_mrt_end_full();
        "cover_points": test_cover_points();
        default: begin
          bit found;
          run_extra(test_name, found);
          if (!found) abort($sformatf("unknown test %s", test_name));
        end
      endcase

      check_state("end");
      $display("%0d events sent, %0d accepted, %0d items checked, %0d cycles", seq_next - seq_base,
               events_accepted, items_seen, cycle);
      $display("engine counters: %0d event pulses, %0d fill pulses, %0d reject pulses",
               count_events, count_fills, count_rejects);
      if (errors != 0) abort(first_error);
      $display("TEST PASSED");
      $finish;
    endtask

    function new(virtual amp_book_if vif);
      this.vif = vif;
      model = new();
      cover_points = new(model);
    endfunction

  endclass

endpackage
