// Testbench of instrument control against a sequence-order model of the validation rules.
`timescale 1ns / 1ps
module amp_instrument_ctrl_tb;
  import amp_pkg::*;

  localparam realtime ClockPeriod = 2.5ns;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned TableDepth = 2 ** InstrWidth;
  localparam int unsigned ShiftAtReset = 10;
  localparam int unsigned ExpectedLatency = 8;  // event handshake to vev_valid
  localparam longint PriceMin = -64'sd2147483648;
  localparam longint PriceMax = 64'sd2147483647;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                clk;
  logic                                rst_n;
  logic                                ev_valid;
  logic                                ev_ready;
  event_t                              ev;
  logic                                vev_valid;
  logic                                vev_ready;
  vevent_t                             vev;
  logic                                book_idle;
  logic           [NumInstruments-1:0] instr_empty;
  logic                                wheel_empty;
  shadow_write_t                       shadow_wr;
  logic                                shadow_rd_en;
  instr_t                              shadow_rd_instrument;
  logic           [               3:0] shadow_rd_field;
  logic           [              31:0] shadow_rd_data;
  logic                                live_rd_en;
  instr_t                              live_rd_instrument;
  logic           [               3:0] live_rd_field;
  logic           [              31:0] live_rd_data;
  commit_status_e                      last_commit_status;
  instr_field_t                        last_commit_instrument;
  bucket_shift_t                       bucket_shift;
  trading_state_e                      instr_state            [NumInstruments];
  logic                                cfg_rd_en;
  instr_t                              cfg_rd_instrument;
  event_cfg_t                          cfg_rd_data;
  logic                                uncross_wait;
  logic                                uncross_done;
  commit_status_e                      uncross_status;
  logic                                uncross_ref_valid;
  price_t                              uncross_ref_price;

  amp_instrument_ctrl dut (
      .clk(clk),
      .rst_n(rst_n),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev(ev),
      .vev_valid(vev_valid),
      .vev_ready(vev_ready),
      .vev(vev),
      .book_idle(book_idle),
      .instr_empty(instr_empty),
      .wheel_empty(wheel_empty),
      .shadow_wr(shadow_wr),
      .shadow_rd_en(shadow_rd_en),
      .shadow_rd_instrument(shadow_rd_instrument),
      .shadow_rd_field(shadow_rd_field),
      .shadow_rd_data(shadow_rd_data),
      .live_rd_en(live_rd_en),
      .live_rd_instrument(live_rd_instrument),
      .live_rd_field(live_rd_field),
      .live_rd_data(live_rd_data),
      .last_commit_status(last_commit_status),
      .last_commit_instrument(last_commit_instrument),
      .bucket_shift(bucket_shift),
      .instr_state(instr_state),
      .cfg_rd_en(cfg_rd_en),
      .cfg_rd_instrument(cfg_rd_instrument),
      .cfg_rd_data(cfg_rd_data),
      .uncross_wait(uncross_wait),
      .uncross_done(uncross_done),
      .uncross_status(uncross_status),
      .uncross_ref_valid(uncross_ref_valid),
      .uncross_ref_price(uncross_ref_price)
  );

  `include "amp_front_check.svh"

  // ---------------------------------------------------------------------------
  // MODEL AND STIMULUS (sequence order)
  // ---------------------------------------------------------------------------
  // An uncross carries the outcome that the book stand-in reports for it.
  typedef struct {
    vevent_t        expected;
    bit             check_level;
    commit_status_e uncross_status;
    bit             uncross_ref_valid;
    price_t         uncross_ref_price;
  } expect_t;

  typedef enum {
    ITEM_EVENT,
    ITEM_SHADOW_WRITE,
    ITEM_SHADOW_READ,
    ITEM_LIVE_READ,
    ITEM_CFG_READ,
    ITEM_WHEEL,
    ITEM_QUIET
  } item_kind_e;

  typedef struct {
    item_kind_e  kind;
    event_t      ev;
    instr_t      instrument;
    logic [3:0]  field;
    logic [31:0] data;
    event_cfg_t  cfg;
  } item_t;

  // Methods of a class are compiled once, where module functions would be copied into every caller.
  class instr_stimulus;
    typedef struct {
      instr_cfg_t     cfg;
      trading_state_e state;
    } model_live_t;

    model_live_t model_live[TableDepth];
    instr_cfg_t model_shadow[TableDepth];
    int unsigned model_shift;
    int unsigned model_resting[NumInstruments];  // book stand-in: resting orders per instrument
    bit model_wheel_empty;
    bit uncross_owed;  // the admin command just modelled needs an uncross
    bit uncross_seqs[seq_t];
    int unsigned crossed_percent = 0;  // uncrosses that end with BOOK_CROSSED

    function void model_reset();
      for (int i = 0; i < TableDepth; i++) begin
        model_live[i].cfg = '0;
        model_live[i].state = TS_HALTED;
        model_shadow[i] = '0;
      end
      for (int i = 0; i < NumInstruments; i++) model_resting[i] = 0;
      model_shift = ShiftAtReset;
      model_wheel_empty = 1'b1;
      uncross_owed = 1'b0;
    endfunction

    static function longint sx(input logic [31:0] value);
      return longint'(signed'(value));
    endfunction

    static function int unsigned model_clear_from(input longint unsigned dwell,
                                                  input int unsigned shift);
      longint unsigned bucket = 64'd1 << shift;
      for (int k = 1; k < 64; k++) begin
        if (longint'(k - 1) * bucket + 1 >= dwell) return k;
      end
      return 63;
    endfunction

    function event_cfg_t model_event_cfg(input int unsigned index);
      event_cfg_t  result;
      model_live_t live = model_live[index];
      result.state = live.state;
      result.band_low = live.cfg.band_low;
      result.tick = live.cfg.tick;
      if (sx(live.cfg.tick) >= 1) begin
        result.top_level =
            level_t'((sx(live.cfg.band_high) - sx(live.cfg.band_low)) / sx(live.cfg.tick));
      end else begin
        result.top_level = '0;
      end
      result.mrt_mode = live.cfg.mrt_mode;
      result.dwell = live.cfg.dwell;
      result.mrt_clear_from = 5'(model_clear_from(live.cfg.dwell, model_shift));
      result.stp_mode = live.cfg.stp_mode;
      return result;
    endfunction

    static function bit held_admin(input event_t e);
      return e.kind == EV_ADMIN && (e.admin.op == ADM_STATE || e.admin.op == ADM_COMMIT
          || e.admin.op == ADM_BUCKET_SHIFT);
    endfunction

    function bit model_any_resting();
      for (int i = 0; i < NumInstruments; i++) if (model_resting[i] != 0) return 1'b1;
      return 1'b0;
    endfunction

    // admin command, applied in sequence order
    function commit_status_e model_admin(input admin_cmd_t cmd);
      int unsigned index = int'(cmd.instrument) % TableDepth;
      bit instrument_ok = int'(cmd.instrument) < NumInstruments;
      case (cmd.op)
        ADM_STATE: begin
          if (!instrument_ok) return CMT_BAD_INSTRUMENT;
          if (cmd.state == trading_state_e'(3)) return CMT_BAD_STATE;
          if (cmd.state != TS_HALTED && sx(model_live[index].cfg.tick) < 1) return CMT_BAD_TICK;
          // into continuous the state waits for the uncross
          if (cmd.state == TS_CONTINUOUS && model_live[index].state != TS_CONTINUOUS) begin
            uncross_owed = 1'b1;
          end else begin
            model_live[index].state = cmd.state;
          end
          return CMT_OK;
        end
        ADM_COMMIT: begin
          instr_cfg_t next = model_shadow[index];
          instr_cfg_t now = model_live[index].cfg;
          longint span = sx(next.band_high) - sx(next.band_low);
          if (!instrument_ok) return CMT_BAD_INSTRUMENT;
          if (model_live[index].state != TS_HALTED) return CMT_NOT_HALTED;
          if (sx(next.tick) < 1) return CMT_BAD_TICK;
          if (next.lot == 0) return CMT_BAD_LOT;
          if (span < 0 || span % sx(next.tick) != 0) return CMT_BAD_BAND;
          if (span / sx(next.tick) > MaxLevelSpan) return CMT_BAND_TOO_WIDE;
          if (longint'(next.dwell) > (64'd15 << model_shift)) return CMT_DWELL_TOO_LONG;
          if ((next.tick != now.tick || next.band_low != now.band_low
               || next.band_high != now.band_high) && model_resting[index] != 0)
            return CMT_BOOK_NOT_EMPTY;
          model_live[index].cfg = next;
          return CMT_OK;
        end
        ADM_BUCKET_SHIFT: begin
          if (cmd.shift < 6 || cmd.shift > 20) return CMT_BAD_SHIFT;
          if (model_any_resting()) return CMT_BOOK_NOT_EMPTY;
          if (!model_wheel_empty) return CMT_WHEEL_NOT_EMPTY;
          for (int i = 0; i < NumInstruments; i++) begin
            if (longint'(model_live[i].cfg.dwell) > (64'd15 << cmd.shift))
              return CMT_DWELL_TOO_LONG;
          end
          model_shift = cmd.shift;
          return CMT_OK;
        end
        default: return CMT_OK;
      endcase
    endfunction

    // validation of an order message
    function reason_e model_reject(input lane_msg_t msg, input int unsigned index);
      model_live_t live = model_live[index];
      bit is_new = msg.kind == MSG_NEW;
      bit market = is_new && msg.order_type == ORD_MARKET;
      if (!(is_new || msg.kind == MSG_REPLACE)) return RSN_NONE;
      if (live.state == TS_HALTED) return RSN_STATE;
      if (live.state == TS_AUCTION && is_new && msg.order_type != ORD_LIMIT) return RSN_STATE;
      if (msg.qty == 0) return RSN_QTY_ZERO;
      if (msg.qty > live.cfg.max_qty) return RSN_QTY_MAX;
      if (!market) begin
        if (sx(msg.price) < sx(live.cfg.band_low) || sx(msg.price) > sx(live.cfg.band_high))
          return RSN_PRICE_BAND;
        if ((sx(msg.price) - sx(live.cfg.band_low)) % sx(live.cfg.tick) != 0) return RSN_TICK;
      end
      if (msg.qty % live.cfg.lot != 0) return RSN_LOT;
      return RSN_NONE;
    endfunction

    // book stand-in: limit orders rest, cancels and mass cancels empty it
    static function void model_book_effect(input vevent_t expected,
                                           ref int unsigned resting[NumInstruments]);
      lane_msg_t msg = expected.ev.msg;
      if (expected.ev.kind != EV_MESSAGE) return;
      if (msg.kind == MSG_NEW && expected.reject == RSN_NONE && msg.order_type == ORD_LIMIT) begin
        resting[expected.instrument]++;
      end else if (msg.kind == MSG_CANCEL && int'(msg.instrument) < NumInstruments) begin
        if (resting[msg.instrument] != 0) resting[msg.instrument]--;
      end else if (msg.kind == MSG_MASS_CANCEL) begin
        for (int i = 0; i < NumInstruments; i++) begin
          if (msg.instrument == InstrAll || int'(msg.instrument) == i) resting[i] = 0;
        end
      end
    endfunction

    expect_t expect_queue[$];

    // Applies one event to the model and queues its expected output.
    function void model_event(input event_t e);
      expect_t item;
      int unsigned index;
      item.expected = '0;
      item.expected.ev = e;
      item.expected.admin_status = CMT_OK;
      item.check_level = 1'b0;
      item.uncross_status = CMT_OK;
      item.uncross_ref_valid = 1'b0;
      item.uncross_ref_price = '0;
      index = (e.kind == EV_ADMIN) ? int'(e.admin.instrument) % TableDepth
          : int'(e.msg.instrument) % TableDepth;
      if (held_admin(e)) begin
        item.expected.admin_status = model_admin(e.admin);
      end
      item.expected.instrument = instr_t'(index);
      item.expected.cfg = model_event_cfg(index);
      item.expected.ref_price = model_live[index].cfg.ref_price;
      item.expected.uncross = uncross_owed;
      if (uncross_owed) begin
        uncross_owed = 1'b0;
        uncross_seqs[e.seq] = 1'b1;
        item.uncross_status = $urandom_range(99) < crossed_percent ? CMT_BOOK_CROSSED : CMT_OK;
        item.uncross_ref_valid = $urandom_range(1);
        item.uncross_ref_price = price_t'($urandom());
        if (item.uncross_status == CMT_OK) model_live[index].state = TS_CONTINUOUS;
        if (item.uncross_ref_valid) model_live[index].cfg.ref_price = item.uncross_ref_price;
      end
      item.expected.set0 = dir_hash(dir_key(3'(e.lane), e.msg.session, e.msg.coid), DirHashPoly0);
      item.expected.set1 = dir_hash(dir_key(3'(e.lane), e.msg.session, e.msg.coid), DirHashPoly1);
      if (e.kind == EV_MESSAGE) begin
        item.expected.reject = model_reject(e.msg, index);
        if (item.expected.reject == RSN_NONE && (e.msg.kind == MSG_NEW || e.msg.kind == MSG_REPLACE)) begin
          item.check_level = 1'b1;
          if (e.msg.kind == MSG_NEW && e.msg.order_type == ORD_MARKET) begin
            item.expected.level = (e.msg.side == SIDE_BUY) ? item.expected.cfg.top_level : '0;
          end else begin
            item.expected.level = level_t'((sx(e.msg.price) - sx(model_live[index].cfg.band_low)) /
                                           sx(model_live[index].cfg.tick));
          end
        end
        model_book_effect(item.expected, model_resting);
      end else begin
        item.expected.reject = RSN_NONE;
      end
      expect_queue.push_back(item);
    endfunction

    // ---------------------------------------------------------------------------
    // STIMULUS ITEMS
    // ---------------------------------------------------------------------------
    item_t           items   [$];
    longint unsigned next_seq     = 1;
    longint unsigned next_ts      = 1000;

    function event_t base_event(input event_kind_e kind);
      event_t e;
      e = '0;
      // unused fields carry noise, which the DUT must ignore
      e.msg = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      e.admin = {$urandom(), $urandom()};
      e.kind = kind;
      e.seq = seq_t'(next_seq);
      e.ts = ts_t'(next_ts);
      e.lane = lane_t'($urandom_range(NumLanes - 1));
      next_seq++;
      next_ts += $urandom_range(1, 50);
      return e;
    endfunction

    function void add_event(input event_t e);
      item_t item;
      item.kind = ITEM_EVENT;
      item.ev   = e;
      model_event(e);
      items.push_back(item);
    endfunction

    function void add_admin(input admin_op_e op, input int instrument,
                            input trading_state_e state = TS_HALTED, input int unsigned shift = 10);
      event_t e = base_event(EV_ADMIN);
      e.admin.op = op;
      e.admin.instrument = instr_field_t'(instrument);
      e.admin.state = state;
      e.admin.shift = bucket_shift_t'(shift);
      add_event(e);
    endfunction

    function void add_order(input msg_type_e kind, input int instrument,
                            input order_type_e order_type, input side_scope_e side,
                            input logic [31:0] price, input logic [31:0] qty);
      event_t e = base_event(EV_MESSAGE);
      e.msg.kind = kind;
      e.msg.order_type = order_type;
      e.msg.side = side;
      e.msg.instrument = instr_field_t'(instrument);
      e.msg.session = session_t'($urandom());
      e.msg.coid = {$urandom(), $urandom()};
      e.msg.price = price_t'(price);
      e.msg.qty = qty_t'(qty);
      e.msg.ts = e.ts;
      add_event(e);
    endfunction

    function void add_shadow_write(input int instrument, input int field, input logic [31:0] data);
      item_t item;
      int unsigned index = instrument % TableDepth;
      item.kind = ITEM_SHADOW_WRITE;
      item.instrument = instr_t'(instrument);
      item.field = 4'(field);
      item.data = data;
      case (field)
        0: model_shadow[index].tick = price_t'(data);
        1: model_shadow[index].lot = qty_t'(data);
        2: model_shadow[index].band_low = price_t'(data);
        3: model_shadow[index].band_high = price_t'(data);
        4: model_shadow[index].max_qty = qty_t'(data);
        5: model_shadow[index].ref_price = price_t'(data);
        6: model_shadow[index].dwell = dwell_t'(data);
        7: begin
          model_shadow[index].mrt_mode = mrt_mode_e'(data[1:0]);
          model_shadow[index].stp_mode = stp_mode_e'(data[5:4]);
        end
        default: ;
      endcase
      items.push_back(item);
    endfunction

    // word of a shadow or live entry in register order, word 8 being the live state
    function logic [31:0] model_word(input instr_cfg_t entry, input int instrument,
                                     input int field);
      case (field)
        0: return entry.tick;
        1: return entry.lot;
        2: return entry.band_low;
        3: return entry.band_high;
        4: return entry.max_qty;
        5: return entry.ref_price;
        6: return entry.dwell;
        7: return {26'd0, entry.stp_mode, 2'd0, entry.mrt_mode};
        8: return {30'd0, model_live[instrument%TableDepth].state};
        default: return '0;
      endcase
    endfunction

    function void add_table_read(input bit live, input int instrument, input int field);
      item_t item;
      item.kind = live ? ITEM_LIVE_READ : ITEM_SHADOW_READ;
      item.instrument = instr_t'(instrument);
      item.field = 4'(field);
      item.data = model_word(
          live ? model_live[instrument%TableDepth].cfg : model_shadow[instrument%TableDepth],
          instrument,
          field
      );
      items.push_back(item);
    endfunction

    function void add_shadow_read(input int instrument, input int field);
      add_table_read(1'b0, instrument, field);
    endfunction

    function void add_live_read(input int instrument, input int field);
      add_table_read(1'b1, instrument, field);
    endfunction

    function void add_cfg_read(input int instrument);
      item_t item;
      item.kind = ITEM_CFG_READ;
      item.instrument = instr_t'(instrument);
      item.cfg = model_event_cfg(instrument % TableDepth);
      items.push_back(item);
    endfunction

    function void add_wheel(input bit empty);
      item_t item;
      item.kind = ITEM_WHEEL;
      item.data = 32'(empty);
      model_wheel_empty = empty;
      items.push_back(item);
    endfunction

    function void add_quiet();
      item_t item;
      item.kind = ITEM_QUIET;
      items.push_back(item);
    endfunction

    // instrument set-up through the shadow table, commit and state change
    function void add_config(input int instrument, input instr_cfg_t cfg);
      add_shadow_write(instrument, 0, cfg.tick);
      add_shadow_write(instrument, 1, cfg.lot);
      add_shadow_write(instrument, 2, cfg.band_low);
      add_shadow_write(instrument, 3, cfg.band_high);
      add_shadow_write(instrument, 4, cfg.max_qty);
      add_shadow_write(instrument, 5, cfg.ref_price);
      add_shadow_write(instrument, 6, cfg.dwell);
      add_shadow_write(instrument, 7, {26'd0, cfg.stp_mode, 2'd0, cfg.mrt_mode});
    endfunction

    // ---------------------------------------------------------------------------
    // RANDOM CONFIGURATIONS AND PRICES
    // ---------------------------------------------------------------------------
    function instr_cfg_t random_cfg();
      instr_cfg_t cfg;
      longint tick;
      longint levels;
      longint span;
      longint low;
      longint low_max;
      case ($urandom_range(
          5
      ))
        0: tick = 1;
        1: tick = $urandom_range(2, 10);
        2: tick = 64'd1 << $urandom_range(1, 20);
        3: tick = $urandom_range(2, 65535);
        4: tick = $urandom_range(65536, 32'h3FFF_FFFF);
        default: tick = (64'd1 << 31) - 1 - $urandom_range(3);
      endcase
      case ($urandom_range(
          3
      ))
        0: levels = NumLevels;
        1: levels = 1;
        default: levels = $urandom_range(1, NumLevels);
      endcase
      while ((levels - 1) * tick > 64'hFFFF_FFFF) levels = (levels + 1) / 2;
      span = (levels - 1) * tick;
      low_max = PriceMax - span;
      case ($urandom_range(
          3
      ))
        0: low = PriceMin;
        1: low = low_max;
        default: low = PriceMin + longint'({$urandom(), $urandom()} % 64'(low_max - PriceMin + 1));
      endcase
      cfg.tick = price_t'(tick);
      cfg.band_low = price_t'(low);
      cfg.band_high = price_t'(low + span);
      case ($urandom_range(
          5
      ))
        0: cfg.lot = 1;
        1: cfg.lot = 100;
        2: cfg.lot = $urandom_range(2, 1000);
        3: cfg.lot = 32'hFFFF_FFFF;
        4: cfg.lot = 32'd1 << $urandom_range(1, 31);
        default: cfg.lot = $urandom();
      endcase
      if (cfg.lot == 0) cfg.lot = 1;
      case ($urandom_range(
          2
      ))
        0: cfg.max_qty = 32'hFFFF_FFFF;
        1: cfg.max_qty = cfg.lot * $urandom_range(1, 1000);
        default: cfg.max_qty = $urandom();
      endcase
      cfg.ref_price = $urandom();
      cfg.dwell = $urandom_range(0, 15 << ShiftAtReset);
      cfg.mrt_mode = mrt_mode_e'($urandom_range(2));
      cfg.stp_mode = stp_mode_e'($urandom_range(3));
      return cfg;
    endfunction

    function logic [31:0] random_price(input int unsigned index);
      instr_cfg_t cfg = model_live[index].cfg;
      longint low = sx(cfg.band_low);
      longint high = sx(cfg.band_high);
      longint tick = (sx(cfg.tick) >= 1) ? sx(cfg.tick) : 1;
      longint levels = (high - low) / tick + 1;
      longint price;
      case ($urandom_range(
          9
      ))
        0, 1, 2: price = low + tick * longint'($urandom_range(0, 32'(levels - 1)));
        3: price = low;
        4: price = high;
        5: price = low + tick * longint'($urandom_range(0, 32'(levels - 1))) + $urandom_range(1, 3);
        6: price = low - $urandom_range(1, 3);
        7: price = high + $urandom_range(1, 3);
        8: price = low + tick * longint'($urandom_range(0, 32'(levels - 1))) - $urandom_range(1, 3);
        default: price = sx($urandom());
      endcase
      if (price < PriceMin || price > PriceMax) price = low;
      return 32'(price);
    endfunction

    function logic [31:0] random_qty(input int unsigned index);
      instr_cfg_t cfg = model_live[index].cfg;
      longint lot = (cfg.lot == 0) ? 1 : longint'(cfg.lot);
      longint max_qty = longint'(cfg.max_qty);
      longint qty;
      case ($urandom_range(
          7
      ))
        0, 1: qty = lot * longint'($urandom_range(1, 20));
        2: qty = 0;
        3: qty = max_qty;
        4: qty = max_qty + 1;
        5: qty = lot * longint'($urandom_range(1, 20)) + $urandom_range(1, 2);
        6: qty = (max_qty / lot) * lot;
        default: qty = longint'($urandom());
      endcase
      if (qty > 64'hFFFF_FFFF) qty = lot;
      return 32'(qty);
    endfunction

    function void add_random_event(input int unsigned admin_weight);
      int unsigned pick = $urandom_range(99);
      int instrument = $urandom_range(NumInstruments - 1);
      if (pick < admin_weight) begin
        case ($urandom_range(
            5
        ))
          0, 1: add_admin(ADM_STATE, instrument, $urandom_range(2) ? TS_CONTINUOUS : TS_HALTED);
          2: add_admin(ADM_STATE, instrument, trading_state_e'($urandom_range(3)));
          3: add_admin($urandom_range(1) ? ADM_SESSION_UP : ADM_SESSION_DOWN, instrument);
          default: begin
            instr_cfg_t cfg = random_cfg();
            add_config(instrument, cfg);
            add_admin(ADM_COMMIT, instrument);
          end
        endcase
      end else if (pick < 50) begin
        add_order(MSG_NEW, instrument, order_type_e'($urandom_range(3)),
                  side_scope_e'($urandom_range(1)), random_price(instrument), random_qty(instrument
                  ));
      end else if (pick < 70) begin
        add_order(MSG_REPLACE, instrument, ORD_LIMIT, side_scope_e'($urandom_range(1)),
                  random_price(instrument), random_qty(instrument));
      end else if (pick < 88) begin
        add_order(MSG_CANCEL, instrument, ORD_LIMIT, side_scope_e'($urandom_range(1)), 0, 0);
      end else if (pick < 93) begin
        add_order(MSG_MASS_CANCEL, $urandom_range(3) ? instrument : InstrAll, ORD_LIMIT,
                  side_scope_e'($urandom_range(2)), 0, 0);
      end else if (pick < 96) begin
        add_event(base_event(EV_LANE_DOWN));
      end else begin
        add_event(base_event(EV_TIME));
      end
    endfunction

    // every instrument configured, most of them trading
    function void add_market_setup();
      for (int i = 0; i < NumInstruments; i++) begin
        add_config(i, random_cfg());
        add_admin(ADM_COMMIT, i);
        if ($urandom_range(4) != 0) add_admin(ADM_STATE, i, TS_CONTINUOUS);
      end
    endfunction

    // commit, state and bucket-shift checks with hand-computed status codes
    function void expect_status(input commit_status_e status);
      if (expect_queue.size() == 0 || expect_queue[$].expected.admin_status != status) begin
        $fatal(1, "model gives %s, hand value is %s",
               expect_queue.size() ? expect_queue[$].expected.admin_status.name() : "none",
               status.name());
      end
    endfunction

    function void add_commit(input int instrument, input instr_cfg_t cfg,
                             input commit_status_e status);
      add_config(instrument, cfg);
      add_admin(ADM_COMMIT, instrument);
      expect_status(status);
    endfunction
  endclass

  instr_stimulus stim = new();

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  int unsigned gap_percent;  // chance of an idle cycle before an item
  int unsigned ready_percent;  // chance of vev_ready in a cycle
  int unsigned book_delay_max;  // cycles the book stand-in holds an event
  longint unsigned accepted_count;
  longint unsigned delivered_count;
  bit check_quiet_on_accept;

  // book stand-in state, changed only at clock edges
  typedef struct {
    int unsigned done_cycle;
    vevent_t     expected;
    expect_t     outcome;
  } book_slot_t;

  book_slot_t book_slots[$];
  int unsigned book_resting[NumInstruments];

  // Inputs change by blocking assignment at the falling edge and are sampled at the rising
  // edge. The drivers use no nonblocking assignments, because a task that makes two of them to one
  // signal in one time step loses the later one in Verilator 5.052.
  bit ev_taken_q;

  always @(posedge clk) ev_taken_q <= rst_n && ev_valid && ev_ready;

  task automatic run_items(input bit at_falling_edge = 1'b0);
    if (!at_falling_edge) @(negedge clk);
    while (stim.items.size() != 0) begin
      item_t item = stim.items.pop_front();
      while ($urandom_range(
          99
      ) < gap_percent) begin
        ev_valid = 1'b0;
        @(negedge clk);
      end
      case (item.kind)
        ITEM_EVENT: begin
          ev = item.ev;
          ev_valid = 1'b1;
          do @(negedge clk); while (!ev_taken_q);
          // the counters now include this event's handshake and nothing delivered in its cycle
          if (instr_stimulus::held_admin(item.ev) && check_quiet_on_accept) begin
            if (accepted_count != delivered_count + 1 || book_busy_q) begin
              fail($sformatf(
                   "admin seq %0d accepted while %0d events were ahead or the book was busy",
                   item.ev.seq,
                   accepted_count - 1 - delivered_count
                   ));
            end
          end
          ev_valid = 1'b0;
          ev = stim.base_event(event_kind_e'($urandom_range(3)));
        end
        ITEM_SHADOW_WRITE: begin
          shadow_wr = '{
              valid: 1'b1,
              instrument: item.instrument,
              field: item.field,
              data: item.data
          };
          @(negedge clk);
          shadow_wr = '0;
        end
        ITEM_SHADOW_READ, ITEM_LIVE_READ: begin
          automatic bit live = item.kind == ITEM_LIVE_READ;
          automatic logic [31:0] data;
          shadow_rd_en = !live;
          live_rd_en = live;
          shadow_rd_instrument = item.instrument;
          live_rd_instrument = item.instrument;
          shadow_rd_field = item.field;
          live_rd_field = item.field;
          @(negedge clk);
          shadow_rd_en = 1'b0;
          live_rd_en = 1'b0;
          shadow_rd_instrument = instr_t'($urandom());
          live_rd_instrument = instr_t'($urandom());
          @(negedge clk);
          data = live ? live_rd_data : shadow_rd_data;
          if (data !== item.data) begin
            fail($sformatf(
                 "%s read %0d field %0d: got %h, expected %h",
                 live ? "live" : "shadow",
                 item.instrument,
                 item.field,
                 data,
                 item.data
                 ));
          end
        end
        ITEM_CFG_READ: begin
          cfg_rd_en = 1'b1;
          cfg_rd_instrument = item.instrument;
          @(negedge clk);
          cfg_rd_en = 1'b0;
          cfg_rd_instrument = instr_t'($urandom());
          @(negedge clk);
          if (cfg_rd_data !== item.cfg) begin
            fail($sformatf(
                 "cfg read %0d: got %p, expected %p", item.instrument, cfg_rd_data, item.cfg));
          end
        end
        ITEM_WHEEL: begin
          wait_quiet();
          wheel_empty = item.data[0];
          @(negedge clk);
        end
        default: wait_quiet();
      endcase
    end
    ev_valid = 1'b0;
    wait_quiet();
  endtask

  task automatic wait_quiet();
    int unsigned guard = 0;
    while (accepted_count != delivered_count || book_busy_q || ev_valid) begin
      @(negedge clk);
      guard++;
      if (guard > 100000) begin
        fail($sformatf(
             "drain timed out: accepted %0d delivered %0d busy %0d valid %0d expected %0d",
             accepted_count,
             delivered_count,
             book_busy_q,
             ev_valid,
             stim.expect_queue.size()
             ));
        break;
      end
    end
    @(posedge clk);
  endtask

  // output check and book stand-in
  int unsigned reason_seen[reason_e];
  int unsigned nonzero_levels;

  function automatic void check_output(input vevent_t got);
    expect_t item;
    vevent_t expected;
    vevent_t masked;
    if (stim.expect_queue.size() == 0) begin
      fail("validated event with none expected");
      return;
    end
    item = stim.expect_queue.pop_front();
    expected = item.expected;
    reason_seen[expected.reject]++;
    if (item.check_level && expected.level != 0) nonzero_levels++;
    masked = got;
    if (!item.check_level) masked.level = '0;
    if (masked !== expected) begin
      fail($sformatf(
           "seq %0d: got reject %s level %0d status %s cfg %p sets %0d/%0d, expected reject %s level %0d status %s cfg %p sets %0d/%0d",
           expected.ev.seq,
           got.reject.name(),
           got.level,
           got.admin_status.name(),
           got.cfg,
           got.set0,
           got.set1,
           expected.reject.name(),
           expected.level,
           expected.admin_status.name(),
           expected.cfg,
           expected.set0,
           expected.set1
           ));
      if (got.ev !== expected.ev) fail("event payload differs");
    end
  endfunction

  // counters and the busy flag change by NBA, so every reader at an edge sees the values before it
  bit book_busy_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted_count <= 0;
    end else if (ev_valid && ev_ready) begin
      accepted_count <= accepted_count + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delivered_count <= 0;
      book_busy_q <= 1'b0;
    end else begin
      automatic bit uncross_reported = 1'b0;
      if (vev_valid && vev_ready) begin
        book_slot_t slot;
        delivered_count <= delivered_count + 1;
        slot.expected = stim.expect_queue.size() != 0 ? stim.expect_queue[0].expected : '0;
        if (stim.expect_queue.size() != 0) slot.outcome = stim.expect_queue[0];
        check_output(vev);
        slot.done_cycle = 32'(cycle) + $urandom_range(1, book_delay_max);
        book_slots.push_back(slot);
      end
      if (book_slots.size() != 0 && 32'(cycle) >= book_slots[0].done_cycle) begin
        book_slot_t done_slot;
        done_slot = book_slots.pop_front();
        instr_stimulus::model_book_effect(done_slot.expected, book_resting);
        if (done_slot.expected.uncross) begin
          uncross_reported = 1'b1;
          uncross_done      <= 1'b1;
          uncross_status    <= done_slot.outcome.uncross_status;
          uncross_ref_valid <= done_slot.outcome.uncross_ref_valid;
          uncross_ref_price <= done_slot.outcome.uncross_ref_price;
          uncross_open      <= 1'b0;
          uncrosses_done++;
        end
      end
      if (!uncross_reported) begin
        uncross_done      <= 1'b0;
        uncross_status    <= commit_status_e'($urandom());
        uncross_ref_valid <= $urandom_range(1);
        uncross_ref_price <= price_t'($urandom());
      end
      if (vev_valid && vev_ready && vev.uncross) uncross_open <= 1'b1;
      vev_ready   <= $urandom_range(99) < ready_percent;
      book_idle   <= book_slots.size() == 0;
      book_busy_q <= book_slots.size() != 0;
      for (int i = 0; i < NumInstruments; i++) instr_empty[i] <= book_resting[i] == 0;
    end
  end

  // nothing is accepted from the uncross command's handshake until the uncross is done
  bit          uncross_open;
  bit          uncross_taken_q;
  int unsigned uncrosses_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      uncross_taken_q <= 1'b0;
    end else begin
      if (ev_valid && ev_ready && (uncross_taken_q || uncross_open)) begin
        fail($sformatf("seq %0d accepted during an uncross", ev.seq));
      end
      if (ev_valid && ev_ready && stim.uncross_seqs.exists(ev.seq)) begin
        uncross_taken_q <= 1'b1;
      end else if (uncross_done) begin
        uncross_taken_q <= 1'b0;
      end
    end
  end

  // table changes only while nothing is ahead in the book
  trading_state_e state_seen [NumInstruments];
  bucket_shift_t  shift_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NumInstruments; i++) begin
        if (instr_state[i] !== state_seen[i] && check_quiet_on_accept) begin
          if (accepted_count != delivered_count || book_busy_q) begin
            fail($sformatf("instrument %0d changed state with events ahead", i));
          end
        end
        state_seen[i] <= instr_state[i];
      end
      if (bucket_shift !== shift_seen && (accepted_count != delivered_count || book_busy_q)) begin
        fail("bucket shift changed with events ahead");
      end
      shift_seen <= bucket_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    rst_n = 1'b0;
    ev_valid = 1'b0;
    ev = '0;
    shadow_wr = '0;
    shadow_rd_en = 1'b0;
    shadow_rd_instrument = '0;
    shadow_rd_field = '0;
    live_rd_en = 1'b0;
    live_rd_instrument = '0;
    live_rd_field = '0;
    cfg_rd_en = 1'b0;
    cfg_rd_instrument = '0;
    wheel_empty = 1'b1;
    book_idle = 1'b1;
    instr_empty = '1;
    vev_ready = 1'b0;
    book_slots.delete();
    uncross_done = 1'b0;
    uncross_status = CMT_OK;
    uncross_ref_valid = 1'b0;
    uncross_ref_price = '0;
    uncross_open = 1'b0;
    stim.expect_queue.delete();
    stim.items.delete();
    for (int i = 0; i < NumInstruments; i++) begin
      book_resting[i] = 0;
      state_seen[i]   = TS_HALTED;
    end
    shift_seen = bucket_shift_t'(ShiftAtReset);
    stim.model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic test_validate();
    stim.add_market_setup();
    for (int i = 0; i < 30000; i++) stim.add_random_event(3);
    for (int i = 0; i < NumInstruments; i++) begin
      stim.add_cfg_read(i);
      for (int field = 0; field < 10; field++) stim.add_shadow_read(i, field);
    end
    run_items();
  endtask

  // level index over the whole band of many random configurations
  task automatic test_level();
    for (int round = 0; round < 150; round++) begin
      int instrument = $urandom_range(NumInstruments - 1);
      instr_cfg_t cfg = stim.random_cfg();
      longint levels;
      cfg.lot = 1;
      cfg.max_qty = 32'hFFFF_FFFF;
      stim.add_admin(ADM_STATE, instrument, TS_HALTED);
      stim.add_order(MSG_MASS_CANCEL, instrument, ORD_LIMIT, SIDE_BOTH, 0, 0);
      stim.add_config(instrument, cfg);
      stim.add_admin(ADM_COMMIT, instrument);
      stim.add_admin(ADM_STATE, instrument, TS_CONTINUOUS);
      levels = (instr_stimulus::sx(cfg.band_high) - instr_stimulus::sx(cfg.band_low)) /
          instr_stimulus::sx(cfg.tick) + 1;
      for (longint level = 0; level < levels; level++) begin
        longint price = instr_stimulus::sx(cfg.band_low) + level * instr_stimulus::sx(cfg.tick);
        stim.add_order($urandom_range(1) ? MSG_NEW : MSG_REPLACE, instrument, ORD_IOC, SIDE_BUY,
                       32'(price), 1);
        if (instr_stimulus::sx(cfg.tick) > 1 && $urandom_range(3) == 0) begin
          stim.add_order(MSG_REPLACE, instrument, ORD_LIMIT, SIDE_SELL, 32'(price + 1), 1);
          stim.add_order(MSG_NEW, instrument, ORD_FOK, SIDE_SELL, 32'(price - 1), 1);
        end
      end
      stim.add_order(MSG_NEW, instrument, ORD_MARKET, SIDE_BUY, $urandom(), 1);
      stim.add_order(MSG_NEW, instrument, ORD_MARKET, SIDE_SELL, $urandom(), 1);
    end
    run_items();
  endtask

  localparam int unsigned Bucket = 1 << ShiftAtReset;
  localparam int unsigned DwellEdges[16] = '{
      0,
      1,
      2,
      Bucket - 1,
      Bucket,
      Bucket + 1,
      Bucket + 2,
      1536,
      2 * Bucket,
      2 * Bucket + 1,
      14 * Bucket,
      14 * Bucket + 1,
      14 * Bucket + 2,
      15 * Bucket - 1,
      15 * Bucket,
      3 * Bucket
  };
  int unsigned dwell_edges[16] = DwellEdges;

  // A live read enabled in the cycle a commit writes the entry returns the entry before it. That
  // cycle ends with the edge that moves last_commit_instrument to the committed instrument.
  task automatic check_live_read_race(input instr_cfg_t cfg);
    int instrument = 1;
    bit commit_done = 1'b0;
    logic [31:0] data_seen[$];
    instr_field_t instrument_seen[$];
    int first = -1;
    if (last_commit_instrument === instr_field_t'(instrument))
      fail("race check needs another instrument");
    stim.add_commit(instrument, cfg, CMT_OK);
    fork
      begin
        run_items();
        commit_done = 1'b1;
      end
      begin
        live_rd_en = 1'b1;
        live_rd_instrument = instr_t'(instrument);
        live_rd_field = 4'd0;
        while (!commit_done) begin
          @(negedge clk);
          data_seen.push_back(live_rd_data);
          instrument_seen.push_back(last_commit_instrument);
        end
        live_rd_en = 1'b0;
      end
    join
    foreach (instrument_seen[i]) begin
      if (first < 0 && instrument_seen[i] === instr_field_t'(instrument)) first = i;
    end
    if (first < 1 || first + 1 >= data_seen.size()) fail("race check saw no commit");
    for (int i = 0; i <= first; i++) begin
      if (data_seen[i] !== '0) fail($sformatf("live tick %h before the commit", data_seen[i]));
    end
    if (data_seen[first+1] !== 32'(cfg.tick)) begin
      fail($sformatf("live tick %h after the commit, expected %h", data_seen[first+1], cfg.tick));
    end
    for (int field = 0; field < 10; field++) stim.add_live_read(instrument, field);
    run_items();
  endtask

  task automatic test_commit();
    instr_cfg_t good;
    instr_cfg_t cfg;
    int target = NumInstruments - 1;
    good = '0;
    good.tick = 5;
    good.lot = 10;
    good.band_low = -100;
    good.band_high = 2455;  // 511 ticks
    good.max_qty = 1000;
    good.dwell = 15 << ShiftAtReset;
    good.mrt_mode = MRT_REJECT;
    check_live_read_race(good);

    // state before any commit
    stim.add_admin(ADM_STATE, 0, TS_CONTINUOUS);
    stim.expect_status(CMT_BAD_TICK);
    stim.add_admin(ADM_STATE, 0, TS_HALTED);
    stim.expect_status(CMT_OK);
    stim.add_order(MSG_NEW, 0, ORD_LIMIT, SIDE_BUY, 0, 10);
    stim.add_admin(ADM_STATE, NumInstruments, TS_HALTED);
    stim.expect_status(CMT_BAD_INSTRUMENT);
    stim.add_admin(ADM_COMMIT, 255);
    stim.expect_status(CMT_BAD_INSTRUMENT);
    stim.add_admin(ADM_STATE, 0, TS_AUCTION);
    stim.expect_status(CMT_BAD_TICK);
    stim.add_admin(ADM_STATE, 0, trading_state_e'(3));
    stim.expect_status(CMT_BAD_STATE);

    // realignment limit at dwell boundaries, with 1,024 ns buckets
    cfg = good;
    foreach (dwell_edges[i]) begin
      cfg.dwell = dwell_edges[i];
      stim.add_commit(1, cfg, CMT_OK);
      stim.add_cfg_read(1);
    end
    if (instr_stimulus::model_clear_from(1536, 10) != 3)
      $fatal(1, "model clear limit wrong for 1,536 ns");

    // each commit check, in order
    cfg = good;
    cfg.tick = 0;
    stim.add_commit(target, cfg, CMT_BAD_TICK);
    cfg.tick = -5;
    stim.add_commit(target, cfg, CMT_BAD_TICK);
    cfg = good;
    cfg.lot = 0;
    cfg.band_low = 10;
    cfg.band_high = 9;
    stim.add_commit(target, cfg, CMT_BAD_LOT);
    cfg = good;
    cfg.band_low = 10;
    cfg.band_high = 9;
    stim.add_commit(target, cfg, CMT_BAD_BAND);
    cfg = good;
    cfg.band_high = 2454;
    stim.add_commit(target, cfg, CMT_BAD_BAND);
    cfg = good;
    cfg.band_high = 2460;  // 512 ticks
    cfg.dwell = '1;
    stim.add_commit(target, cfg, CMT_BAND_TOO_WIDE);
    cfg = good;
    cfg.dwell = (15 << ShiftAtReset) + 1;
    stim.add_commit(target, cfg, CMT_DWELL_TOO_LONG);
    cfg = good;
    cfg.band_low = 32'h8000_0000;
    cfg.band_high = 32'h7FFF_FFFF;
    cfg.tick = 1;
    stim.add_commit(target, cfg, CMT_BAND_TOO_WIDE);
    cfg.tick = 16843009;  // (2^32 - 1) / 255
    stim.add_commit(target, cfg, CMT_OK);
    stim.add_admin(ADM_STATE, target, TS_CONTINUOUS);
    stim.expect_status(CMT_OK);
    stim.add_order(MSG_NEW, target, ORD_LIMIT, SIDE_BUY, 32'h7FFF_FFFF, 10);
    stim.add_order(MSG_NEW, target, ORD_LIMIT, SIDE_BUY, 32'h8000_0000, 10);
    stim.add_order(MSG_NEW, target, ORD_LIMIT, SIDE_BUY, 32'h8000_0000 + 16843009 * 100, 10);
    stim.add_order(MSG_NEW, target, ORD_LIMIT, SIDE_BUY, 32'h8000_0000 + 16843009 * 100 + 1, 10);
    stim.add_admin(ADM_COMMIT, target);
    stim.expect_status(CMT_NOT_HALTED);
    stim.add_admin(ADM_STATE, target, TS_HALTED);

    // book not empty only when the shape changes
    stim.add_order(MSG_CANCEL, target, ORD_LIMIT, SIDE_BUY, 0, 0);
    stim.add_order(MSG_CANCEL, target, ORD_LIMIT, SIDE_BUY, 0, 0);
    stim.add_order(MSG_CANCEL, target, ORD_LIMIT, SIDE_BUY, 0, 0);
    stim.add_admin(ADM_STATE, target, TS_CONTINUOUS);
    stim.add_order(MSG_NEW, target, ORD_LIMIT, SIDE_SELL, 32'h8000_0000, 10);
    stim.add_admin(ADM_STATE, target, TS_HALTED);
    cfg.dwell   = 100;
    cfg.max_qty = 5000;
    stim.add_commit(target, cfg, CMT_OK);
    cfg.dwell = 99;
    stim.add_commit(target, cfg, CMT_OK);
    cfg.tick = 1;
    cfg.band_high = 32'h8000_0000 + 511;
    stim.add_commit(target, cfg, CMT_BOOK_NOT_EMPTY);
    stim.add_order(MSG_MASS_CANCEL, InstrAll, ORD_LIMIT, SIDE_BOTH, 0, 0);
    stim.add_admin(ADM_COMMIT, target);
    stim.expect_status(CMT_OK);
    stim.add_cfg_read(target);

    // raised dwell, MRT off and on again
    cfg.dwell = 200;
    stim.add_config(target, cfg);
    stim.add_admin(ADM_COMMIT, target);
    cfg.mrt_mode = MRT_OFF;
    stim.add_config(target, cfg);
    stim.add_admin(ADM_COMMIT, target);
    cfg.mrt_mode = MRT_DEFER;
    stim.add_config(target, cfg);
    stim.add_admin(ADM_COMMIT, target);
    stim.add_cfg_read(target);

    // bucket shift
    stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 5);
    stim.expect_status(CMT_BAD_SHIFT);
    stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 21);
    stim.expect_status(CMT_BAD_SHIFT);
    stim.add_admin(ADM_STATE, target, TS_CONTINUOUS);
    stim.add_order(MSG_NEW, target, ORD_LIMIT, SIDE_SELL, 32'h8000_0000, 10);
    stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 12);
    stim.expect_status(CMT_BOOK_NOT_EMPTY);
    stim.add_order(MSG_CANCEL, target, ORD_LIMIT, SIDE_BUY, 0, 0);
    stim.add_wheel(1'b0);
    stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 12);
    stim.expect_status(CMT_WHEEL_NOT_EMPTY);
    stim.add_wheel(1'b1);
    stim.add_admin(ADM_STATE, target, TS_HALTED);
    cfg.dwell = 15 << 8;
    stim.add_commit(target, cfg, CMT_OK);
    stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 7);
    stim.expect_status(CMT_DWELL_TOO_LONG);
    stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 8);
    stim.expect_status(CMT_OK);
    for (int i = 0; i < NumInstruments; i++) stim.add_cfg_read(i);
    cfg.dwell = (15 << 8) + 1;
    stim.add_commit(target, cfg, CMT_DWELL_TOO_LONG);
    stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 20);
    stim.expect_status(CMT_OK);
    stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 6);
    stim.expect_status(CMT_DWELL_TOO_LONG);
    stim.add_admin(ADM_SESSION_UP, 0);
    stim.expect_status(CMT_OK);
    stim.add_admin(ADM_SESSION_DOWN, 3);
    stim.expect_status(CMT_OK);
    for (int i = 0; i < NumInstruments; i++) stim.add_cfg_read(i);

    // random commits against the model
    for (int i = 0; i < 400; i++) begin
      int instrument = $urandom_range(NumInstruments - 1);
      instr_cfg_t random = stim.random_cfg();
      if ($urandom_range(3) == 0) random.tick = price_t'($urandom());
      if ($urandom_range(3) == 0) random.band_high = price_t'($urandom());
      if ($urandom_range(5) == 0) random.lot = 0;
      if ($urandom_range(3) == 0) random.dwell = $urandom_range(0, 16 << 20);
      stim.add_config(instrument, random);
      stim.add_admin(ADM_COMMIT, instrument);
      stim.add_shadow_read(instrument, $urandom_range(15));
      stim.add_live_read(instrument, $urandom_range(15));
      if ($urandom_range(3) == 0)
        stim.add_admin(ADM_STATE, instrument, trading_state_e'($urandom_range(3)));
      if ($urandom_range(7) == 0)
        stim.add_admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, $urandom_range(4, 22));
      if ($urandom_range(1) == 0)
        stim.add_order(MSG_NEW, instrument, ORD_LIMIT, SIDE_BUY, stim.random_price(instrument),
                       stim.random_qty(instrument));
      if ($urandom_range(1) == 0)
        stim.add_order(MSG_MASS_CANCEL, instrument, ORD_LIMIT, SIDE_BOTH, 0, 0);
    end
    for (int i = 0; i < NumInstruments; i++) stim.add_cfg_read(i);
    run_items();
    if (last_commit_status !== expect_last_commit_status()) begin
      fail($sformatf("last commit status %s", last_commit_status.name()));
    end
  endtask

  function automatic commit_status_e expect_last_commit_status();
    return last_commit_seen;
  endfunction

  commit_status_e last_commit_seen = CMT_OK;

  always @(posedge clk) begin
    if (vev_valid && vev_ready && vev.ev.kind == EV_ADMIN && vev.ev.admin.op == ADM_COMMIT) begin
      last_commit_seen <= vev.admin_status;
    end
  end

  // refused commits of instruments past the table, each after a commit of a real instrument
  task automatic test_commit_refused();
    int unsigned refused[3] = '{64, 128, 255};
    foreach (refused[i]) begin
      stim.add_config(1, stim.random_cfg());
      stim.add_admin(ADM_COMMIT, 1);
      run_items();
      if (last_commit_instrument !== instr_field_t'(1)) begin
        fail($sformatf("last commit instrument %0d after a commit of 1", last_commit_instrument));
      end

      stim.add_admin(ADM_COMMIT, refused[i]);
      stim.expect_status(CMT_BAD_INSTRUMENT);
      run_items();
      if (last_commit_status !== CMT_BAD_INSTRUMENT) begin
        fail($sformatf(
             "last commit status %s after a commit of %0d", last_commit_status.name(), refused[i]));
      end
      if (last_commit_instrument !== instr_field_t'(refused[i])) begin
        fail($sformatf(
             "last commit instrument %0d after a commit of %0d", last_commit_instrument, refused[i]
             ));
      end
    end
  endtask

  // admin events wait for the book: an add right before halt and a tick commit
  task automatic test_ordering();
    instr_cfg_t cfg;
    instr_cfg_t wider;
    cfg = '0;
    cfg.tick = 10;
    cfg.lot = 1;
    cfg.band_low = 1000;
    cfg.band_high = 2000;
    cfg.max_qty = 100;
    wider = cfg;
    wider.tick = 5;
    for (int round = 0; round < 60; round++) begin
      int instrument = $urandom_range(NumInstruments - 1);
      stim.add_config(instrument, cfg);
      stim.add_admin(ADM_STATE, instrument, TS_HALTED);
      stim.add_order(MSG_MASS_CANCEL, instrument, ORD_LIMIT, SIDE_BOTH, 0, 0);
      stim.add_admin(ADM_COMMIT, instrument);
      stim.expect_status(CMT_OK);
      stim.add_admin(ADM_STATE, instrument, TS_CONTINUOUS);
      stim.add_order(MSG_NEW, instrument, ORD_LIMIT, SIDE_BUY, 1500, 10);
      stim.add_order(MSG_NEW, instrument, ORD_LIMIT, SIDE_BUY, 1505, 10);
      stim.add_admin(ADM_STATE, instrument, TS_HALTED);
      stim.add_order(MSG_NEW, instrument, ORD_LIMIT, SIDE_BUY, 1500, 10);
      stim.add_shadow_write(instrument, 0, wider.tick);
      stim.add_admin(ADM_COMMIT, instrument);
      stim.expect_status(CMT_BOOK_NOT_EMPTY);
      stim.add_order(MSG_CANCEL, instrument, ORD_LIMIT, SIDE_BUY, 0, 0);
      stim.add_admin(ADM_COMMIT, instrument);
      stim.expect_status(CMT_OK);
      stim.add_order(MSG_NEW, instrument, ORD_LIMIT, SIDE_BUY, 1505, 10);
      stim.add_admin(ADM_STATE, instrument, TS_CONTINUOUS);
      stim.add_order(MSG_NEW, instrument, ORD_LIMIT, SIDE_BUY, 1505, 10);
      stim.add_order(MSG_REPLACE, instrument, ORD_LIMIT, SIDE_SELL, 1995, 10);
      for (int i = 0; i < 20; i++) stim.add_random_event(10);
    end
    run_items();
  endtask

  // state changes in every direction, each followed by every order kind
  task automatic add_state_round(input int instrument, input trading_state_e target,
                                 input int unsigned crossed_percent);
    stim.crossed_percent = crossed_percent;
    stim.add_admin(ADM_STATE, instrument, target);
    stim.expect_status(CMT_OK);
    stim.crossed_percent = 0;
    for (int kind = 0; kind < 4; kind++) begin
      stim.add_order(MSG_NEW, instrument, order_type_e'(kind), side_scope_e'($urandom_range(1)),
                     stim.random_price(instrument), 10);
    end
    stim.add_order(MSG_REPLACE, instrument, ORD_LIMIT, SIDE_SELL, stim.random_price(instrument),
                   20);
    stim.add_order(MSG_CANCEL, instrument, ORD_LIMIT, SIDE_BUY, 0, 0);
    stim.add_cfg_read(instrument);
    stim.add_shadow_read(instrument, 8);
  endtask

  task automatic test_states();
    instr_cfg_t cfg;
    cfg = '0;
    cfg.tick = 5;
    cfg.lot = 1;
    cfg.band_low = 100;
    cfg.band_high = 600;
    cfg.max_qty = 1000;
    cfg.ref_price = 300;
    for (int i = 0; i < NumInstruments; i++) begin
      stim.add_config(i, cfg);
      stim.add_admin(ADM_STATE, i, TS_HALTED);
      stim.add_admin(ADM_COMMIT, i);
    end
    for (int from = 0; from < 3; from ++) begin
      for (int to = 0; to < 3; to++) begin
        for (int crossed = 0; crossed < 2; crossed++) begin
          int instrument = $urandom_range(NumInstruments - 1);
          add_state_round(instrument, trading_state_e'(from), 0);
          add_state_round(instrument, trading_state_e'(to), crossed * 100);
        end
      end
    end
    for (int round = 0; round < 300; round++) begin
      add_state_round($urandom_range(NumInstruments - 1), trading_state_e'($urandom_range(2)), 30);
      if ($urandom_range(3) == 0) stim.add_random_event(5);
    end
    stim.add_admin(ADM_STATE, 0, trading_state_e'(3));
    stim.expect_status(CMT_BAD_STATE);
    run_items();
    $display("%0d uncrosses reported", uncrosses_done);
    if (uncrosses_done < 60) fail("too few uncrosses");
  endtask

  // steady-state rate and latency with the book always ready
  task automatic test_throughput();
    longint unsigned start_cycle;
    longint unsigned stop_cycle;
    int unsigned count = 4000;
    stim.add_market_setup();
    run_items();
    ready_percent = 100;
    gap_percent = 0;
    book_delay_max = 1;
    for (int i = 0; i < count; i++) stim.add_random_event(0);
    start_cycle = cycle;
    run_items();
    stop_cycle = cycle;
    $display("throughput: %0d events in %0d cycles", count, stop_cycle - start_cycle);
    if (stop_cycle - start_cycle > count + 40) fail("less than one event per cycle");
    $display("latency: event handshake to vev_valid %0d cycles", measured_latency);
    if (measured_latency != ExpectedLatency) fail($sformatf("latency %0d", measured_latency));
  endtask

  int unsigned measured_latency;
  longint unsigned accept_cycles[$];

  always @(posedge clk) begin
    if (rst_n && ev_valid && ev_ready) accept_cycles.push_back(cycle);
    if (rst_n && vev_valid && vev_ready && accept_cycles.size() != 0) begin
      longint unsigned accepted_at;
      accepted_at = accept_cycles.pop_front();
      if (!vev_wait) measured_latency = 32'(cycle - accepted_at);
    end
  end

  // vev_valid was already high before this cycle's handshake
  bit vev_wait;
  always @(posedge clk) vev_wait <= vev_valid && !vev_ready;

  // reset in mid-traffic, then an event in the first cycle after reset
  task automatic test_reset();
    stim.add_market_setup();
    for (int i = 0; i < 3000; i++) stim.add_random_event(5);
    fork
      run_items();
      begin
        repeat (2000 + $urandom_range(2000)) @(posedge clk);
      end
    join_any
    disable fork;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    ev_valid = 1'b0;
    #(ClockPeriod);
    reset_all();
    if (bucket_shift !== bucket_shift_t'(ShiftAtReset)) fail("bucket shift after reset");
    if (vev_valid !== 1'b0) fail("vev_valid after reset");
    for (int i = 0; i < NumInstruments; i++) begin
      if (instr_state[i] !== TS_HALTED) fail("state after reset");
    end
    if (last_commit_status !== CMT_OK) fail("commit status after reset");
    stim.add_order(MSG_NEW, 0, ORD_LIMIT, SIDE_BUY, 0, 0);
    stim.add_shadow_read(0, 0);
    stim.add_cfg_read(0);
    stim.add_config(1, stim.random_cfg());
    stim.add_admin(ADM_COMMIT, 1);
    stim.add_admin(ADM_STATE, 1, TS_CONTINUOUS);
    for (int i = 0; i < 2000; i++) stim.add_random_event(5);
    gap_percent = 0;
    run_items(1'b1);
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "validate";
    void'($urandom(seed));
    gap_percent = 20;
    ready_percent = 70;
    book_delay_max = 12;
    check_quiet_on_accept = 1'b1;
    reset_all();
    case (test_name)
      "validate": test_validate();
      "level": begin
        gap_percent = 5;
        ready_percent = 90;
        book_delay_max = 3;
        test_level();
      end
      "commit": test_commit();
      "commit_refused": test_commit_refused();
      "ordering": begin
        test_ordering();
        ready_percent = 100;
        book_delay_max = 1;
        gap_percent = 0;
        test_ordering();
        ready_percent  = 20;
        book_delay_max = 40;
        test_ordering();
      end
      "throughput": test_throughput();
      "states": test_states();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (5) @(posedge clk);
    if (stim.expect_queue.size() != 0)
      fail($sformatf("%0d events never came out", stim.expect_queue.size()));
    $display("%0d validated events checked, %0d accepted at a level above 0", delivered_count,
             nonzero_levels);
    foreach (reason_seen[reason]) $display("  %s: %0d", reason.name(), reason_seen[reason]);
    finish_test();
  end

endmodule
