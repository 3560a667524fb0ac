// Stimulus classes of the top-level testbench: random source, frames and traffic mixes.
package amp_tb_pkg;
  import amp_pkg::*;
  import amp_ref_model_pkg::*;

  // ---------------------------------------------------------------------------
  // RANDOM SOURCE
  // ---------------------------------------------------------------------------
  // Each process owns one generator, so that a seed gives the same stimulus in every
  // simulator whatever order they run processes in within a time step.
  class amp_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'((next64() >> 32) % limit);
    endfunction

    function int range(int low, int high);
      return low + int'(below(high - low + 1));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // FRAMES
  // ---------------------------------------------------------------------------
  typedef enum int {
    CORRUPT_NONE,
    CORRUPT_BIT_FLIP,
    CORRUPT_TRUNCATE,
    CORRUPT_OVERLONG,
    CORRUPT_TYPE,
    CORRUPT_RESERVED,
    CORRUPT_FIELD,
    CORRUPT_REGRESSION,
    CORRUPT_FUTURE
  } corrupt_e;

  typedef enum int {
    STAMP_NOW,  // the gateway's ingress time when the first beat goes out
    STAMP_QUANTUM,  // the same, rounded down to a multiple of quantum so that lanes tie
    STAMP_EXPLICIT,
    STAMP_SKEW_EDGE  // skew bound plus skew_delta ahead of tod at the eighth beat, sent without stalls
  } stamp_e;

  localparam int unsigned TodPerMessage = 20;  // ns of tod across the eight beats of one message

  class amp_frame;
    msg_fields_t     fields;
    stamp_e          stamp;
    int              quantum;
    longint unsigned explicit_ts;
    int              skew_delta;
    corrupt_e        corrupt;
    int              gap_before;  // idle cycles before the first beat
    int              tag;  // test bookkeeping

    // filled in by the gateway
    beat_t           beats                                            [$];
    longint unsigned ts;
    bit              done;
    longint unsigned done_cycle;
    longint unsigned done_tod;
    lane_result_t    result;

    function new(msg_fields_t fields);
      this.fields = fields;
      stamp = STAMP_NOW;
      quantum = 1;
      explicit_ts = 0;
      skew_delta = 0;
      corrupt = CORRUPT_NONE;
      gap_before = 0;
      tag = 0;
      done = 0;
    endfunction

    static function amp_frame heartbeat();
      msg_fields_t fields = '{default: 0};
      amp_frame frame;
      fields.kind = MSG_HEARTBEAT;
      frame = new(fields);
      return frame;
    endfunction

    function bit is_valid_intent();
      return corrupt == CORRUPT_NONE;
    endfunction

    // Stamp, encode and break the frame as it leaves the gateway.
    function void build(longint unsigned tod, longint unsigned last_ts, longint unsigned skew,
                        amp_rng rng);
      byte unsigned data[];
      msg_fields_t message = fields;
      longint unsigned base;

      case (stamp)
        STAMP_EXPLICIT: base = explicit_ts;
        STAMP_SKEW_EDGE: base = tod + TodPerMessage + skew + longint'(skew_delta);
        STAMP_QUANTUM: base = tod - tod % longint'(quantum);
        default: base = tod;
      endcase
      if ((stamp == STAMP_NOW || stamp == STAMP_QUANTUM) && base <= last_ts) base = last_ts + 1;
      if (corrupt == CORRUPT_REGRESSION)
        base = last_ts - rng.below((last_ts < 64) ? int'(last_ts) + 1 : 65);
      if (corrupt == CORRUPT_FUTURE) base = tod + skew + 100_000 + rng.below(1000);
      message.ts = base;
      ts = base;
      msg_encode(message, data);

      case (corrupt)
        CORRUPT_TYPE: begin
          data[MsgOffType] = rng.chance(30) ? 8'd0 : byte'(rng.range(6, 255));
          msg_seal(data);
        end
        CORRUPT_RESERVED: begin
          corrupt_reserved(data, rng);
          msg_seal(data);
        end
        CORRUPT_FIELD: begin
          corrupt_field(data, rng);
          msg_seal(data);
        end
        CORRUPT_BIT_FLIP: begin
          int index = rng.below(MessageBytes);
          data[index] = data[index] ^ byte'(1 << rng.below(8));
        end
        default: ;
      endcase

      bytes_to_beats(data, beats);
      if (corrupt == CORRUPT_TRUNCATE) begin
        int keep = rng.range(1, MessageBeats - 1);
        while (beats.size() > keep) void'(beats.pop_back());
      end
      if (corrupt == CORRUPT_OVERLONG) begin
        int extra = rng.range(1, 4);
        for (int i = 0; i < extra; i++) beats.push_back(rng.next64());
      end
    endfunction

    // a byte that the type leaves unused
    function void corrupt_reserved(ref byte unsigned data[], input amp_rng rng);
      int kind = data[MsgOffType];
      int index;
      int choice = rng.below(4);
      if (choice == 0) index = 6 + rng.below(2);
      else if (choice == 1 && kind == MSG_HEARTBEAT) index = 1 + rng.below(5);
      else if (choice == 1 && kind != MSG_NEW) index = MsgOffOrderType;
      else if (choice == 2 && kind == MSG_CANCEL) index = MsgOffPrice + rng.below(8);
      else if (choice == 2 && (kind == MSG_MASS_CANCEL || kind == MSG_HEARTBEAT))
        index = MsgOffCoid + rng.below(16);
      else index = 32 + rng.below(28);
      data[index] = byte'(rng.range(1, 255));
    endfunction

    // a used field outside its range
    function void corrupt_field(ref byte unsigned data[], input amp_rng rng);
      int kind = data[MsgOffType];
      int choice = rng.below(4);
      if (kind == MSG_HEARTBEAT) begin
        corrupt_reserved(data, rng);
        return;
      end
      if (choice == 0 && kind == MSG_NEW) data[MsgOffOrderType] = byte'(rng.range(4, 255));
      else if (choice <= 1)
        data[MsgOffSide] = byte'(rng.range((kind == MSG_MASS_CANCEL) ? 3 : 2, 255));
      else if (choice == 2)
        data[MsgOffInstrument] = byte'(rng.range(
            NumInstruments, (kind == MSG_MASS_CANCEL) ? 254 : 255
        ));
      else put_le(data, MsgOffSession, 2, rng.range(1024, 65535));
    endfunction
  endclass

  function automatic corrupt_e pick_corruption(amp_rng rng);
    case (rng.below(
        8
    ))
      0: return CORRUPT_BIT_FLIP;
      1: return CORRUPT_TRUNCATE;
      2: return CORRUPT_OVERLONG;
      3: return CORRUPT_TYPE;
      4: return CORRUPT_RESERVED;
      5: return CORRUPT_FIELD;
      6: return CORRUPT_REGRESSION;
      default: return CORRUPT_FUTURE;
    endcase
  endfunction

  // corruptions named by the corrupted-input target
  function automatic corrupt_e pick_target_corruption(amp_rng rng);
    case (rng.below(
        4
    ))
      0: return CORRUPT_BIT_FLIP;
      1: return CORRUPT_TRUNCATE;
      2: return CORRUPT_FIELD;
      default: return CORRUPT_REGRESSION;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // RANDOM ORDER FLOW
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned coid;
    int              instrument;
    int              side;
    int              price;
    int unsigned     qty;
  } sent_order_t;

  // Orders around the middle of the band, so that they cross often, with cancels and
  // replaces of recent IDs and a share of bad fields and broken frames.
  class amp_random_flow;
    amp_rng rng;
    int instruments;  // instruments 0 to instruments-1 are used
    int tick;
    int unsigned lot;
    int band_low;
    int levels;  // band_high = band_low + (levels - 1) * tick
    int unsigned max_qty;
    int corrupt_percent;
    int mass_percent;
    int young_percent;  // cancels and replaces that name the session's newest order
    int quantum;
    int spread;  // ticks either side of the middle of the band
    int sessions[NumLanes][$];  // sessions a lane sends on
    sent_order_t recent[int][$];  // by lane * 1024 + session
    longint unsigned next_coid[NumLanes];

    function new(longint unsigned seed);
      rng = new(seed);
      instruments = 2;
      tick = 5;
      lot = 10;
      band_low = 100;
      levels = 21;
      max_qty = 1000;
      corrupt_percent = 0;
      mass_percent = 0;
      young_percent = 0;
      quantum = 20;
      spread = 4;
      foreach (next_coid[l]) next_coid[l] = 64'h1000 * (l + 1);
    endfunction

    function int mid_price();
      return band_low + (levels / 2) * tick;
    endfunction

    function amp_frame next(int lane);
      msg_fields_t fields = '{default: 0};
      int session = sessions[lane][rng.below(sessions[lane].size())];
      int key = lane * 1024 + session;
      int roll = rng.below(100);
      int offset = rng.range(-spread, spread);
      sent_order_t order;

      fields.session = shortint'(session);
      if (mass_percent != 0 && rng.chance(mass_percent)) begin
        fields.kind = MSG_MASS_CANCEL;
        fields.side = byte'(rng.below(3));
        fields.instrument = rng.chance(25) ? InstrAll : byte'(rng.below(instruments));
        return stamped(fields);
      end
      fields.instrument = byte'(rng.below(instruments));
      fields.side = byte'(rng.below(2));
      // buys lean low and sells lean high, so the book builds up and still crosses
      fields.price = mid_price() + (offset + ((fields.side == 0) ? -1 : 1)) * tick;
      fields.qty = lot * rng.range(1, 10);
      if (!recent.exists(key)) recent[key] = {};

      if (roll < 55 || recent[key].size() == 0) begin
        int type_roll = rng.below(100);
        fields.kind = MSG_NEW;
        fields.order_type = (type_roll < 70) ? ORD_LIMIT : (type_roll < 82) ? ORD_IOC :
            (type_roll < 92) ? ORD_FOK : ORD_MARKET;
        if (rng.chance(5) && recent[key].size() != 0)
          fields.coid = recent[key][rng.below(recent[key].size())].coid;
        else fields.coid = next_coid[lane]++;
        bad_values(fields);
        order.coid = fields.coid;
        order.instrument = fields.instrument;
        order.side = fields.side;
        order.price = fields.price;
        order.qty = fields.qty;
        if (fields.order_type == ORD_LIMIT) begin
          recent[key].push_back(order);
          if (recent[key].size() > 24) void'(recent[key].pop_front());
        end
      end else begin
        int pick = rng.below(recent[key].size());
        if (young_percent != 0 && rng.chance(young_percent)) pick = recent[key].size() - 1;
        order = recent[key][pick];
        fields.coid = order.coid;
        fields.instrument = byte'(order.instrument);
        fields.side = byte'(rng.chance(4) ? 1 - order.side : order.side);
        if (roll < 82) begin
          fields.kind  = MSG_CANCEL;
          fields.price = 0;
          fields.qty   = 0;
          if (rng.chance(5)) fields.coid = next_coid[lane] + 64'hFFFF;
        end else begin
          fields.kind = MSG_REPLACE;
          if (rng.chance(50)) fields.price = order.price;
          fields.qty = lot * rng.range(1, 10);
          bad_values(fields);
          recent[key][pick].price = fields.price;
          recent[key][pick].qty   = fields.qty;
        end
      end

      return stamped(fields);
    endfunction

    function amp_frame stamped(msg_fields_t fields);
      amp_frame frame = new(fields);
      frame.stamp   = STAMP_QUANTUM;
      frame.quantum = quantum;
      if (rng.chance(corrupt_percent)) frame.corrupt = pick_corruption(rng);
      return frame;
    endfunction

    // engine rejects: zero, too large, off tick, off lot, outside the band
    function void bad_values(ref msg_fields_t fields);
      case (rng.below(
          60
      ))
        0: fields.qty = 0;
        1: fields.qty = max_qty + lot;
        2: fields.price = fields.price + 1;
        3: fields.qty = fields.qty + 1;
        4: fields.price = band_low - tick;
        5: fields.price = band_low + levels * tick;
        default: ;
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // NON-CROSSING FLOW
  // ---------------------------------------------------------------------------
  // Adds, cancels and replaces of one lane's own orders with bids in the lower half of the
  // band and asks in the upper half, so nothing trades and every event is known to succeed.
  class amp_quote_flow;
    amp_rng          rng;
    int              lane;
    int              session;
    int              instruments;
    int              tick;
    int unsigned     lot;
    int              band_low;
    int              levels;
    int              add_percent;
    int              cancel_percent;
    int              corrupt_percent;
    int              max_live;
    sent_order_t     live            [$];
    longint unsigned next_coid;

    function new(longint unsigned seed, int lane, int session);
      rng = new(seed);
      this.lane = lane;
      this.session = session;
      instruments = NumInstruments;
      tick = 5;
      lot = 10;
      band_low = 100;
      levels = 21;
      add_percent = 60;
      cancel_percent = 30;
      corrupt_percent = 0;
      max_live = 200;
      next_coid = 64'h100_0000 * (lane + 1);
    endfunction

    function int quote_price(int side);
      int half = levels / 2;
      int level = (side == 0) ? rng.range(0, half - 1) : rng.range(half + 1, levels - 1);
      return band_low + level * tick;
    endfunction

    function amp_frame next();
      amp_frame frame;
      msg_fields_t fields = '{default: 0};
      int roll = rng.below(100);
      bit corrupt = rng.chance(corrupt_percent);
      fields.session = shortint'(session);

      if (live.size() == 0 || (roll < add_percent && live.size() < max_live)) begin
        sent_order_t order;
        order.coid = next_coid++;
        order.instrument = rng.below(instruments);
        order.side = rng.below(2);
        order.price = quote_price(order.side);
        order.qty = lot * rng.range(2, 20);
        fields.kind = MSG_NEW;
        fields.order_type = ORD_LIMIT;
        fields.coid = order.coid;
        fields.instrument = byte'(order.instrument);
        fields.side = byte'(order.side);
        fields.price = order.price;
        fields.qty = order.qty;
        if (!corrupt) live.push_back(order);
      end else if (roll < add_percent + cancel_percent || live.size() >= max_live) begin
        int pick = rng.below(live.size());
        fields.kind = MSG_CANCEL;
        fields.coid = live[pick].coid;
        fields.instrument = byte'(live[pick].instrument);
        fields.side = byte'(live[pick].side);
        if (!corrupt) live.delete(pick);
      end else begin
        int pick = rng.below(live.size());
        sent_order_t order = live[pick];
        fields.kind = MSG_REPLACE;
        fields.coid = order.coid;
        fields.instrument = byte'(order.instrument);
        fields.side = byte'(order.side);
        if (order.qty > lot && rng.chance(50)) begin
          fields.price = order.price;
          fields.qty   = lot * rng.range(1, order.qty / lot - 1);
        end else begin
          fields.price = quote_price(order.side);
          fields.qty   = order.qty;
        end
        if (!corrupt) begin
          live[pick].price = fields.price;
          live[pick].qty   = fields.qty;
        end
      end

      frame = new(fields);
      if (corrupt) frame.corrupt = pick_target_corruption(rng);
      return frame;
    endfunction
  endclass

endpackage
