`timescale 1ns / 1ps
// Lane checker testbench: two lanes checked against a model of the lane rules.
module amp_lane_checker_tb;
  import amp_pkg::*;

  localparam int unsigned Lanes = 2;
  localparam int unsigned Latency = 4;  // last beat to counter pulse and first msg_valid
  localparam int unsigned RejectQueueDepth = 4;
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned FrameWidth = MessageBytes * 8;
  localparam int unsigned PayloadBytes = MsgOffCrc;
  localparam int unsigned CrcVectors = 200;
  localparam reason_e DontCare = RSN_LATE;  // never a lane reason, so any outcome is taken
  localparam ts_t TimeStart = 64'd1_000_000_000_000;

  typedef logic [FrameWidth-1:0] frame_t;

  typedef struct {
    logic [IngressDataWidth-1:0] data;
    logic                        last;
    int unsigned                 idle;
  } beat_t;

  typedef struct {
    bit              accept;
    reason_e         reason;
    longint unsigned cycle;
  } outcome_t;

  typedef struct packed {
    logic     enable;
    account_t account;
  } entry_t;

  typedef struct {
    session_write_t write;
    int unsigned    idle;
  } write_item_t;

  // DUT
  logic                                  clk;
  logic                                  rst_n;
  logic                                  init_done;
  logic           [           Lanes-1:0] sweep_done;
  logic           [           Lanes-1:0] s_tvalid;
  logic           [           Lanes-1:0] s_tready;
  logic           [IngressDataWidth-1:0] s_tdata      [Lanes];
  logic           [           Lanes-1:0] s_tlast;
  ts_t                                   tod;
  logic           [       SkewWidth-1:0] skew_bound;
  session_write_t                        session_wr;
  logic           [           Lanes-1:0] msg_valid;
  logic           [           Lanes-1:0] msg_ready;
  lane_msg_t                             msg          [Lanes];
  logic           [           Lanes-1:0] lane_stall;
  logic           [           Lanes-1:0] rej_valid;
  logic           [           Lanes-1:0] rej_ready;
  lane_reject_t                          rej          [Lanes];
  logic           [           Lanes-1:0] accept_pulse;
  logic           [           Lanes-1:0] reject_pulse;
  reason_e                               reject_reason[Lanes];

  assign init_done = &sweep_done;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    amp_lane_checker #(
        .Lane(lane)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .init_done(init_done),
        .sweep_done(sweep_done[lane]),
        .s_tvalid(s_tvalid[lane]),
        .s_tready(s_tready[lane]),
        .s_tdata(s_tdata[lane]),
        .s_tlast(s_tlast[lane]),
        .tod(tod),
        .skew_bound(skew_bound),
        .session_wr(session_wr),
        .msg_valid(msg_valid[lane]),
        .msg_ready(msg_ready[lane]),
        .msg(msg[lane]),
        .lane_stall(lane_stall[lane]),
        .rej_valid(rej_valid[lane]),
        .rej_ready(rej_ready[lane]),
        .rej(rej[lane]),
        .accept_pulse(accept_pulse[lane]),
        .reject_pulse(reject_pulse[lane]),
        .reject_reason(reject_reason[lane])
    );
  end

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  // TESTBENCH STATE
  longint unsigned cycle;
  int unsigned errors;

  beat_t tx_queue[Lanes][$];
  write_item_t write_queue[$];
  frame_t rx_frame[Lanes];
  int unsigned rx_beats[Lanes];
  entry_t session_model[Lanes][SessionsPerLane];
  ts_t last_ts_model[Lanes];
  lane_msg_t expect_msg[Lanes][$];
  longint unsigned expect_msg_cycle[Lanes][$];
  lane_reject_t expect_rej[Lanes][$];
  outcome_t expect_outcome[Lanes][$];
  reason_e intent[Lanes][$];

  // knobs set by the tests
  int unsigned msg_ready_percent[Lanes];
  int unsigned rej_ready_percent[Lanes];
  bit tod_running;
  ts_t tod_load;
  bit tod_load_valid;
  logic [31:0] skew_load;
  bit measure;
  bit exact_latency;

  // armed session write, presented a set number of cycles after beat 0 of a lane
  bit armed;
  bit armed_counting;
  int unsigned armed_lane;
  int unsigned armed_delay;
  session_write_t armed_write;
  bit armed_tod;  // load armed_tod_value instead of writing a session
  ts_t armed_tod_value;

  // statistics
  longint unsigned bubbles[Lanes];
  longint unsigned stalls[Lanes];
  longint unsigned beats_taken[Lanes];
  longint unsigned accepted[Lanes];
  longint unsigned rejected[Lanes];
  longint unsigned reason_seen[int'(RSN_TS_FUTURE)+1];
  longint unsigned first_transfer_cycle;
  longint unsigned init_cycle;
  bit init_seen;
  bit first_transfer_seen;

  // The first mismatch ends the run, the same way in every simulator.
  function automatic void fail(string text);
    errors++;
    $display("cycle %0d: %s", cycle, text);
    $display("TEST FAILED: %s", text);
    $fatal(1, "lane checker test failed");
  endfunction

  // MODEL OF THE LANE RULES
  function automatic logic [31:0] crc32(frame_t frame, int unsigned bytes);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int unsigned index = 0; index < bytes; index++) begin
      crc ^= {24'd0, frame[index*8+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [7:0] byte_of(frame_t frame, int unsigned index);
    return frame[index*8+:8];
  endfunction

  // bytes a type uses besides its type byte
  function automatic bit byte_used(int unsigned kind, int unsigned index);
    bit scope;
    bit coid;
    bit amounts;
    if (index >= MsgOffTimestamp && index < MsgOffTimestamp + 8) return 1'b1;
    scope   = (index >= MsgOffSide && index < MsgOffSession + 2);
    coid    = (index >= MsgOffCoid && index < MsgOffCoid + 8);
    amounts = (index >= MsgOffPrice && index < MsgOffQuantity + 4);
    case (kind)
      1: return scope || coid || amounts || index == MsgOffOrderType;
      2: return scope || coid;
      3: return scope || coid || amounts;
      4: return scope;
      default: return 1'b0;
    endcase
  endfunction

  function automatic reason_e model_reason(int unsigned lane, frame_t frame, int unsigned beats,
                                           ts_t now, logic [31:0] skew);
    int unsigned kind;
    int unsigned order_type;
    int unsigned side;
    int unsigned instrument;
    int unsigned session;
    ts_t ts;
    logic [64:0] limit;
    if (beats < MessageBeats) return RSN_TRUNCATED;
    if (beats > MessageBeats) return RSN_OVERLONG;
    if (crc32(frame, PayloadBytes) != frame[MsgOffCrc*8+:32]) return RSN_CRC;
    kind = 32'(byte_of(frame, MsgOffType));
    if (kind < 1 || kind > 5) return RSN_TYPE;
    for (int unsigned index = 1; index < PayloadBytes; index++) begin
      if (!byte_used(kind, index) && byte_of(frame, index) != 0) return RSN_RESERVED;
    end
    order_type = 32'(byte_of(frame, MsgOffOrderType));
    side = 32'(byte_of(frame, MsgOffSide));
    instrument = 32'(byte_of(frame, MsgOffInstrument));
    session = 32'(frame[MsgOffSession*8+:16]);
    case (kind)
      1:
      if (order_type > 3 || side > 1 || instrument >= NumInstruments || session >= SessionsPerLane)
        return RSN_FIELD;
      2, 3:
      if (side > 1 || instrument >= NumInstruments || session >= SessionsPerLane) return RSN_FIELD;
      4:
      if (side > 2 || (instrument >= NumInstruments && instrument != 255) ||
             session >= SessionsPerLane)
        return RSN_FIELD;
      default: ;
    endcase
    if (kind != 5 && !session_model[lane][session].enable) return RSN_SESSION;
    ts = frame[MsgOffTimestamp*8+:64];
    if (ts <= last_ts_model[lane]) return RSN_TS_REGRESSION;
    limit = {1'b0, now} + {33'd0, skew};
    if ({1'b0, ts} > limit) return RSN_TS_FUTURE;
    return RSN_NONE;
  endfunction

  function automatic void model_frame(int unsigned lane, ts_t now, logic [31:0] skew);
    frame_t       frame;
    reason_e      reason;
    lane_msg_t    message;
    lane_reject_t record;
    reason_e      meant;
    int unsigned  session;
    frame  = rx_frame[lane];
    reason = model_reason(lane, frame, rx_beats[lane], now, skew);
    if (intent[lane].size() > 0) begin
      meant = intent[lane].pop_front();
      if (meant != DontCare && meant != reason) begin
        fail($sformatf(
             "lane %0d: model gives reason %0d where the test means %0d", lane, reason, meant));
      end
    end
    expect_outcome[lane].push_back('{reason == RSN_NONE, reason, cycle + 64'(Latency)});
    session = 32'(frame[MsgOffSession*8+:16]);
    if (reason == RSN_NONE) begin
      message = '0;
      message.kind = msg_type_e'(byte_of(frame, MsgOffType));
      message.order_type = order_type_e'(byte_of(frame, MsgOffOrderType));
      message.side = side_scope_e'(byte_of(frame, MsgOffSide));
      message.instrument = byte_of(frame, MsgOffInstrument);
      message.session = session_t'(session);
      message.account = (message.kind == MSG_HEARTBEAT) ? '0 : session_model[lane][session].account;
      message.ts = frame[MsgOffTimestamp*8+:64];
      message.coid = frame[MsgOffCoid*8+:64];
      message.price = frame[MsgOffPrice*8+:32];
      message.qty = frame[MsgOffQuantity*8+:32];
      expect_msg[lane].push_back(message);
      expect_msg_cycle[lane].push_back(cycle + 64'(Latency));
      last_ts_model[lane] = message.ts;
      accepted[lane]++;
    end else begin
      record            = '0;
      record.reason     = reason;
      record.lane       = lane_t'(lane);
      record.msg_type   = byte_of(frame, MsgOffType);
      record.session    = frame[MsgOffSession*8+:16];
      record.instrument = byte_of(frame, MsgOffInstrument);
      record.ts         = frame[MsgOffTimestamp*8+:64];
      record.coid       = frame[MsgOffCoid*8+:64];
      expect_rej[lane].push_back(record);
      rejected[lane]++;
      reason_seen[int'(reason)]++;
    end
  endfunction

  function automatic void model_reset();
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int session = 0; session < SessionsPerLane; session++) begin
        session_model[lane][session] = '0;
      end
      last_ts_model[lane] = '0;
      rx_frame[lane] = '0;
      rx_beats[lane] = 0;
      tx_queue[lane].delete();
      expect_msg[lane].delete();
      expect_msg_cycle[lane].delete();
      expect_rej[lane].delete();
      expect_outcome[lane].delete();
      intent[lane].delete();
    end
    write_queue.delete();
    armed = 1'b0;
    armed_counting = 1'b0;
  endfunction

  // CHECKS AND DRIVERS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      fail("watchdog");
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_tvalid   <= '0;
      session_wr <= '0;
      init_seen  <= 1'b0;
      model_reset();
    end else begin
      check_cycle();
      drive_cycle();
    end
  end

  // s_tready must be low through reset. The check runs off the grid on which
  // the tests move rst_n, so it never races the reset edge.
  always @(negedge clk) begin
    #0.07;
    if (!rst_n && s_tready != '0) begin
      fail("s_tready high in reset");
    end
  end

  task automatic check_cycle();
    if (init_done && !init_seen) begin
      init_cycle = cycle;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!init_done && s_tready[lane]) fail($sformatf("lane %0d ready before init_done", lane));
      if (lane_stall[lane] != (init_done && !s_tready[lane])) begin
        fail($sformatf("lane %0d lane_stall does not follow s_tready", lane));
      end
      if (measure && s_tvalid[lane] && !s_tready[lane]) bubbles[lane]++;
      if (init_done && !s_tready[lane]) stalls[lane]++;

      // accepted messages
      if (msg_valid[lane] && msg_ready[lane]) begin
        if (expect_msg[lane].size() == 0) begin
          fail($sformatf("lane %0d unexpected message", lane));
        end else begin
          lane_msg_t       wanted;
          longint unsigned due;
          wanted = expect_msg[lane].pop_front();
          due    = expect_msg_cycle[lane].pop_front();
          if (msg[lane] !== wanted) begin
            fail($sformatf("lane %0d message %h, expected %h", lane, msg[lane], wanted));
          end
          if (cycle < due || (exact_latency && cycle != due)) begin
            fail($sformatf("lane %0d message at cycle %0d, due %0d", lane, cycle, due));
          end
        end
      end

      // reject records
      if (rej_valid[lane] && rej_ready[lane]) begin
        if (expect_rej[lane].size() == 0) begin
          fail($sformatf("lane %0d unexpected reject %h", lane, rej[lane]));
        end else begin
          lane_reject_t wanted;
          wanted = expect_rej[lane].pop_front();
          if (rej[lane] !== wanted) begin
            fail($sformatf("lane %0d reject %h, expected %h", lane, rej[lane], wanted));
          end
        end
      end

      // counter pulses at a fixed distance from the last beat
      if (expect_outcome[lane].size() > 0 && expect_outcome[lane][0].cycle == cycle) begin
        outcome_t wanted;
        wanted = expect_outcome[lane].pop_front();
        if (accept_pulse[lane] !== wanted.accept || reject_pulse[lane] !== !wanted.accept ||
            reject_reason[lane] !== (wanted.accept ? RSN_NONE : wanted.reason)) begin
          fail($sformatf(
               "lane %0d pulses %b%b reason %0d, expected accept %b reason %0d",
               lane,
               accept_pulse[lane],
               reject_pulse[lane],
               reject_reason[lane],
               wanted.accept,
               wanted.reason
               ));
        end
      end else if (accept_pulse[lane] || reject_pulse[lane]) begin
        fail($sformatf("lane %0d unexpected counter pulse", lane));
      end

      // ingress beats
      if (s_tvalid[lane] && s_tready[lane]) begin
        if (!first_transfer_seen) begin
          first_transfer_seen  = 1'b1;
          first_transfer_cycle = cycle;
        end
        beats_taken[lane]++;
        if (armed && !armed_counting && lane == armed_lane && rx_beats[lane] == 0) begin
          armed_counting = 1'b1;
        end
        if (rx_beats[lane] < MessageBeats) begin
          rx_frame[lane][rx_beats[lane]*IngressDataWidth+:IngressDataWidth] = s_tdata[lane];
        end
        rx_beats[lane]++;
        if (s_tlast[lane]) begin
          model_frame(lane, tod, skew_bound);
          rx_frame[lane] = '0;
          rx_beats[lane] = 0;
        end
        void'(tx_queue[lane].pop_front());
      end
    end

    // a write presented with the eighth beat is applied after the frame
    if (session_wr.valid) begin
      session_model[int'(session_wr.lane)][int'(session_wr.session)] = '{
          session_wr.enable,
          session_wr.account
      };
    end
    if (init_done) init_seen <= 1'b1;
  endtask

  task automatic drive_cycle();
    session_write_t next_write;
    bit             fire;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!(s_tvalid[lane] && !s_tready[lane])) begin
        if (tx_queue[lane].size() == 0) begin
          s_tvalid[lane] <= 1'b0;
        end else if (tx_queue[lane][0].idle > 0) begin
          tx_queue[lane][0].idle--;
          s_tvalid[lane] <= 1'b0;
        end else begin
          s_tvalid[lane] <= 1'b1;
          s_tdata[lane]  <= tx_queue[lane][0].data;
          s_tlast[lane]  <= tx_queue[lane][0].last;
        end
      end
      msg_ready[lane] <= ($urandom_range(99, 0) < msg_ready_percent[lane]);
      rej_ready[lane] <= ($urandom_range(99, 0) < rej_ready_percent[lane]);
    end

    next_write = '0;
    fire = 1'b0;
    if (armed_counting) begin
      if (armed_delay == 0) begin
        fire = 1'b1;
        if (!armed_tod) next_write = armed_write;
        armed          = 1'b0;
        armed_counting = 1'b0;
      end else begin
        armed_delay--;
      end
    end else if (write_queue.size() > 0 && init_done) begin
      if (write_queue[0].idle > 0) begin
        write_queue[0].idle--;
      end else begin
        next_write = write_queue.pop_front().write;
      end
    end
    session_wr <= next_write;

    if (fire && armed_tod) begin
      tod <= armed_tod_value;
    end else if (tod_load_valid) begin
      tod <= tod_load;
      tod_load_valid = 1'b0;
    end else if (tod_running) begin
      tod <= tod + ((cycle % 2 == 0) ? 64'd2 : 64'd3);
    end
    skew_bound <= skew_load;
  endtask

  // FRAMES
  function automatic frame_t seal(frame_t frame);
    frame_t sealed;
    sealed = frame;
    sealed[MsgOffCrc*8+:32] = crc32(frame, PayloadBytes);
    return sealed;
  endfunction

  function automatic frame_t make_frame(msg_type_e kind, int unsigned order_type, int unsigned side,
                                        int unsigned instrument, int unsigned session, ts_t ts,
                                        coid_t coid, logic [31:0] price, logic [31:0] qty);
    frame_t frame;
    frame = '0;
    frame[MsgOffType*8+:8] = kind;
    frame[MsgOffTimestamp*8+:64] = ts;
    if (kind != MSG_HEARTBEAT) begin
      frame[MsgOffSide*8+:8] = 8'(side);
      frame[MsgOffInstrument*8+:8] = 8'(instrument);
      frame[MsgOffSession*8+:16] = 16'(session);
    end
    if (kind == MSG_NEW) frame[MsgOffOrderType*8+:8] = 8'(order_type);
    if (kind == MSG_NEW || kind == MSG_CANCEL || kind == MSG_REPLACE) begin
      frame[MsgOffCoid*8+:64] = coid;
    end
    if (kind == MSG_NEW || kind == MSG_REPLACE) begin
      frame[MsgOffPrice*8+:32] = price;
      frame[MsgOffQuantity*8+:32] = qty;
    end
    return seal(frame);
  endfunction

  function automatic frame_t random_message(msg_type_e kind, int unsigned session, ts_t ts);
    int unsigned side;
    int unsigned instrument;
    side = (kind == MSG_MASS_CANCEL) ? $urandom_range(2, 0) : $urandom_range(1, 0);
    instrument = $urandom_range(NumInstruments - 1, 0);
    if (kind == MSG_MASS_CANCEL && $urandom_range(3, 0) == 0) instrument = 255;
    return make_frame(
        kind,
        $urandom_range(
            3, 0
        ),
        side,
        instrument,
        session,
        ts,
        {
          $urandom, $urandom
        },
        $urandom,
        $urandom
    );
  endfunction

  function automatic msg_type_e random_kind();
    return msg_type_e'($urandom_range(5, 1));
  endfunction

  // Queues a frame of the given number of beats. Beats past the eighth carry
  // random data, and a frame cut short keeps its first beats.
  task automatic send(int unsigned lane, frame_t frame, int unsigned beats = MessageBeats,
                      reason_e meant = DontCare, int unsigned idle = 0);
    for (int unsigned index = 0; index < beats; index++) begin
      beat_t beat;
      beat.data = (index < MessageBeats) ? frame[index*IngressDataWidth+:IngressDataWidth] :
          {$urandom, $urandom};
      beat.last = (index == beats - 1);
      beat.idle = (index == 0) ? idle : 0;
      tx_queue[lane].push_back(beat);
    end
    intent[lane].push_back(meant);
  endtask

  task automatic write_session(int unsigned lane, int unsigned session, bit enable,
                               account_t account, int unsigned idle = 0);
    write_item_t item;
    item.write.valid   = 1'b1;
    item.write.lane    = lane_t'(lane);
    item.write.session = session_t'(session);
    item.write.enable  = enable;
    item.write.account = account;
    item.idle          = idle;
    write_queue.push_back(item);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_writes();
    while (write_queue.size() > 0 || armed) @(posedge clk);
    wait_cycles(4);
  endtask

  function automatic bit lanes_idle();
    for (int lane = 0; lane < Lanes; lane++) begin
      if (tx_queue[lane].size() > 0 || expect_msg[lane].size() > 0 ||
          expect_rej[lane].size() > 0 || expect_outcome[lane].size() > 0 ||
          rx_beats[lane] != 0 || s_tvalid[lane]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Waits for every queued frame to be checked and every output to drain.
  task automatic drain(int unsigned limit = 200_000);
    int unsigned waited;
    waited = 0;
    while (!lanes_idle()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("outputs did not drain");
      end
    end
    wait_cycles(8);
  endtask

  task automatic start_reset(int unsigned cycles = 4);
    rst_n = 1'b0;
    wait_cycles(cycles);
    #0.3 rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic set_ready(int unsigned percent);
    for (int lane = 0; lane < Lanes; lane++) begin
      msg_ready_percent[lane] = percent;
      rej_ready_percent[lane] = percent;
    end
  endtask

  task automatic enable_sessions(int unsigned count);
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int unsigned session = 0; session < count; session++) begin
        write_session(lane, session, 1'b1, account_t'(16'h1000 * lane + session * 3 + 1));
      end
    end
    wait_writes();
  endtask

  // gateway timestamps, below tod so that nothing is early
  ts_t ts_next[Lanes];

  function automatic ts_t next_ts(int unsigned lane);
    ts_next[lane] += ts_t'($urandom_range(16, 1));
    return ts_next[lane];
  endfunction

  // TESTS
  task automatic test_basic();
    enable_sessions(4);
    for (int round = 0; round < 4; round++) begin
      for (int kind = 1; kind <= 5; kind++) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          send(lane, random_message(msg_type_e'(kind), round, next_ts(lane)), MessageBeats,
               RSN_NONE);
        end
      end
    end
    drain();
  endtask

  task automatic test_reasons();
    frame_t frame;
    enable_sessions(2);
    send(0, random_message(MSG_NEW, 0, next_ts(0)), 3, RSN_TRUNCATED);
    send(0, random_message(MSG_NEW, 0, next_ts(0)), 11, RSN_OVERLONG);
    frame = random_message(MSG_NEW, 0, next_ts(0));
    frame[100] = !frame[100];
    send(0, frame, MessageBeats, RSN_CRC);
    frame = random_message(MSG_NEW, 0, next_ts(0));
    frame[7:0] = 8'd9;
    send(0, seal(frame), MessageBeats, RSN_TYPE);
    frame = random_message(MSG_CANCEL, 0, next_ts(0));
    frame[40*8] = 1'b1;
    send(0, seal(frame), MessageBeats, RSN_RESERVED);
    send(0, make_frame(MSG_NEW, 0, 2, 0, 0, next_ts(0), 1, 1, 1), MessageBeats, RSN_FIELD);
    send(0, random_message(MSG_NEW, 7, next_ts(0)), MessageBeats, RSN_SESSION);
    send(0, random_message(MSG_NEW, 1, next_ts(0)), MessageBeats, RSN_NONE);
    send(0, random_message(MSG_NEW, 1, ts_next[0]), MessageBeats, RSN_TS_REGRESSION);
    send(0, random_message(MSG_NEW, 1, 64'hFFFF_FFFF_FFFF_FFF0), MessageBeats, RSN_TS_FUTURE);
    send(0, random_message(MSG_HEARTBEAT, 0, next_ts(0)), MessageBeats, RSN_NONE);
    drain();
  endtask

  task automatic test_crc_vectors();
    frame_t vectors[CrcVectors];
    ts_t    top;
    $readmemh("dv/tests/cases/lane_crc_vectors.hex", vectors);
    enable_sessions(8);
    top = 0;
    for (int index = 0; index < CrcVectors; index++) begin
      if (crc32(vectors[index], PayloadBytes) != vectors[index][MsgOffCrc*8+:32]) begin
        fail($sformatf("model CRC differs from the vector file at line %0d", index + 1));
      end
      send(0, vectors[index], MessageBeats, RSN_NONE);
      top = vectors[index][MsgOffTimestamp*8+:64];
    end
    if (crc32({{(FrameWidth - 72) {1'b0}}, "987654321"}, 9) != 32'hCBF4_3926) begin
      fail("model CRC of the check string");
    end
    drain();
    if (top >= TimeStart) fail("vector timestamps reach tod");
  endtask

  task automatic test_bitflip();
    frame_t frame;
    enable_sessions(1);
    for (int position = 0; position < FrameWidth; position++) begin
      frame = random_message(random_kind(), 0, next_ts(0));
      frame[position] = !frame[position];
      send(0, frame, MessageBeats, RSN_CRC);
      if (position % 64 == 0) begin
        send(0, random_message(MSG_HEARTBEAT, 0, next_ts(0)), MessageBeats, RSN_NONE);
      end
    end
    drain();
  endtask

  task automatic test_truncate();
    enable_sessions(1);
    for (int kind = 1; kind <= 5; kind++) begin
      for (int unsigned beats = 1; beats < MessageBeats; beats++) begin
        send(0, random_message(msg_type_e'(kind), 0, next_ts(0)), beats, RSN_TRUNCATED);
      end
      send(0, random_message(msg_type_e'(kind), 0, next_ts(0)), MessageBeats, RSN_NONE);
    end
    // single-beat frames back to back
    for (int index = 0; index < 40; index++) begin
      send(1, random_message(MSG_NEW, 0, next_ts(1)), 1, RSN_TRUNCATED);
    end
    send(1, random_message(MSG_NEW, 0, next_ts(1)), MessageBeats, RSN_NONE);
    drain();
  endtask

  task automatic test_overlong();
    enable_sessions(1);
    foreach (ts_next[lane]) begin
      for (int unsigned beats = MessageBeats + 1; beats < 3 * MessageBeats; beats += 3) begin
        send(lane, random_message(random_kind(), 0, next_ts(lane)), beats, RSN_OVERLONG);
        send(lane, random_message(random_kind(), 0, next_ts(lane)), MessageBeats, RSN_NONE);
      end
      send(lane, random_message(MSG_NEW, 0, next_ts(lane)), 200, RSN_OVERLONG);
      send(lane, random_message(MSG_NEW, 0, next_ts(lane)), 1, RSN_TRUNCATED);
      send(lane, random_message(MSG_NEW, 0, next_ts(lane)), MessageBeats, RSN_NONE);
    end
    drain();
  endtask

  task automatic test_type();
    frame_t frame;
    int unsigned kinds[8] = '{0, 6, 7, 8, 16, 127, 128, 255};
    enable_sessions(1);
    foreach (kinds[index]) begin
      frame = random_message(MSG_NEW, 0, next_ts(0));
      frame[MsgOffType*8+:8] = 8'(kinds[index]);
      send(0, seal(frame), MessageBeats, RSN_TYPE);
    end
    // CRC ranks above type
    frame = random_message(MSG_NEW, 0, next_ts(0));
    frame[MsgOffType*8+:8] = 8'd0;
    send(0, frame, MessageBeats, RSN_CRC);
    send(0, random_message(MSG_NEW, 0, next_ts(0)), MessageBeats, RSN_NONE);
    drain();
  endtask

  task automatic test_reserved();
    frame_t frame;
    enable_sessions(1);
    for (int kind = 1; kind <= 5; kind++) begin
      for (int unsigned index = 1; index < PayloadBytes; index++) begin
        if (!byte_used(kind, index)) begin
          for (int bit_index = 0; bit_index < 8; bit_index += 7) begin
            frame = random_message(msg_type_e'(kind), 0, next_ts(0));
            frame[index*8+bit_index] = 1'b1;
            send(0, seal(frame), MessageBeats, RSN_RESERVED);
          end
        end
      end
      // reserved ranks above field
      frame = random_message(msg_type_e'(kind), 0, next_ts(0));
      frame[MsgOffSession*8+:16] = 16'hFFFF;
      frame[33*8+:8] = 8'h10;
      send(0, seal(frame), MessageBeats, RSN_RESERVED);
      send(0, random_message(msg_type_e'(kind), 0, next_ts(0)), MessageBeats, RSN_NONE);
    end
    drain();
  endtask

  task automatic test_field();
    enable_sessions(1);
    // order type, side, instrument and session of a new order
    foreach (ts_next[lane]) begin
      send(lane, make_frame(MSG_NEW, 4, 0, 0, 0, next_ts(lane), 1, 1, 1), 8, RSN_FIELD);
      send(lane, make_frame(MSG_NEW, 255, 0, 0, 0, next_ts(lane), 1, 1, 1), 8, RSN_FIELD);
      send(lane, make_frame(MSG_NEW, 3, 0, 0, 0, next_ts(lane), 1, 1, 1), 8, RSN_NONE);
      send(lane, make_frame(MSG_NEW, 0, 2, 0, 0, next_ts(lane), 1, 1, 1), 8, RSN_FIELD);
      send(lane, make_frame(MSG_NEW, 0, 255, 0, 0, next_ts(lane), 1, 1, 1), 8, RSN_FIELD);
      send(lane, make_frame(MSG_NEW, 0, 1, 0, 0, next_ts(lane), 1, 1, 1), 8, RSN_NONE);
      send(lane, make_frame(MSG_NEW, 0, 0, NumInstruments, 0, next_ts(lane), 1, 1, 1), 8,
           RSN_FIELD);
      send(lane, make_frame(MSG_NEW, 0, 0, 255, 0, next_ts(lane), 1, 1, 1), 8, RSN_FIELD);
      send(lane, make_frame(MSG_NEW, 0, 0, NumInstruments - 1, 0, next_ts(lane), 1, 1, 1), 8,
           RSN_NONE);
      send(lane, make_frame(MSG_NEW, 0, 0, 0, SessionsPerLane, next_ts(lane), 1, 1, 1), 8,
           RSN_FIELD);
      send(lane, make_frame(MSG_NEW, 0, 0, 0, 32'hFFFF, next_ts(lane), 1, 1, 1), 8, RSN_FIELD);
      // cancel and replace
      for (int kind = 2; kind <= 3; kind++) begin
        send(lane, make_frame(msg_type_e'(kind), 0, 2, 0, 0, next_ts(lane), 1, 1, 1), 8, RSN_FIELD);
        send(lane, make_frame(msg_type_e'(kind), 0, 0, NumInstruments, 0, next_ts(lane), 1, 1, 1),
             8, RSN_FIELD);
        send(lane, make_frame(msg_type_e'(kind), 0, 0, 255, 0, next_ts(lane), 1, 1, 1), 8,
             RSN_FIELD);
        send(lane, make_frame(msg_type_e'(kind), 0, 0, 0, SessionsPerLane, next_ts(lane), 1, 1, 1),
             8, RSN_FIELD);
        send(lane, make_frame(msg_type_e'(kind), 0, 1, 1, 0, next_ts(lane), 1, 1, 1), 8, RSN_NONE);
      end
      // mass cancel scope
      send(lane, make_frame(MSG_MASS_CANCEL, 0, 2, 255, 0, next_ts(lane), 0, 0, 0), 8, RSN_NONE);
      send(lane, make_frame(MSG_MASS_CANCEL, 0, 3, 0, 0, next_ts(lane), 0, 0, 0), 8, RSN_FIELD);
      send(lane, make_frame(MSG_MASS_CANCEL, 0, 0, NumInstruments, 0, next_ts(lane), 0, 0, 0), 8,
           RSN_FIELD);
      send(lane, make_frame(MSG_MASS_CANCEL, 0, 0, 254, 0, next_ts(lane), 0, 0, 0), 8, RSN_FIELD);
      send(lane, make_frame(MSG_MASS_CANCEL, 0, 0, 0, 1023 + SessionsPerLane, next_ts(lane), 0, 0, 0
           ), 8, RSN_FIELD);
      // field ranks above session
      send(lane, make_frame(MSG_NEW, 0, 2, 0, 9, next_ts(lane), 1, 1, 1), 8, RSN_FIELD);
    end
    drain();
  endtask

  task automatic test_session();
    write_session(0, 5, 1'b1, 16'hBEEF);
    write_session(0, SessionsPerLane - 1, 1'b1, 16'h0001);
    write_session(1, 5, 1'b0, 16'h1234);
    wait_writes();
    send(0, random_message(MSG_NEW, 5, next_ts(0)), 8, RSN_NONE);
    send(0, random_message(MSG_CANCEL, SessionsPerLane - 1, next_ts(0)), 8, RSN_NONE);
    send(0, random_message(MSG_REPLACE, 6, next_ts(0)), 8, RSN_SESSION);
    send(0, random_message(MSG_MASS_CANCEL, 4, next_ts(0)), 8, RSN_SESSION);
    send(1, random_message(MSG_NEW, 5, next_ts(1)), 8, RSN_SESSION);
    send(1, random_message(MSG_HEARTBEAT, 0, next_ts(1)), 8, RSN_NONE);
    drain();
    // session ranks above timestamps
    send(1, random_message(MSG_NEW, 5, 1), 8, RSN_SESSION);
    send(1, random_message(MSG_NEW, 5, 64'hFFFF_FFFF_FFFF_FFFF), 8, RSN_SESSION);
    drain();
    write_session(0, 5, 1'b0, 16'hBEEF);
    write_session(1, 5, 1'b1, 16'h7777);
    wait_writes();
    send(0, random_message(MSG_NEW, 5, next_ts(0)), 8, RSN_SESSION);
    send(1, random_message(MSG_NEW, 5, next_ts(1)), 8, RSN_NONE);
    drain();
  endtask

  task automatic test_timestamp();
    ts_t base;
    enable_sessions(1);
    base = TimeStart + 64'd5000;
    tod_running = 1'b0;
    tod_load = base;
    tod_load_valid = 1'b1;
    skew_load = 32'd1000;
    wait_cycles(4);
    // regression and equal, against accepted values only
    send(0, random_message(MSG_NEW, 0, base - 10), 8, RSN_NONE);
    send(0, random_message(MSG_NEW, 0, base - 11), 8, RSN_TS_REGRESSION);
    send(0, random_message(MSG_HEARTBEAT, 0, base - 10), 8, RSN_TS_REGRESSION);
    send(0, random_message(MSG_CANCEL, 0, base - 9), 8, RSN_NONE);
    // future bound: tod + skew is accepted, one more is not
    send(0, random_message(MSG_NEW, 0, base + 1001), 8, RSN_TS_FUTURE);
    send(0, random_message(MSG_NEW, 0, base + 1000), 8, RSN_NONE);
    send(0, random_message(MSG_HEARTBEAT, 0, base + 1000), 8, RSN_TS_REGRESSION);
    // a rejected message leaves the last accepted timestamp alone
    send(0, random_message(MSG_NEW, 0, 64'hFFFF_FFFF_FFFF_FFFF), 8, RSN_TS_FUTURE);
    drain();
    skew_load = 32'd0;
    tod_load = base + 2000;
    tod_load_valid = 1'b1;
    wait_cycles(4);
    send(0, random_message(MSG_HEARTBEAT, 0, base + 2001), 8, RSN_TS_FUTURE);
    send(0, random_message(MSG_HEARTBEAT, 0, base + 2000), 8, RSN_NONE);
    drain();
    // regression ranks above future
    tod_load = base + 100;
    tod_load_valid = 1'b1;
    wait_cycles(4);
    send(0, random_message(MSG_NEW, 0, base + 1500), 8, RSN_TS_REGRESSION);
    send(0, random_message(MSG_NEW, 0, base + 2000), 8, RSN_TS_REGRESSION);
    send(0, random_message(MSG_NEW, 0, base + 2001), 8, RSN_TS_FUTURE);
    drain();
    // tod of the eighth beat's cycle alone sets the limit
    skew_load = 32'd50;
    for (int offset = -3; offset <= 3; offset++) begin
      ts_t start;
      start = 64'hFFFF_FFFF_FFFF_FFFF - 64'd10_000 + 64'(offset + 3) * 64'd1000;
      tod_load = start;
      tod_load_valid = 1'b1;
      wait_cycles(4);
      armed_lane      = 0;
      armed_tod       = 1'b1;
      armed_tod_value = start + 64'd10;
      armed_delay     = offset + MessageBeats - 2;
      armed           = 1'b1;
      send(0, random_message(MSG_HEARTBEAT, 0, start + 64'd55), 8,
           (offset <= 0) ? RSN_NONE : RSN_TS_FUTURE);
      drain();
    end
    // the limit does not wrap at the top of the time range
    skew_load = 32'hFFFF_FFFF;
    tod_load = 64'hFFFF_FFFF_FFFF_0000;
    tod_load_valid = 1'b1;
    wait_cycles(4);
    send(0, random_message(MSG_HEARTBEAT, 0, 64'hFFFF_FFFF_FFFF_FFFF), 8, RSN_NONE);
    send(0, random_message(MSG_NEW, 0, 64'hFFFF_FFFF_FFFF_FFFF), 8, RSN_TS_REGRESSION);
    drain();
    // back-to-back frames at line rate, each checked against the one before
    start_reset();
    wait_init();
    enable_sessions(1);
    tod_load = TimeStart;
    tod_load_valid = 1'b1;
    skew_load = 32'd1000;
    measure = 1'b1;
    for (int index = 0; index < 200; index++) begin
      ts_t ts;
      ts = 64'd1000 + 64'(index / 2) * 64'd3;
      send(0, random_message(MSG_NEW, 0, ts), 8, (index % 2 == 0) ? RSN_NONE : RSN_TS_REGRESSION);
      send(1, random_message(MSG_HEARTBEAT, 0, 64'(index + 1)), 8, RSN_NONE);
    end
    drain();
    measure = 1'b0;
    if (bubbles[0] != 0 || bubbles[1] != 0) fail("bubbles in back-to-back timestamps");
    tod_running = 1'b1;
  endtask

  task automatic test_linerate();
    enable_sessions(8);
    wait_cycles(16);
    measure = 1'b1;
    exact_latency = 1'b1;
    for (int index = 0; index < 1500; index++) begin
      foreach (ts_next[lane]) begin
        send(lane, random_message(random_kind(), $urandom_range(7, 0), next_ts(lane)), 8, RSN_NONE);
      end
    end
    // a quarter of the frames corrupted, still with no bubble
    for (int index = 0; index < 1500; index++) begin
      foreach (ts_next[lane]) begin
        frame_t frame;
        frame = random_message(random_kind(), $urandom_range(7, 0), next_ts(lane));
        if (index % 4 == 1) begin
          frame[$urandom_range(FrameWidth-1, 0)] ^= 1'b1;
          send(lane, frame, 8, RSN_CRC);
        end else begin
          send(lane, frame, 8, RSN_NONE);
        end
      end
    end
    drain();
    measure = 1'b0;
    exact_latency = 1'b0;
    foreach (bubbles[lane]) begin
      if (bubbles[lane] != 0) fail($sformatf("lane %0d: %0d bubbles", lane, bubbles[lane]));
      if (beats_taken[lane] != 3000 * MessageBeats) fail("beat count at line rate");
    end
  endtask

  // Sends one random frame, corrupted with the given percentage.
  task automatic send_random(int unsigned lane, int unsigned corrupt_percent,
                             int unsigned idle_max);
    frame_t      frame;
    int unsigned beats;
    int unsigned idle;
    ts_t         ts;
    beats = MessageBeats;
    idle  = ($urandom_range(3, 0) == 0) ? $urandom_range(idle_max, 0) : 0;
    ts    = next_ts(lane);
    frame = random_message(random_kind(), $urandom_range(15, 0), ts);
    if ($urandom_range(99, 0) < corrupt_percent) begin
      case ($urandom_range(
          9, 0
      ))
        0: frame[$urandom_range(FrameWidth-1, 0)] ^= 1'b1;
        1: beats = $urandom_range(MessageBeats - 1, 1);
        2: beats = $urandom_range(3 * MessageBeats, MessageBeats + 1);
        3: frame = seal({frame[FrameWidth-1:8], 8'($urandom_range(255, 6))});
        4: begin
          int unsigned index;
          index = $urandom_range(PayloadBytes - 1, 1);
          frame[index*8+$urandom_range(7, 0)] ^= 1'b1;
          frame = seal(frame);
        end
        5: begin
          frame[MsgOffSide*8+:8] = 8'($urandom_range(4, 0));
          frame[MsgOffInstrument*8+:8] = 8'($urandom_range(255, NumInstruments - 2));
          frame = seal(frame);
        end
        6: begin
          frame[MsgOffSession*8+:16] = 16'($urandom_range(SessionsPerLane + 4, 16));
          frame = seal(frame);
        end
        7: begin
          frame[MsgOffTimestamp*8+:64] = ts - 64'($urandom_range(40, 0));
          frame = seal(frame);
        end
        8: begin
          // about where tod will be when the queued beats ahead have gone
          ts = tod + {32'd0, skew_load} + 64'(2 * tx_queue[lane].size()) +
              64'($urandom_range(tx_queue[lane].size() + 40, 0));
          if (ts > ts_next[lane]) ts_next[lane] = ts;
          frame[MsgOffTimestamp*8+:64] = ts;
          frame = seal(frame);
        end
        default:
        frame = {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
      endcase
    end
    send(lane, frame, beats, DontCare, idle);
  endtask

  task automatic test_random();
    enable_sessions(12);
    for (int batch = 0; batch < 40; batch++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        msg_ready_percent[lane] = $urandom_range(100, 20);
        rej_ready_percent[lane] = $urandom_range(100, 10);
      end
      skew_load = $urandom_range(400, 0);
      for (int index = 0; index < 60; index++) begin
        foreach (ts_next[lane]) send_random(lane, 30, 6);
        if ($urandom_range(3, 0) == 0) begin
          write_session($urandom_range(Lanes - 1, 0), $urandom_range(15, 0), $urandom_range(9, 0
                        ) != 0, account_t'($urandom), $urandom_range(12, 0));
        end
      end
      // the gateway clock runs close to tod, so future rejects happen
      foreach (ts_next[lane]) begin
        if (ts_next[lane] < tod - 64'd200) ts_next[lane] = tod - 64'd200;
      end
      while (tx_queue[0].size() > 64 || tx_queue[1].size() > 64) @(posedge clk);
    end
    set_ready(100);
    drain();
    for (int reason = int'(RSN_TRUNCATED); reason <= int'(RSN_TS_FUTURE); reason++) begin
      if (reason_seen[reason] == 0) fail($sformatf("random mix never gave reason %0d", reason));
    end
  endtask

  task automatic test_backpressure();
    longint unsigned stalls_before;
    enable_sessions(4);
    measure = 1'b1;
    // lane 1 runs at line rate throughout
    fork
      begin
        for (int index = 0; index < 600; index++) begin
          send(1, random_message(random_kind(), $urandom_range(3, 0), next_ts(1)), 8, RSN_NONE);
          if (index % 5 == 2) begin
            frame_t frame;
            frame = random_message(MSG_NEW, 0, next_ts(1));
            frame[3] ^= 1'b1;
            send(1, frame, 8, RSN_CRC);
          end
        end
      end
      begin
        // messages held on lane 0
        msg_ready_percent[0] = 0;
        stalls_before = stalls[0];
        for (int index = 0; index < 10; index++) begin
          send(0, random_message(random_kind(), 1, next_ts(0)), 8, RSN_NONE);
        end
        wait_cycles(300);
        if (stalls[0] - stalls_before < 200) fail("lane 0 did not stall on msg_ready");
        if (expect_msg[0].size() < 2 || tx_queue[0].size() == 0) fail("message queue size");
        msg_ready_percent[0] = 100;
        wait_cycles(100);
        // rejects held on lane 0
        rej_ready_percent[0] = 0;
        stalls_before = stalls[0];
        for (int index = 0; index < 30; index++) begin
          send(0, random_message(MSG_NEW, 1, next_ts(0)), 1 + index % 7, RSN_TRUNCATED);
        end
        wait_cycles(300);
        if (stalls[0] - stalls_before < 200) fail("lane 0 did not stall on rej_ready");
        if (expect_rej[0].size() != RejectQueueDepth) begin
          fail($sformatf("reject queue held %0d records", expect_rej[0].size()));
        end
        rej_ready_percent[0] = 100;
        wait_cycles(100);
        // both held at random
        msg_ready_percent[0] = 25;
        rej_ready_percent[0] = 25;
        for (int index = 0; index < 200; index++) send_random(0, 40, 0);
      end
    join
    drain();
    measure = 1'b0;
    if (bubbles[1] != 0) fail($sformatf("lane 1 stalled %0d cycles", bubbles[1]));
    if (stalls[1] != 0) fail($sformatf("lane 1 lane_stall for %0d cycles", stalls[1]));
    if (bubbles[0] == 0) fail("lane 0 never held s_tready low");
    set_ready(100);
  endtask

  // Resets between the given beats of a frame and checks a clean start.
  task automatic reset_in_frame(int unsigned beats_before);
    send(0, random_message(MSG_NEW, 3, next_ts(0)), 8, DontCare);
    while (rx_beats[0] < beats_before) @(negedge clk);
    start_reset();
    if (s_tready != '0) fail("s_tready high after reset release");
    // the gateway presents its first beat as soon as reset ends
    first_transfer_seen = 1'b0;
    send(0, random_message(MSG_NEW, 3, 64'd5), 8, RSN_SESSION);
    send(0, random_message(MSG_HEARTBEAT, 0, 64'd0), 8, RSN_TS_REGRESSION);
    send(0, random_message(MSG_HEARTBEAT, 0, 64'd1), 8, RSN_NONE);
    wait_init();
    drain();
    if (!first_transfer_seen || first_transfer_cycle != init_cycle) begin
      fail($sformatf(
           "first transfer at cycle %0d, init_done at %0d", first_transfer_cycle, init_cycle));
    end
    ts_next[0] = 64'd10;
    ts_next[1] = 64'd10;
  endtask

  task automatic test_reset();
    write_session(0, 3, 1'b1, 16'h3333);
    wait_writes();
    send(0, random_message(MSG_NEW, 3, next_ts(0)), 8, RSN_NONE);
    drain();
    for (int unsigned beats = 1; beats < MessageBeats; beats += 2) begin
      write_session(0, 3, 1'b1, 16'h3333);
      wait_writes();
      reset_in_frame(beats);
    end
    // reset with both queues full and an overlong frame under way
    enable_sessions(2);
    msg_ready_percent[0] = 0;
    rej_ready_percent[0] = 0;
    for (int index = 0; index < 4; index++) begin
      send(0, random_message(MSG_NEW, 0, next_ts(0)), 8, DontCare);
      send(0, random_message(MSG_NEW, 0, next_ts(0)), 2, DontCare);
    end
    send(0, random_message(MSG_NEW, 0, next_ts(0)), 40, DontCare);
    wait_cycles(120);
    if (msg_valid[0] !== 1'b1 || rej_valid[0] !== 1'b1) fail("queues not holding");
    set_ready(100);
    start_reset(2);
    if (msg_valid != '0 || rej_valid != '0) fail("outputs valid after reset");
    wait_init();
    enable_sessions(2);
    send(0, random_message(MSG_NEW, 0, next_ts(0)), 8, RSN_NONE);
    drain();
    // resets at random moments of random traffic
    for (int round = 0; round < 4; round++) begin
      enable_sessions(12);
      set_ready(70);
      for (int index = 0; index < 30; index++) begin
        foreach (ts_next[lane]) send_random(lane, 30, 3);
      end
      wait_cycles($urandom_range(300, 20));
      repeat ($urandom_range(20, 1)) #0.1;
      start_reset($urandom_range(6, 1));
      wait_init();
      set_ready(100);
      ts_next[0] = 64'd10;
      ts_next[1] = 64'd10;
    end
    enable_sessions(1);
    send(1, random_message(MSG_NEW, 0, next_ts(1)), 8, RSN_NONE);
    drain();
  endtask

  // A session write presented `offset` cycles after the eighth beat.
  task automatic hazard_case(int offset, int unsigned session, bit enable_before, bit enable_write);
    reason_e meant;
    write_session(0, session, enable_before, 16'h4000 + 16'(session));
    wait_writes();
    if (offset < 0) meant = enable_write ? RSN_NONE : RSN_SESSION;
    else meant = enable_before ? RSN_NONE : RSN_SESSION;
    armed_lane = 0;
    armed_tod = 1'b0;
    armed_delay = offset + MessageBeats - 2;
    armed_write = '{
        valid: 1'b1,
        lane: lane_t'(0),
        session: session_t'(session),
        enable: enable_write,
        account: 16'h8000 + 16'(session)
    };
    armed = 1'b1;
    send(0, random_message(MSG_NEW, session, next_ts(0)), 8, meant);
    drain();
    wait_writes();
  endtask

  task automatic test_hazard();
    set_ready(100);
    for (int offset = -4; offset <= 3; offset++) begin
      hazard_case(offset, 17, 1'b0, 1'b1);
      hazard_case(offset, 17, 1'b1, 1'b0);
      hazard_case(offset, 18, 1'b1, 1'b1);
    end
    // writes of other entries and other lanes around the lookup
    write_session(0, 20, 1'b1, 16'h0020);
    wait_writes();
    for (int index = 0; index < 64; index++) begin
      write_session($urandom_range(1, 0), 21 + $urandom_range(3, 0), 1'($urandom_range(1, 0)),
                    account_t'($urandom), $urandom_range(2, 0));
      send(0, random_message(MSG_NEW, 20, next_ts(0)), 8, RSN_NONE);
      send(0, random_message(MSG_NEW, 21 + $urandom_range(3, 0), next_ts(0)), 8, DontCare);
    end
    drain();
  endtask

  // RUN
  task automatic finish_test();
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle  = 0;
    errors = 0;
    // an edge on rst_n, so that registers of any start state see the reset
    rst_n  = 1'b1;
    #0.1 rst_n = 1'b0;
    tod = TimeStart;
    skew_bound = 32'd1000;
    tod_running = 1'b1;
    tod_load_valid = 1'b0;
    skew_load = 32'd1000;
    measure = 1'b0;
    exact_latency = 1'b0;
    armed = 1'b0;
    armed_counting = 1'b0;
    armed_tod = 1'b0;
    init_seen = 1'b0;
    first_transfer_seen = 1'b0;
    session_wr = '0;
    s_tvalid = '0;
    s_tlast = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      s_tdata[lane] = '0;
      ts_next[lane] = TimeStart - 64'd1_000_000;
      bubbles[lane] = 0;
      stalls[lane] = 0;
      beats_taken[lane] = 0;
      accepted[lane] = 0;
      rejected[lane] = 0;
    end
    foreach (reason_seen[reason]) reason_seen[reason] = 0;
    set_ready(100);
    model_reset();
    wait_cycles(3);
    #0.3 rst_n = 1'b1;
    wait_init();

    case (test)
      "basic": test_basic();
      "reasons": test_reasons();
      "crc_vectors": test_crc_vectors();
      "bitflip": test_bitflip();
      "truncate": test_truncate();
      "overlong": test_overlong();
      "type": test_type();
      "reserved": test_reserved();
      "field": test_field();
      "session": test_session();
      "timestamp": test_timestamp();
      "linerate": test_linerate();
      "random": test_random();
      "backpressure": test_backpressure();
      "reset": test_reset();
      "hazard": test_hazard();
      default: fail($sformatf("unknown test %s", test));
    endcase

    drain();
    for (int lane = 0; lane < Lanes; lane++) begin
      $display("lane %0d: %0d beats, %0d accepted, %0d rejected, %0d stall cycles", lane,
               beats_taken[lane], accepted[lane], rejected[lane], stalls[lane]);
    end
    for (int reason = int'(RSN_TRUNCATED); reason <= int'(RSN_TS_FUTURE); reason++) begin
      if (reason_seen[reason] != 0) begin
        $display("reason %0d: %0d rejects", reason, reason_seen[reason]);
      end
    end
    if (accepted[0] + accepted[1] + rejected[0] + rejected[1] == 0 && test != "reset") begin
      fail("no frame was checked");
    end
    finish_test();
  end

endmodule
