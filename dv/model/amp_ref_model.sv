// Untimed transaction-level reference model of the engine, from the interface specification.
package amp_ref_model_pkg;
  import amp_pkg::*;

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  typedef logic [IngressDataWidth-1:0] beat_t;
  typedef beat_t beat_q_t[$];

  // decoded report, as seen on the report stream
  typedef struct {
    byte unsigned     rtype;
    byte unsigned     reason;
    byte unsigned     side;
    byte unsigned     order_type;
    byte unsigned     instrument;
    byte unsigned     lane;
    shortint unsigned session;
    longint unsigned  stream_seq;
    longint unsigned  event_seq;
    longint unsigned  ts;
    longint unsigned  coid;
    int unsigned      price;
    int unsigned      qty;
    int unsigned      leaves;
    int unsigned      filled;
    int unsigned      match_id;
    int unsigned      aux;
    bit               ts_loose;    // expected only: ts is a lower bound
  } rpt_rec_t;

  // decoded market-data message
  typedef struct {
    byte unsigned    mtype;
    byte unsigned    side;
    byte unsigned    instrument;
    byte unsigned    state;
    longint unsigned stream_seq;
    longint unsigned event_seq;
    int unsigned     price;
    longint unsigned qty;
    int unsigned     count;
  } md_rec_t;

  // outcome of the lane checks for one frame
  typedef struct {
    bit        accepted;
    bit        heartbeat;
    reason_e   reason;
    lane_msg_t msg;
    rpt_rec_t  reject;
  } lane_result_t;

  // fields of a message before encoding, raw so that tests can break them
  typedef struct {
    byte unsigned     kind;
    byte unsigned     order_type;
    byte unsigned     side;
    byte unsigned     instrument;
    shortint unsigned session;
    longint unsigned  ts;
    longint unsigned  coid;
    int unsigned      price;
    int unsigned      qty;
  } msg_fields_t;

  // ---------------------------------------------------------------------------
  // BYTE HELPERS
  // ---------------------------------------------------------------------------
  function automatic longint unsigned get_le(input byte unsigned data[], input int offset,
                                             input int count);
    longint unsigned value = 0;
    for (int i = count - 1; i >= 0; i--) value = (value << 8) | data[offset+i];
    return value;
  endfunction

  function automatic void put_le(ref byte unsigned data[], input int offset, input int count,
                                 input longint unsigned value);
    for (int i = 0; i < count; i++) begin
      data[offset+i] = byte'(value & 64'hFF);
      value = value >> 8;
    end
  endfunction

  function automatic int unsigned crc32(input byte unsigned data[], input int count);
    int unsigned crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ data[i];
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // ---------------------------------------------------------------------------
  // MESSAGE ENCODING
  // ---------------------------------------------------------------------------
  function automatic msg_fields_t msg_fields(
      input msg_type_e kind, input int order_type, input int side, input int instrument,
      input int session, input longint unsigned ts, input longint unsigned coid, input int price,
      input int unsigned qty);
    msg_fields_t fields;
    fields.kind = byte'(kind);
    fields.order_type = byte'(order_type);
    fields.side = byte'(side);
    fields.instrument = byte'(instrument);
    fields.session = shortint'(session);
    fields.ts = ts;
    fields.coid = coid;
    fields.price = int'(price);
    fields.qty = qty;
    return fields;
  endfunction

  // CRC of bytes 0 to 59 into bytes 60 to 63
  function automatic void msg_seal(ref byte unsigned data[]);
    put_le(data, MsgOffCrc, 4, crc32(data, MsgOffCrc));
  endfunction

  function automatic void msg_encode(input msg_fields_t fields, ref byte unsigned data[]);
    data = new[MessageBytes];
    foreach (data[i]) data[i] = 0;
    data[MsgOffType] = fields.kind;
    data[MsgOffOrderType] = fields.order_type;
    data[MsgOffSide] = fields.side;
    data[MsgOffInstrument] = fields.instrument;
    put_le(data, MsgOffSession, 2, fields.session);
    put_le(data, MsgOffTimestamp, 8, fields.ts);
    put_le(data, MsgOffCoid, 8, fields.coid);
    put_le(data, MsgOffPrice, 4, fields.price);
    put_le(data, MsgOffQuantity, 4, fields.qty);
    msg_seal(data);
  endfunction

  function automatic void bytes_to_beats(input byte unsigned data[], ref beat_t beats[$]);
    int count = (data.size() + 7) / 8;
    beats.delete();
    for (int k = 0; k < count; k++) begin
      beat_t beat = '0;
      for (int j = 0; j < 8; j++) if (8 * k + j < data.size()) beat[8*j+:8] = data[8*k+j];
      beats.push_back(beat);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // REPORT AND MARKET-DATA LAYOUTS
  // ---------------------------------------------------------------------------
  function automatic void rpt_encode(input rpt_rec_t rec, ref byte unsigned data[]);
    data = new[ReportBytes];
    foreach (data[i]) data[i] = 0;
    data[RptOffType] = rec.rtype;
    data[RptOffReason] = rec.reason;
    data[RptOffSide] = rec.side;
    data[RptOffOrderType] = rec.order_type;
    data[RptOffInstrument] = rec.instrument;
    data[RptOffLane] = rec.lane;
    put_le(data, RptOffSession, 2, rec.session);
    put_le(data, RptOffStreamSeq, 8, rec.stream_seq);
    put_le(data, RptOffEventSeq, 8, rec.event_seq);
    put_le(data, RptOffTimestamp, 8, rec.ts);
    put_le(data, RptOffCoid, 8, rec.coid);
    put_le(data, RptOffPrice, 4, rec.price);
    put_le(data, RptOffQuantity, 4, rec.qty);
    put_le(data, RptOffLeaves, 4, rec.leaves);
    put_le(data, RptOffFilled, 4, rec.filled);
    put_le(data, RptOffMatchId, 4, rec.match_id);
    put_le(data, RptOffAux, 4, rec.aux);
  endfunction

  function automatic rpt_rec_t rpt_decode(input byte unsigned data[]);
    rpt_rec_t rec;
    rec.rtype = data[RptOffType];
    rec.reason = data[RptOffReason];
    rec.side = data[RptOffSide];
    rec.order_type = data[RptOffOrderType];
    rec.instrument = data[RptOffInstrument];
    rec.lane = data[RptOffLane];
    rec.session = shortint'(get_le(data, RptOffSession, 2));
    rec.stream_seq = get_le(data, RptOffStreamSeq, 8);
    rec.event_seq = get_le(data, RptOffEventSeq, 8);
    rec.ts = get_le(data, RptOffTimestamp, 8);
    rec.coid = get_le(data, RptOffCoid, 8);
    rec.price = int'(get_le(data, RptOffPrice, 4));
    rec.qty = int'(get_le(data, RptOffQuantity, 4));
    rec.leaves = int'(get_le(data, RptOffLeaves, 4));
    rec.filled = int'(get_le(data, RptOffFilled, 4));
    rec.match_id = int'(get_le(data, RptOffMatchId, 4));
    rec.aux = int'(get_le(data, RptOffAux, 4));
    rec.ts_loose = 0;
    return rec;
  endfunction

  function automatic md_rec_t md_decode(input byte unsigned data[]);
    md_rec_t rec;
    rec.mtype = data[MdOffType];
    rec.side = data[MdOffSide];
    rec.instrument = data[MdOffInstrument];
    rec.state = data[MdOffState];
    rec.stream_seq = get_le(data, MdOffStreamSeq, 6);
    rec.event_seq = get_le(data, MdOffEventSeq, 6);
    rec.price = int'(get_le(data, MdOffPrice, 4));
    rec.qty = get_le(data, MdOffQuantity, 8);
    rec.count = int'(get_le(data, MdOffCount, 4));
    return rec;
  endfunction

  function automatic void md_encode(input md_rec_t rec, ref byte unsigned data[]);
    data = new[MdBytes];
    foreach (data[i]) data[i] = 0;
    data[MdOffType] = rec.mtype;
    data[MdOffSide] = rec.side;
    data[MdOffInstrument] = rec.instrument;
    data[MdOffState] = rec.state;
    put_le(data, MdOffStreamSeq, 6, rec.stream_seq);
    put_le(data, MdOffEventSeq, 6, rec.event_seq);
    put_le(data, MdOffPrice, 4, rec.price);
    put_le(data, MdOffQuantity, 8, rec.qty);
    put_le(data, MdOffCount, 4, rec.count);
  endfunction

  function automatic string rpt_string(input rpt_rec_t rec);
    return $sformatf(
        {
          "type=%0d reason=%0d side=%0d otype=%0d instr=%0d lane=%0d sess=%0d ",
          "sseq=%0d eseq=%0d ts=%0d coid=%0h price=%0d qty=%0d leaves=%0d ",
          "filled=%0d match=%0d aux=%08h"
        },
        rec.rtype,
        rec.reason,
        rec.side,
        rec.order_type,
        rec.instrument,
        rec.lane,
        rec.session,
        rec.stream_seq,
        rec.event_seq,
        rec.ts,
        rec.coid,
        int'(rec.price),
        rec.qty,
        rec.leaves,
        rec.filled,
        rec.match_id,
        rec.aux
    );
  endfunction

  function automatic string md_string(input md_rec_t rec);
    return $sformatf(
        "type=%0d side=%0d instr=%0d state=%0d sseq=%0d eseq=%0d price=%0d qty=%0d count=%0d",
        rec.mtype,
        rec.side,
        rec.instrument,
        rec.state,
        rec.stream_seq,
        rec.event_seq,
        int'(rec.price),
        rec.qty,
        rec.count
    );
  endfunction

  // Compare a report with its expectation, leaving out the stream number when asked.
  function automatic string rpt_diff(input rpt_rec_t expected, input rpt_rec_t seen,
                                     input bit check_stream_seq, input longint unsigned ts_max);
    string diff = "";
    if (expected.rtype != seen.rtype) diff = {diff, " type"};
    if (expected.reason != seen.reason) diff = {diff, " reason"};
    if (expected.side != seen.side) diff = {diff, " side"};
    if (expected.order_type != seen.order_type) diff = {diff, " order_type"};
    if (expected.instrument != seen.instrument) diff = {diff, " instrument"};
    if (expected.lane != seen.lane) diff = {diff, " lane"};
    if (expected.session != seen.session) diff = {diff, " session"};
    if (check_stream_seq && expected.stream_seq != seen.stream_seq) diff = {diff, " stream_seq"};
    if (expected.event_seq != seen.event_seq) diff = {diff, " event_seq"};
    if (expected.ts_loose) begin
      if (seen.ts < expected.ts || seen.ts > ts_max) diff = {diff, " ts(range)"};
    end else if (expected.ts != seen.ts) diff = {diff, " ts"};
    if (expected.coid != seen.coid) diff = {diff, " coid"};
    if (expected.price != seen.price) diff = {diff, " price"};
    if (expected.qty != seen.qty) diff = {diff, " qty"};
    if (expected.leaves != seen.leaves) diff = {diff, " leaves"};
    if (expected.filled != seen.filled) diff = {diff, " filled"};
    if (expected.match_id != seen.match_id) diff = {diff, " match_id"};
    if (expected.aux != seen.aux) diff = {diff, " aux"};
    return diff;
  endfunction

  function automatic string md_diff(input md_rec_t expected, input md_rec_t seen);
    string diff = "";
    if (expected.mtype != seen.mtype) diff = {diff, " type"};
    if (expected.side != seen.side) diff = {diff, " side"};
    if (expected.instrument != seen.instrument) diff = {diff, " instrument"};
    if (expected.state != seen.state) diff = {diff, " state"};
    if (expected.stream_seq != seen.stream_seq) diff = {diff, " stream_seq"};
    if (expected.event_seq != seen.event_seq) diff = {diff, " event_seq"};
    if (expected.price != seen.price) diff = {diff, " price"};
    if (expected.qty != seen.qty) diff = {diff, " qty"};
    if (expected.count != seen.count) diff = {diff, " count"};
    return diff;
  endfunction

  // Time test of the release rule. The sum of a timestamp and the hold window saturates at
  // 2^64 - 1, so a time bus at 2^64 - 1 passes every timestamp.
  function automatic longint unsigned release_time(input longint unsigned ts,
                                                   input longint unsigned hold);
    return (ts > ~64'd0 - hold) ? ~64'd0 : ts + hold;
  endfunction

  // latest timestamp that passes the time test, the time bus's part of the releasable point
  function automatic longint unsigned time_test_point(input longint unsigned tod,
                                                      input longint unsigned hold);
    if (tod == ~64'd0) return tod;
    return (tod > hold) ? tod - hold : 0;
  endfunction

  // instrument settings with the reference price at the band's low end and STP off
  function automatic instr_cfg_t instrument_config(
      input int tick, input int unsigned lot, input int band_low, input int band_high,
      input int unsigned max_qty, input int unsigned dwell, input int mrt_mode);
    instr_cfg_t cfg = '0;
    cfg.tick = tick;
    cfg.lot = lot;
    cfg.band_low = band_low;
    cfg.band_high = band_high;
    cfg.max_qty = max_qty;
    cfg.ref_price = band_low;
    cfg.dwell = dwell;
    cfg.mrt_mode = mrt_mode_e'(mrt_mode);
    cfg.stp_mode = STP_OFF;
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // DIRECTORY KEYS
  // ---------------------------------------------------------------------------
  // Client order IDs that hash to a chosen set pair. Both hashes are linear in the key
  // because they start from zero, so a GF(2) solve gives one ID and the null space of the
  // coid bits gives as many more as a test needs.
  function automatic coid_t coid_for_sets(input int lane, input int session, input int set0,
                                          input int set1, input int index);
    localparam int Bits = 2 * DirSetWidth;
    logic [Bits-1:0] pivot_vector[Bits];
    coid_t pivot_mask[Bits];
    bit pivot_valid[Bits];
    coid_t null_space[$];
    logic [Bits-1:0] target;
    logic [Bits-1:0] base;
    coid_t solution;
    dir_key_t key;

    foreach (pivot_valid[b]) pivot_valid[b] = 0;
    key = dir_key(3'(lane), session_t'(session), '0);
    base = {dir_hash(key, DirHashPoly1), dir_hash(key, DirHashPoly0)};
    target = {dir_set_t'(set1), dir_set_t'(set0)} ^ base;

    for (int i = 0; i < CoidWidth; i++) begin
      logic [Bits-1:0] vector;
      coid_t mask = coid_t'(1) << i;
      key = dir_key(3'b000, '0, mask);
      vector = {dir_hash(key, DirHashPoly1), dir_hash(key, DirHashPoly0)};
      for (int b = Bits - 1; b >= 0; b--) begin
        if (vector[b] && pivot_valid[b]) begin
          vector = vector ^ pivot_vector[b];
          mask   = mask ^ pivot_mask[b];
        end
      end
      if (vector == '0) null_space.push_back(mask);
      else begin
        for (int b = Bits - 1; b >= 0; b--) begin
          if (vector[b]) begin
            pivot_vector[b] = vector;
            pivot_mask[b]   = mask;
            pivot_valid[b]  = 1;
            break;
          end
        end
      end
    end

    solution = '0;
    for (int b = Bits - 1; b >= 0; b--) begin
      if (target[b]) begin
        if (!pivot_valid[b]) $fatal(1, "coid_for_sets: no solution");
        target   = target ^ pivot_vector[b];
        solution = solution ^ pivot_mask[b];
      end
    end
    for (int n = 0; n < null_space.size() && n < 32; n++)
    if (index[n]) solution = solution ^ null_space[n];
    return solution;
  endfunction

  // ---------------------------------------------------------------------------
  // BOOK OBJECTS
  // ---------------------------------------------------------------------------
  class amp_order;
    int              handle;
    int              instrument;
    int              side;
    int              level;
    int              price;
    int              order_type;
    int              lane;
    int              session;
    int              account;
    longint unsigned coid;
    longint unsigned entry_ts;
    longint unsigned entry_seq;
    int unsigned     qty;
    int unsigned     filled;
    int              dir_slot;  // way index, or -1 - lane for the lane's overflow entry
    bit              resting;
    bit              cancel_pending;

    function int unsigned leaves();
      return qty - filled;
    endfunction
  endclass

  class amp_level;
    amp_order orders[$];
  endclass

  // Deferred cancel waiting in the timer wheel. A handle used again is a new object here, so
  // the order named keeps the key that a late report gives.
  class amp_deferral;
    amp_order        order;
    longint unsigned due;  // bucket
    longint unsigned seq;  // the deferring event
  endclass

  typedef enum int {
    STP_ACT_FILL,
    STP_ACT_RESTING,
    STP_ACT_AGGRESSOR,
    STP_ACT_BOTH
  } stp_action_e;

  typedef struct {
    instr_cfg_t     cfg;
    trading_state_e state;
  } instr_entry_t;

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  class amp_ref_model;
    bit verbose;

    // expected streams
    rpt_rec_t exp_rpt[$];
    md_rec_t exp_md[$];
    rpt_rec_t exp_lane_rej[NumLanes][$];

    // released events, for tests that look at the ordered stream
    event_t released[$];

    // lane checker state
    longint unsigned skew_bound;
    longint unsigned lane_last_ts[NumLanes];
    bit lane_session_enable[int];
    int lane_session_account[int];

    // sequencer state
    lane_msg_t lane_queue[NumLanes][$];
    longint unsigned watermark[NumLanes];
    int rank_base;
    longint unsigned seq_next;
    longint unsigned last_released_ts;
    bit lane_live[NumLanes];

    // engine state
    instr_entry_t live[NumInstruments];
    instr_cfg_t shadow[NumInstruments];
    bit session_open[int];
    int bucket_shift;
    longint unsigned match_id;
    longint unsigned rpt_seq;
    longint unsigned md_seq;
    amp_order orders[int];
    amp_level levels[int];
    bit [NumLevels-1:0] occupied[NumInstruments*2];  // per instrument and side
    amp_order directory[string];
    amp_order way_used[int];  // resident of every used way
    bit cam_used[NumLanes];
    bit prior_valid;  // sets of the last directory lookup
    int prior_set[2];
    longint unsigned dir_probes;  // adds that found both sets full
    longint unsigned dir_moves;
    int next_handle;
    amp_deferral wheel[$];  // in deferral order
    int wheel_peak;  // most deferred cancels waiting at once
    longint unsigned engine_ts;  // time of the previous event
    longint unsigned message_ts;  // time of the last message event, for MRT in an uncross
    bit uncross_filled;
    int uncross_price;  // of the last pass that filled
    bit loose_ts;  // the current event's time is only a lower bound

    // counters
    longint unsigned events_done;
    longint unsigned time_events_done;
    longint unsigned fills_done;
    longint unsigned lane_accepts[NumLanes];
    longint unsigned lane_rejects[NumLanes];
    longint unsigned reason_count[int];  // every reject and cancel reason given
    longint unsigned reject_count[int];  // lane, late and engine rejects only
    longint unsigned report_tally[int];  // engine reports by type * 256 + reason
    int last_commit_status;
    int last_commit_instrument;

    function new();
      verbose = 0;
      reset();
    endfunction

    function void reset();
      exp_rpt.delete();
      exp_md.delete();
      released.delete();
      for (int l = 0; l < NumLanes; l++) begin
        exp_lane_rej[l].delete();
        lane_queue[l].delete();
        lane_last_ts[l] = 0;
        watermark[l] = 0;
        lane_live[l] = 1;
        cam_used[l] = 0;
        lane_accepts[l] = 0;
        lane_rejects[l] = 0;
      end
      skew_bound = 0;
      lane_session_enable.delete();
      lane_session_account.delete();
      rank_base = 0;
      seq_next = 1;
      last_released_ts = 0;
      for (int i = 0; i < NumInstruments; i++) begin
        live[i].cfg = '0;
        live[i].state = TS_HALTED;
        shadow[i] = '0;
      end
      session_open.delete();
      bucket_shift = 10;
      match_id = 0;
      rpt_seq = 0;
      md_seq = 0;
      orders.delete();
      levels.delete();
      foreach (occupied[k]) occupied[k] = '0;
      directory.delete();
      way_used.delete();
      prior_valid = 0;
      dir_probes  = 0;
      dir_moves   = 0;
      next_handle = 0;
      wheel.delete();
      wheel_peak = 0;
      engine_ts = 0;
      message_ts = 0;
      loose_ts = 0;
      events_done = 0;
      time_events_done = 0;
      fills_done = 0;
      reason_count.delete();
      reject_count.delete();
      report_tally.delete();
      last_commit_status = 0;
      last_commit_instrument = 0;
    endfunction

    // -------------------------------------------------------------------------
    // REGISTER-SIDE INPUTS
    // -------------------------------------------------------------------------
    function void set_skew_bound(longint unsigned ns);
      skew_bound = ns;
    endfunction

    function void write_lane_session(int lane, int session, bit enable, int account);
      lane_session_enable[lane*1024+session]  = enable;
      lane_session_account[lane*1024+session] = account;
    endfunction

    function void write_shadow(int instrument, instr_cfg_t cfg);
      shadow[instrument] = cfg;
    endfunction

    // -------------------------------------------------------------------------
    // LANE CHECKS
    // -------------------------------------------------------------------------
    // One frame as it crossed the lane, tlast on its last beat; tod as sampled on that beat.
    function lane_result_t lane_frame(int lane, beat_t beats[$], longint unsigned tod);
      lane_result_t result;
      byte unsigned data[];
      reason_e reason;
      int kind;
      int beat_count;
      longint unsigned ts;

      data = new[MessageBytes];
      foreach (data[i]) data[i] = 0;
      beat_count = beats.size();
      for (int k = 0; k < beat_count && k < MessageBeats; k++)
      for (int j = 0; j < 8; j++) data[8*k+j] = beats[k][8*j+:8];

      kind = data[MsgOffType];
      ts = get_le(data, MsgOffTimestamp, 8);
      reason = RSN_NONE;
      if (beat_count < MessageBeats) reason = RSN_TRUNCATED;
      else if (beat_count > MessageBeats) reason = RSN_OVERLONG;
      else if (crc32(data, MsgOffCrc) != int'(get_le(data, MsgOffCrc, 4))) reason = RSN_CRC;
      else if (kind < 1 || kind > 5) reason = RSN_TYPE;
      else if (reserved_set(data)) reason = RSN_RESERVED;
      else if (field_bad(data)) reason = RSN_FIELD;
      else if (kind != MSG_HEARTBEAT && !session_enabled(
              lane, int'(get_le(data, MsgOffSession, 2))
          ))
        reason = RSN_SESSION;
      else if (ts <= lane_last_ts[lane]) reason = RSN_TS_REGRESSION;
      else if (ts > tod && ts - tod > skew_bound) reason = RSN_TS_FUTURE;

      result.accepted = (reason == RSN_NONE);
      result.heartbeat = (kind == MSG_HEARTBEAT);
      result.reason = reason;
      result.msg = '0;
      result.reject = '{default: 0};
      if (!result.accepted) begin
        result.reject.rtype = RPT_LANE_REJECT;
        result.reject.reason = reason;
        result.reject.order_type = data[MsgOffType];
        result.reject.instrument = data[MsgOffInstrument];
        result.reject.lane = byte'(lane);
        result.reject.session = shortint'(get_le(data, MsgOffSession, 2));
        result.reject.ts = ts;
        result.reject.coid = get_le(data, MsgOffCoid, 8);
        exp_lane_rej[lane].push_back(result.reject);
        lane_rejects[lane]++;
        count_reason(reason);
        count_reject(reason);
        if (verbose) $display("model: lane %0d reject %s", lane, reason.name());
        return result;
      end

      lane_accepts[lane]++;
      lane_last_ts[lane] = ts;
      watermark[lane] = ts;
      if (!lane_live[lane]) begin
        if (ts > last_released_ts) lane_live[lane] = 1;
        else if (kind != MSG_HEARTBEAT)
          $error("model: late message of dead lane %0d is not modelled (ts %0d)", lane, ts);
      end
      if (kind != MSG_HEARTBEAT) begin
        int session = int'(get_le(data, MsgOffSession, 2));
        result.msg.kind = msg_type_e'(kind);
        result.msg.order_type = order_type_e'(data[MsgOffOrderType]);
        result.msg.side = side_scope_e'(data[MsgOffSide]);
        result.msg.instrument = data[MsgOffInstrument];
        result.msg.session = session_t'(session);
        result.msg.account = account_t'(lane_session_account[lane*1024+session]);
        result.msg.ts = ts;
        result.msg.coid = get_le(data, MsgOffCoid, 8);
        result.msg.price = price_t'(get_le(data, MsgOffPrice, 4));
        result.msg.qty = qty_t'(get_le(data, MsgOffQuantity, 4));
        lane_queue[lane].push_back(result.msg);
      end
      pump();
      return result;
    endfunction

    function bit session_enabled(int lane, int session);
      if (!lane_session_enable.exists(lane * 1024 + session)) return 0;
      return lane_session_enable[lane*1024+session];
    endfunction

    // Bytes that the type leaves unused must be zero.
    function bit reserved_set(byte unsigned data[]);
      bit used[MessageBytes];
      int kind = data[MsgOffType];
      foreach (used[i]) used[i] = 0;
      used[MsgOffType] = 1;
      for (int i = MsgOffTimestamp; i < MsgOffTimestamp + 8; i++) used[i] = 1;
      for (int i = MsgOffCrc; i < MessageBytes; i++) used[i] = 1;
      if (kind != MSG_HEARTBEAT) begin
        used[MsgOffSide] = 1;
        used[MsgOffInstrument] = 1;
        used[MsgOffSession] = 1;
        used[MsgOffSession+1] = 1;
      end
      if (kind == MSG_NEW) used[MsgOffOrderType] = 1;
      if (kind == MSG_NEW || kind == MSG_CANCEL || kind == MSG_REPLACE)
        for (int i = MsgOffCoid; i < MsgOffCoid + 8; i++) used[i] = 1;
      if (kind == MSG_NEW || kind == MSG_REPLACE)
        for (int i = MsgOffPrice; i < MsgOffQuantity + 4; i++) used[i] = 1;
      for (int i = 0; i < MessageBytes; i++) if (!used[i] && data[i] != 0) return 1;
      return 0;
    endfunction

    function bit field_bad(byte unsigned data[]);
      int kind = data[MsgOffType];
      int session = int'(get_le(data, MsgOffSession, 2));
      if (kind == MSG_HEARTBEAT) return 0;
      if (kind == MSG_NEW && data[MsgOffOrderType] > 3) return 1;
      if (kind == MSG_MASS_CANCEL) begin
        if (data[MsgOffSide] > 2) return 1;
        if (data[MsgOffInstrument] >= NumInstruments && data[MsgOffInstrument] != InstrAll)
          return 1;
      end else begin
        if (data[MsgOffSide] > 1) return 1;
        if (data[MsgOffInstrument] >= NumInstruments) return 1;
      end
      if (session >= 1024) return 1;
      return 0;
    endfunction

    function void count_reason(int reason);
      if (!reason_count.exists(reason)) reason_count[reason] = 0;
      reason_count[reason]++;
    endfunction

    function void count_reject(int reason);
      if (!reject_count.exists(reason)) reject_count[reason] = 0;
      reject_count[reason]++;
    endfunction

    function longint unsigned tally(report_type_e rtype, int reason);
      int key = int'(rtype) * 256 + reason;
      return report_tally.exists(key) ? report_tally[key] : 0;
    endfunction

    // -------------------------------------------------------------------------
    // SEQUENCING
    // -------------------------------------------------------------------------
    // Release every candidate that no lane can still precede, a whole tie group at a time.
    function void pump();
      forever begin
        longint unsigned candidate_ts;
        bit found = 0;
        int group[$];
        for (int l = 0; l < NumLanes; l++) begin
          if (lane_queue[l].size() != 0 && (!found || lane_queue[l][0].ts < candidate_ts)) begin
            candidate_ts = lane_queue[l][0].ts;
            found = 1;
          end
        end
        if (!found) return;
        for (int l = 0; l < NumLanes; l++)
        if (lane_live[l] && lane_queue[l].size() == 0 && watermark[l] < candidate_ts) return;
        for (int r = 0; r < NumLanes; r++) begin
          int l = (rank_base + r) % NumLanes;
          if (lane_queue[l].size() != 0 && lane_queue[l][0].ts == candidate_ts) group.push_back(l);
        end
        foreach (group[g]) release_message(group[g], lane_queue[group[g]].pop_front());
        if (group.size() > 1) rank_base = (group[0] + 1) % NumLanes;
      end
    endfunction

    function bit all_released();
      for (int l = 0; l < NumLanes; l++) if (lane_queue[l].size() != 0) return 0;
      return 1;
    endfunction

    function longint unsigned pending_messages();
      longint unsigned count = 0;
      for (int l = 0; l < NumLanes; l++) count += lane_queue[l].size();
      return count;
    endfunction

    function void release_message(int lane, lane_msg_t msg);
      event_t ev;
      ev = '0;
      ev.kind = EV_MESSAGE;
      ev.seq = seq_t'(seq_next);
      ev.ts = msg.ts;
      ev.lane = lane_t'(lane);
      ev.msg = msg;
      seq_next++;
      last_released_ts = msg.ts;
      released.push_back(ev);
      engine_event(ev, 0);
    endfunction

    // Admin command from the register queue. Its timestamp is the last released one, which
    // time events can move up, so the report carries only its lower bound.
    function void admin(admin_cmd_t cmd);
      event_t ev;
      ev = '0;
      ev.kind = EV_ADMIN;
      ev.seq = seq_t'(seq_next);
      ev.ts = last_released_ts;
      ev.admin = cmd;
      seq_next++;
      released.push_back(ev);
      engine_event(ev, 1);
    endfunction

    // A lane declared dead leaves the watermark test. With cancel-on-disconnect its lane-down
    // event goes out first, stamped like an admin event.
    function void lane_dead(int lane, bit cancel);
      lane_live[lane] = 0;
      if (cancel) begin
        event_t ev;
        ev = '0;
        ev.kind = EV_LANE_DOWN;
        ev.seq = seq_t'(seq_next);
        ev.ts = last_released_ts;
        ev.lane = lane_t'(lane);
        seq_next++;
        released.push_back(ev);
        engine_event(ev, 1);
      end
      pump();
    endfunction

    function void time_event(longint unsigned ts);
      event_t ev;
      ev = '0;
      ev.kind = EV_TIME;
      ev.ts = ts;
      last_released_ts = ts;
      time_events_done++;
      engine_event(ev, 0);
    endfunction

    // Releasable point of the sequencer, given the time bus's part (time_test_point). Messages
    // that the model holds wait for a watermark in the design too.
    function longint unsigned releasable_point(longint unsigned bus_point);
      longint unsigned point = bus_point;
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_queue[l].size() != 0) begin
          if (lane_queue[l][0].ts - 1 < point) point = lane_queue[l][0].ts - 1;
        end else if (lane_live[l] && watermark[l] < point) point = watermark[l];
      end
      return point;
    endfunction

    // Only a point in a later bucket than the last release gives a time event. It is stamped
    // at its bucket's start, the lowest stamp the sequencer can give it. While the wheel is
    // empty a time event changes nothing, so none is taken, which keeps admin stamps at
    // their lowest bound.
    function bit time_point(longint unsigned point);
      if (wheel.size() == 0) return 0;
      if ((point >> bucket_shift) <= (last_released_ts >> bucket_shift)) return 0;
      time_event((point >> bucket_shift) << bucket_shift);
      return 1;
    endfunction

    // -------------------------------------------------------------------------
    // ENGINE
    // -------------------------------------------------------------------------
    function void engine_event(event_t ev, bit ts_loose);
      events_done++;
      if (verbose)
        $display(
            "model: event seq=%0d ts=%0d kind=%0d lane=%0d msg=%0d coid=%0h",
            ev.seq,
            ev.ts,
            ev.kind,
            ev.lane,
            ev.msg.kind,
            ev.msg.coid
        );
      if ((ev.ts >> bucket_shift) > (engine_ts >> bucket_shift)) fire_due(ev.ts >> bucket_shift);
      engine_ts = ev.ts;
      loose_ts  = ts_loose;
      if (ev.kind == EV_MESSAGE) message_ts = ev.ts;
      case (ev.kind)
        EV_MESSAGE: begin
          case (ev.msg.kind)
            MSG_NEW: do_new(ev);
            MSG_CANCEL: do_cancel(ev);
            MSG_REPLACE: do_replace(ev);
            MSG_MASS_CANCEL: do_mass_cancel(ev);
            default: ;
          endcase
        end
        EV_ADMIN: do_admin(ev, ts_loose);
        EV_LANE_DOWN: do_lane_down(ev);
        default: ;
      endcase
      loose_ts = 0;
    endfunction

    function int session_key(int lane, int session);
      return lane * 1024 + session;
    endfunction

    function bit is_open(int lane, int session);
      if (!session_open.exists(session_key(lane, session))) return 0;
      return session_open[session_key(lane, session)];
    endfunction

    function string dir_name(int lane, int session, longint unsigned coid);
      return $sformatf("%0d.%0d.%0h", lane, session, coid);
    endfunction

    function int level_key(int instrument, int side, int level);
      return (instrument * 2 + side) * NumLevels + level;
    endfunction

    function int top_level(int instrument);
      longint span = longint'(live[instrument].cfg.band_high) - longint'(live[instrument].cfg.band_low);
      return int'(span / longint'(live[instrument].cfg.tick));
    endfunction

    function int level_price(int instrument, int level);
      return live[instrument].cfg.band_low + level * live[instrument].cfg.tick;
    endfunction

    function int resting_count();
      return orders.num();
    endfunction

    function bit instrument_empty(int instrument);
      return occupied[2*instrument] == '0 && occupied[2*instrument+1] == '0;
    endfunction

    // best level of a side, -1 when the side is empty
    function int best_level(int instrument, int side);
      bit [NumLevels-1:0] bits = occupied[2*instrument+side];
      if (bits == '0) return -1;
      // skip empty 32-level words, lowest level first for asks and highest first for bids
      for (int step = 0; step < NumLevels; step++) begin
        int l = (side == SIDE_SELL) ? step : NumLevels - 1 - step;
        int word = (side == SIDE_SELL) ? l : l - 31;
        if (step % 32 == 0 && word >= 0 && word + 32 <= NumLevels && bits[word+:32] == '0) begin
          step += 31;
          continue;
        end
        if (bits[l]) return l;
      end
      return -1;
    endfunction

    function amp_level level_of(int instrument, int side, int level);
      int key = level_key(instrument, side, level);
      if (!levels.exists(key)) levels[key] = new();
      return levels[key];
    endfunction

    function longint unsigned level_aggregate(int instrument, int side, int level);
      amp_level entry = level_of(instrument, side, level);
      longint unsigned total = 0;
      foreach (entry.orders[i]) total += entry.orders[i].leaves();
      return total;
    endfunction

    // directory set occupancy, one counter per bank and set
    function int way_slot(int bank, int set, int way);
      return ((bank * DirSetsPerBank) + set) * DirWays + way;
    endfunction

    function int ways_used(int bank, int set);
      int count = 0;
      for (int w = 0; w < DirWays; w++) if (way_used.exists(way_slot(bank, set, w))) count++;
      return count;
    endfunction

    // Choose where an add would go: a way slot, -1 - lane for the overflow entry, or -100 when full.
    function int dir_place(int lane, int session, longint unsigned coid);
      dir_key_t key = dir_key(3'(lane), session_t'(session), coid);
      int set0 = int'(dir_hash(key, DirHashPoly0));
      int set1 = int'(dir_hash(key, DirHashPoly1));
      int used0 = ways_used(0, set0);
      int used1 = ways_used(1, set1);
      int bank = (used1 < used0) ? 1 : 0;
      int set = bank ? set1 : set0;
      if (used0 < DirWays || used1 < DirWays) begin
        for (int w = 0; w < DirWays; w++)
        if (!way_used.exists(way_slot(bank, set, w))) return way_slot(bank, set, w);
      end
      if (!cam_used[lane]) return -1 - lane;
      return -100;
    endfunction

    function void dir_insert(amp_order order, int slot);
      order.dir_slot = slot;
      if (slot >= 0) way_used[slot] = order;
      else cam_used[-1-slot] = 1;
      directory[dir_name(order.lane, order.session, order.coid)] = order;
    endfunction

    function void dir_delete(amp_order order);
      if (order.dir_slot >= 0) way_used.delete(order.dir_slot);
      else cam_used[-1-order.dir_slot] = 0;
      directory.delete(dir_name(order.lane, order.session, order.coid));
    endfunction

    function int key_set(int lane, int session, longint unsigned coid, int bank);
      dir_key_t key = dir_key(3'(lane), session_t'(session), coid);
      return int'(dir_hash(key, bank == 0 ? DirHashPoly0 : DirHashPoly1));
    endfunction

    // The lookup of every new, cancel and replace that passed the front checks.
    // An add of a new key that finds both sets full first moves one resident
    // into its set of the other bank: the first of bank 0 ways 0 to 3, then
    // bank 1, whose other set has a free way and is not a set the lookup before
    // looked up. It goes to the lowest free way there.
    function void dir_lookup(int lane, int session, longint unsigned coid, bit for_add);
      int sets [2];
      bit full;
      sets[0] = key_set(lane, session, coid, 0);
      sets[1] = key_set(lane, session, coid, 1);
      full = ways_used(0, sets[0]) == DirWays && ways_used(1, sets[1]) == DirWays;
      if (for_add && full && dir_find(lane, session, coid) == null) begin : probe
        dir_probes++;
        for (int bank = 0; bank < 2; bank++) begin
          for (int way = 0; way < DirWays; way++) begin
            amp_order resident = way_used[way_slot(bank, sets[bank], way)];
            int other = 1 - bank;
            int target = key_set(resident.lane, resident.session, resident.coid, other);
            bit excluded = prior_valid && target == prior_set[other];
            if (ways_used(other, target) < DirWays && !excluded) begin
              int free_way = 0;
              while (way_used.exists(way_slot(other, target, free_way))) free_way++;
              way_used.delete(resident.dir_slot);
              resident.dir_slot = way_slot(other, target, free_way);
              way_used[resident.dir_slot] = resident;
              dir_moves++;
              disable probe;
            end
          end
        end
      end
      prior_valid = 1;
      prior_set   = sets;
    endfunction

    function amp_order dir_find(int lane, int session, longint unsigned coid);
      string name = dir_name(lane, session, coid);
      if (!directory.exists(name)) return null;
      return directory[name];
    endfunction

    // book edits
    function void rest_order(amp_order order);
      amp_level entry = level_of(order.instrument, order.side, order.level);
      entry.orders.push_back(order);
      occupied[2*order.instrument+order.side][order.level] = 1;
      orders[order.handle] = order;
      order.resting = 1;
    endfunction

    function void unlink_order(amp_order order);
      amp_level entry = level_of(order.instrument, order.side, order.level);
      foreach (entry.orders[i]) begin
        if (entry.orders[i] == order) begin
          entry.orders.delete(i);
          break;
        end
      end
      if (entry.orders.size() == 0) occupied[2*order.instrument+order.side][order.level] = 0;
      order.resting = 0;
    endfunction

    function void remove_order(amp_order order);
      unlink_order(order);
      dir_delete(order);
      orders.delete(order.handle);
    endfunction

    // report builders
    function void push_report(rpt_rec_t rec);
      int key;
      rpt_seq++;
      rec.stream_seq = rpt_seq;
      if (rec.reason != 0) count_reason(rec.reason);
      key = int'(rec.rtype) * 256 + rec.reason;
      if (!report_tally.exists(key)) report_tally[key] = 0;
      report_tally[key]++;
      exp_rpt.push_back(rec);
      if (verbose) $display("model: report %s", rpt_string(rec));
    endfunction

    function void push_md(md_rec_t rec);
      md_seq++;
      rec.stream_seq = md_seq;
      exp_md.push_back(rec);
      if (verbose) $display("model: md %s", md_string(rec));
    endfunction

    function rpt_rec_t event_report(event_t ev, report_type_e rtype, int reason);
      rpt_rec_t rec = '{default: 0};
      rec.rtype = rtype;
      rec.reason = byte'(reason);
      rec.side = byte'(ev.msg.side);
      rec.order_type = byte'(ev.msg.order_type);
      rec.instrument = ev.msg.instrument;
      rec.lane = byte'(ev.lane);
      rec.session = shortint'(ev.msg.session);
      rec.event_seq = ev.seq;
      rec.ts = ev.ts;
      rec.ts_loose = loose_ts;
      rec.coid = ev.msg.coid;
      return rec;
    endfunction

    function void reject_event(event_t ev, int reason);
      rpt_rec_t rec = event_report(ev, RPT_REJECT, reason);
      rec.price = ev.msg.price;
      rec.qty   = ev.msg.qty;
      count_reject(reason);
      push_report(rec);
    endfunction

    function rpt_rec_t order_report(event_t ev, amp_order order, report_type_e rtype, int reason);
      rpt_rec_t rec = '{default: 0};
      rec.rtype = rtype;
      rec.reason = byte'(reason);
      rec.side = byte'(order.side);
      rec.order_type = byte'(order.order_type);
      rec.instrument = byte'(order.instrument);
      rec.lane = byte'(order.lane);
      rec.session = shortint'(order.session);
      rec.event_seq = ev.seq;
      rec.ts = ev.ts;
      rec.ts_loose = loose_ts;
      rec.coid = order.coid;
      rec.price = order.price;
      rec.qty = order.qty;
      rec.leaves = order.leaves();
      rec.filled = order.filled;
      return rec;
    endfunction

    function void level_md(event_t ev, int instrument, int side, int level);
      md_rec_t  rec = '{default: 0};
      amp_level entry = level_of(instrument, side, level);
      rec.mtype = MD_LEVEL;
      rec.side = byte'(side);
      rec.instrument = byte'(instrument);
      rec.event_seq = ev.seq;
      rec.price = level_price(instrument, level);
      rec.qty = level_aggregate(instrument, side, level);
      rec.count = entry.orders.size();
      push_md(rec);
    endfunction

    // validation steps shared by new and replace
    function int order_checks(event_t ev, bit is_market);
      if (!is_open(ev.lane, ev.msg.session)) return RSN_SESSION_CLOSED;
      return front_checks(ev, is_market);
    endfunction

    // checks made before the book, which decide whether the event looks up its key
    function int front_checks(event_t ev, bit is_market);
      int instrument = ev.msg.instrument;
      instr_entry_t entry = live[instrument];
      longint offset;
      if (entry.state == TS_HALTED) return RSN_STATE;
      if (entry.state == TS_AUCTION && ev.msg.kind == MSG_NEW && ev.msg.order_type != ORD_LIMIT)
        return RSN_STATE;
      if (ev.msg.qty == 0) return RSN_QTY_ZERO;
      if (ev.msg.qty > entry.cfg.max_qty) return RSN_QTY_MAX;
      if (!is_market) begin
        if (ev.msg.price < entry.cfg.band_low || ev.msg.price > entry.cfg.band_high)
          return RSN_PRICE_BAND;
        offset = longint'(ev.msg.price) - longint'(entry.cfg.band_low);
        if (offset % longint'(entry.cfg.tick) != 0) return RSN_TICK;
      end
      if (ev.msg.qty % entry.cfg.lot != 0) return RSN_LOT;
      return RSN_NONE;
    endfunction

    function bit matching(int instrument);
      return live[instrument].state == TS_CONTINUOUS;
    endfunction

    function int price_level(int instrument, int price);
      longint offset = longint'(price) - longint'(live[instrument].cfg.band_low);
      return int'(offset / longint'(live[instrument].cfg.tick));
    endfunction

    // -------------------------------------------------------------------------
    // SELF-TRADE PREVENTION
    // -------------------------------------------------------------------------
    // A resting order that MRT still protects is never cancelled by STP, so the aggressor
    // gives way instead.
    function stp_action_e stp_action(event_t ev, amp_order aggressor, amp_order resting);
      stp_mode_e mode = live[aggressor.instrument].cfg.stp_mode;
      bit eligible;
      if (mode == STP_OFF || aggressor.account != resting.account) return STP_ACT_FILL;
      eligible = !mrt_blocks(ev, resting);
      case (mode)
        STP_RESTING: return eligible ? STP_ACT_RESTING : STP_ACT_AGGRESSOR;
        STP_BOTH: return eligible ? STP_ACT_BOTH : STP_ACT_AGGRESSOR;
        default: return STP_ACT_AGGRESSOR;
      endcase
    endfunction

    // Volume a FOK could take: resting orders that STP would cancel add none, and a match
    // that would cancel the aggressor ends the count.
    function longint unsigned fok_volume(event_t ev, amp_order aggressor, int limit_level);
      longint unsigned total = 0;
      int other = 1 - aggressor.side;
      for (int step = 0; step < NumLevels; step++) begin
        int l = (other == SIDE_SELL) ? step : NumLevels - 1 - step;
        bit crosses = (aggressor.side == SIDE_BUY) ? (l <= limit_level) : (l >= limit_level);
        amp_level entry;
        if (!crosses) break;
        if (!occupied[2*aggressor.instrument+other][l]) continue;
        entry = level_of(aggressor.instrument, other, l);
        foreach (entry.orders[i]) begin
          case (stp_action(
              ev, aggressor, entry.orders[i]
          ))
            STP_ACT_FILL: total += entry.orders[i].leaves();
            STP_ACT_RESTING: ;
            default: return total;
          endcase
        end
      end
      return total;
    endfunction

    // -------------------------------------------------------------------------
    // MATCHING
    // -------------------------------------------------------------------------
    // Fill loop of an aggressor against the other side, best level first. Returns 1 when
    // STP stopped it, so that the caller cancels the remainder.
    function bit fill_loop(event_t ev, amp_order aggressor, int limit_level);
      int instrument = aggressor.instrument;
      int other = 1 - aggressor.side;
      forever begin
        int best = best_level(instrument, other);
        amp_level entry;
        bit touched = 0;
        bit stopped = 0;
        if (aggressor.leaves() == 0 || best < 0) return 0;
        if (aggressor.side == SIDE_BUY ? (best > limit_level) : (best < limit_level)) return 0;
        entry = level_of(instrument, other, best);
        while (!stopped && aggressor.leaves() != 0 && entry.orders.size() != 0) begin
          amp_order resting = entry.orders[0];
          stp_action_e action = stp_action(ev, aggressor, resting);
          if (action == STP_ACT_FILL) fill(ev, aggressor, resting, resting.price);
          else if (action != STP_ACT_AGGRESSOR) cancel_order(ev, resting, RSN_STP);
          touched = touched || action != STP_ACT_AGGRESSOR;
          stopped = action == STP_ACT_AGGRESSOR || action == STP_ACT_BOTH;
        end
        if (touched) level_md(ev, instrument, other, best);
        if (stopped) return 1;
      end
    endfunction

    // The aggressor reports first and gives the trade its side. In an uncross it is the
    // later-entered order, which rests too.
    function void fill(event_t ev, amp_order aggressor, amp_order resting, int price);
      int unsigned quantity = (aggressor.leaves() < resting.leaves()) ? aggressor.leaves() :
          resting.leaves();
      rpt_rec_t rec;
      md_rec_t trade = '{default: 0};
      match_id++;
      fills_done++;
      aggressor.filled += quantity;
      resting.filled += quantity;

      rec = order_report(ev, aggressor, RPT_FILL, 0);
      rec.price = price;
      rec.qty = quantity;
      rec.match_id = int'(match_id);
      push_report(rec);
      rec = order_report(ev, resting, RPT_FILL, 0);
      rec.price = price;
      rec.qty = quantity;
      rec.match_id = int'(match_id);
      push_report(rec);

      trade.mtype = MD_TRADE;
      trade.side = byte'(aggressor.side);
      trade.instrument = byte'(aggressor.instrument);
      trade.event_seq = ev.seq;
      trade.price = price;
      trade.qty = quantity;
      trade.count = int'(match_id);
      push_md(trade);

      if (resting.leaves() == 0) remove_order(resting);
      if (aggressor.resting && aggressor.leaves() == 0) remove_order(aggressor);
    endfunction

    // CANCELLED of an order's open quantity; a resting order also leaves the book
    function void cancel_order(event_t ev, amp_order order, int reason);
      rpt_rec_t rec = order_report(ev, order, RPT_CANCELLED, reason);
      rec.qty = order.leaves();
      rec.leaves = 0;
      if (order.resting) remove_order(order);
      push_report(rec);
    endfunction

    function void do_new(event_t ev);
      int reason;
      int instrument = ev.msg.instrument;
      bit is_market = (ev.msg.order_type == ORD_MARKET);
      int slot;
      amp_order order;
      int limit_level;
      bit stopped;

      if (front_checks(ev, is_market) == RSN_NONE)
        dir_lookup(ev.lane, ev.msg.session, ev.msg.coid, 1);
      reason = order_checks(ev, is_market);
      if (reason == RSN_NONE && dir_find(ev.lane, ev.msg.session, ev.msg.coid) != null)
        reason = RSN_DUPLICATE_ID;
      if (reason == RSN_NONE && resting_count() >= NumOrders) reason = RSN_STORE_FULL;
      if (reason == RSN_NONE) begin
        slot = dir_place(ev.lane, ev.msg.session, ev.msg.coid);
        if (slot == -100) reason = RSN_DIRECTORY_FULL;
      end
      if (reason != RSN_NONE) begin
        reject_event(ev, reason);
        return;
      end

      order = new();
      order.handle = next_handle++;
      order.instrument = instrument;
      order.side = ev.msg.side;
      order.price = ev.msg.price;
      order.order_type = ev.msg.order_type;
      order.lane = ev.lane;
      order.session = ev.msg.session;
      order.account = ev.msg.account;
      order.coid = ev.msg.coid;
      order.entry_ts = ev.ts;
      order.entry_seq = ev.seq;
      order.qty = ev.msg.qty;
      order.filled = 0;
      if (is_market) limit_level = (order.side == SIDE_BUY) ? top_level(instrument) : 0;
      else limit_level = price_level(instrument, order.price);
      order.level = limit_level;
      push_report(order_report(ev, order, RPT_ACK_NEW, 0));

      if (ev.msg.order_type == ORD_FOK && fok_volume(ev, order, limit_level) < order.qty) begin
        cancel_order(ev, order, RSN_FOK_KILL);
        return;
      end

      stopped = matching(instrument) ? fill_loop(ev, order, limit_level) : 0;

      if (order.leaves() == 0) return;
      if (stopped) cancel_order(ev, order, RSN_STP);
      else if (ev.msg.order_type == ORD_LIMIT) begin
        dir_insert(order, slot);
        rest_order(order);
        level_md(ev, instrument, order.side, order.level);
      end else
        cancel_order(ev, order,
                     (ev.msg.order_type == ORD_MARKET) ? RSN_MARKET_REMAIN :
                           (ev.msg.order_type == ORD_FOK) ? RSN_FOK_KILL : RSN_IOC_REMAINDER
        );
    endfunction

    // -------------------------------------------------------------------------
    // CANCEL, REPLACE AND THE TIMER WHEEL
    // -------------------------------------------------------------------------
    function bit mrt_blocks(event_t ev, amp_order order);
      return young_at(order, ev.ts);
    endfunction

    function bit young_at(amp_order order, longint unsigned ts);
      instr_cfg_t cfg = live[order.instrument].cfg;
      if (cfg.mrt_mode == MRT_OFF) return 0;
      if (ts < order.entry_ts) return 1;
      return (ts - order.entry_ts) < longint'(cfg.dwell);
    endfunction

    // lookup steps shared by cancel and replace
    function int order_lookup(event_t ev, output amp_order order);
      order = dir_find(ev.lane, ev.msg.session, ev.msg.coid);
      if (order == null) return RSN_UNKNOWN_ID;
      if (order.instrument != ev.msg.instrument || order.side != ev.msg.side) return RSN_MISMATCH;
      if (order.cancel_pending) return RSN_CANCEL_PENDING;
      if (mrt_blocks(ev, order)) return RSN_MRT;
      return RSN_NONE;
    endfunction

    function bit wheel_full();
      return wheel.size() >= WheelEntries;
    endfunction

    // The due bucket of an order whose entry plus dwell lies after the start of the last
    // bucket of 64-bit time does not exist, so its cancel is handled as in reject mode. The
    // sum is taken 65 bits wide.
    function bit due_past_end(amp_order order);
      logic [64:0] eligible_ts = 65'(order.entry_ts) + 65'(live[order.instrument].cfg.dwell);
      logic [64:0] last_start = (65'(1) << 64) - (65'(1) << bucket_shift);
      return eligible_ts > last_start;
    endfunction

    function bit deferrable(amp_order order);
      return live[order.instrument].cfg.mrt_mode == MRT_DEFER && !due_past_end(order);
    endfunction

    // Park a cancel of an ineligible order until the first bucket boundary at or after the
    // moment the order becomes eligible.
    function void defer_cancel(event_t ev, amp_order order, int reason);
      amp_deferral entry = new();
      longint unsigned eligible_ts = order.entry_ts + longint'(live[order.instrument].cfg.dwell);
      rpt_rec_t rec = order_report(ev, order, RPT_DEFERRED, reason);
      entry.order = order;
      entry.due   = (eligible_ts + (longint'(1) << bucket_shift) - 1) >> bucket_shift;
      entry.seq   = ev.seq;
      wheel.push_back(entry);
      if (wheel.size() > wheel_peak) wheel_peak = wheel.size();
      order.cancel_pending = 1;
      rec.qty = order.leaves();
      rec.leaves = 0;
      push_report(rec);
    endfunction

    // Every deferred cancel due by bucket, oldest due bucket first and in deferral order
    // within a bucket.
    function void fire_due(longint unsigned bucket);
      forever begin
        longint unsigned due = 0;
        bit found = 0;
        amp_deferral ready[$];
        foreach (wheel[i])
        if (wheel[i].due <= bucket && (!found || wheel[i].due < due)) begin
          due   = wheel[i].due;
          found = 1;
        end
        if (!found) return;
        for (int i = 0; i < wheel.size(); i++) begin
          if (wheel[i].due == due) begin
            ready.push_back(wheel[i]);
            wheel.delete(i);
            i--;
          end
        end
        foreach (ready[i]) fire(ready[i]);
      end
    endfunction

    function void fire(amp_deferral entry);
      event_t ev = '0;
      bit outer_loose = loose_ts;
      ev.kind = EV_MESSAGE;
      ev.seq = seq_t'(entry.seq);
      ev.ts = entry.due << bucket_shift;
      loose_ts = 0;
      if (entry.order.resting) begin
        entry.order.cancel_pending = 0;
        cancel_order(ev, entry.order, RSN_DEFERRED);
        level_md(ev, entry.order.instrument, entry.order.side, entry.order.level);
      end else begin
        rpt_rec_t rec = '{default: 0};
        rec.rtype = RPT_DEFER_LATE;
        rec.side = byte'(entry.order.side);
        rec.instrument = byte'(entry.order.instrument);
        rec.lane = byte'(entry.order.lane);
        rec.session = shortint'(entry.order.session);
        rec.event_seq = entry.seq;
        rec.ts = ev.ts;
        rec.coid = entry.order.coid;
        push_report(rec);
      end
      loose_ts = outer_loose;
    endfunction

    function void do_cancel(event_t ev);
      amp_order order;
      int reason;
      rpt_rec_t rec;
      dir_lookup(ev.lane, ev.msg.session, ev.msg.coid, 0);
      if (!is_open(ev.lane, ev.msg.session)) reason = RSN_SESSION_CLOSED;
      else reason = order_lookup(ev, order);
      if (reason == RSN_MRT && deferrable(order)) begin
        if (wheel_full()) reason = RSN_WHEEL_FULL;
        else begin
          defer_cancel(ev, order, 0);
          return;
        end
      end
      if (reason != RSN_NONE) begin
        reject_event(ev, reason);
        return;
      end
      rec = order_report(ev, order, RPT_ACK_CANCEL, 0);
      rec.qty = order.leaves();
      rec.leaves = 0;
      remove_order(order);
      push_report(rec);
      level_md(ev, order.instrument, order.side, order.level);
    endfunction

    function void do_replace(event_t ev);
      amp_order order;
      int reason;
      rpt_rec_t rec;
      int old_level;
      int new_level;
      bit stopped;
      bit rests;

      if (front_checks(ev, 0) == RSN_NONE) dir_lookup(ev.lane, ev.msg.session, ev.msg.coid, 0);
      reason = order_checks(ev, 0);
      if (reason == RSN_NONE) reason = order_lookup(ev, order);
      if (reason != RSN_NONE) begin
        reject_event(ev, reason);
        return;
      end

      // new total at or below the filled quantity
      if (ev.msg.qty <= order.filled) begin
        rec = order_report(ev, order, RPT_CANCELLED, RSN_REPLACE_FILLED);
        rec.qty = order.leaves();
        rec.leaves = 0;
        remove_order(order);
        push_report(rec);
        level_md(ev, order.instrument, order.side, order.level);
        return;
      end

      // same price and less quantity keeps the place
      if (ev.msg.price == order.price && ev.msg.qty < order.qty) begin
        order.qty = ev.msg.qty;
        push_report(order_report(ev, order, RPT_ACK_REPLACE, 0));
        level_md(ev, order.instrument, order.side, order.level);
        return;
      end

      // anything else leaves the level and enters again at the tail, with the account the
      // order was entered with
      old_level = order.level;
      new_level = price_level(order.instrument, ev.msg.price);
      unlink_order(order);
      orders.delete(order.handle);
      order.price = ev.msg.price;
      order.qty = ev.msg.qty;
      order.level = new_level;
      order.entry_ts = ev.ts;
      order.entry_seq = ev.seq;
      push_report(order_report(ev, order, RPT_ACK_REPLACE, 0));
      stopped = matching(order.instrument) ? fill_loop(ev, order, new_level) : 0;
      rests   = order.leaves() != 0 && !stopped;
      if (stopped) cancel_order(ev, order, RSN_STP);
      if (rests) rest_order(order);
      else dir_delete(order);
      if (old_level != new_level || !rests) level_md(ev, order.instrument, order.side, old_level);
      if (rests) level_md(ev, order.instrument, order.side, new_level);
    endfunction

    // -------------------------------------------------------------------------
    // WALKS
    // -------------------------------------------------------------------------
    // resting orders of one session in the order they entered the book
    function void session_walk(int lane, int session, ref amp_order list[$]);
      int handles[$];
      foreach (orders[h])
      if (orders[h].lane == lane && orders[h].session == session) handles.push_back(h);
      handles.sort();
      foreach (handles[i]) list.push_back(orders[handles[i]]);
    endfunction

    // levels of one side from the best price away, each from its oldest order
    function void side_walk(int instrument, int side, ref amp_order list[$]);
      for (int step = 0; step < NumLevels; step++) begin
        int l = (side == SIDE_SELL) ? step : NumLevels - 1 - step;
        amp_level entry;
        if (!occupied[2*instrument+side][l]) continue;
        entry = level_of(instrument, side, l);
        foreach (entry.orders[i]) list.push_back(entry.orders[i]);
      end
    endfunction

    function void purge_walk(int instrument, ref amp_order list[$]);
      side_walk(instrument, SIDE_BUY, list);
      side_walk(instrument, SIDE_SELL, list);
    endfunction

    function bit side_in_scope(int scope, int side);
      return scope == SIDE_BOTH || scope == side;
    endfunction

    // Walk of a mass cancel: the session's list, or the instrument's levels when they hold
    // fewer orders on the named sides than the session holds in all.
    function void mass_walk(event_t ev, ref amp_order list[$]);
      amp_order mine[$];
      int instrument = ev.msg.instrument;
      int scope = ev.msg.side;
      int on_sides = 0;
      session_walk(ev.lane, ev.msg.session, mine);
      if (instrument != InstrAll) begin
        foreach (orders[h])
        if (orders[h].instrument == instrument && side_in_scope(scope, orders[h].side)) on_sides++;
        if (on_sides < mine.size()) begin
          if (side_in_scope(scope, SIDE_BUY)) side_walk(instrument, SIDE_BUY, list);
          if (side_in_scope(scope, SIDE_SELL)) side_walk(instrument, SIDE_SELL, list);
          return;
        end
      end
      list = mine;
    endfunction

    function void do_mass_cancel(event_t ev);
      amp_order list[$];
      int cancelled = 0;
      int deferred = 0;
      int kept = 0;
      int skipped = 0;
      rpt_rec_t summary;
      if (!is_open(ev.lane, ev.msg.session)) begin
        reject_event(ev, RSN_SESSION_CLOSED);
        return;
      end
      mass_walk(ev, list);
      foreach (list[i]) begin
        amp_order order = list[i];
        if (order.lane != ev.lane || order.session != ev.msg.session) continue;
        if (ev.msg.instrument != InstrAll && order.instrument != ev.msg.instrument) continue;
        if (!side_in_scope(ev.msg.side, order.side)) continue;
        if (order.cancel_pending) skipped++;
        else if (!mrt_blocks(ev, order)) begin
          cancel_order(ev, order, RSN_MASS_CANCEL);
          level_md(ev, order.instrument, order.side, order.level);
          cancelled++;
        end else if (deferrable(order) && !wheel_full()) begin
          defer_cancel(ev, order, RSN_MASS_CANCEL);
          deferred++;
        end else kept++;
      end
      summary = event_report(ev, RPT_MASS_SUMMARY, RSN_MASS_CANCEL);
      summary.aux = cancelled;
      summary.qty = deferred;
      summary.leaves = kept;
      summary.filled = skipped;
      push_report(summary);
    endfunction

    // cancels that ignore MRT, each followed by its level message
    function int force_cancel(event_t ev, amp_order list[$], int reason);
      foreach (list[i]) begin
        cancel_order(ev, list[i], reason);
        level_md(ev, list[i].instrument, list[i].side, list[i].level);
      end
      return list.size();
    endfunction

    function void do_lane_down(event_t ev);
      amp_order list[$];
      int sessions[$];
      rpt_rec_t summary = '{default: 0};
      foreach (orders[h]) if (orders[h].lane == ev.lane) sessions.push_back(orders[h].session);
      sessions = sessions.unique();
      sessions.sort();
      foreach (sessions[i]) session_walk(ev.lane, sessions[i], list);
      summary.aux = force_cancel(ev, list, RSN_DISCONNECT);
      summary.rtype = RPT_MASS_SUMMARY;
      summary.reason = RSN_DISCONNECT;
      summary.lane = byte'(ev.lane);
      summary.event_seq = ev.seq;
      summary.ts = ev.ts;
      summary.ts_loose = loose_ts;
      push_report(summary);
    endfunction

    // -------------------------------------------------------------------------
    // CALL AUCTION UNCROSS
    // -------------------------------------------------------------------------
    function bit crossed(int instrument);
      int bid = best_level(instrument, SIDE_BUY);
      int ask = best_level(instrument, SIDE_SELL);
      return bid >= 0 && ask >= 0 && bid >= ask;
    endfunction

    // open quantity of one side at and beyond a level: bids at it and above, asks at it and below
    function longint unsigned side_volume(int instrument, int side, int level);
      longint unsigned total = 0;
      for (int l = 0; l < NumLevels; l++)
      if ((side == SIDE_BUY) ? l >= level : l <= level)
        if (occupied[2*instrument+side][l]) total += level_aggregate(instrument, side, l);
      return total;
    endfunction

    function longint unsigned executable_volume(int instrument, int level);
      longint unsigned bids = side_volume(instrument, SIDE_BUY, level);
      longint unsigned asks = side_volume(instrument, SIDE_SELL, level);
      return (bids < asks) ? bids : asks;
    endfunction

    // Level of the uncross price, from the best ask up to the best bid: the largest executable
    // volume, then the smallest imbalance, the price nearest the reference, the lower price.
    function int uncross_level(int instrument);
      int best = -1;
      longint unsigned best_volume;
      longint unsigned best_imbalance;
      longint unsigned best_distance;
      longint reference = longint'(live[instrument].cfg.ref_price);
      for (
          int l = best_level(instrument, SIDE_SELL); l <= best_level(instrument, SIDE_BUY); l++
      ) begin
        longint unsigned bids = side_volume(instrument, SIDE_BUY, l);
        longint unsigned asks = side_volume(instrument, SIDE_SELL, l);
        longint unsigned volume = (bids < asks) ? bids : asks;
        longint unsigned imbalance = (bids < asks) ? asks - bids : bids - asks;
        longint offset = longint'(level_price(instrument, l)) - reference;
        longint unsigned distance = (offset < 0) ? -offset : offset;
        bit better = best < 0 || volume > best_volume;
        if (!better && volume == best_volume) begin
          better = imbalance < best_imbalance;
          if (!better && imbalance == best_imbalance) better = distance < best_distance;
        end
        if (better) begin
          best = l;
          best_volume = volume;
          best_imbalance = imbalance;
          best_distance = distance;
        end
      end
      return best;
    endfunction

    // Orders of one side in range of the uncross level, in price-time order.
    function void uncross_side(int instrument, int side, int level, ref amp_order list[$]);
      amp_order all[$];
      side_walk(instrument, side, all);
      foreach (all[i])
      if ((side == SIDE_BUY) ? all[i].level >= level : all[i].level <= level)
        list.push_back(all[i]);
    endfunction

    // Advance past the order in front once it is gone or passed over. A level where orders were
    // filled or cancelled gives its message when the side moves off it.
    function void uncross_advance(event_t ev, amp_order list[$], ref int index, ref bit touched,
                                  input bit step);
      int level = list[index].level;
      if (step) index++;
      if (touched && (index >= list.size() || list[index].level != level)) begin
        level_md(ev, list[0].instrument, list[0].side, level);
        touched = 0;
      end
    endfunction

    // One pass at the chosen level. Returns 1 when it filled or cancelled an order.
    function bit uncross_pass(event_t ev, int instrument, int level);
      amp_order bids[$];
      amp_order asks[$];
      int price = level_price(instrument, level);
      longint unsigned volume = executable_volume(instrument, level);
      longint unsigned done = 0;
      stp_mode_e mode = live[instrument].cfg.stp_mode;
      int b = 0;
      int a = 0;
      bit bid_touched = 0;
      bit ask_touched = 0;
      bit changed = 0;

      uncross_side(instrument, SIDE_BUY, level, bids);
      uncross_side(instrument, SIDE_SELL, level, asks);
      while (done < volume && b < bids.size() && a < asks.size()) begin
        amp_order bid = bids[b];
        amp_order ask = asks[a];
        bit bid_later = bid.entry_seq > ask.entry_seq;
        amp_order later = bid_later ? bid : ask;
        amp_order earlier = bid_later ? ask : bid;
        bit cancel_later = 0;
        bit cancel_earlier = 0;
        bit pass_over = 0;
        int unsigned bid_filled = bid.filled;
        int unsigned ask_filled = ask.filled;

        if (mode == STP_OFF || bid.account != ask.account) begin
          int unsigned quantity = (bid.leaves() < ask.leaves()) ? bid.leaves() : ask.leaves();
          fill(ev, later, earlier, price);
          done += quantity;
        end else begin
          bit later_free = !young_at(later, message_ts);
          bit earlier_free = !young_at(earlier, message_ts);
          case (mode)
            STP_RESTING: begin
              cancel_earlier = earlier_free;
              cancel_later   = !earlier_free && later_free;
            end
            STP_AGGRESSOR: begin
              cancel_later   = later_free;
              cancel_earlier = !later_free && earlier_free;
            end
            default: begin
              cancel_earlier = earlier_free;
              cancel_later   = later_free;
            end
          endcase
          pass_over = !cancel_earlier && !cancel_later;
          if (cancel_earlier) cancel_order(ev, earlier, RSN_STP);
          if (cancel_later) cancel_order(ev, later, RSN_STP);
        end
        changed = changed || !pass_over;
        bid_touched = bid_touched || !bid.resting || bid.filled != bid_filled;
        ask_touched = ask_touched || !ask.resting || ask.filled != ask_filled;
        uncross_advance(ev, bids, b, bid_touched, !bid.resting || (pass_over && bid_later));
        uncross_advance(ev, asks, a, ask_touched, !ask.resting || (pass_over && !bid_later));
      end
      if (bid_touched) level_md(ev, instrument, SIDE_BUY, bids[b].level);
      if (ask_touched) level_md(ev, instrument, SIDE_SELL, asks[a].level);
      if (done != 0) uncross_price = price;
      uncross_filled = uncross_filled || done != 0;
      return changed;
    endfunction

    // Passes while the book crosses and the last pass changed it. The reference price is
    // written once at the end, so every pass of one uncross measures from the same one.
    function int uncross(event_t ev, int instrument);
      int status = CMT_OK;
      uncross_filled = 0;
      while (crossed(
          instrument
      )) begin
        if (!uncross_pass(ev, instrument, uncross_level(instrument))) begin
          status = CMT_BOOK_CROSSED;
          break;
        end
      end
      if (uncross_filled) live[instrument].cfg.ref_price = uncross_price;
      return status;
    endfunction

    // -------------------------------------------------------------------------
    // ADMIN
    // -------------------------------------------------------------------------
    function int commit_status(int instrument);
      instr_cfg_t next;
      longint span;
      if (instrument >= NumInstruments) return CMT_BAD_INSTRUMENT;
      if (live[instrument].state != TS_HALTED) return CMT_NOT_HALTED;
      next = shadow[instrument];
      if (next.tick < 1) return CMT_BAD_TICK;
      if (next.lot < 1) return CMT_BAD_LOT;
      span = longint'(next.band_high) - longint'(next.band_low);
      if (span < 0 || span % longint'(next.tick) != 0) return CMT_BAD_BAND;
      if (span / longint'(next.tick) > MaxLevelSpan) return CMT_BAND_TOO_WIDE;
      if (longint'(next.dwell) > (longint'(15) << bucket_shift)) return CMT_DWELL_TOO_LONG;
      if (!instrument_empty(
              instrument
          ) && (next.tick != live[instrument].cfg.tick || next.band_low !=
                live[instrument].cfg.band_low || next.band_high != live[instrument].cfg.band_high))
        return CMT_BOOK_NOT_EMPTY;
      return CMT_OK;
    endfunction

    function int shift_status(int shift);
      if (shift < 6 || shift > 20) return CMT_BAD_SHIFT;
      if (orders.num() != 0) return CMT_BOOK_NOT_EMPTY;
      if (wheel.size() != 0) return CMT_WHEEL_NOT_EMPTY;
      for (int i = 0; i < NumInstruments; i++)
      if (longint'(live[i].cfg.dwell) > (longint'(15) << shift)) return CMT_DWELL_TOO_LONG;
      return CMT_OK;
    endfunction

    function void do_admin(event_t ev, bit ts_loose);
      admin_cmd_t cmd = ev.admin;
      int status = CMT_OK;
      rpt_rec_t rec = '{default: 0};
      md_rec_t state_md = '{default: 0};
      amp_order list[$];
      case (cmd.op)
        ADM_STATE: begin
          if (cmd.instrument >= NumInstruments) status = CMT_BAD_INSTRUMENT;
          else if (cmd.state == trading_state_e'(3)) status = CMT_BAD_STATE;
          else if (cmd.state != TS_HALTED && live[cmd.instrument].cfg.tick == 0)
            status = CMT_BAD_TICK;
          else if (cmd.state == TS_CONTINUOUS) status = uncross(ev, cmd.instrument);
          if (status == CMT_OK) begin
            live[cmd.instrument].state = cmd.state;
            state_md.mtype = MD_STATE;
            state_md.instrument = cmd.instrument;
            state_md.state = byte'(cmd.state);
            state_md.event_seq = ev.seq;
            if (cmd.state == TS_HALTED && cmd.purge) purge_walk(cmd.instrument, list);
          end
        end
        ADM_COMMIT: begin
          status = commit_status(cmd.instrument);
          if (status == CMT_OK) live[cmd.instrument].cfg = shadow[cmd.instrument];
          last_commit_status = status;
          last_commit_instrument = cmd.instrument;
        end
        ADM_SESSION_UP: session_open[session_key(cmd.lane, cmd.session)] = 1;
        ADM_SESSION_DOWN: begin
          session_open[session_key(cmd.lane, cmd.session)] = 0;
          if (cmd.cancel) session_walk(cmd.lane, cmd.session, list);
        end
        ADM_BUCKET_SHIFT: begin
          status = shift_status(cmd.shift);
          if (status == CMT_OK) bucket_shift = cmd.shift;
        end
        default: ;
      endcase
      rec.rtype = RPT_ADMIN;
      rec.instrument = cmd.instrument;
      rec.lane = byte'(cmd.lane);
      rec.session = shortint'(cmd.session);
      rec.event_seq = ev.seq;
      rec.ts = ev.ts;
      rec.ts_loose = ts_loose;
      rec.aux = {8'(status), 4'b0, 4'(cmd.op), cmd.tag};
      push_report(rec);
      if (state_md.mtype == MD_STATE) push_md(state_md);
      void'(force_cancel(ev, list, (cmd.op == ADM_STATE) ? RSN_PURGE : RSN_DISCONNECT));
    endfunction

  endclass

endpackage
