// Untimed book model of the engine behind the sequencer, for the match core bring-up tests.
package amp_core_model_pkg;
  import amp_pkg::*;

  // expected output of one event
  class event_expect;
    seq_t    seq;
    report_t reports[$];
    md_t     mds    [$];
  endclass

  typedef struct {
    int          lane;
    int          session;
    coid_t       coid;
    int          instrument;
    int          side;
    order_type_e order_type;
    int          level;
    price_t      price;
    qty_t        qty;
    qty_t        filled;
    ts_t         entry_ts;
    int          dir_bank;    // 2 for the lane's CAM entry
    int          dir_set;
    int          dir_way;
  } order_t;

  class book_model;
    instr_cfg_t live[NumInstruments];
    instr_cfg_t shadow[NumInstruments];
    trading_state_e state[NumInstruments];
    int bucket_shift;
    bit open[int];
    order_t orders[int];
    int by_key[bit [79:0]];
    int level_q[int][$];  // ids at a level, in time priority
    int next_id;
    int live_count;
    int set_used[int];  // bank * 65536 + set
    int way_owner[int];  // order id in each used way
    bit cam_used[int];
    bit prior_valid;  // sets of the last directory lookup
    int prior_set[2];
    int unsigned match_id;
    int fills;

    function new();
      for (int i = 0; i < NumInstruments; i++) begin
        live[i]   = '0;
        shadow[i] = '0;
        state[i]  = TS_HALTED;
      end
      bucket_shift = 10;
      next_id      = 1;
      live_count   = 0;
      match_id     = 0;
      fills        = 0;
      prior_valid  = 1'b0;
    endfunction

    function automatic int level_key(int instrument, int side, int level);
      return (instrument * 2 + side) * NumLevels + level;
    endfunction

    function automatic bit [79:0] order_key(int lane, int session, coid_t coid);
      return {3'b000, 3'(lane), 10'(session), coid};
    endfunction

    function automatic price_t level_price(int instrument, int level);
      return live[instrument].band_low + price_t'(level) * live[instrument].tick;
    endfunction

    function automatic int top_level(int instrument);
      return int'((live[instrument].band_high - live[instrument].band_low) / live[instrument].tick);
    endfunction

    // best level of a side, -1 when empty
    function automatic int best_level(int instrument, int side);
      if (side == 1) begin
        for (int level = 0; level < NumLevels; level++) begin
          if (level_q.exists(level_key(instrument, side, level))) return level;
        end
      end else begin
        for (int level = NumLevels - 1; level >= 0; level--) begin
          if (level_q.exists(level_key(instrument, side, level))) return level;
        end
      end
      return -1;
    endfunction

    function automatic agg_qty_t level_agg(int lk);
      agg_qty_t sum;
      sum = '0;
      if (level_q.exists(lk)) begin
        for (int n = 0; n < level_q[lk].size(); n++) begin
          sum += AggQtyWidth'(orders[level_q[lk][n]].qty - orders[level_q[lk][n]].filled);
        end
      end
      return sum;
    endfunction

    function automatic int level_count(int lk);
      return level_q.exists(lk) ? level_q[lk].size() : 0;
    endfunction

    function automatic md_t level_md(int instrument, int side, int level, seq_t seq);
      md_t md;
      int  lk;
      lk            = level_key(instrument, side, level);
      md            = '0;
      md.mtype      = MD_LEVEL;
      md.side       = side[0];
      md.instrument = 8'(instrument);
      md.event_seq  = seq;
      md.price      = level_price(instrument, level);
      md.qty        = level_agg(lk);
      md.count      = 32'(level_count(lk));
      return md;
    endfunction

    function automatic int set_count(int bank, int set);
      return set_used.exists(bank * 65536 + set) ? set_used[bank*65536+set] : 0;
    endfunction

    function automatic int way_slot(int bank, int set, int way);
      return (bank * 65536 + set) * DirWays + way;
    endfunction

    function automatic int free_way(int bank, int set);
      for (int w = 0; w < DirWays; w++) if (!way_owner.exists(way_slot(bank, set, w))) return w;
      return -1;
    endfunction

    function automatic int key_set(bit [79:0] key, int bank);
      return int'(dir_hash(key[DirKeyWidth-1:0], bank == 0 ? DirHashPoly0 : DirHashPoly1));
    endfunction

    // directory placement of a new key, or full
    function automatic bit dir_place(bit [79:0] key, int lane, output int bank, output int set,
                                     output int way);
      int s0;
      int s1;
      int n0;
      int n1;
      s0 = key_set(key, 0);
      s1 = key_set(key, 1);
      n0 = set_count(0, s0);
      n1 = set_count(1, s1);
      if (n0 < DirWays || n1 < DirWays) begin
        bank = (n1 < n0) ? 1 : 0;
        set  = bank ? s1 : s0;
        way  = free_way(bank, set);
        return 1'b1;
      end
      way = 0;
      if (!(cam_used.exists(lane) && cam_used[lane])) begin
        bank = 2;
        set  = lane;
        return 1'b1;
      end
      bank = 0;
      set  = 0;
      return 1'b0;
    endfunction

    function automatic void dir_add(int id);
      if (orders[id].dir_bank == 2) begin
        cam_used[orders[id].dir_set] = 1'b1;
      end else begin
        set_used[orders[id].dir_bank*65536+orders[id].dir_set] =
            set_count(orders[id].dir_bank, orders[id].dir_set) + 1;
        way_owner[way_slot(orders[id].dir_bank, orders[id].dir_set, orders[id].dir_way)] = id;
      end
    endfunction

    function automatic void dir_remove(int id);
      if (orders[id].dir_bank == 2) begin
        cam_used[orders[id].dir_set] = 1'b0;
      end else begin
        set_used[orders[id].dir_bank*65536+orders[id].dir_set]--;
        way_owner.delete(way_slot(orders[id].dir_bank, orders[id].dir_set, orders[id].dir_way));
      end
    endfunction

    // Every front-valid new, cancel and replace looks its key up. An add that
    // finds both sets full first moves the first resident, bank 0 ways 0 to 3
    // then bank 1, whose set in the other bank has a free way and was not
    // looked up by the lookup before.
    function automatic void dir_lookup(bit [79:0] key, bit for_add);
      int sets [2];
      bit full;
      sets[0] = key_set(key, 0);
      sets[1] = key_set(key, 1);
      full = set_count(0, sets[0]) == DirWays && set_count(1, sets[1]) == DirWays;
      if (for_add && full && !by_key.exists(key)) begin : probe
        for (int bank = 0; bank < 2; bank++) begin
          for (int way = 0; way < DirWays; way++) begin
            int id;
            int other;
            int target;
            bit room;
            bit excluded;
            id = way_owner[way_slot(bank, sets[bank], way)];
            other = 1 - bank;
            target =
                key_set(order_key(orders[id].lane, orders[id].session, orders[id].coid), other);
            room = set_count(other, target) < DirWays;
            excluded = prior_valid && target == prior_set[other];
            if (room && !excluded) begin
              dir_remove(id);
              orders[id].dir_bank = other;
              orders[id].dir_set  = target;
              orders[id].dir_way  = free_way(other, target);
              dir_add(id);
              disable probe;
            end
          end
        end
      end
      prior_valid = 1'b1;
      prior_set   = sets;
    endfunction

    function automatic void unqueue(int id);
      int lk;
      lk = level_key(orders[id].instrument, orders[id].side, orders[id].level);
      for (int n = 0; n < level_q[lk].size(); n++) begin
        if (level_q[lk][n] == id) begin
          level_q[lk].delete(n);
          break;
        end
      end
      if (level_q[lk].size() == 0) level_q.delete(lk);
    endfunction

    function automatic void enqueue(int id);
      level_q[level_key(orders[id].instrument, orders[id].side, orders[id].level)].push_back(id);
    endfunction

    function automatic void retire(int id);
      dir_remove(id);
      by_key.delete(order_key(orders[id].lane, orders[id].session, orders[id].coid));
      orders.delete(id);
      live_count--;
    endfunction

    function automatic report_t echo(event_t ev, report_type_e rtype, reason_e reason);
      report_t r;
      r            = '0;
      r.rtype      = rtype;
      r.reason     = reason;
      r.side       = ev.msg.side;
      r.order_type = ev.msg.order_type;
      r.instrument = ev.msg.instrument;
      r.lane       = ev.lane;
      r.session    = ev.msg.session;
      r.event_seq  = ev.seq;
      r.ts         = ev.ts;
      r.coid       = ev.msg.coid;
      r.price      = ev.msg.price;
      r.qty        = ev.msg.qty;
      return r;
    endfunction

    // price, tick, band and lot checks shared by new and replace
    function automatic reason_e order_checks(event_t ev, bit market);
      int i;
      longint p;
      i = int'(ev.msg.instrument);
      p = longint'(ev.msg.price);
      if (state[i] != TS_CONTINUOUS) return RSN_STATE;
      if (ev.msg.qty == 0) return RSN_QTY_ZERO;
      if (ev.msg.qty > live[i].max_qty) return RSN_QTY_MAX;
      if (!market && (p < longint'(live[i].band_low) || p > longint'(live[i].band_high)))
        return RSN_PRICE_BAND;
      if (!market && ((p - longint'(live[i].band_low)) % longint'(live[i].tick)) != 0)
        return RSN_TICK;
      if ((ev.msg.qty % live[i].lot) != 0) return RSN_LOT;
      return RSN_NONE;
    endfunction

    // the aggressor takes the opposite side while it crosses
    function automatic void match(event_t ev, int instrument, int side, int limit, ref qty_t leaves,
                                  ref qty_t filled, input int lane, input int session,
                                  input coid_t coid, input order_type_e order_type, event_expect x);
      int opposite;
      int level;
      int lk;
      opposite = 1 - side;
      while (leaves != 0) begin
        level = best_level(instrument, opposite);
        if (level < 0) break;
        if (side == 0 ? level > limit : level < limit) break;
        lk = level_key(instrument, opposite, level);
        while (leaves != 0 && level_q.exists(
            lk
        )) begin
          int id;
          qty_t rest;
          qty_t fill;
          report_t r;
          md_t md;
          id   = level_q[lk][0];
          rest = orders[id].qty - orders[id].filled;
          fill = rest < leaves ? rest : leaves;
          match_id++;
          fills++;
          leaves -= fill;
          filled += fill;
          orders[id].filled += fill;
          r            = '0;
          r.rtype      = RPT_FILL;
          r.side       = 2'(side);
          r.order_type = order_type;
          r.instrument = 8'(instrument);
          r.lane       = lane_t'(lane);
          r.session    = session_t'(session);
          r.event_seq  = ev.seq;
          r.ts         = ev.ts;
          r.coid       = coid;
          r.price      = level_price(instrument, level);
          r.qty        = fill;
          r.leaves     = leaves;
          r.filled     = filled;
          r.match_id   = match_id;
          x.reports.push_back(r);
          r.side       = 2'(opposite);
          r.order_type = orders[id].order_type;
          r.lane       = lane_t'(orders[id].lane);
          r.session    = session_t'(orders[id].session);
          r.coid       = orders[id].coid;
          r.leaves     = orders[id].qty - orders[id].filled;
          r.filled     = orders[id].filled;
          x.reports.push_back(r);
          md            = '0;
          md.mtype      = MD_TRADE;
          md.side       = side[0];
          md.instrument = 8'(instrument);
          md.event_seq  = ev.seq;
          md.price      = level_price(instrument, level);
          md.qty        = AggQtyWidth'(fill);
          md.count      = match_id;
          x.mds.push_back(md);
          if (orders[id].filled == orders[id].qty) begin
            unqueue(id);
            retire(id);
          end
        end
        x.mds.push_back(level_md(instrument, opposite, level, ev.seq));
      end
    endfunction

    function automatic qty_t crossing_volume(int instrument, int side, int limit);
      qty_t sum;
      int   opposite;
      opposite = 1 - side;
      sum = '0;
      foreach (level_q[lk]) begin
        int level;
        if (lk / NumLevels != instrument * 2 + opposite) continue;
        level = lk % NumLevels;
        if (side == 0 ? level <= limit : level >= limit) begin
          for (int n = 0; n < level_q[lk].size(); n++) begin
            sum += orders[level_q[lk][n]].qty - orders[level_q[lk][n]].filled;
          end
        end
      end
      return sum;
    endfunction

    function automatic void do_new(event_t ev, event_expect x);
      int i;
      int side;
      bit market;
      reason_e reason;
      bit [79:0] key;
      int bank;
      int set;
      int way;
      int limit;
      qty_t leaves;
      qty_t filled;
      report_t r;
      i      = int'(ev.msg.instrument);
      side   = int'(ev.msg.side);
      market = ev.msg.order_type == ORD_MARKET;
      key    = order_key(int'(ev.lane), int'(ev.msg.session), ev.msg.coid);
      reason = order_checks(ev, market);
      if (reason == RSN_NONE) dir_lookup(key, 1'b1);
      if (!session_open(ev)) reason = RSN_SESSION_CLOSED;
      if (reason == RSN_NONE) begin
        if (by_key.exists(key)) reason = RSN_DUPLICATE_ID;
        else if (live_count >= NumOrders) reason = RSN_STORE_FULL;
        else if (!dir_place(key, int'(ev.lane), bank, set, way)) reason = RSN_DIRECTORY_FULL;
      end
      if (reason != RSN_NONE) begin
        x.reports.push_back(echo(ev, RPT_REJECT, reason));
        return;
      end

      r        = echo(ev, RPT_ACK_NEW, RSN_NONE);
      r.leaves = ev.msg.qty;
      x.reports.push_back(r);
      if (market) limit = side == 0 ? top_level(i) : 0;
      else limit = int'((ev.msg.price - live[i].band_low) / live[i].tick);
      leaves = ev.msg.qty;
      filled = '0;
      if (ev.msg.order_type == ORD_FOK && crossing_volume(i, side, limit) < ev.msg.qty) begin
        r = echo(ev, RPT_CANCELLED, RSN_FOK_KILL);
        x.reports.push_back(r);
        return;
      end
      match(ev, i, side, limit, leaves, filled, int'(ev.lane), int'(ev.msg.session), ev.msg.coid,
            ev.msg.order_type, x);
      if (leaves == 0) return;
      if (ev.msg.order_type == ORD_LIMIT) begin
        order_t o;
        o.lane          = int'(ev.lane);
        o.session       = int'(ev.msg.session);
        o.coid          = ev.msg.coid;
        o.instrument    = i;
        o.side          = side;
        o.order_type    = ev.msg.order_type;
        o.level         = limit;
        o.price         = ev.msg.price;
        o.qty           = ev.msg.qty;
        o.filled        = filled;
        o.entry_ts      = ev.ts;
        o.dir_bank      = bank;
        o.dir_set       = set;
        o.dir_way       = way;
        orders[next_id] = o;
        by_key[key]     = next_id;
        dir_add(next_id);
        enqueue(next_id);
        live_count++;
        next_id++;
        x.mds.push_back(level_md(i, side, limit, ev.seq));
      end else begin
        r = echo(
            ev,
            RPT_CANCELLED,
            ev.msg.order_type == ORD_MARKET ? RSN_MARKET_REMAIN : RSN_IOC_REMAINDER
        );
        r.qty = leaves;
        r.filled = filled;
        x.reports.push_back(r);
      end
    endfunction

    // checks of a cancel or replace against the named order
    function automatic reason_e order_found(event_t ev, output int id);
      bit [79:0] key;
      int i;
      key = order_key(int'(ev.lane), int'(ev.msg.session), ev.msg.coid);
      id  = 0;
      if (!by_key.exists(key)) return RSN_UNKNOWN_ID;
      id = by_key[key];
      if (orders[id].instrument != int'(ev.msg.instrument) || orders[id].side != int'(ev.msg.side))
        return RSN_MISMATCH;
      i = orders[id].instrument;
      if (live[i].mrt_mode != MRT_OFF && ev.ts - orders[id].entry_ts < ts_t'(live[i].dwell))
        return RSN_MRT;
      return RSN_NONE;
    endfunction

    function automatic bit session_open(event_t ev);
      int gs;
      gs = int'(ev.lane) * 1024 + int'(ev.msg.session);
      return open.exists(gs) && open[gs];
    endfunction

    // an order leaves the book whole, reported with its own price and open quantity
    function automatic void remove_order(event_t ev, int id, report_type_e rtype, reason_e reason,
                                         event_expect x);
      report_t r;
      order_t  o;
      o            = orders[id];
      r            = echo(ev, rtype, reason);
      r.order_type = o.order_type;
      r.price      = o.price;
      r.qty        = o.qty - o.filled;
      r.filled     = o.filled;
      x.reports.push_back(r);
      unqueue(id);
      retire(id);
      x.mds.push_back(level_md(o.instrument, o.side, o.level, ev.seq));
    endfunction

    function automatic void do_cancel(event_t ev, event_expect x);
      int id;
      reason_e reason;
      dir_lookup(order_key(int'(ev.lane), int'(ev.msg.session), ev.msg.coid), 1'b0);
      if (!session_open(ev)) reason = RSN_SESSION_CLOSED;
      else reason = order_found(ev, id);
      if (reason != RSN_NONE) begin
        x.reports.push_back(echo(ev, RPT_REJECT, reason));
        return;
      end
      remove_order(ev, id, RPT_ACK_CANCEL, RSN_NONE, x);
    endfunction

    function automatic void do_replace(event_t ev, event_expect x);
      int id;
      int i;
      int level;
      reason_e reason;
      report_t r;
      order_t o;
      qty_t leaves;
      qty_t filled;
      reason = order_checks(ev, 1'b0);
      if (reason == RSN_NONE) begin
        dir_lookup(order_key(int'(ev.lane), int'(ev.msg.session), ev.msg.coid), 1'b0);
      end
      if (!session_open(ev)) reason = RSN_SESSION_CLOSED;
      if (reason == RSN_NONE) reason = order_found(ev, id);
      if (reason != RSN_NONE) begin
        x.reports.push_back(echo(ev, RPT_REJECT, reason));
        return;
      end
      o     = orders[id];
      i     = o.instrument;
      level = int'((ev.msg.price - live[i].band_low) / live[i].tick);
      if (ev.msg.qty <= o.filled) begin
        remove_order(ev, id, RPT_CANCELLED, RSN_REPLACE_FILLED, x);
        return;
      end
      r            = echo(ev, RPT_ACK_REPLACE, RSN_NONE);
      r.order_type = o.order_type;
      r.leaves     = ev.msg.qty - o.filled;
      r.filled     = o.filled;
      x.reports.push_back(r);
      if (level == o.level && ev.msg.qty < o.qty) begin
        orders[id].qty = ev.msg.qty;
        x.mds.push_back(level_md(i, o.side, level, ev.seq));
        return;
      end
      unqueue(id);
      leaves = ev.msg.qty - o.filled;
      filled = o.filled;
      match(ev, i, o.side, level, leaves, filled, o.lane, o.session, o.coid, o.order_type, x);
      if (level != o.level) x.mds.push_back(level_md(i, o.side, o.level, ev.seq));
      if (leaves == 0) begin
        retire(id);
        return;
      end
      orders[id].qty      = ev.msg.qty;
      orders[id].filled   = filled;
      orders[id].level    = level;
      orders[id].price    = ev.msg.price;
      orders[id].entry_ts = ev.ts;
      enqueue(id);
      x.mds.push_back(level_md(i, o.side, level, ev.seq));
    endfunction

    function automatic bit instrument_empty(int instrument);
      foreach (orders[id]) if (orders[id].instrument == instrument) return 1'b0;
      return 1'b1;
    endfunction

    function automatic void do_admin(event_t ev, event_expect x);
      admin_cmd_t a;
      commit_status_e status;
      report_t r;
      int i;
      a = ev.admin;
      i = int'(a.instrument);
      status = CMT_OK;
      unique case (a.op)
        ADM_STATE: begin
          if (i >= NumInstruments) status = CMT_BAD_INSTRUMENT;
          else if (a.state == trading_state_e'(3)) status = CMT_BAD_STATE;
          else if (a.state == TS_CONTINUOUS && live[i].tick == 0) status = CMT_BAD_TICK;
        end
        ADM_COMMIT: begin
          instr_cfg_t s;
          longint span;
          if (i >= NumInstruments) status = CMT_BAD_INSTRUMENT;
          else begin
            s = shadow[i];
            span = longint'(s.band_high) - longint'(s.band_low);
            if (state[i] != TS_HALTED) status = CMT_NOT_HALTED;
            else if (s.tick < 1) status = CMT_BAD_TICK;
            else if (s.lot < 1) status = CMT_BAD_LOT;
            else if (span < 0 || span % longint'(s.tick) != 0) status = CMT_BAD_BAND;
            else if (span / longint'(s.tick) > 511) status = CMT_BAND_TOO_WIDE;
            else if (longint'(s.dwell) > (longint'(15) << bucket_shift))
              status = CMT_DWELL_TOO_LONG;
            else if (!instrument_empty(
                    i
                ) && (s.tick != live[i].tick || s.band_low != live[i].band_low ||
                      s.band_high != live[i].band_high))
              status = CMT_BOOK_NOT_EMPTY;
          end
        end
        ADM_BUCKET_SHIFT: begin
          if (a.shift < 6 || a.shift > 20) status = CMT_BAD_SHIFT;
          else if (live_count != 0) status = CMT_BOOK_NOT_EMPTY;
          else begin
            for (int k = 0; k < NumInstruments; k++) begin
              if (longint'(live[k].dwell) > (longint'(15) << a.shift)) status = CMT_DWELL_TOO_LONG;
            end
          end
        end
        default: status = CMT_OK;
      endcase
      r            = '0;
      r.rtype      = RPT_ADMIN;
      r.instrument = a.instrument;
      r.lane       = lane_t'(a.lane);
      r.session    = a.session;
      r.event_seq  = ev.seq;
      r.ts         = ev.ts;
      r.aux        = {status, 4'b0000, a.op, a.tag};
      x.reports.push_back(r);
      if (status != CMT_OK) return;
      unique case (a.op)
        ADM_STATE: begin
          md_t md;
          state[i]      = a.state;
          md            = '0;
          md.mtype      = MD_STATE;
          md.instrument = a.instrument;
          md.state      = a.state;
          md.event_seq  = ev.seq;
          x.mds.push_back(md);
        end
        ADM_COMMIT:       live[i] = shadow[i];
        ADM_BUCKET_SHIFT: bucket_shift = int'(a.shift);
        ADM_SESSION_UP:   open[int'(a.lane)*1024+int'(a.session)] = 1'b1;
        ADM_SESSION_DOWN: open[int'(a.lane)*1024+int'(a.session)] = 1'b0;
        default:          ;
      endcase
    endfunction

    // one sequenced event, returns null for an event with no output
    function automatic event_expect step(event_t ev);
      event_expect x;
      x     = new();
      x.seq = ev.seq;
      unique case (ev.kind)
        EV_TIME:  return null;
        EV_ADMIN: do_admin(ev, x);
        EV_LANE_DOWN: begin
          report_t r;
          r           = '0;
          r.rtype     = RPT_MASS_SUMMARY;
          r.reason    = RSN_DISCONNECT;
          r.lane      = ev.lane;
          r.event_seq = ev.seq;
          r.ts        = ev.ts;
          x.reports.push_back(r);
        end
        default: begin
          unique case (ev.msg.kind)
            MSG_NEW:     do_new(ev, x);
            MSG_CANCEL:  do_cancel(ev, x);
            MSG_REPLACE: do_replace(ev, x);
            default: begin
              report_t r;
              if (!session_open(ev)) begin
                x.reports.push_back(echo(ev, RPT_REJECT, RSN_SESSION_CLOSED));
              end else begin
                r       = echo(ev, RPT_MASS_SUMMARY, RSN_MASS_CANCEL);
                r.price = '0;
                r.qty   = '0;
                x.reports.push_back(r);
              end
            end
          endcase
        end
      endcase
      return x;
    endfunction

  endclass

endpackage
