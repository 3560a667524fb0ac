// Ingress lane checker: framing, CRC, field, session and timestamp checks.
module amp_lane_checker
  import amp_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  init_done,
    output logic                                  sweep_done,
    input  logic                                  s_tvalid,
    output logic                                  s_tready,
    input  logic           [IngressDataWidth-1:0] s_tdata,
    input  logic                                  s_tlast,
    input  ts_t                                   tod,
    input  logic           [       SkewWidth-1:0] skew_bound,
    input  session_write_t                        session_wr,
    output logic                                  msg_valid,
    input  logic                                  msg_ready,
    output lane_msg_t                             msg,
    output logic                                  lane_stall,
    output logic                                  rej_valid,
    input  logic                                  rej_ready,
    output lane_reject_t                          rej,
    output logic                                  accept_pulse,
    output logic                                  reject_pulse,
    output reason_e                               reject_reason
);

  localparam int unsigned BeatWidth = $clog2(MessageBeats + 1);
  localparam logic [BeatWidth-1:0] LastBeat = BeatWidth'(MessageBeats - 1);
  localparam logic [BeatWidth-1:0] TailBeat = BeatWidth'(MessageBeats);  // past the eighth beat
  localparam int unsigned HeadBeats = 4;  // beats 0 to 3 carry every used field
  localparam int unsigned HeadWidth = HeadBeats * IngressDataWidth;
  localparam int unsigned CrcBeatOffset = (MsgOffCrc % 8) * 8;
  localparam int unsigned MessageQueueDepth = 2;
  localparam int unsigned RejectQueueDepth = 4;
  localparam int unsigned MessageCountWidth = $clog2(MessageQueueDepth + 1);
  localparam int unsigned RejectCountWidth = $clog2(RejectQueueDepth + 1);
  localparam int unsigned CreditWidth = 4;

  // message fields carried from the frame-end stage to the decision
  typedef struct packed {
    logic [7:0]   msg_type;
    order_type_e  order_type;
    side_scope_e  side;
    instr_field_t instrument;
    logic [15:0]  session;
    ts_t          ts;
    coid_t        coid;
    price_t       price;
    qty_t         qty;
  } frame_fields_t;

  // INGRESS BEAT
  logic                 beat_accept;
  logic [BeatWidth-1:0] beat_index_q;  // place of the next beat in its frame

  assign beat_accept = s_tvalid && s_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (beat_accept) begin
      if (s_tlast) begin
        beat_index_q <= '0;
      end else if (beat_index_q != TailBeat) begin
        beat_index_q <= beat_index_q + 1'b1;
      end
    end
  end

  logic                        beat_valid_s1;
  logic                        beat_last_s1;
  logic [       BeatWidth-1:0] beat_index_s1;
  logic [IngressDataWidth-1:0] beat_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_last_s1  <= 1'b0;
      beat_index_s1 <= '0;
    end else begin
      beat_valid_s1 <= beat_accept;
      if (beat_accept) begin
        beat_last_s1  <= s_tlast;
        beat_index_s1 <= beat_index_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      beat_data_s1 <= s_tdata;
    end
  end

  // FRAME ASSEMBLY
  // The head, CRC and tail registers hold the whole frame for the one cycle
  // after its last beat, which is the frame-end stage s2.
  logic                                       beat_first_s1;
  logic                                       beat_in_frame_s1;
  logic [HeadBeats-1:0]                       head_write_s1;
  logic [HeadBeats-1:0][IngressDataWidth-1:0] frame_head_q;
  logic [         31:0]                       crc_seed_s1;
  logic [         31:0]                       crc_next_s1;
  logic [         31:0]                       frame_crc_q;
  logic [         31:0]                       frame_crc_stored_q;
  logic                                       tail_nonzero_s1;
  logic                                       frame_tail_nonzero_q;

  assign beat_first_s1    = beat_valid_s1 && (beat_index_s1 == '0);
  assign beat_in_frame_s1 = beat_valid_s1 && (beat_index_s1 <= LastBeat);

  always_comb begin
    for (int word = 0; word < HeadBeats; word++) begin
      head_write_s1[word] = beat_valid_s1 && (beat_index_s1 == BeatWidth'(word));
    end
  end

  always_ff @(posedge clk) begin
    for (int word = 0; word < HeadBeats; word++) begin
      if (head_write_s1[word]) begin
        frame_head_q[word] <= beat_data_s1;
      end else if (beat_first_s1) begin
        frame_head_q[word] <= '0;
      end
    end
  end

  // crc step
  assign crc_seed_s1 = beat_first_s1 ? '1 : frame_crc_q;

  amp_lane_crc u_crc (
      .crc_in(crc_seed_s1),
      .data(beat_data_s1),
      .half(beat_index_s1 == LastBeat),
      .crc_out(crc_next_s1)
  );

  always_ff @(posedge clk) begin
    if (beat_in_frame_s1) begin
      frame_crc_q <= crc_next_s1;
    end
    if (beat_valid_s1 && (beat_index_s1 == LastBeat)) begin
      frame_crc_stored_q <= beat_data_s1[CrcBeatOffset+:32];
    end
  end

  // reserved bytes 32 to 59
  always_comb begin
    tail_nonzero_s1 = 1'b0;
    if (beat_index_s1 >= BeatWidth'(HeadBeats) && beat_index_s1 < LastBeat) begin
      tail_nonzero_s1 = |beat_data_s1;
    end else if (beat_index_s1 == LastBeat) begin
      tail_nonzero_s1 = |beat_data_s1[CrcBeatOffset-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_first_s1) begin
      frame_tail_nonzero_q <= 1'b0;
    end else if (beat_in_frame_s1) begin
      frame_tail_nonzero_q <= frame_tail_nonzero_q || tail_nonzero_s1;
    end
  end

  // frame end
  logic                 end_s2;
  logic [BeatWidth-1:0] end_beats_s2;  // index of the last beat, TailBeat when overlong

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s2       <= 1'b0;
      end_beats_s2 <= '0;
    end else begin
      end_s2 <= beat_valid_s1 && beat_last_s1;
      if (beat_valid_s1 && beat_last_s1) begin
        end_beats_s2 <= beat_index_s1;
      end
    end
  end

  // TIME LIMIT
  // tod and the bound are registered before the 64-bit add, so the limit in
  // s2 is the tod of the cycle of the eighth beat. The sum keeps its carry.
  ts_t                  tod_q;
  logic [SkewWidth-1:0] skew_bound_q;
  logic [    TsWidth:0] ts_limit_q;

  always_ff @(posedge clk) begin
    tod_q        <= tod;
    skew_bound_q <= skew_bound;
    ts_limit_q   <= {1'b0, tod_q} + {{(TsWidth + 1 - SkewWidth) {1'b0}}, skew_bound_q};
  end

  // FIELD CHECKS
  logic  [HeadWidth-1:0] head_s2;
  logic  [          7:0] type_s2;
  logic  [          7:0] order_type_s2;
  logic  [          7:0] side_s2;
  logic  [          7:0] instrument_s2;
  logic  [         15:0] session_s2;
  logic  [         15:0] spare_s2;
  ts_t                   ts_s2;
  coid_t                 coid_s2;
  logic  [         31:0] price_s2;
  logic  [         31:0] qty_s2;

  assign head_s2       = frame_head_q;
  assign type_s2       = head_s2[MsgOffType*8+:8];
  assign order_type_s2 = head_s2[MsgOffOrderType*8+:8];
  assign side_s2       = head_s2[MsgOffSide*8+:8];
  assign instrument_s2 = head_s2[MsgOffInstrument*8+:8];
  assign session_s2    = head_s2[MsgOffSession*8+:16];
  assign spare_s2      = head_s2[(MsgOffSession+2)*8+:16];
  assign ts_s2         = head_s2[MsgOffTimestamp*8+:TsWidth];
  assign coid_s2       = head_s2[MsgOffCoid*8+:CoidWidth];
  assign price_s2      = head_s2[MsgOffPrice*8+:32];
  assign qty_s2        = head_s2[MsgOffQuantity*8+:32];

  logic is_new_s2;
  logic is_cancel_s2;
  logic is_replace_s2;
  logic is_mass_cancel_s2;
  logic is_heartbeat_s2;
  logic type_bad_s2;
  logic crc_bad_s2;
  logic reserved_bad_s2;
  logic field_bad_s2;
  logic order_type_zero_s2;
  logic side_zero_s2;
  logic instrument_zero_s2;
  logic session_zero_s2;
  logic coid_zero_s2;
  logic price_zero_s2;
  logic qty_zero_s2;
  logic order_type_bad_s2;
  logic side_pair_bad_s2;
  logic side_scope_bad_s2;
  logic instrument_bad_s2;
  logic instrument_scope_bad_s2;
  logic session_bad_s2;

  assign is_new_s2 = type_s2 == MSG_NEW;
  assign is_cancel_s2 = type_s2 == MSG_CANCEL;
  assign is_replace_s2 = type_s2 == MSG_REPLACE;
  assign is_mass_cancel_s2 = type_s2 == MSG_MASS_CANCEL;
  assign is_heartbeat_s2 = type_s2 == MSG_HEARTBEAT;
  assign type_bad_s2       = !(is_new_s2 || is_cancel_s2 || is_replace_s2 ||
                               is_mass_cancel_s2 || is_heartbeat_s2);

  assign crc_bad_s2 = ~frame_crc_q != frame_crc_stored_q;

  // reserved fields by type
  assign order_type_zero_s2 = order_type_s2 == '0;
  assign side_zero_s2 = side_s2 == '0;
  assign instrument_zero_s2 = instrument_s2 == '0;
  assign session_zero_s2 = session_s2 == '0;
  assign coid_zero_s2 = coid_s2 == '0;
  assign price_zero_s2 = price_s2 == '0;
  assign qty_zero_s2 = qty_s2 == '0;

  always_comb begin
    reserved_bad_s2 = (spare_s2 != '0) || frame_tail_nonzero_q;
    if (is_cancel_s2) begin
      reserved_bad_s2 = reserved_bad_s2 || !order_type_zero_s2 || !price_zero_s2 || !qty_zero_s2;
    end
    if (is_replace_s2) begin
      reserved_bad_s2 = reserved_bad_s2 || !order_type_zero_s2;
    end
    if (is_mass_cancel_s2) begin
      reserved_bad_s2 = reserved_bad_s2 || !order_type_zero_s2 || !coid_zero_s2 ||
          !price_zero_s2 || !qty_zero_s2;
    end
    if (is_heartbeat_s2) begin
      reserved_bad_s2 = reserved_bad_s2 || !order_type_zero_s2 || !side_zero_s2 ||
          !instrument_zero_s2 || !session_zero_s2 || !coid_zero_s2 || !price_zero_s2 ||
          !qty_zero_s2;
    end
  end

  // field ranges by type
  assign order_type_bad_s2       = order_type_s2 > 8'(ORD_MARKET);
  assign side_pair_bad_s2        = side_s2 > 8'(SIDE_SELL);
  assign side_scope_bad_s2       = side_s2 > 8'(SIDE_BOTH);
  assign instrument_bad_s2       = instrument_s2 >= 8'(NumInstruments);
  assign instrument_scope_bad_s2 = instrument_bad_s2 && (instrument_s2 != InstrAll);
  assign session_bad_s2          = session_s2 >= 16'(SessionsPerLane);

  always_comb begin
    field_bad_s2 = 1'b0;
    if (is_new_s2) begin
      field_bad_s2 = order_type_bad_s2 || side_pair_bad_s2 || instrument_bad_s2 || session_bad_s2;
    end
    if (is_cancel_s2 || is_replace_s2) begin
      field_bad_s2 = side_pair_bad_s2 || instrument_bad_s2 || session_bad_s2;
    end
    if (is_mass_cancel_s2) begin
      field_bad_s2 = side_scope_bad_s2 || instrument_scope_bad_s2 || session_bad_s2;
    end
  end

  // framing and content reason
  reason_e early_reason_s2;

  always_comb begin
    if (end_beats_s2 < LastBeat) begin
      early_reason_s2 = RSN_TRUNCATED;
    end else if (end_beats_s2 == TailBeat) begin
      early_reason_s2 = RSN_OVERLONG;
    end else if (crc_bad_s2) begin
      early_reason_s2 = RSN_CRC;
    end else if (type_bad_s2) begin
      early_reason_s2 = RSN_TYPE;
    end else if (reserved_bad_s2) begin
      early_reason_s2 = RSN_RESERVED;
    end else if (field_bad_s2) begin
      early_reason_s2 = RSN_FIELD;
    end else begin
      early_reason_s2 = RSN_NONE;
    end
  end

  // TIMESTAMP COMPARES
  // The previous accepted message updates last_ts_q in its s3. Complete
  // frames are at least eight cycles apart, so it always lands before the
  // next complete frame reaches s2 and no bypass is needed.
  ts_t  last_ts_q;
  logic regression_s2;
  logic future_s2;

  assign regression_s2 = ts_s2 <= last_ts_q;
  assign future_s2     = {1'b0, ts_s2} > ts_limit_q;

  // SESSION LOOKUP
  logic     complete_s2;
  logic     session_enable_s3;
  account_t session_account_s3;

  assign complete_s2 = end_s2 && (end_beats_s2 == LastBeat);

  amp_lane_session_table #(
      .Lane(Lane)
  ) u_session_table (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .session_wr(session_wr),
      .lookup_en(complete_s2),
      .lookup_session(session_s2[LaneSessionWidth-1:0]),
      .lookup_enable(session_enable_s3),
      .lookup_account(session_account_s3)
  );

  // DECISION
  logic          end_s3;
  logic          complete_s3;
  reason_e       early_reason_s3;
  logic          regression_s3;
  logic          future_s3;
  logic          is_heartbeat_s3;
  frame_fields_t fields_s2;
  frame_fields_t fields_s3;

  assign fields_s2 = '{
          msg_type: type_s2,
          order_type: order_type_e'(order_type_s2[1:0]),
          side: side_scope_e'(side_s2[1:0]),
          instrument: instrument_s2,
          session: session_s2,
          ts: ts_s2,
          coid: coid_s2,
          price: price_s2,
          qty: qty_s2
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s3      <= 1'b0;
      complete_s3 <= 1'b0;
    end else begin
      end_s3      <= end_s2;
      complete_s3 <= complete_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (end_s2) begin
      early_reason_s3 <= early_reason_s2;
      regression_s3   <= regression_s2;
      future_s3       <= future_s2;
      is_heartbeat_s3 <= is_heartbeat_s2;
      fields_s3       <= fields_s2;
    end
  end

  reason_e reason_s3;
  logic    accept_s3;
  logic    reject_s3;

  always_comb begin
    if (early_reason_s3 != RSN_NONE) begin
      reason_s3 = early_reason_s3;
    end else if (!is_heartbeat_s3 && !session_enable_s3) begin
      reason_s3 = RSN_SESSION;
    end else if (regression_s3) begin
      reason_s3 = RSN_TS_REGRESSION;
    end else if (future_s3) begin
      reason_s3 = RSN_TS_FUTURE;
    end else begin
      reason_s3 = RSN_NONE;
    end
  end

  assign accept_s3 = end_s3 && (reason_s3 == RSN_NONE);
  assign reject_s3 = end_s3 && (reason_s3 != RSN_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ts_q <= '0;
    end else if (accept_s3) begin
      last_ts_q <= fields_s3.ts;
    end
  end

  // OUTPUT RECORDS
  lane_msg_t    msg_s3;
  lane_reject_t rej_s3;

  always_comb begin
    msg_s3            = '0;
    msg_s3.kind       = msg_type_e'(fields_s3.msg_type);
    msg_s3.order_type = fields_s3.order_type;
    msg_s3.side       = fields_s3.side;
    msg_s3.instrument = fields_s3.instrument;
    msg_s3.session    = fields_s3.session[SessionWidth-1:0];
    msg_s3.account    = is_heartbeat_s3 ? '0 : session_account_s3;
    msg_s3.ts         = fields_s3.ts;
    msg_s3.coid       = fields_s3.coid;
    msg_s3.price      = fields_s3.price;
    msg_s3.qty        = fields_s3.qty;
  end

  always_comb begin
    rej_s3            = '0;
    rej_s3.reason     = reason_s3;
    rej_s3.lane       = lane_t'(Lane);
    rej_s3.msg_type   = fields_s3.msg_type;
    rej_s3.session    = fields_s3.session;
    rej_s3.instrument = fields_s3.instrument;
    rej_s3.ts         = fields_s3.ts;
    rej_s3.coid       = fields_s3.coid;
  end

  // QUEUES
  logic                         msg_in_ready;
  logic                         rej_in_ready;
  logic [MessageCountWidth-1:0] msg_count;
  logic [ RejectCountWidth-1:0] rej_count;
  logic                         queue_ready_unused;

  // The ready credits below keep both queues from filling.
  assign queue_ready_unused = msg_in_ready && rej_in_ready;

  amp_fifo #(
      .Width($bits(lane_msg_t)),
      .Depth(MessageQueueDepth)
  ) u_message_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept_s3),
      .in_ready(msg_in_ready),
      .in_data(msg_s3),
      .out_valid(msg_valid),
      .out_ready(msg_ready),
      .out_data(msg),
      .count(msg_count)
  );

  amp_fifo #(
      .Width($bits(lane_reject_t)),
      .Depth(RejectQueueDepth)
  ) u_reject_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(reject_s3),
      .in_ready(rej_in_ready),
      .in_data(rej_s3),
      .out_valid(rej_valid),
      .out_ready(rej_ready),
      .out_data(rej),
      .count(rej_count)
  );

  // COUNTER PULSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_pulse  <= 1'b0;
      reject_pulse  <= 1'b0;
      reject_reason <= RSN_NONE;
    end else begin
      accept_pulse  <= accept_s3;
      reject_pulse  <= reject_s3;
      reject_reason <= reject_s3 ? reason_s3 : RSN_NONE;
    end
  end

  // INGRESS READY
  // Every beat may close a frame, and every frame in s1 to s3 will push one
  // record, so a beat is taken only while the reject queue has room for all
  // of them with no pop. Only an eighth beat can close an accepted message,
  // and the one before it landed at least four cycles earlier, so the
  // message queue count alone decides that beat.
  logic                   frame_end_s1;
  logic [CreditWidth-1:0] frames_in_flight;
  logic                   reject_room;
  logic                   message_room;

  assign frame_end_s1 = beat_valid_s1 && beat_last_s1;
  assign frames_in_flight = CreditWidth'(frame_end_s1) + CreditWidth'(end_s2) +
      CreditWidth'(end_s3);
  assign reject_room = CreditWidth'(rej_count) + frames_in_flight < CreditWidth'(RejectQueueDepth);
  assign message_room = (beat_index_q != LastBeat) ||
      (msg_count < MessageCountWidth'(MessageQueueDepth));

  assign s_tready = init_done && sweep_done && reject_room && message_room;
  assign lane_stall = init_done && !s_tready;

endmodule
