// Self-test of the reference model on hand-computed cases.
`timescale 1ns / 1ps

module amp_model_selftest;
  import amp_pkg::*;
  import amp_ref_model_pkg::*;

  amp_ref_model model;
  int errors = 0;
  longint unsigned now_ts = 1000;
  longint unsigned expected_seq = 0;  // event sequence numbers handed out so far
  longint unsigned expected_rpt = 0;  // engine report stream number
  longint unsigned expected_md = 0;
  longint unsigned lane_rejects_seen = 0;
  int instrument = 0;  // of the orders sent and the items expected

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic void fail(string text);
    errors++;
    $display("ERROR: selftest: %s", text);
  endfunction

  function automatic void send_bytes(int lane, byte unsigned data[], longint unsigned tod);
    beat_t beats[$];
    lane_result_t result;
    bytes_to_beats(data, beats);
    result = model.lane_frame(lane, beats, tod);
  endfunction

  function automatic void send(int lane, msg_fields_t fields);
    byte unsigned data[];
    msg_encode(fields, data);
    send_bytes(lane, data, fields.ts + 100);
  endfunction

  // heartbeats on every other lane up to ts, so that everything up to ts is released
  function automatic void release_up_to(longint unsigned ts);
    for (int l = 0; l < NumLanes; l++) begin
      if (model.watermark[l] < ts && model.lane_queue[l].size() == 0) begin
        msg_fields_t fields = msg_fields(MSG_HEARTBEAT, 0, 0, 0, 0, ts, 0, 0, 0);
        send(l, fields);
      end
    end
  endfunction

  function automatic void order(int lane, msg_type_e kind, int order_type, int side, int session,
                                longint unsigned coid, int price, int unsigned qty);
    now_ts += 10;
    send(lane, msg_fields(kind, order_type, side, instrument, session, now_ts, coid, price, qty));
    release_up_to(now_ts);
    expected_seq++;
  endfunction

  function automatic void admin(admin_op_e op, int target, int state, int lane, int session,
                                int shift, bit cancel = 0, bit purge = 0);
    admin_cmd_t cmd = '0;
    cmd.op = op;
    cmd.tag = 16'(expected_seq + 16'h100);
    cmd.instrument = 8'(target);
    cmd.state = trading_state_e'(state);
    cmd.lane = 3'(lane);
    cmd.session = session_t'(session);
    cmd.shift = bucket_shift_t'(shift);
    cmd.cancel = cancel;
    cmd.purge = purge;
    model.admin(cmd);
    expected_seq++;
  endfunction

  function automatic void expect_rpt(int rtype, int reason, int side, int order_type, int lane,
                                     int session, longint unsigned coid, int price, int qty,
                                     int leaves, int filled, int match_id, string label);
    expect_rpt_at(expected_seq, now_ts, rtype, reason, side, order_type, lane, session, coid, price,
                  qty, leaves, filled, match_id, label);
  endfunction

  // a report of another event than the last one sent, such as a deferred cancel
  function automatic void expect_rpt_at(longint unsigned seq, longint unsigned ts, int rtype,
                                        int reason, int side, int order_type, int lane, int session,
                                        longint unsigned coid, int price, int qty, int leaves,
                                        int filled, int match_id, string label);
    rpt_rec_t expected = '{default: 0};
    expected.rtype = byte'(rtype);
    expected.reason = byte'(reason);
    expected.side = byte'(side);
    expected.order_type = byte'(order_type);
    expected.lane = byte'(lane);
    expected.session = shortint'(session);
    expected.event_seq = seq;
    expected.ts = ts;
    expected.coid = coid;
    expected.price = price;
    expected.qty = qty;
    expected.leaves = leaves;
    expected.filled = filled;
    expected.match_id = match_id;
    check_rpt(expected, label);
  endfunction

  // the next report against expected, which gets the instrument and the stream number here
  function automatic void check_rpt(rpt_rec_t expected, string label);
    rpt_rec_t seen;
    string diff;
    if (model.exp_rpt.size() == 0) begin
      fail($sformatf("%s: no report", label));
      return;
    end
    seen = model.exp_rpt.pop_front();
    expected_rpt++;
    expected.instrument = byte'(instrument);
    expected.stream_seq = expected_rpt;
    diff = rpt_diff(expected, seen, 1, 0);
    if (diff != "")
      fail(
          $sformatf(
          "%s:%s\n  expected %s\n  model    %s", label, diff, rpt_string(expected), rpt_string(seen)
          ));
  endfunction

  function automatic void expect_admin(int op, int status, int target, string label);
    rpt_rec_t seen;
    int unsigned aux;
    if (model.exp_rpt.size() == 0) begin
      fail($sformatf("%s: no admin report", label));
      return;
    end
    seen = model.exp_rpt.pop_front();
    expected_rpt++;
    aux = {8'(status), 4'b0, 4'(op), 16'(expected_seq - 1 + 16'h100)};
    if (seen.rtype != RPT_ADMIN || seen.aux != aux || seen.event_seq != expected_seq ||
        seen.stream_seq != expected_rpt || seen.instrument != target || !seen.ts_loose)
      fail($sformatf("%s: expected admin aux=%08h, model %s", label, aux, rpt_string(seen)));
  endfunction

  function automatic void expect_md(int mtype, int side, int state, int price, longint unsigned qty,
                                    int count, string label);
    expect_md_at(expected_seq, mtype, side, state, price, qty, count, label);
  endfunction

  function automatic void expect_md_at(longint unsigned seq, int mtype, int side, int state,
                                       int price, longint unsigned qty, int count, string label);
    md_rec_t seen;
    md_rec_t expected = '{default: 0};
    string   diff;
    if (model.exp_md.size() == 0) begin
      fail($sformatf("%s: no market data", label));
      return;
    end
    seen = model.exp_md.pop_front();
    expected_md++;
    expected.mtype = byte'(mtype);
    expected.side = byte'(side);
    expected.state = byte'(state);
    expected.instrument = byte'(instrument);
    expected.stream_seq = expected_md;
    expected.event_seq = seq;
    expected.price = price;
    expected.qty = qty;
    expected.count = count;
    diff = md_diff(expected, seen);
    if (diff != "")
      fail($sformatf(
           "%s:%s\n  expected %s\n  model    %s", label, diff, md_string(expected), md_string(seen)
           ));
  endfunction

  function automatic void expect_quiet(string label);
    if (model.exp_rpt.size() != 0)
      fail($sformatf("%s: extra report %s", label, rpt_string(model.exp_rpt[0])));
    if (model.exp_md.size() != 0)
      fail($sformatf("%s: extra market data %s", label, md_string(model.exp_md[0])));
    for (int l = 0; l < NumLanes; l++)
    if (model.exp_lane_rej[l].size() != 0)
      fail($sformatf("%s: extra lane reject on lane %0d", label, l));
  endfunction

  function automatic void expect_lane_reject(int lane, int reason, string label);
    if (model.exp_lane_rej[lane].size() == 0) begin
      fail($sformatf("%s: no lane reject", label));
      return;
    end
    if (model.exp_lane_rej[lane][0].reason != reason)
      fail($sformatf(
           "%s: lane reject reason %0d, expected %0d",
           label,
           model.exp_lane_rej[lane][0].reason,
           reason
           ));
    void'(model.exp_lane_rej[lane].pop_front());
  endfunction


  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  task automatic codec_cases();
    byte unsigned data[];
    rpt_rec_t rec;
    rpt_rec_t back;
    md_rec_t md;
    md_rec_t md_back;
    dir_key_t key;
    coid_t coid;

    data = new[9];
    foreach (data[i]) data[i] = byte'("123456789" >> (8 * (8 - i)));
    if (crc32(data, 9) != 32'hCBF4_3926) fail("crc32 check value");

    msg_encode(msg_fields(MSG_NEW, 0, 1, 0, 1, 1000, 'hA1, 150, 10), data);
    if (get_le(data, MsgOffCrc, 4) != 32'hA44B_26F7) fail("message CRC");
    if (data[MsgOffTimestamp] != 8'hE8 || data[MsgOffTimestamp+1] != 8'h03) fail("ts bytes");

    key = dir_key(3'd3, 10'd17, 64'h0123_4567_89AB_CDEF);
    if (dir_hash(
            key, DirHashPoly0
        ) != dir_set_t'(32'h1BF2) || dir_hash(
            key, DirHashPoly1
        ) != dir_set_t'(32'h1653))
      fail("directory hash");
    for (int n = 0; n < 3; n++) begin
      coid = coid_for_sets(5, 9, 100, 200, n);
      key  = dir_key(3'd5, 10'd9, coid);
      if (dir_hash(
              key, DirHashPoly0
          ) != dir_set_t'(100) || dir_hash(
              key, DirHashPoly1
          ) != dir_set_t'(200))
        fail($sformatf("coid_for_sets %0d", n));
    end

    rec = '{default: 0};
    rec.rtype = RPT_FILL;
    rec.session = 16'h0302;
    rec.stream_seq = 48'h1234_5678_9ABC;
    rec.coid = 64'hFEDC_BA98_7654_3210;
    rec.price = 32'hFFFF_FF9C;
    rec.aux = 32'hA0B0_C0D0;
    rpt_encode(rec, data);
    if (data[RptOffSession] != 8'h02 || data[RptOffPrice+3] != 8'hFF || data[RptOffAux] != 8'hD0)
      fail("report bytes");
    back = rpt_decode(data);
    if (rpt_diff(rec, back, 1, 0) != "") fail("report round trip");

    md = '{default: 0};
    md.mtype = MD_LEVEL;
    md.stream_seq = 48'h0102_0304_0506;
    md.qty = 48'hAB_CDEF_0123;
    md.count = 7;
    md_encode(md, data);
    if (data[MdOffStreamSeq] != 8'h06 || data[MdOffQuantity+5] != 8'h00 ||
        data[MdOffQuantity+4] != 8'hAB)
      fail("market-data bytes");
    md_back = md_decode(data);
    if (md_diff(md, md_back) != "") fail("market-data round trip");
  endtask

  task automatic lane_cases();
    byte unsigned data[];
    beat_t beats[$];
    lane_result_t result;

    model.reset();
    model.set_skew_bound(500);
    model.write_lane_session(2, 7, 1, 16'h7777);

    // accepted, with the account of the session
    msg_encode(msg_fields(MSG_NEW, 1, 0, 3, 7, 100, 'h55, 10, 5), data);
    bytes_to_beats(data, beats);
    result = model.lane_frame(2, beats, 200);
    if (!result.accepted || result.msg.account != 16'h7777 || result.msg.order_type != ORD_IOC)
      fail("accepted message");

    // truncated after two beats: type, session and ts present, coid zero
    msg_encode(msg_fields(MSG_NEW, 0, 0, 3, 7, 150, 'h66, 10, 5), data);
    bytes_to_beats(data, beats);
    beats  = beats[0:1];
    result = model.lane_frame(2, beats, 200);
    if (result.reason != RSN_TRUNCATED || result.reject.ts != 150 || result.reject.coid != 0 ||
        result.reject.order_type != MSG_NEW || result.reject.session != 7 ||
        result.reject.instrument != 3)
      fail("truncated");

    // overlong by one beat
    bytes_to_beats(data, beats);
    beats.push_back('0);
    result = model.lane_frame(2, beats, 200);
    if (result.reason != RSN_OVERLONG || result.reject.coid != 'h66) fail("overlong");

    // one bit flipped
    bytes_to_beats(data, beats);
    beats[3][17] = !beats[3][17];
    result = model.lane_frame(2, beats, 200);
    if (result.reason != RSN_CRC) fail("crc");

    // type 6, and type 0
    msg_encode(msg_fields(msg_type_e'(6), 0, 0, 3, 7, 150, 'h66, 10, 5), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_TYPE) fail("type 6");
    msg_encode(msg_fields(msg_type_e'(0), 0, 0, 3, 7, 150, 'h66, 10, 5), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_TYPE) fail("type 0");

    // reserved: byte 40 set; a cancel with a price; a heartbeat with a session
    msg_encode(msg_fields(MSG_NEW, 0, 0, 3, 7, 150, 'h66, 10, 5), data);
    data[40] = 8'h01;
    msg_seal(data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_RESERVED) fail("reserved byte 40");
    msg_encode(msg_fields(MSG_CANCEL, 0, 0, 3, 7, 150, 'h66, 10, 0), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_RESERVED) fail("reserved cancel price");
    msg_encode(msg_fields(MSG_HEARTBEAT, 0, 0, 0, 7, 150, 0, 0, 0), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_RESERVED) fail("reserved heartbeat session");
    msg_encode(msg_fields(MSG_CANCEL, 1, 0, 3, 7, 150, 'h66, 0, 0), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_RESERVED) fail("reserved cancel order type");

    // field: order type 4, side 2 on a new order, instrument out of range, session 1024
    msg_encode(msg_fields(MSG_NEW, 4, 0, 3, 7, 150, 'h66, 10, 5), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_FIELD) fail("field order type");
    msg_encode(msg_fields(MSG_NEW, 0, 2, 3, 7, 150, 'h66, 10, 5), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_FIELD) fail("field side");
    msg_encode(msg_fields(MSG_NEW, 0, 0, NumInstruments, 7, 150, 'h66, 10, 5), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_FIELD) fail("field instrument");
    msg_encode(msg_fields(MSG_CANCEL, 0, 0, 3, 1024, 150, 'h66, 0, 0), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_FIELD) fail("field session");
    msg_encode(msg_fields(MSG_MASS_CANCEL, 0, 3, 255, 7, 150, 0, 0, 0), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_FIELD) fail("field mass cancel side 3");

    // session not enabled
    msg_encode(msg_fields(MSG_NEW, 0, 0, 3, 8, 150, 'h66, 10, 5), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_SESSION) fail("session");

    // regression at equal and lower timestamps, then a heartbeat moves it
    msg_encode(msg_fields(MSG_CANCEL, 0, 0, 3, 7, 100, 'h66, 0, 0), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_TS_REGRESSION) fail("regression equal");
    msg_encode(msg_fields(MSG_HEARTBEAT, 0, 0, 0, 0, 160, 0, 0, 0), data);
    bytes_to_beats(data, beats);
    if (!model.lane_frame(2, beats, 200).accepted) fail("heartbeat");
    msg_encode(msg_fields(MSG_CANCEL, 0, 0, 3, 7, 155, 'h66, 0, 0), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_TS_REGRESSION) fail("regression below");

    // future skew: tod 200 and bound 500, so 700 passes and 701 fails
    msg_encode(msg_fields(MSG_CANCEL, 0, 0, 3, 7, 701, 'h66, 0, 0), data);
    bytes_to_beats(data, beats);
    if (model.lane_frame(2, beats, 200).reason != RSN_TS_FUTURE) fail("future");
    msg_encode(msg_fields(MSG_CANCEL, 0, 0, 3, 7, 700, 'h66, 0, 0), data);
    bytes_to_beats(data, beats);
    if (!model.lane_frame(2, beats, 200).accepted) fail("future bound");

    // a valid mass cancel of all instruments and both sides
    msg_encode(msg_fields(MSG_MASS_CANCEL, 0, 2, 255, 7, 800, 0, 0, 0), data);
    bytes_to_beats(data, beats);
    if (!model.lane_frame(2, beats, 900).accepted) fail("mass cancel fields");

    if (model.exp_lane_rej[2].size() != 18)
      fail($sformatf("lane rejects %0d", model.exp_lane_rej[2].size()));
    if (model.lane_accepts[2] != 4) fail("lane accepts");
  endtask

  // ties between lanes take turns: base moves past the first lane of each tie group
  task automatic sequencing_cases();
    int expected_lanes[$];
    int order_lanes[$];
    model.reset();
    model.set_skew_bound(1000);
    for (int l = 0; l < NumLanes; l++) model.write_lane_session(l, 0, 1, l);

    // lanes 0 and 1 tie at 100, 200 and 300; lane 5 alone at 250
    for (int t = 1; t <= 3; t++) begin
      send(0, msg_fields(MSG_CANCEL, 0, 0, 0, 0, 100 * t, t, 0, 0));
      send(1, msg_fields(MSG_CANCEL, 0, 0, 0, 0, 100 * t, t, 0, 0));
    end
    send(5, msg_fields(MSG_CANCEL, 0, 0, 0, 0, 250, 9, 0, 0));
    if (model.released.size() != 0) fail("released before the watermarks pass");
    for (int l = 2; l < NumLanes; l++) send(l, msg_fields(MSG_HEARTBEAT, 0, 0, 0, 0, 300, 0, 0, 0));
    expected_lanes = '{0, 1, 1, 0, 5, 0, 1};
    foreach (model.released[i]) order_lanes.push_back(model.released[i].lane);
    if (order_lanes != expected_lanes) fail($sformatf("two-lane ties %p", order_lanes));
    if (model.rank_base != 1) fail($sformatf("base after two-lane ties %0d", model.rank_base));
    foreach (model.released[i]) if (model.released[i].seq != i + 1) fail("sequence numbers");

    // eight-lane ties: base 1, then 2, then 3
    model.released.delete();
    order_lanes.delete();
    for (int t = 4; t <= 6; t++)
      for (int l = 0; l < NumLanes; l++)
        send(l, msg_fields(MSG_CANCEL, 0, 0, 0, 0, 100 * t, t, 0, 0));
    expected_lanes = '{1, 2, 3, 4, 5, 6, 7, 0, 2, 3, 4, 5, 6, 7, 0, 1, 3, 4, 5, 6, 7, 0, 1, 2};
    foreach (model.released[i]) order_lanes.push_back(model.released[i].lane);
    if (order_lanes != expected_lanes) fail($sformatf("eight-lane ties %p", order_lanes));

    // a lone message leaves the base where it is
    send(6, msg_fields(MSG_CANCEL, 0, 0, 0, 0, 700, 7, 0, 0));
    for (int l = 0; l < NumLanes; l++)
      if (l != 6) send(l, msg_fields(MSG_HEARTBEAT, 0, 0, 0, 0, 700, 0, 0, 0));
    if (model.rank_base != 4) fail("base after a lone message");
    // the engine rejected every cancel as SESSION_CLOSED
    if (model.exp_rpt.size() != 32) fail($sformatf("sequencing reports %0d", model.exp_rpt.size()));
  endtask

  task automatic engine_cases();
    int rpt_before;
    model.reset();
    model.set_skew_bound(1000);
    expected_seq = 0;
    expected_rpt = 0;
    expected_md  = 0;
    model.write_lane_session(0, 1, 1, 11);
    model.write_lane_session(1, 2, 1, 22);
    model.write_lane_session(1, 3, 1, 33);

    // instrument 0: tick 5, lot 10, band 100 to 200 (levels 0 to 20), max 1000
    model.write_shadow(0, instrument_config(5, 10, 100, 200, 1000, 0, MRT_OFF));
    admin(ADM_STATE, 0, TS_CONTINUOUS, 0, 0, 0);
    expect_admin(ADM_STATE, CMT_BAD_TICK, 0, "state before commit");
    admin(ADM_COMMIT, 0, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_OK, 0, "commit");
    admin(ADM_STATE, 0, TS_CONTINUOUS, 0, 0, 0);
    expect_admin(ADM_STATE, CMT_OK, 0, "continuous");
    expect_md(MD_STATE, 0, TS_CONTINUOUS, 0, 0, 0, "state md");
    admin(ADM_SESSION_UP, 0, 0, 0, 1, 0);
    expect_admin(ADM_SESSION_UP, CMT_OK, 0, "session up 0.1");
    admin(ADM_SESSION_UP, 0, 0, 1, 2, 0);
    expect_admin(ADM_SESSION_UP, CMT_OK, 0, "session up 1.2");
    expect_quiet("setup");

    // two asks, then a buy that takes both levels
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hA1, 150, 20);
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 0, 1, 'hA1, 150, 20, 20, 0, 0, "ack A1");
    expect_md(MD_LEVEL, 1, 0, 150, 20, 1, "level A1");
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hA2, 145, 20);
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 0, 1, 'hA2, 145, 20, 20, 0, 0, "ack A2");
    expect_md(MD_LEVEL, 1, 0, 145, 20, 1, "level A2");
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'hB1, 150, 30);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 1, 2, 'hB1, 150, 30, 30, 0, 0, "ack B1");
    expect_rpt(RPT_FILL, 0, 0, 0, 1, 2, 'hB1, 145, 20, 10, 20, 1, "fill B1 1");
    expect_rpt(RPT_FILL, 0, 1, 0, 0, 1, 'hA2, 145, 20, 0, 20, 1, "fill A2");
    expect_rpt(RPT_FILL, 0, 0, 0, 1, 2, 'hB1, 150, 10, 0, 30, 2, "fill B1 2");
    expect_rpt(RPT_FILL, 0, 1, 0, 0, 1, 'hA1, 150, 10, 10, 10, 2, "fill A1");
    expect_md(MD_TRADE, 0, 0, 145, 20, 1, "trade 1");
    expect_md(MD_LEVEL, 1, 0, 145, 0, 0, "level 145 empty");
    expect_md(MD_TRADE, 0, 0, 150, 10, 2, "trade 2");
    expect_md(MD_LEVEL, 1, 0, 150, 10, 1, "level 150");
    expect_quiet("cross");

    // cancel of the rest; the filled ask's ID is free again
    order(0, MSG_CANCEL, 0, 1, 1, 'hA1, 0, 0);
    expect_rpt(RPT_ACK_CANCEL, 0, 1, 0, 0, 1, 'hA1, 150, 10, 0, 10, 0, "cancel A1");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "level 150 empty");
    order(0, MSG_CANCEL, 0, 1, 1, 'hA2, 0, 0);
    expect_rpt(RPT_REJECT, RSN_UNKNOWN_ID, 1, 0, 0, 1, 'hA2, 0, 0, 0, 0, 0, "cancel filled");

    // validation of new orders
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hC1, 120, 0);
    expect_rpt(RPT_REJECT, RSN_QTY_ZERO, 0, 0, 0, 1, 'hC1, 120, 0, 0, 0, 0, "qty zero");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hC1, 120, 1010);
    expect_rpt(RPT_REJECT, RSN_QTY_MAX, 0, 0, 0, 1, 'hC1, 120, 1010, 0, 0, 0, "qty max");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hC1, 205, 10);
    expect_rpt(RPT_REJECT, RSN_PRICE_BAND, 0, 0, 0, 1, 'hC1, 205, 10, 0, 0, 0, "band high");
    order(0, MSG_NEW, ORD_IOC, 0, 1, 'hC1, 95, 10);
    expect_rpt(RPT_REJECT, RSN_PRICE_BAND, 0, 1, 0, 1, 'hC1, 95, 10, 0, 0, 0, "band low");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hC1, 103, 10);
    expect_rpt(RPT_REJECT, RSN_TICK, 0, 0, 0, 1, 'hC1, 103, 10, 0, 0, 0, "tick");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hC1, 120, 15);
    expect_rpt(RPT_REJECT, RSN_LOT, 0, 0, 0, 1, 'hC1, 120, 15, 0, 0, 0, "lot");
    order(0, MSG_NEW, ORD_MARKET, 0, 1, 'hC1, 3, 15);
    expect_rpt(RPT_REJECT, RSN_LOT, 0, 3, 0, 1, 'hC1, 3, 15, 0, 0, 0, "market skips band");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hD1, 120, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hD1, 120, 10, 10, 0, 0, "ack D1");
    expect_md(MD_LEVEL, 0, 0, 120, 10, 1, "level D1");
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hD1, 190, 10);
    expect_rpt(RPT_REJECT, RSN_DUPLICATE_ID, 1, 0, 0, 1, 'hD1, 190, 10, 0, 0, 0, "duplicate");
    order(1, MSG_NEW, ORD_LIMIT, 1, 3, 'hD1, 190, 10);
    expect_rpt(RPT_REJECT, RSN_SESSION_CLOSED, 1, 0, 1, 3, 'hD1, 190, 10, 0, 0, 0, "closed");
    order(0, MSG_CANCEL, 0, 1, 1, 'hD1, 0, 0);
    expect_rpt(RPT_REJECT, RSN_MISMATCH, 1, 0, 0, 1, 'hD1, 0, 0, 0, 0, 0, "mismatch");
    expect_quiet("validation");

    // IOC remainder, FOK kill, FOK fill, market remainder
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'hE1, 140, 10);
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 1, 2, 'hE1, 140, 10, 10, 0, 0, "ack E1");
    expect_md(MD_LEVEL, 1, 0, 140, 10, 1, "level E1");
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'hE2, 160, 20);
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 1, 2, 'hE2, 160, 20, 20, 0, 0, "ack E2");
    expect_md(MD_LEVEL, 1, 0, 160, 20, 1, "level E2");
    order(0, MSG_NEW, ORD_FOK, 0, 1, 'hF1, 150, 20);
    expect_rpt(RPT_ACK_NEW, 0, 0, 2, 0, 1, 'hF1, 150, 20, 20, 0, 0, "ack FOK kill");
    expect_rpt(RPT_CANCELLED, RSN_FOK_KILL, 0, 2, 0, 1, 'hF1, 150, 20, 0, 0, 0, "FOK kill");
    expect_quiet("FOK kill");
    order(0, MSG_NEW, ORD_IOC, 0, 1, 'hF2, 150, 30);
    expect_rpt(RPT_ACK_NEW, 0, 0, 1, 0, 1, 'hF2, 150, 30, 30, 0, 0, "ack IOC");
    expect_rpt(RPT_FILL, 0, 0, 1, 0, 1, 'hF2, 140, 10, 20, 10, 3, "fill IOC");
    expect_rpt(RPT_FILL, 0, 1, 0, 1, 2, 'hE1, 140, 10, 0, 10, 3, "fill E1");
    expect_rpt(RPT_CANCELLED, RSN_IOC_REMAINDER, 0, 1, 0, 1, 'hF2, 150, 20, 0, 10, 0, "IOC rest");
    expect_md(MD_TRADE, 0, 0, 140, 10, 3, "trade IOC");
    expect_md(MD_LEVEL, 1, 0, 140, 0, 0, "level 140 empty");
    order(0, MSG_NEW, ORD_FOK, 0, 1, 'hF3, 160, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 2, 0, 1, 'hF3, 160, 10, 10, 0, 0, "ack FOK");
    expect_rpt(RPT_FILL, 0, 0, 2, 0, 1, 'hF3, 160, 10, 0, 10, 4, "fill FOK");
    expect_rpt(RPT_FILL, 0, 1, 0, 1, 2, 'hE2, 160, 10, 10, 10, 4, "fill E2");
    expect_md(MD_TRADE, 0, 0, 160, 10, 4, "trade FOK");
    expect_md(MD_LEVEL, 1, 0, 160, 10, 1, "level 160");
    order(1, MSG_NEW, ORD_MARKET, 1, 2, 'h61, 0, 30);
    expect_rpt(RPT_ACK_NEW, 0, 1, 3, 1, 2, 'h61, 0, 30, 30, 0, 0, "ack market");
    expect_rpt(RPT_FILL, 0, 1, 3, 1, 2, 'h61, 120, 10, 20, 10, 5, "fill market");
    expect_rpt(RPT_FILL, 0, 0, 0, 0, 1, 'hD1, 120, 10, 0, 10, 5, "fill D1");
    expect_rpt(RPT_CANCELLED, RSN_MARKET_REMAIN, 1, 3, 1, 2, 'h61, 0, 20, 0, 10, 0, "market rest");
    expect_md(MD_TRADE, 1, 0, 120, 10, 5, "trade market");
    expect_md(MD_LEVEL, 0, 0, 120, 0, 0, "level 120 empty");
    expect_quiet("order types");

    // replace: reduce in place, then move, then below the filled quantity
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h71, 130, 50);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'h71, 130, 50, 50, 0, 0, "ack H1");
    expect_md(MD_LEVEL, 0, 0, 130, 50, 1, "level H1");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h72, 130, 20);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'h72, 130, 20, 20, 0, 0, "ack H2");
    expect_md(MD_LEVEL, 0, 0, 130, 70, 2, "level H1 H2");
    order(0, MSG_REPLACE, 0, 0, 1, 'h71, 130, 40);
    expect_rpt(RPT_ACK_REPLACE, 0, 0, 0, 0, 1, 'h71, 130, 40, 40, 0, 0, "reduce H1");
    expect_md(MD_LEVEL, 0, 0, 130, 60, 2, "level reduced");
    // H1 keeps the head of the level, so a sell of 10 takes from H1
    order(1, MSG_NEW, ORD_IOC, 1, 2, 'h91, 130, 10);
    expect_rpt(RPT_ACK_NEW, 0, 1, 1, 1, 2, 'h91, 130, 10, 10, 0, 0, "ack J1");
    expect_rpt(RPT_FILL, 0, 1, 1, 1, 2, 'h91, 130, 10, 0, 10, 6, "fill J1");
    expect_rpt(RPT_FILL, 0, 0, 0, 0, 1, 'h71, 130, 10, 30, 10, 6, "fill H1");
    expect_md(MD_TRADE, 1, 0, 130, 10, 6, "trade J1");
    expect_md(MD_LEVEL, 0, 0, 130, 50, 2, "level after J1");
    // H1 up to 60 at the same price loses its place behind H2
    order(0, MSG_REPLACE, 0, 0, 1, 'h71, 130, 60);
    expect_rpt(RPT_ACK_REPLACE, 0, 0, 0, 0, 1, 'h71, 130, 60, 50, 10, 0, "grow H1");
    expect_md(MD_LEVEL, 0, 0, 130, 70, 2, "level grown");
    order(1, MSG_NEW, ORD_IOC, 1, 2, 'h92, 130, 10);
    expect_rpt(RPT_ACK_NEW, 0, 1, 1, 1, 2, 'h92, 130, 10, 10, 0, 0, "ack J2");
    expect_rpt(RPT_FILL, 0, 1, 1, 1, 2, 'h92, 130, 10, 0, 10, 7, "fill J2");
    expect_rpt(RPT_FILL, 0, 0, 0, 0, 1, 'h72, 130, 10, 10, 10, 7, "fill H2");
    expect_md(MD_TRADE, 1, 0, 130, 10, 7, "trade J2");
    expect_md(MD_LEVEL, 0, 0, 130, 60, 2, "level after J2");
    // H2 moves up through the ask at 160 and rests the remainder
    order(0, MSG_REPLACE, 0, 0, 1, 'h72, 165, 30);
    expect_rpt(RPT_ACK_REPLACE, 0, 0, 0, 0, 1, 'h72, 165, 30, 20, 10, 0, "move H2");
    expect_rpt(RPT_FILL, 0, 0, 0, 0, 1, 'h72, 160, 10, 10, 20, 8, "fill H2 moved");
    expect_rpt(RPT_FILL, 0, 1, 0, 1, 2, 'hE2, 160, 10, 0, 20, 8, "fill E2 out");
    expect_md(MD_TRADE, 0, 0, 160, 10, 8, "trade H2");
    expect_md(MD_LEVEL, 1, 0, 160, 0, 0, "level 160 empty");
    expect_md(MD_LEVEL, 0, 0, 130, 50, 1, "old level H2");
    expect_md(MD_LEVEL, 0, 0, 165, 10, 1, "new level H2");
    // H2 has filled 20, so a new total of 20 cancels it
    order(0, MSG_REPLACE, 0, 0, 1, 'h72, 165, 20);
    expect_rpt(RPT_CANCELLED, RSN_REPLACE_FILLED, 0, 0, 0, 1, 'h72, 165, 10, 0, 20, 0,
               "replace filled");
    expect_md(MD_LEVEL, 0, 0, 165, 0, 0, "level 165 empty");
    order(0, MSG_REPLACE, 0, 0, 1, 'h71, 132, 60);
    expect_rpt(RPT_REJECT, RSN_TICK, 0, 0, 0, 1, 'h71, 132, 60, 0, 0, 0, "replace tick");
    order(0, MSG_REPLACE, 0, 1, 1, 'h71, 130, 60);
    expect_rpt(RPT_REJECT, RSN_MISMATCH, 1, 0, 0, 1, 'h71, 130, 60, 0, 0, 0, "replace side");
    expect_quiet("replace");

    // halted: new and replace rejected, cancel accepted
    admin(ADM_STATE, 0, TS_HALTED, 0, 0, 0);
    expect_admin(ADM_STATE, CMT_OK, 0, "halt");
    expect_md(MD_STATE, 0, TS_HALTED, 0, 0, 0, "halt md");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h31, 120, 10);
    expect_rpt(RPT_REJECT, RSN_STATE, 0, 0, 0, 1, 'h31, 120, 10, 0, 0, 0, "state new");
    order(0, MSG_REPLACE, 0, 0, 1, 'h71, 130, 20);
    expect_rpt(RPT_REJECT, RSN_STATE, 0, 0, 0, 1, 'h71, 130, 20, 0, 0, 0, "state replace");

    // commits: book not empty for a tick change, fine for max_qty and dwell
    model.write_shadow(0, instrument_config(10, 10, 100, 200, 1000, 0, MRT_OFF));
    admin(ADM_COMMIT, 0, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_BOOK_NOT_EMPTY, 0, "tick change with orders");
    model.write_shadow(0, instrument_config(5, 10, 100, 200, 2000, 1000, MRT_REJECT));
    admin(ADM_COMMIT, 0, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_OK, 0, "dwell commit");
    model.write_shadow(0, instrument_config(5, 10, 100, 200, 2000, 15361, MRT_REJECT));
    admin(ADM_COMMIT, 0, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_DWELL_TOO_LONG, 0, "dwell too long");
    model.write_shadow(1, instrument_config(0, 1, 0, 10, 10, 0, MRT_OFF));
    admin(ADM_COMMIT, 1, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_BAD_TICK, 1, "bad tick");
    model.write_shadow(1, instrument_config(1, 0, 0, 10, 10, 0, MRT_OFF));
    admin(ADM_COMMIT, 1, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_BAD_LOT, 1, "bad lot");
    model.write_shadow(1, instrument_config(3, 1, 0, 10, 10, 0, MRT_OFF));
    admin(ADM_COMMIT, 1, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_BAD_BAND, 1, "band not a tick multiple");
    model.write_shadow(1, instrument_config(1, 1, 10, 0, 10, 0, MRT_OFF));
    admin(ADM_COMMIT, 1, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_BAD_BAND, 1, "band reversed");
    model.write_shadow(1, instrument_config(1, 1, -100, 412, 10, 0, MRT_OFF));
    admin(ADM_COMMIT, 1, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_BAND_TOO_WIDE, 1, "band 512 ticks");
    model.write_shadow(1, instrument_config(1, 1, -100, 411, 10, 0, MRT_OFF));
    admin(ADM_COMMIT, 1, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_OK, 1, "band 511 ticks");
    admin(ADM_COMMIT, 200, 0, 0, 0, 0);
    expect_admin(ADM_COMMIT, CMT_BAD_INSTRUMENT, 200, "commit instrument");
    admin(ADM_STATE, 0, 3, 0, 0, 0);
    expect_admin(ADM_STATE, CMT_BAD_STATE, 0, "state 3");
    admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 5);
    expect_admin(ADM_BUCKET_SHIFT, CMT_BAD_SHIFT, 0, "shift 5");
    admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 12);
    expect_admin(ADM_BUCKET_SHIFT, CMT_BOOK_NOT_EMPTY, 0, "shift with orders");

    // MRT reject: dwell 1000, cancel one ns early then at exactly the dwell
    admin(ADM_STATE, 0, TS_CONTINUOUS, 0, 0, 0);
    expect_admin(ADM_STATE, CMT_OK, 0, "continuous again");
    expect_md(MD_STATE, 0, TS_CONTINUOUS, 0, 0, 0, "continuous md");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h41, 110, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'h41, 110, 10, 10, 0, 0, "ack M1");
    expect_md(MD_LEVEL, 0, 0, 110, 10, 1, "level M1");
    now_ts += 1000 - 1 - 10;
    order(0, MSG_CANCEL, 0, 0, 1, 'h41, 0, 0);
    expect_rpt(RPT_REJECT, RSN_MRT, 0, 0, 0, 1, 'h41, 0, 0, 0, 0, 0, "cancel at dwell - 1");
    now_ts -= 10 - 1;
    order(0, MSG_CANCEL, 0, 0, 1, 'h41, 0, 0);
    expect_rpt(RPT_ACK_CANCEL, 0, 0, 0, 0, 1, 'h41, 110, 10, 0, 0, 0, "cancel at dwell");
    expect_md(MD_LEVEL, 0, 0, 110, 0, 0, "level M1 empty");
    // H1 entered long ago, so its replace is eligible
    order(0, MSG_REPLACE, 0, 0, 1, 'h71, 130, 30);
    expect_rpt(RPT_ACK_REPLACE, 0, 0, 0, 0, 1, 'h71, 130, 30, 20, 10, 0, "replace old H1");
    expect_md(MD_LEVEL, 0, 0, 130, 20, 1, "level H1 reduced");
    order(0, MSG_REPLACE, 0, 0, 1, 'h71, 135, 30);
    expect_rpt(RPT_ACK_REPLACE, 0, 0, 0, 0, 1, 'h71, 135, 30, 20, 10, 0, "move H1");
    expect_md(MD_LEVEL, 0, 0, 130, 0, 0, "old level H1");
    expect_md(MD_LEVEL, 0, 0, 135, 20, 1, "new level H1");
    order(0, MSG_REPLACE, 0, 0, 1, 'h71, 135, 20);
    expect_rpt(RPT_REJECT, RSN_MRT, 0, 0, 0, 1, 'h71, 135, 20, 0, 0, 0, "replace young H1");
    expect_quiet("mrt");

    // session down closes the session for every order message
    admin(ADM_SESSION_DOWN, 0, 0, 0, 1, 0);
    expect_admin(ADM_SESSION_DOWN, CMT_OK, 0, "session down");
    order(0, MSG_CANCEL, 0, 0, 1, 'h71, 0, 0);
    expect_rpt(RPT_REJECT, RSN_SESSION_CLOSED, 0, 0, 0, 1, 'h71, 0, 0, 0, 0, 0, "closed cancel");
    expect_quiet("session down");
    if (model.resting_count() != 1) fail($sformatf("resting %0d", model.resting_count()));
  endtask

  // both candidate sets full, then the lane's overflow entry, then full
  task automatic directory_cases();
    int set0 = 77;
    int set1 = 1234 % DirSetsPerBank;
    model.reset();
    model.set_skew_bound(1000);
    expected_seq = 0;
    expected_rpt = 0;
    expected_md  = 0;
    model.write_lane_session(3, 4, 1, 1);
    model.write_lane_session(4, 4, 1, 2);
    model.write_shadow(0, instrument_config(1, 1, 0, 100, 1000, 0, MRT_OFF));
    admin(ADM_COMMIT, 0, 0, 0, 0, 0);
    admin(ADM_STATE, 0, TS_CONTINUOUS, 0, 0, 0);
    admin(ADM_SESSION_UP, 0, 0, 3, 4, 0);
    admin(ADM_SESSION_UP, 0, 0, 4, 4, 0);
    model.exp_rpt.delete();
    model.exp_md.delete();
    expected_rpt = 4;
    expected_md  = 1;

    for (int n = 0; n < 10; n++) begin
      coid_t coid = coid_for_sets(3, 4, set0, set1, n);
      order(3, MSG_NEW, ORD_LIMIT, 0, 4, coid, 10, 1);
      if (n < 9) begin
        expect_rpt(RPT_ACK_NEW, 0, 0, 0, 3, 4, coid, 10, 1, 1, 0, 0, $sformatf("fill set %0d", n));
        expect_md(MD_LEVEL, 0, 0, 10, n + 1, n + 1, "level");
      end else begin
        expect_rpt(RPT_REJECT, RSN_DIRECTORY_FULL, 0, 0, 3, 4, coid, 10, 1, 0, 0, 0, "full lane 3");
      end
    end
    if (model.ways_used(0, set0) != 4 || model.ways_used(1, set1) != 4 || !model.cam_used[3])
      fail("directory placement");

    // lane 4 still has its own overflow entry, and a cancel frees a way for anyone
    for (int n = 0; n < 2; n++) begin
      coid_t coid = coid_for_sets(4, 4, set0, set1, n);
      order(4, MSG_NEW, ORD_LIMIT, 0, 4, coid, 10, 1);
      if (n == 0) begin
        expect_rpt(RPT_ACK_NEW, 0, 0, 0, 4, 4, coid, 10, 1, 1, 0, 0, "lane 4 overflow");
        expect_md(MD_LEVEL, 0, 0, 10, 10, 10, "level");
      end else
        expect_rpt(RPT_REJECT, RSN_DIRECTORY_FULL, 0, 0, 4, 4, coid, 10, 1, 0, 0, 0, "full lane 4");
    end
    order(3, MSG_CANCEL, 0, 0, 4, coid_for_sets(3, 4, set0, set1, 2), 0, 0);
    expect_rpt(RPT_ACK_CANCEL, 0, 0, 0, 3, 4, coid_for_sets(3, 4, set0, set1, 2), 10, 1, 0, 0, 0,
               "cancel way");
    expect_md(MD_LEVEL, 0, 0, 10, 9, 9, "level");
    order(4, MSG_NEW, ORD_LIMIT, 0, 4, coid_for_sets(4, 4, set0, set1, 1), 10, 1);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 4, 4, coid_for_sets(4, 4, set0, set1, 1), 10, 1, 1, 0, 0,
               "freed way");
    expect_md(MD_LEVEL, 0, 0, 10, 10, 10, "level");
    expect_quiet("directory");
  endtask

  // ---------------------------------------------------------------------------
  // DEFERRED CANCELS, SELF-TRADE PREVENTION AND WALKS
  // ---------------------------------------------------------------------------
  function automatic void skip_items();
    model.exp_rpt.delete();
    model.exp_md.delete();
    expected_rpt = model.rpt_seq;
    expected_md  = model.md_seq;
  endfunction

  function automatic void expect_summary(longint unsigned seq, int reason, int side, int lane,
                                         int session, int cancelled, int deferred, int kept,
                                         int skipped, string label);
    rpt_rec_t expected = '{default: 0};
    expected.rtype = RPT_MASS_SUMMARY;
    expected.reason = byte'(reason);
    expected.side = byte'(side);
    expected.lane = byte'(lane);
    expected.session = shortint'(session);
    expected.event_seq = seq;
    expected.ts = now_ts;
    expected.aux = cancelled;
    expected.qty = deferred;
    expected.leaves = kept;
    expected.filled = skipped;
    check_rpt(expected, label);
  endfunction

  // instrument 0 defers, 1 rejects and 2 has MRT off, dwell 3,000 ns in 1,024 ns buckets;
  // lane 0 session 1 and lane 1 session 3 share account 11
  function automatic void feature_setup();
    model.reset();
    model.set_skew_bound(1_000_000);
    expected_seq = 0;
    now_ts = 100_000;
    instrument = 0;
    model.write_lane_session(0, 1, 1, 11);
    model.write_lane_session(1, 2, 1, 22);
    model.write_lane_session(1, 3, 1, 11);
    model.write_lane_session(0, 5, 1, 55);
    model.write_shadow(0, instrument_config(5, 10, 100, 200, 1000, 3000, MRT_DEFER));
    model.write_shadow(1, instrument_config(5, 10, 100, 200, 1000, 3000, MRT_REJECT));
    model.write_shadow(2, instrument_config(5, 10, 100, 200, 1000, 0, MRT_OFF));
    for (int i = 0; i < 3; i++) begin
      admin(ADM_COMMIT, i, 0, 0, 0, 0);
      admin(ADM_STATE, i, TS_CONTINUOUS, 0, 0, 0);
    end
    admin(ADM_SESSION_UP, 0, 0, 0, 1, 0);
    admin(ADM_SESSION_UP, 0, 0, 1, 2, 0);
    admin(ADM_SESSION_UP, 0, 0, 1, 3, 0);
    admin(ADM_SESSION_UP, 0, 0, 0, 5, 0);
    skip_items();
  endfunction

  task automatic defer_cases();
    longint unsigned cancel_a;
    longint unsigned cancel_c;
    longint unsigned cancel_x;
    longint unsigned cancel_y;
    longint unsigned cancel_z;
    longint unsigned cancel_e;
    longint unsigned cancel_f;
    longint unsigned cancel_g;
    feature_setup();

    // A1 at 100,010 is eligible at 103,010, so its cancel waits for bucket 101 (103,424)
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hA1, 120, 30);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hA1, 120, 30, 30, 0, 0, "ack A1");
    expect_md(MD_LEVEL, 0, 0, 120, 30, 1, "level A1");
    now_ts = 101_000;
    order(0, MSG_CANCEL, 0, 0, 1, 'hA1, 0, 0);
    cancel_a = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 0, 0, 0, 1, 'hA1, 120, 30, 0, 0, 0, "defer A1");
    order(0, MSG_CANCEL, 0, 0, 1, 'hA1, 0, 0);
    expect_rpt(RPT_REJECT, RSN_CANCEL_PENDING, 0, 0, 0, 1, 'hA1, 0, 0, 0, 0, 0, "pending cancel");
    order(0, MSG_REPLACE, 0, 0, 1, 'hA1, 120, 20);
    expect_rpt(RPT_REJECT, RSN_CANCEL_PENDING, 0, 0, 0, 1, 'hA1, 120, 20, 0, 0, 0,
               "pending replace");
    expect_quiet("deferral");

    // a fill goes ahead while the cancel waits
    order(1, MSG_NEW, ORD_IOC, 1, 2, 'hB1, 120, 10);
    expect_rpt(RPT_ACK_NEW, 0, 1, 1, 1, 2, 'hB1, 120, 10, 10, 0, 0, "ack B1");
    expect_rpt(RPT_FILL, 0, 1, 1, 1, 2, 'hB1, 120, 10, 0, 10, 1, "fill B1");
    expect_rpt(RPT_FILL, 0, 0, 0, 0, 1, 'hA1, 120, 10, 20, 10, 1, "fill A1");
    expect_md(MD_TRADE, 1, 0, 120, 10, 1, "trade B1");
    expect_md(MD_LEVEL, 0, 0, 120, 20, 1, "level A1 filled");

    // C1 defers to bucket 102, fills completely, and a new order takes its ID
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hC1, 180, 20);
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 0, 1, 'hC1, 180, 20, 20, 0, 0, "ack C1");
    expect_md(MD_LEVEL, 1, 0, 180, 20, 1, "level C1");
    order(0, MSG_CANCEL, 0, 1, 1, 'hC1, 0, 0);
    cancel_c = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 1, 0, 0, 1, 'hC1, 180, 20, 0, 0, 0, "defer C1");
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'hB2, 180, 20);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 1, 2, 'hB2, 180, 20, 20, 0, 0, "ack B2");
    expect_rpt(RPT_FILL, 0, 0, 0, 1, 2, 'hB2, 180, 20, 0, 20, 2, "fill B2");
    expect_rpt(RPT_FILL, 0, 1, 0, 0, 1, 'hC1, 180, 20, 0, 20, 2, "fill C1");
    expect_md(MD_TRADE, 0, 0, 180, 20, 2, "trade B2");
    expect_md(MD_LEVEL, 1, 0, 180, 0, 0, "level C1 gone");
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hC1, 185, 10);
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 0, 1, 'hC1, 185, 10, 10, 0, 0, "ack C1 again");
    expect_md(MD_LEVEL, 1, 0, 185, 10, 1, "level C1 again");

    // X is deferred first but falls due in bucket 103, after Y and Z in bucket 102
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hD1, 110, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hD1, 110, 10, 10, 0, 0, "ack Y");
    expect_md(MD_LEVEL, 0, 0, 110, 10, 1, "level Y");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hD2, 110, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hD2, 110, 10, 10, 0, 0, "ack Z");
    expect_md(MD_LEVEL, 0, 0, 110, 20, 2, "level Z");
    now_ts = 101_490;
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hD3, 105, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hD3, 105, 10, 10, 0, 0, "ack X");
    expect_md(MD_LEVEL, 0, 0, 105, 10, 1, "level X");
    order(0, MSG_CANCEL, 0, 0, 1, 'hD3, 0, 0);
    cancel_x = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 0, 0, 0, 1, 'hD3, 105, 10, 0, 0, 0, "defer X");
    order(0, MSG_CANCEL, 0, 0, 1, 'hD1, 0, 0);
    cancel_y = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 0, 0, 0, 1, 'hD1, 110, 10, 0, 0, 0, "defer Y");
    order(0, MSG_CANCEL, 0, 0, 1, 'hD2, 0, 0);
    cancel_z = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 0, 0, 0, 1, 'hD2, 110, 10, 0, 0, 0, "defer Z");
    expect_quiet("deferrals");

    // one jump of engine time to bucket 103 makes all five due, oldest bucket first
    now_ts = 105_467;
    order(0, MSG_CANCEL, 0, 1, 1, 'hC1, 0, 0);
    expect_rpt_at(cancel_a, 103_424, RPT_CANCELLED, RSN_DEFERRED, 0, 0, 0, 1, 'hA1, 120, 20, 0, 10,
                  0, "fire A1");
    expect_md_at(cancel_a, MD_LEVEL, 0, 0, 120, 0, 0, "level A1 fired");
    expect_rpt_at(cancel_c, 104_448, RPT_DEFER_LATE, 0, 1, 0, 0, 1, 'hC1, 0, 0, 0, 0, 0, "late C1");
    expect_rpt_at(cancel_y, 104_448, RPT_CANCELLED, RSN_DEFERRED, 0, 0, 0, 1, 'hD1, 110, 10, 0, 0,
                  0, "fire Y");
    expect_md_at(cancel_y, MD_LEVEL, 0, 0, 110, 10, 1, "level Y fired");
    expect_rpt_at(cancel_z, 104_448, RPT_CANCELLED, RSN_DEFERRED, 0, 0, 0, 1, 'hD2, 110, 10, 0, 0,
                  0, "fire Z");
    expect_md_at(cancel_z, MD_LEVEL, 0, 0, 110, 0, 0, "level Z fired");
    expect_rpt_at(cancel_x, 105_472, RPT_CANCELLED, RSN_DEFERRED, 0, 0, 0, 1, 'hD3, 105, 10, 0, 0,
                  0, "fire X");
    expect_md_at(cancel_x, MD_LEVEL, 0, 0, 105, 0, 0, "level X fired");
    expect_rpt(RPT_ACK_CANCEL, 0, 1, 0, 0, 1, 'hC1, 185, 10, 0, 0, 0, "new C1 stayed");
    expect_md(MD_LEVEL, 1, 0, 185, 0, 0, "level new C1");
    expect_quiet("jump");

    // a cancel waits for an order that is gone, which refuses a bucket shift
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hE1, 120, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hE1, 120, 10, 10, 0, 0, "ack E1");
    expect_md(MD_LEVEL, 0, 0, 120, 10, 1, "level E1");
    order(0, MSG_CANCEL, 0, 0, 1, 'hE1, 0, 0);
    cancel_e = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 0, 0, 0, 1, 'hE1, 120, 10, 0, 0, 0, "defer E1");
    order(1, MSG_NEW, ORD_IOC, 1, 2, 'hB3, 120, 10);
    expect_rpt(RPT_ACK_NEW, 0, 1, 1, 1, 2, 'hB3, 120, 10, 10, 0, 0, "ack B3");
    expect_rpt(RPT_FILL, 0, 1, 1, 1, 2, 'hB3, 120, 10, 0, 10, 3, "fill B3");
    expect_rpt(RPT_FILL, 0, 0, 0, 0, 1, 'hE1, 120, 10, 0, 10, 3, "fill E1");
    expect_md(MD_TRADE, 1, 0, 120, 10, 3, "trade B3");
    expect_md(MD_LEVEL, 0, 0, 120, 0, 0, "level E1 gone");
    admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 11);
    expect_admin(ADM_BUCKET_SHIFT, CMT_WHEEL_NOT_EMPTY, 0, "shift with a waiting cancel");

    // time events: none within the last bucket, one at the start of a later bucket
    if (model.time_point(105_600)) fail("time event in the bucket of the last release");
    if (!model.time_point(108_600)) fail("no time event in bucket 106");
    expect_rpt_at(cancel_e, 108_544, RPT_DEFER_LATE, 0, 0, 0, 0, 1, 'hE1, 0, 0, 0, 0, 0,
                  "late E1 on a time event");
    if (model.last_released_ts != 108_544)
      fail($sformatf("time event stamped %0d", model.last_released_ts));
    if (model.time_point(110_000)) fail("time event with an empty wheel");
    admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 11);
    expect_admin(ADM_BUCKET_SHIFT, CMT_OK, 0, "shift 11");
    admin(ADM_BUCKET_SHIFT, 0, 0, 0, 0, 10);
    expect_admin(ADM_BUCKET_SHIFT, CMT_OK, 0, "shift 10");
    expect_quiet("time event");

    // one ns before the dwell defers, exactly at it cancels; the boundary itself is due
    now_ts = 109_000;
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hF1, 130, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hF1, 130, 10, 10, 0, 0, "ack F1");
    expect_md(MD_LEVEL, 0, 0, 130, 10, 1, "level F1");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hF2, 130, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hF2, 130, 10, 10, 0, 0, "ack F2");
    expect_md(MD_LEVEL, 0, 0, 130, 20, 2, "level F2");
    now_ts = 111_999;
    order(0, MSG_CANCEL, 0, 0, 1, 'hF1, 0, 0);
    cancel_f = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 0, 0, 0, 1, 'hF1, 130, 10, 0, 0, 0, "dwell - 1 defers");
    now_ts = 112_010;
    order(0, MSG_CANCEL, 0, 0, 1, 'hF2, 0, 0);
    expect_rpt(RPT_ACK_CANCEL, 0, 0, 0, 0, 1, 'hF2, 130, 10, 0, 0, 0, "dwell cancels");
    expect_md(MD_LEVEL, 0, 0, 130, 10, 1, "level F2 gone");
    // a rejected message on the boundary makes it due too
    now_ts = 112_630;
    order(1, MSG_CANCEL, 0, 0, 2, 'hB4, 0, 0);
    expect_rpt_at(cancel_f, 112_640, RPT_CANCELLED, RSN_DEFERRED, 0, 0, 0, 1, 'hF1, 130, 10, 0, 0,
                  0, "fire F1 on the boundary");
    expect_md_at(cancel_f, MD_LEVEL, 0, 0, 130, 0, 0, "level F1 fired");
    expect_rpt(RPT_REJECT, RSN_UNKNOWN_ID, 0, 0, 1, 2, 'hB4, 0, 0, 0, 0, 0, "reject B4");
    expect_quiet("dwell edge");

    // a 15-bucket dwell entered just after a boundary falls due 16 buckets on
    model.write_shadow(3, instrument_config(5, 10, 100, 200, 1000, 15 * 1024, MRT_DEFER));
    admin(ADM_COMMIT, 3, 0, 0, 0, 0);
    admin(ADM_STATE, 3, TS_CONTINUOUS, 0, 0, 0);
    skip_items();
    instrument = 3;
    now_ts = 117_751;
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hA71, 120, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hA71, 120, 10, 10, 0, 0, "ack G1");
    expect_md(MD_LEVEL, 0, 0, 120, 10, 1, "level G1");
    order(0, MSG_CANCEL, 0, 0, 1, 'hA71, 0, 0);
    cancel_g = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 0, 0, 0, 1, 'hA71, 120, 10, 0, 0, 0, "defer G1");
    now_ts = 134_133;
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'hB5, 190, 10);
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 1, 2, 'hB5, 190, 10, 10, 0, 0, "ack B5 in bucket 130");
    expect_md(MD_LEVEL, 1, 0, 190, 10, 1, "level B5");
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'hB6, 190, 10);
    expect_rpt_at(cancel_g, 134_144, RPT_CANCELLED, RSN_DEFERRED, 0, 0, 0, 1, 'hA71, 120, 10, 0, 0,
                  0, "fire G1 in bucket 131");
    expect_md_at(cancel_g, MD_LEVEL, 0, 0, 120, 0, 0, "level G1 fired");
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 1, 2, 'hB6, 190, 10, 10, 0, 0, "ack B6");
    expect_md(MD_LEVEL, 1, 0, 190, 20, 2, "level B6");
    expect_quiet("full turn");
    instrument = 0;
  endtask

  // engine event straight into the model, one ns after the previous one
  function automatic void direct(msg_type_e kind, int side, int session, longint unsigned coid,
                                 int price, int unsigned qty);
    event_t ev = '0;
    now_ts += 1;
    expected_seq++;
    ev.kind = EV_MESSAGE;
    ev.seq = seq_t'(expected_seq);
    ev.ts = now_ts;
    ev.msg.kind = kind;
    ev.msg.side = side_scope_e'(side);
    ev.msg.instrument = instr_field_t'(instrument);
    ev.msg.session = session_t'(session);
    ev.msg.account = 11;
    ev.msg.ts = now_ts;
    ev.msg.coid = coid;
    ev.msg.price = price;
    ev.msg.qty = qty;
    model.engine_event(ev, 0);
  endfunction

  function automatic int count_reports(int rtype, int reason);
    int count = 0;
    while (model.exp_rpt.size() != 0) begin
      rpt_rec_t rec = model.exp_rpt.pop_front();
      if (rec.rtype == rtype && rec.reason == reason) count++;
    end
    skip_items();
    return count;
  endfunction

  task automatic wheel_full_cases();
    rpt_rec_t rec;
    feature_setup();
    model.write_shadow(3, instrument_config(5, 10, 100, 200, 1000, 15 * 1024, MRT_DEFER));
    admin(ADM_COMMIT, 3, 0, 0, 0, 0);
    admin(ADM_STATE, 3, TS_CONTINUOUS, 0, 0, 0);
    skip_items();
    instrument = 3;
    for (int i = 0; i <= WheelEntries; i++) direct(MSG_NEW, 0, 1, 'h1_0000 + i, 100, 10);
    for (int i = 0; i < WheelEntries; i++) direct(MSG_CANCEL, 0, 1, 'h1_0000 + i, 0, 0);
    if (count_reports(RPT_DEFERRED, 0) != WheelEntries) fail("wheel: deferrals");
    direct(MSG_CANCEL, 0, 1, 'h1_0000 + WheelEntries, 0, 0);
    rec = model.exp_rpt.pop_front();
    if (rec.rtype != RPT_REJECT || rec.reason != RSN_WHEEL_FULL) fail("wheel full");
    direct(MSG_MASS_CANCEL, 2, 1, 0, 0, 0);
    rec = model.exp_rpt.pop_front();
    if (rec.rtype != RPT_MASS_SUMMARY || rec.aux != 0 || rec.qty != 0 || rec.leaves != 1 ||
        rec.filled != WheelEntries)
      fail($sformatf("mass cancel with the wheel full: %s", rpt_string(rec)));
    skip_items();
    now_ts += 20_000;
    direct(MSG_CANCEL, 0, 1, 'h1_0000 + WheelEntries, 0, 0);
    if (count_reports(RPT_CANCELLED, RSN_DEFERRED) != WheelEntries) fail("wheel: firings");
    if (model.resting_count() != 0 || model.wheel.size() != 0) fail("wheel: not empty");
    instrument = 0;
  endtask

  // Instrument 0 defers and 1 rejects, with a dwell of 3,000 ns. The last bucket of 64-bit
  // time starts at LastStart, so an order entered 3,000 ns before it can still be deferred,
  // and one entered a ns later cannot.
  task automatic time_end_cases();
    localparam longint unsigned LastStart = 64'hFFFF_FFFF_FFFF_FC00;
    longint unsigned cancel_a;
    longint unsigned mass_seq;
    feature_setup();

    now_ts = LastStart - 50_001;
    direct(MSG_NEW, 0, 1, 'hE1, 100, 10);
    direct(MSG_NEW, 0, 5, 'hD4, 105, 10);
    now_ts = LastStart - 3001;
    direct(MSG_NEW, 0, 1, 'hA1, 110, 10);
    now_ts = LastStart - 3001;
    direct(MSG_NEW, 0, 5, 'hD1, 115, 10);
    now_ts = LastStart - 3001;
    instrument = 1;
    direct(MSG_NEW, 0, 1, 'hB1, 110, 10);
    instrument = 0;
    direct(MSG_NEW, 0, 1, 'hA2, 120, 10);
    now_ts = LastStart - 3000;
    direct(MSG_NEW, 0, 5, 'hD2, 125, 10);
    now_ts = LastStart - 101;
    direct(MSG_NEW, 0, 1, 'hA3, 130, 10);
    direct(MSG_NEW, 0, 5, 'hD3, 135, 10);
    skip_items();

    // cancels
    now_ts = LastStart - 51;
    direct(MSG_CANCEL, 0, 1, 'hA1, 0, 0);
    cancel_a = expected_seq;
    expect_rpt(RPT_DEFERRED, 0, 0, 0, 0, 1, 'hA1, 110, 10, 0, 0, 0, "end: deferred at the start");
    direct(MSG_CANCEL, 0, 1, 'hA2, 0, 0);
    expect_rpt(RPT_REJECT, RSN_MRT, 0, 0, 0, 1, 'hA2, 0, 0, 0, 0, 0, "end: one ns past");
    direct(MSG_CANCEL, 0, 1, 'hA3, 0, 0);
    expect_rpt(RPT_REJECT, RSN_MRT, 0, 0, 0, 1, 'hA3, 0, 0, 0, 0, 0, "end: past 2^64");
    direct(MSG_CANCEL, 0, 1, 'hE1, 0, 0);
    expect_rpt(RPT_ACK_CANCEL, 0, 0, 0, 0, 1, 'hE1, 100, 10, 0, 0, 0, "end: eligible");
    expect_md(MD_LEVEL, 0, 0, 100, 0, 0, "end: eligible level");
    instrument = 1;
    direct(MSG_CANCEL, 0, 1, 'hB1, 0, 0);
    expect_rpt(RPT_REJECT, RSN_MRT, 0, 0, 0, 1, 'hB1, 0, 0, 0, 0, 0, "end: reject mode");
    instrument = 0;
    expect_quiet("end: cancels");

    // mass cancel, walking the session
    direct(MSG_MASS_CANCEL, 2, 5, 0, 0, 0);
    mass_seq = expected_seq;
    expect_rpt(RPT_CANCELLED, RSN_MASS_CANCEL, 0, 0, 0, 5, 'hD4, 105, 10, 0, 0, 0, "end: mass old");
    expect_md(MD_LEVEL, 0, 0, 105, 0, 0, "end: mass old level");
    expect_rpt(RPT_DEFERRED, RSN_MASS_CANCEL, 0, 0, 0, 5, 'hD1, 115, 10, 0, 0, 0,
               "end: mass deferred at the start");
    expect_summary(mass_seq, RSN_MASS_CANCEL, 2, 0, 5, 1, 1, 2, 0, "end: mass summary");
    expect_quiet("end: mass cancel");
    if (model.wheel.size() != 2) fail($sformatf("end: %0d cancels wait", model.wheel.size()));

    // the first event in the last bucket fires both, stamped with its start
    now_ts = LastStart + 4;
    direct(MSG_CANCEL, 0, 5, 'hD2, 0, 0);
    expect_rpt_at(cancel_a, LastStart, RPT_CANCELLED, RSN_DEFERRED, 0, 0, 0, 1, 'hA1, 110, 10, 0,
                  0, 0, "end: fire A1");
    expect_md_at(cancel_a, MD_LEVEL, 0, 0, 110, 0, 0, "end: level A1 fired");
    expect_rpt_at(mass_seq, LastStart, RPT_CANCELLED, RSN_DEFERRED, 0, 0, 0, 5, 'hD1, 115, 10, 0,
                  0, 0, "end: fire D1");
    expect_md_at(mass_seq, MD_LEVEL, 0, 0, 115, 0, 0, "end: level D1 fired");
    expect_rpt(RPT_ACK_CANCEL, 0, 0, 0, 0, 5, 'hD2, 125, 10, 0, 0, 0, "end: kept order now old");
    expect_md(MD_LEVEL, 0, 0, 125, 0, 0, "end: level D2");

    // within the last bucket nothing can be deferred
    direct(MSG_NEW, 0, 1, 'hF1, 140, 10);
    skip_items();
    direct(MSG_CANCEL, 0, 1, 'hF1, 0, 0);
    expect_rpt(RPT_REJECT, RSN_MRT, 0, 0, 0, 1, 'hF1, 0, 0, 0, 0, 0, "end: last bucket");
    direct(MSG_MASS_CANCEL, 2, 5, 0, 0, 0);
    expect_summary(expected_seq, RSN_MASS_CANCEL, 2, 0, 5, 0, 0, 1, 0, "end: last bucket mass");
    expect_quiet("end: last bucket");
    if (model.wheel.size() != 0 || model.resting_count() != 5)
      fail($sformatf(
           "end: %0d cancels wait and %0d orders rest", model.wheel.size(), model.resting_count()));
  endtask

  task automatic walk_cases();
    longint unsigned cancel_m3;
    longint unsigned mass_seq;
    feature_setup();

    // session 1 of lane 0 on all three instruments
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h11, 120, 10);
    instrument = 1;
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h12, 120, 10);
    instrument = 0;
    now_ts = 104_000;
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h13, 125, 10);
    order(0, MSG_CANCEL, 0, 0, 1, 'h13, 0, 0);
    cancel_m3 = expected_seq;
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h14, 180, 10);
    instrument = 1;
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h15, 180, 10);
    instrument = 2;
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h16, 120, 10);
    skip_items();

    // old orders go, the pending one is skipped, young ones defer or stay by instrument
    instrument = 255;
    order(0, MSG_MASS_CANCEL, 0, 2, 1, 0, 0, 0);
    mass_seq   = expected_seq;
    instrument = 0;
    expect_rpt(RPT_CANCELLED, RSN_MASS_CANCEL, 0, 0, 0, 1, 'h11, 120, 10, 0, 0, 0, "mass M1");
    expect_md(MD_LEVEL, 0, 0, 120, 0, 0, "level M1");
    instrument = 1;
    expect_rpt(RPT_CANCELLED, RSN_MASS_CANCEL, 0, 0, 0, 1, 'h12, 120, 10, 0, 0, 0, "mass M2");
    expect_md(MD_LEVEL, 0, 0, 120, 0, 0, "level M2");
    instrument = 0;
    expect_rpt(RPT_DEFERRED, RSN_MASS_CANCEL, 1, 0, 0, 1, 'h14, 180, 10, 0, 0, 0, "mass M4");
    instrument = 2;
    expect_rpt(RPT_CANCELLED, RSN_MASS_CANCEL, 0, 0, 0, 1, 'h16, 120, 10, 0, 0, 0, "mass M6");
    expect_md(MD_LEVEL, 0, 0, 120, 0, 0, "level M6");
    instrument = 255;
    expect_summary(mass_seq, RSN_MASS_CANCEL, 2, 0, 1, 3, 1, 1, 1, "mass summary");
    expect_quiet("mass cancel");

    // one instrument: the session's list while it is shorter, then the levels
    instrument = 2;
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'h21, 110, 10);
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'h22, 115, 10);
    order(0, MSG_NEW, ORD_LIMIT, 0, 5, 'h31, 110, 10);
    order(0, MSG_NEW, ORD_LIMIT, 0, 5, 'h32, 130, 10);
    skip_items();
    order(0, MSG_MASS_CANCEL, 0, 0, 5, 0, 0, 0);
    expect_rpt(RPT_CANCELLED, RSN_MASS_CANCEL, 0, 0, 0, 5, 'h31, 110, 10, 0, 0, 0, "session P1");
    expect_md(MD_LEVEL, 0, 0, 110, 10, 1, "level P1");
    expect_rpt(RPT_CANCELLED, RSN_MASS_CANCEL, 0, 0, 0, 5, 'h32, 130, 10, 0, 0, 0, "session P2");
    expect_md(MD_LEVEL, 0, 0, 130, 0, 0, "level P2");
    expect_summary(expected_seq, RSN_MASS_CANCEL, 0, 0, 5, 2, 0, 0, 0, "session walk summary");
    order(0, MSG_NEW, ORD_LIMIT, 0, 5, 'h33, 110, 10);
    order(0, MSG_NEW, ORD_LIMIT, 0, 5, 'h34, 130, 10);
    instrument = 1;
    order(0, MSG_NEW, ORD_LIMIT, 1, 5, 'h41, 190, 10);
    order(0, MSG_NEW, ORD_LIMIT, 1, 5, 'h42, 195, 10);
    order(0, MSG_NEW, ORD_LIMIT, 1, 5, 'h43, 190, 10);
    skip_items();
    instrument = 2;
    order(0, MSG_MASS_CANCEL, 0, 0, 5, 0, 0, 0);
    expect_rpt(RPT_CANCELLED, RSN_MASS_CANCEL, 0, 0, 0, 5, 'h34, 130, 10, 0, 0, 0, "level P4");
    expect_md(MD_LEVEL, 0, 0, 130, 0, 0, "level P4 gone");
    expect_rpt(RPT_CANCELLED, RSN_MASS_CANCEL, 0, 0, 0, 5, 'h33, 110, 10, 0, 0, 0, "level P3");
    expect_md(MD_LEVEL, 0, 0, 110, 10, 1, "level P3 gone");
    expect_summary(expected_seq, RSN_MASS_CANCEL, 0, 0, 5, 2, 0, 0, 0, "level walk summary");
    expect_quiet("walk choice");

    // lane 0 dies: sessions 1 and 5 in turn, pending and young orders too
    model.lane_dead(0, 1);
    expected_seq++;
    instrument = 0;
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 0, 0, 0, 1, 'h13, 125, 10, 0, 0, 0, "down M3");
    expect_md(MD_LEVEL, 0, 0, 125, 0, 0, "level M3");
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 1, 0, 0, 1, 'h14, 180, 10, 0, 0, 0, "down M4");
    expect_md(MD_LEVEL, 1, 0, 180, 0, 0, "level M4");
    instrument = 1;
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 1, 0, 0, 1, 'h15, 180, 10, 0, 0, 0, "down M5");
    expect_md(MD_LEVEL, 1, 0, 180, 0, 0, "level M5");
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 1, 0, 0, 5, 'h41, 190, 10, 0, 0, 0, "down Q1");
    expect_md(MD_LEVEL, 1, 0, 190, 10, 1, "level Q1");
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 1, 0, 0, 5, 'h42, 195, 10, 0, 0, 0, "down Q2");
    expect_md(MD_LEVEL, 1, 0, 195, 0, 0, "level Q2");
    if (model.exp_rpt.size() != 0 && !model.exp_rpt[0].ts_loose) fail("lane-down time not loose");
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 1, 0, 0, 5, 'h43, 190, 10, 0, 0, 0, "down Q3");
    expect_md(MD_LEVEL, 1, 0, 190, 0, 0, "level Q3");
    instrument = 0;
    expect_summary(expected_seq, RSN_DISCONNECT, 0, 0, 0, 6, 0, 0, 0, "lane-down summary");
    expect_quiet("lane down");
    if (model.lane_live[0]) fail("lane 0 still live");

    // session down with the cancel flag, in entry order across instruments
    instrument = 0;
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'h23, 100, 10);
    skip_items();
    if (!model.lane_live[0]) fail("lane 0 did not rejoin");
    admin(ADM_SESSION_DOWN, 0, 0, 1, 2, 0, 1);
    expect_admin(ADM_SESSION_DOWN, CMT_OK, 0, "session down with cancel");
    instrument = 2;
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 0, 0, 1, 2, 'h21, 110, 10, 0, 0, 0, "down N1");
    expect_md(MD_LEVEL, 0, 0, 110, 0, 0, "level N1");
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 0, 0, 1, 2, 'h22, 115, 10, 0, 0, 0, "down N2");
    expect_md(MD_LEVEL, 0, 0, 115, 0, 0, "level N2");
    instrument = 0;
    expect_rpt(RPT_CANCELLED, RSN_DISCONNECT, 0, 0, 1, 2, 'h23, 100, 10, 0, 0, 0, "down N3");
    expect_md(MD_LEVEL, 0, 0, 100, 0, 0, "level N3");
    order(1, MSG_MASS_CANCEL, 0, 2, 2, 0, 0, 0);
    expect_rpt(RPT_REJECT, RSN_SESSION_CLOSED, 2, 0, 1, 2, 0, 0, 0, 0, 0, 0, "closed mass");
    expect_quiet("session down");

    // purge: bids from the best down, then asks from the best up
    instrument = 2;
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'h51, 110, 10);
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'h52, 120, 10);
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'h53, 110, 10);
    order(1, MSG_NEW, ORD_LIMIT, 1, 3, 'h54, 150, 10);
    order(1, MSG_NEW, ORD_LIMIT, 1, 3, 'h55, 140, 10);
    skip_items();
    admin(ADM_STATE, 2, TS_HALTED, 0, 0, 0, 0, 1);
    expect_admin(ADM_STATE, CMT_OK, 2, "halt with purge");
    expect_md(MD_STATE, 0, TS_HALTED, 0, 0, 0, "halt md");
    expect_rpt(RPT_CANCELLED, RSN_PURGE, 0, 0, 1, 3, 'h52, 120, 10, 0, 0, 0, "purge 120");
    expect_md(MD_LEVEL, 0, 0, 120, 0, 0, "level 120");
    expect_rpt(RPT_CANCELLED, RSN_PURGE, 0, 0, 1, 3, 'h51, 110, 10, 0, 0, 0, "purge 110 old");
    expect_md(MD_LEVEL, 0, 0, 110, 10, 1, "level 110");
    expect_rpt(RPT_CANCELLED, RSN_PURGE, 0, 0, 1, 3, 'h53, 110, 10, 0, 0, 0, "purge 110 new");
    expect_md(MD_LEVEL, 0, 0, 110, 0, 0, "level 110 empty");
    expect_rpt(RPT_CANCELLED, RSN_PURGE, 1, 0, 1, 3, 'h55, 140, 10, 0, 0, 0, "purge 140");
    expect_md(MD_LEVEL, 1, 0, 140, 0, 0, "level 140");
    expect_rpt(RPT_CANCELLED, RSN_PURGE, 1, 0, 1, 3, 'h54, 150, 10, 0, 0, 0, "purge 150");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "level 150");
    expect_quiet("purge");

    // both waiting cancels found their orders gone
    instrument = 0;
    now_ts = 107_520;
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'h56, 100, 10);
    expect_rpt_at(cancel_m3, 107_520, RPT_DEFER_LATE, 0, 0, 0, 0, 1, 'h13, 0, 0, 0, 0, 0,
                  "late M3");
    expect_rpt_at(mass_seq, 107_520, RPT_DEFER_LATE, 0, 1, 0, 0, 1, 'h14, 0, 0, 0, 0, 0, "late M4");
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 1, 3, 'h56, 100, 10, 10, 0, 0, "ack after the walks");
    expect_md(MD_LEVEL, 0, 0, 100, 10, 1, "level after the walks");
    expect_quiet("late after walks");
  endtask

  function automatic void stp_setup(int target, int mrt_mode, int dwell, stp_mode_e mode);
    instr_cfg_t cfg = instrument_config(5, 10, 100, 200, 1000, dwell, mrt_mode);
    cfg.stp_mode = mode;
    model.write_shadow(target, cfg);
    admin(ADM_STATE, target, TS_HALTED, 0, 0, 0);
    admin(ADM_COMMIT, target, 0, 0, 0, 0);
    admin(ADM_STATE, target, TS_CONTINUOUS, 0, 0, 0);
    skip_items();
  endfunction

  // lane 0 session 1 and lane 1 session 3 share account 11, lane 1 session 2 has 22
  task automatic stp_cases();
    feature_setup();
    instrument = 3;
    stp_setup(3, MRT_OFF, 0, STP_RESTING);

    // cancel resting: the same account's order goes and matching goes on
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h61, 150, 20);
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'h62, 150, 20);
    skip_items();
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'h63, 150, 30);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 1, 3, 'h63, 150, 30, 30, 0, 0, "ack S1");
    expect_rpt(RPT_CANCELLED, RSN_STP, 1, 0, 0, 1, 'h61, 150, 20, 0, 0, 0, "stp resting");
    expect_rpt(RPT_FILL, 0, 0, 0, 1, 3, 'h63, 150, 20, 10, 20, 1, "fill S1");
    expect_rpt(RPT_FILL, 0, 1, 0, 1, 2, 'h62, 150, 20, 0, 20, 1, "fill other account");
    expect_md(MD_TRADE, 0, 0, 150, 20, 1, "trade S1");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "level 150 taken");
    expect_md(MD_LEVEL, 0, 0, 150, 10, 1, "S1 rests");
    order(1, MSG_CANCEL, 0, 0, 3, 'h63, 0, 0);
    skip_items();

    // FOK: the order STP would cancel adds no volume
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h68, 150, 20);
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'h69, 150, 10);
    skip_items();
    order(1, MSG_NEW, ORD_FOK, 0, 3, 'h6A, 150, 30);
    expect_rpt(RPT_ACK_NEW, 0, 0, 2, 1, 3, 'h6A, 150, 30, 30, 0, 0, "ack FOK 30");
    expect_rpt(RPT_CANCELLED, RSN_FOK_KILL, 0, 2, 1, 3, 'h6A, 150, 30, 0, 0, 0, "FOK 30 killed");
    expect_quiet("FOK kill with stp");
    order(1, MSG_NEW, ORD_FOK, 0, 3, 'h6B, 150, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 2, 1, 3, 'h6B, 150, 10, 10, 0, 0, "ack FOK 10");
    expect_rpt(RPT_CANCELLED, RSN_STP, 1, 0, 0, 1, 'h68, 150, 20, 0, 0, 0, "FOK stp resting");
    expect_rpt(RPT_FILL, 0, 0, 2, 1, 3, 'h6B, 150, 10, 0, 10, 2, "fill FOK 10");
    expect_rpt(RPT_FILL, 0, 1, 0, 1, 2, 'h69, 150, 10, 0, 10, 2, "fill 69");
    expect_md(MD_TRADE, 0, 0, 150, 10, 2, "trade FOK");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "level after FOK");
    expect_quiet("FOK with stp");

    // cancel aggressor across levels: the first level fills, the second stops the loop
    stp_setup(3, MRT_OFF, 0, STP_AGGRESSOR);
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'h64, 150, 10);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h65, 155, 20);
    skip_items();
    order(1, MSG_NEW, ORD_IOC, 0, 3, 'h66, 155, 40);
    expect_rpt(RPT_ACK_NEW, 0, 0, 1, 1, 3, 'h66, 155, 40, 40, 0, 0, "ack S2");
    expect_rpt(RPT_FILL, 0, 0, 1, 1, 3, 'h66, 150, 10, 30, 10, 3, "fill S2");
    expect_rpt(RPT_FILL, 0, 1, 0, 1, 2, 'h64, 150, 10, 0, 10, 3, "fill 64");
    expect_rpt(RPT_CANCELLED, RSN_STP, 0, 1, 1, 3, 'h66, 155, 30, 0, 10, 0, "stp aggressor");
    expect_md(MD_TRADE, 0, 0, 150, 10, 3, "trade S2");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "level 150 after S2");
    expect_quiet("cancel aggressor");

    // cancel both
    stp_setup(3, MRT_OFF, 0, STP_BOTH);
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'h67, 160, 30);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 1, 3, 'h67, 160, 30, 30, 0, 0, "ack S3");
    expect_rpt(RPT_CANCELLED, RSN_STP, 1, 0, 0, 1, 'h65, 155, 20, 0, 0, 0, "both: resting");
    expect_rpt(RPT_CANCELLED, RSN_STP, 0, 0, 1, 3, 'h67, 160, 30, 0, 0, 0, "both: aggressor");
    expect_md(MD_LEVEL, 1, 0, 155, 0, 0, "level 155 after S3");
    expect_quiet("cancel both");

    // FOK: a match that would cancel the aggressor ends the count
    stp_setup(3, MRT_OFF, 0, STP_AGGRESSOR);
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'h71, 150, 10);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h72, 150, 20);
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'h73, 155, 20);
    skip_items();
    order(1, MSG_NEW, ORD_FOK, 0, 3, 'h74, 155, 20);
    expect_rpt(RPT_ACK_NEW, 0, 0, 2, 1, 3, 'h74, 155, 20, 20, 0, 0, "ack FOK 20");
    expect_rpt(RPT_CANCELLED, RSN_FOK_KILL, 0, 2, 1, 3, 'h74, 155, 20, 0, 0, 0, "FOK 20 killed");
    order(1, MSG_NEW, ORD_FOK, 0, 3, 'h75, 155, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 2, 1, 3, 'h75, 155, 10, 10, 0, 0, "ack FOK 10 again");
    expect_rpt(RPT_FILL, 0, 0, 2, 1, 3, 'h75, 150, 10, 0, 10, 4, "fill FOK 75");
    expect_rpt(RPT_FILL, 0, 1, 0, 1, 2, 'h71, 150, 10, 0, 10, 4, "fill 71");
    expect_md(MD_TRADE, 0, 0, 150, 10, 4, "trade FOK 75");
    expect_md(MD_LEVEL, 1, 0, 150, 20, 1, "level 150 after FOK 75");
    expect_quiet("FOK cancel aggressor");

    // a crossing replace compares the account stored with the order
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h91, 130, 10);
    skip_items();
    model.write_lane_session(0, 1, 1, 99);
    order(0, MSG_REPLACE, 0, 0, 1, 'h91, 150, 10);
    expect_rpt(RPT_ACK_REPLACE, 0, 0, 0, 0, 1, 'h91, 150, 10, 10, 0, 0, "crossing replace");
    expect_rpt(RPT_CANCELLED, RSN_STP, 0, 0, 0, 1, 'h91, 150, 10, 0, 0, 0, "replace stopped");
    expect_md(MD_LEVEL, 0, 0, 130, 0, 0, "replace left 130");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h92, 150, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'h92, 150, 10, 10, 0, 0, "ack 92");
    expect_rpt(RPT_FILL, 0, 0, 0, 0, 1, 'h92, 150, 10, 0, 10, 5, "new account fills");
    expect_rpt(RPT_FILL, 0, 1, 0, 0, 1, 'h72, 150, 10, 10, 10, 5, "fill 72");
    expect_md(MD_TRADE, 0, 0, 150, 10, 5, "trade 92");
    expect_md(MD_LEVEL, 1, 0, 150, 10, 1, "level 150 after 92");
    model.write_lane_session(0, 1, 1, 11);
    expect_quiet("replace stp");

    // MRT protects a young resting order, so the aggressor gives way
    instrument = 4;
    stp_setup(4, MRT_REJECT, 3000, STP_RESTING);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hA1, 150, 20);
    skip_items();
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'hA2, 150, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 1, 3, 'hA2, 150, 10, 10, 0, 0, "ack young");
    expect_rpt(RPT_CANCELLED, RSN_STP, 0, 0, 1, 3, 'hA2, 150, 10, 0, 0, 0, "young stays");
    expect_quiet("ineligible resting");
    now_ts += 3000;
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'hA3, 150, 10);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 1, 3, 'hA3, 150, 10, 10, 0, 0, "ack old");
    expect_rpt(RPT_CANCELLED, RSN_STP, 1, 0, 0, 1, 'hA1, 150, 20, 0, 0, 0, "old goes");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "level 150 after old");
    expect_md(MD_LEVEL, 0, 0, 150, 10, 1, "A3 rests");
    expect_quiet("eligible resting");
    instrument = 0;
  endtask

  // ---------------------------------------------------------------------------
  // CALL AUCTION
  // ---------------------------------------------------------------------------
  // The target instrument into call auction with fresh settings. Lane 0 session 1 and lane 1
  // session 3 trade under account 11, lane 1 session 2 under 22 and lane 0 session 5 under 55.
  function automatic void auction_setup(int target, instr_cfg_t cfg);
    instrument = target;
    model.write_shadow(target, cfg);
    admin(ADM_STATE, target, TS_HALTED, 0, 0, 0);
    admin(ADM_COMMIT, target, 0, 0, 0, 0);
    admin(ADM_STATE, target, TS_AUCTION, 0, 0, 0);
    skip_items();
  endfunction

  function automatic instr_cfg_t auction_config(int tick, int mrt_mode, stp_mode_e mode);
    instr_cfg_t cfg = instrument_config(tick, 10, 100, 200, 1000, 3000, mrt_mode);
    if (mrt_mode == MRT_OFF) cfg.dwell = 0;
    cfg.stp_mode = mode;
    return cfg;
  endfunction

  function automatic void expect_fill(int side, int lane, int session, longint unsigned coid,
                                      int price, int qty, int leaves, int filled, int match_id,
                                      string label);
    expect_rpt(RPT_FILL, 0, side, 0, lane, session, coid, price, qty, leaves, filled, match_id,
               label);
  endfunction

  function automatic void expect_uncross_end(int status, string label);
    expect_admin(ADM_STATE, status, instrument, label);
    if (status == CMT_OK) expect_md(MD_STATE, 0, TS_CONTINUOUS, 0, 0, 0, {label, ": state"});
    expect_quiet(label);
  endfunction

  function automatic void expect_reference(int price, string label);
    if (model.live[instrument].cfg.ref_price != price)
      fail($sformatf(
           "%s: reference price %0d, expected %0d",
           label,
           model.live[instrument].cfg.ref_price,
           price
           ));
  endfunction

  // DR-5: an ask of account 11 at 150, an ask of account 22 at 155, then a bid of account 11
  // at 160
  function automatic void dr5_orders(longint unsigned coid);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, coid, 150, 10);
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, coid + 1, 155, 10);
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, coid + 2, 160, 10);
    skip_items();
  endfunction

  // Cancel resting takes the earlier ask, and a second pass at 155 fills the bid against the
  // other account.
  function automatic void expect_dr5_resting(longint unsigned coid, int match_id, string label);
    expect_rpt(RPT_CANCELLED, RSN_STP, 1, 0, 0, 1, coid, 150, 10, 0, 0, 0, {label, ": earlier ask"
               });
    expect_fill(0, 1, 3, coid + 2, 155, 10, 0, 10, match_id, {label, ": bid in pass 2"});
    expect_fill(1, 1, 2, coid + 1, 155, 10, 0, 10, match_id, {label, ": other account"});
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, {label, ": ask 150 left"});
    expect_md(MD_TRADE, 0, 0, 155, 10, match_id, {label, ": trade"});
    expect_md(MD_LEVEL, 0, 0, 160, 0, 0, {label, ": bid 160 left"});
    expect_md(MD_LEVEL, 1, 0, 155, 0, 0, {label, ": ask 155 left"});
    expect_uncross_end(CMT_OK, label);
  endfunction

  task automatic auction_cases();
    feature_setup();
    model.write_lane_session(1, 3, 1, 11);

    // orders that could match are rejected, limit orders and replaces rest crossed
    auction_setup(5, auction_config(5, MRT_OFF, STP_OFF));
    order(0, MSG_NEW, ORD_IOC, 0, 1, 'hC1, 160, 10);
    expect_rpt(RPT_REJECT, RSN_STATE, 0, 1, 0, 1, 'hC1, 160, 10, 0, 0, 0, "IOC in auction");
    order(1, MSG_NEW, ORD_FOK, 1, 2, 'hC2, 150, 10);
    expect_rpt(RPT_REJECT, RSN_STATE, 1, 2, 1, 2, 'hC2, 150, 10, 0, 0, 0, "FOK in auction");
    order(0, MSG_NEW, ORD_MARKET, 0, 1, 'hC3, 0, 10);
    expect_rpt(RPT_REJECT, RSN_STATE, 0, 3, 0, 1, 'hC3, 0, 10, 0, 0, 0, "market in auction");
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'hC4, 160, 30);
    expect_rpt(RPT_ACK_NEW, 0, 0, 0, 0, 1, 'hC4, 160, 30, 30, 0, 0, "limit buy rests");
    expect_md(MD_LEVEL, 0, 0, 160, 30, 1, "bid 160");
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'hC5, 150, 20);
    expect_rpt(RPT_ACK_NEW, 0, 1, 0, 1, 2, 'hC5, 150, 20, 20, 0, 0, "crossing sell rests");
    expect_md(MD_LEVEL, 1, 0, 150, 20, 1, "ask 150");
    order(0, MSG_REPLACE, 0, 0, 1, 'hC4, 165, 30);
    expect_rpt(RPT_ACK_REPLACE, 0, 0, 0, 0, 1, 'hC4, 165, 30, 30, 0, 0, "replace rests");
    expect_md(MD_LEVEL, 0, 0, 160, 0, 0, "replace leaves 160");
    expect_md(MD_LEVEL, 0, 0, 165, 30, 1, "replace rests at 165");
    expect_quiet("auction orders");

    // volume 20 and imbalance 10 at every level, so 150 is nearest the reference of 100; the
    // replace entered last, so the bid reports first and gives the trade its side
    admin(ADM_STATE, 5, TS_CONTINUOUS, 0, 0, 0);
    expect_fill(0, 0, 1, 'hC4, 150, 20, 10, 20, 1, "uncross bid");
    expect_fill(1, 1, 2, 'hC5, 150, 20, 0, 20, 1, "uncross ask");
    expect_md(MD_TRADE, 0, 0, 150, 20, 1, "uncross trade");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "ask side runs out");
    expect_md(MD_LEVEL, 0, 0, 165, 10, 1, "bid level at the end");
    expect_uncross_end(CMT_OK, "first uncross");
    expect_reference(150, "first uncross");

    // rule 1 alone: volume 30 only at 160
    auction_setup(6, auction_config(5, MRT_OFF, STP_OFF));
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'hD1, 160, 30);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hD2, 150, 10);
    order(0, MSG_NEW, ORD_LIMIT, 1, 5, 'hD3, 160, 20);
    skip_items();
    admin(ADM_STATE, 6, TS_CONTINUOUS, 0, 0, 0);
    expect_fill(1, 0, 1, 'hD2, 160, 10, 0, 10, 2, "rule 1: D2");
    expect_fill(0, 1, 2, 'hD1, 160, 10, 20, 10, 2, "rule 1: D1");
    expect_fill(1, 0, 5, 'hD3, 160, 20, 0, 20, 3, "rule 1: D3");
    expect_fill(0, 1, 2, 'hD1, 160, 20, 0, 30, 3, "rule 1: D1 again");
    expect_md(MD_TRADE, 1, 0, 160, 10, 2, "rule 1: trade 2");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "rule 1: ask 150 left");
    expect_md(MD_TRADE, 1, 0, 160, 20, 3, "rule 1: trade 3");
    expect_md(MD_LEVEL, 0, 0, 160, 0, 0, "rule 1: bid 160 left");
    expect_md(MD_LEVEL, 1, 0, 160, 0, 0, "rule 1: ask 160 left");
    expect_uncross_end(CMT_OK, "rule 1");
    expect_reference(160, "rule 1");

    // rule 2 alone: volume 20 everywhere, imbalance 10, 0 and 10
    admin(ADM_STATE, 6, TS_AUCTION, 0, 0, 0);
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'hE1, 160, 20);
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'hE2, 150, 10);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hE3, 150, 20);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hE4, 160, 10);
    skip_items();
    admin(ADM_STATE, 6, TS_CONTINUOUS, 0, 0, 0);
    expect_fill(1, 0, 1, 'hE3, 155, 20, 0, 20, 4, "rule 2: E3");
    expect_fill(0, 1, 2, 'hE1, 155, 20, 0, 20, 4, "rule 2: E1");
    expect_md(MD_TRADE, 1, 0, 155, 20, 4, "rule 2: trade");
    expect_md(MD_LEVEL, 0, 0, 160, 0, 0, "rule 2: bid 160 left");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "rule 2: ask 150 left");
    expect_uncross_end(CMT_OK, "rule 2");
    expect_reference(155, "rule 2");

    // rule 3 alone: volume 10 and imbalance 10 everywhere, 155 is the reference
    admin(ADM_STATE, 6, TS_AUCTION, 0, 0, 0);
    order(1, MSG_CANCEL, 0, 0, 2, 'hE2, 0, 0);
    order(0, MSG_CANCEL, 0, 1, 1, 'hE4, 0, 0);
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'hF1, 160, 20);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'hF2, 150, 10);
    skip_items();
    admin(ADM_STATE, 6, TS_CONTINUOUS, 0, 0, 0);
    expect_fill(1, 0, 1, 'hF2, 155, 10, 0, 10, 5, "rule 3: F2");
    expect_fill(0, 1, 2, 'hF1, 155, 10, 10, 10, 5, "rule 3: F1");
    expect_md(MD_TRADE, 1, 0, 155, 10, 5, "rule 3: trade");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "rule 3: ask 150 left");
    expect_md(MD_LEVEL, 0, 0, 160, 10, 1, "rule 3: bid 160 at the end");
    expect_uncross_end(CMT_OK, "rule 3");

    // rule 4 alone: tick 2, 150 and 152 tie on the first three rules around a reference of 151
    begin
      instr_cfg_t cfg = auction_config(2, MRT_OFF, STP_OFF);
      cfg.ref_price = 151;
      auction_setup(7, cfg);
    end
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'h91, 152, 20);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h92, 150, 20);
    skip_items();
    admin(ADM_STATE, 7, TS_CONTINUOUS, 0, 0, 0);
    expect_fill(1, 0, 1, 'h92, 150, 20, 0, 20, 6, "rule 4: 92");
    expect_fill(0, 1, 2, 'h91, 150, 20, 0, 20, 6, "rule 4: 91");
    expect_md(MD_TRADE, 1, 0, 150, 20, 6, "rule 4: trade");
    expect_md(MD_LEVEL, 0, 0, 152, 0, 0, "rule 4: bid 152 left");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "rule 4: ask 150 left");
    expect_uncross_end(CMT_OK, "rule 4");
    expect_reference(150, "rule 4");

    // one side empty, then sides that do not cross: no fills and the reference stays
    admin(ADM_STATE, 7, TS_AUCTION, 0, 0, 0);
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'h93, 160, 20);
    skip_items();
    admin(ADM_STATE, 7, TS_CONTINUOUS, 0, 0, 0);
    expect_uncross_end(CMT_OK, "one side empty");
    admin(ADM_STATE, 7, TS_AUCTION, 0, 0, 0);
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h94, 162, 10);
    skip_items();
    admin(ADM_STATE, 7, TS_CONTINUOUS, 0, 0, 0);
    expect_uncross_end(CMT_OK, "no cross");
    expect_reference(150, "no fills");

    // DR-5 under cancel resting, where one pass leaves the book crossed
    auction_setup(8, auction_config(5, MRT_OFF, STP_RESTING));
    dr5_orders('hA1);
    admin(ADM_STATE, 8, TS_CONTINUOUS, 0, 0, 0);
    expect_dr5_resting('hA1, 7, "DR-5");
    expect_reference(155, "DR-5");

    // the same book under cancel both
    auction_setup(11, auction_config(5, MRT_OFF, STP_BOTH));
    dr5_orders('hA4);
    admin(ADM_STATE, 11, TS_CONTINUOUS, 0, 0, 0);
    expect_rpt(RPT_CANCELLED, RSN_STP, 1, 0, 0, 1, 'hA4, 150, 10, 0, 0, 0, "both: earlier");
    expect_rpt(RPT_CANCELLED, RSN_STP, 0, 0, 1, 3, 'hA6, 160, 10, 0, 0, 0, "both: later");
    expect_md(MD_LEVEL, 0, 0, 160, 0, 0, "both: bid 160 left");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "both: ask 150 left");
    expect_uncross_end(CMT_OK, "cancel both");
    expect_reference(100, "cancel both");

    // Every order young: neither can be cancelled, the bid is passed over and the pass
    // changes nothing. Once a message event is past the dwell, DR-5 goes as above.
    auction_setup(9, auction_config(5, MRT_REJECT, STP_RESTING));
    dr5_orders('hB1);
    admin(ADM_STATE, 9, TS_CONTINUOUS, 0, 0, 0);
    expect_uncross_end(CMT_BOOK_CROSSED, "young DR-5");
    if (model.live[9].state != TS_AUCTION) fail("BOOK_CROSSED changed the state");
    now_ts += 3000;
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'hB4, 100, 10);
    skip_items();
    admin(ADM_STATE, 9, TS_CONTINUOUS, 0, 0, 0);
    expect_dr5_resting('hB1, 8, "aged DR-5");

    // a passed-over bid keeps its place while the earlier ask fills young against the next bid
    auction_setup(10, auction_config(5, MRT_REJECT, STP_RESTING));
    order(1, MSG_NEW, ORD_LIMIT, 1, 3, 'h81, 150, 10);
    order(0, MSG_NEW, ORD_LIMIT, 0, 1, 'h82, 160, 10);
    order(1, MSG_NEW, ORD_LIMIT, 0, 2, 'h83, 160, 10);
    skip_items();
    admin(ADM_STATE, 10, TS_CONTINUOUS, 0, 0, 0);
    expect_fill(0, 1, 2, 'h83, 150, 10, 0, 10, 9, "passed over: next bid");
    expect_fill(1, 1, 3, 'h81, 150, 10, 0, 10, 9, "passed over: ask");
    expect_md(MD_TRADE, 0, 0, 150, 10, 9, "passed over: trade");
    expect_md(MD_LEVEL, 0, 0, 160, 10, 1, "passed over: bid 160 keeps one");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "passed over: ask 150 left");
    expect_uncross_end(CMT_OK, "passed over");

    // cancel aggressor with a young later order cancels the eligible earlier one instead
    auction_setup(12, auction_config(5, MRT_REJECT, STP_AGGRESSOR));
    order(0, MSG_NEW, ORD_LIMIT, 1, 1, 'h71, 150, 10);
    now_ts += 3000;
    order(1, MSG_NEW, ORD_LIMIT, 0, 3, 'h72, 160, 10);
    order(1, MSG_NEW, ORD_LIMIT, 1, 2, 'h73, 155, 10);
    skip_items();
    admin(ADM_STATE, 12, TS_CONTINUOUS, 0, 0, 0);
    expect_rpt(RPT_CANCELLED, RSN_STP, 1, 0, 0, 1, 'h71, 150, 10, 0, 0, 0, "aggressor: earlier");
    expect_fill(1, 1, 2, 'h73, 155, 10, 0, 10, 10, "aggressor: young ask fills");
    expect_fill(0, 1, 3, 'h72, 155, 10, 0, 10, 10, "aggressor: young bid fills");
    expect_md(MD_LEVEL, 1, 0, 150, 0, 0, "aggressor: ask 150");
    expect_md(MD_TRADE, 1, 0, 155, 10, 10, "aggressor: trade");
    expect_md(MD_LEVEL, 0, 0, 160, 0, 0, "aggressor: bid 160");
    expect_md(MD_LEVEL, 1, 0, 155, 0, 0, "aggressor: ask 155");
    expect_uncross_end(CMT_OK, "young aggressor");
    instrument = 0;
  endtask

  initial begin
    model = new();
    codec_cases();
    lane_cases();
    sequencing_cases();
    engine_cases();
    directory_cases();
    defer_cases();
    wheel_full_cases();
    time_end_cases();
    walk_cases();
    stp_cases();
    auction_cases();
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d model self-test errors", errors);
      $fatal(1, "model self-test failed");
    end
    $finish;
  end

endmodule
