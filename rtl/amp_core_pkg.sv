// Records and report builders shared by the stages of the match core.
package amp_core_pkg;
  import amp_pkg::*;

  // ---------------------------------------------------------------------------
  // BOOK STAGES
  // ---------------------------------------------------------------------------
  localparam int unsigned LookupStages = 6;  // stages 0 to 5, up to the decision
  localparam int unsigned UpdateStages = 4;  // stages 6 to 9, writes and reports
  localparam int unsigned BookStages = LookupStages + UpdateStages;
  localparam int unsigned ItemsPerEvent = 3;  // most items a book stage event emits
  localparam int unsigned ItemsPerFill = 4;  // two fills, a trade and a level update
  localparam int unsigned DueEndWidth = DwellWidth + 1;  // holds one bucket plus a dwell

  typedef enum logic [3:0] {
    OP_NEW         = 4'd0,
    OP_CANCEL      = 4'd1,
    OP_REPLACE     = 4'd2,
    OP_MASS_CANCEL = 4'd3,
    OP_ADMIN       = 4'd4,
    OP_LANE_DOWN   = 4'd5,
    OP_TIME        = 4'd6,
    OP_HCANCEL     = 4'd7,  // cancel by handle, from the wheel or a walk
    OP_WALK_END    = 4'd8   // closes a walk, gives its summary
  } core_op_e;

  // ---------------------------------------------------------------------------
  // WALKS AND WHEEL FIRINGS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    HC_FIRE  = 2'd0,  // due deferred cancel: cancels only the same order, still resting
    HC_MASS  = 2'd1,  // mass cancel: MRT by the order's own live settings, pending orders skipped
    HC_FORCE = 2'd2   // disconnect, session down or purge: ignores MRT
  } hcancel_kind_e;

  // one order of a walk or one wheel firing, as issued into the book stages
  typedef struct packed {
    hcancel_kind_e kind;
    handle_t       handle;
    instr_t        instrument;      // the order's instrument and side
    logic          side;
    seq_t          entry_seq;       // fire: entry of the order the cancel was meant for
    seq_t          seq;             // fire: the deferred cancel; walk: the walking event
    ts_t           ts;              // fire: due boundary; walk: the walking event's time
    logic          session_filter;  // level walk of a mass cancel: pass over other sessions
    gsession_t     session;
    reason_e       reason;          // MASS_CANCEL, DISCONNECT, PURGE or DEFERRED
    event_cfg_t    cfg;             // live settings of the order's instrument
  } hcancel_t;

  typedef enum logic [1:0] {
    WALK_MASS    = 2'd0,  // mass cancel of one session
    WALK_SESSION = 2'd1,  // SESSION_DOWN with the cancel flag
    WALK_LANE    = 2'd2,  // lane-down event
    WALK_PURGE   = 2'd3   // STATE to halted with the purge flag
  } walk_kind_e;

  typedef struct packed {
    walk_kind_e   kind;
    lane_t        lane;
    session_t     session;
    instr_field_t instrument;  // InstrAll for every instrument
    side_scope_e  side;
    seq_t         seq;
    ts_t          ts;
  } walk_cmd_t;

  // outcome counts of a walk, reported by MASS_SUMMARY
  typedef struct packed {
    count_t cancelled;
    count_t deferred;
    count_t kept;     // ineligible and left resting
    count_t skipped;  // a deferred cancel already waits
  } walk_counts_t;

  typedef enum logic [3:0] {
    ACT_NONE           = 4'd0,
    ACT_REJECT         = 4'd1,
    ACT_REST           = 4'd2,   // new order rests
    ACT_NO_REST        = 4'd3,   // IOC, FOK or market order with nothing to take
    ACT_FILL_NEW       = 4'd4,   // crossing new order, goes to the fill loop
    ACT_CANCEL         = 4'd5,
    ACT_REPLACE_FILLED = 4'd6,
    ACT_KEEP           = 4'd7,   // same price and lower quantity, keeps its place
    ACT_REQUEUE        = 4'd8,   // same level, back to the tail
    ACT_MOVE           = 4'd9,   // other level, does not cross
    ACT_FILL_REPLACE   = 4'd10,  // other level that crosses, goes to the fill loop
    ACT_ADMIN          = 4'd11,
    ACT_SUMMARY        = 4'd12,
    ACT_DEFER          = 4'd13,  // cancel goes into the wheel, the order stays
    ACT_LATE           = 4'd14   // due deferred cancel found its order gone
  } core_action_e;

  // outcome of one order of a walk, for the summary counts
  typedef enum logic [2:0] {
    WALK_COUNT_NONE,
    WALK_COUNT_CANCELLED,
    WALK_COUNT_DEFERRED,
    WALK_COUNT_KEPT,
    WALK_COUNT_SKIPPED
  } walk_count_e;

  typedef logic [DueEndWidth-1:0] due_end_t;

  // event as it travels through the book stages
  typedef struct packed {
    core_op_e      op;
    logic          crossing;         // classified as crossing at issue
    level_t        start_level;      // best opposite level at issue
    level_t        limit_level;      // message level, or the band edge for a market order
    vevent_t       vev;
    bucket_stamp_t stamp;
    logic          closed;           // engine session closed
    dir_resp_t     dir;
    level_ptr_t    new_ptr;          // level of the message price
    logic          new_occupied;
    agg_qty_t      new_agg;
    level_mrt_t    new_mrt;          // realigned
    order_rec_t    rec;
    order_qty_t    qty;
    handle_ptr_t   next;
    handle_ptr_t   prev;
    logic          mismatch;
    logic          same_level;
    logic          qty_filled;       // new quantity at or below the filled quantity
    logic          qty_lower;        // new quantity below the order quantity
    qty_t          old_leaves;
    qty_t          new_leaves;
    ts_t           entry_limit;      // latest eligible entry time
    logic          limit_borrow;
    logic          limit_underflow;
    logic          eligible;
    price_t        old_price;
    core_action_e  action;
    reason_e       reason;
    qty_t          leaves;           // open quantity of the event's order after fills
    qty_t          filled;
    hcancel_kind_e hc_kind;          // cancel by handle, handle in dir.handle
    seq_t          hc_entry_seq;
    logic          hc_filter;        // pass over orders of other sessions
    reason_e       hc_reason;
    walk_count_e   hc_count;
    walk_kind_e    walk_kind;        // walk end
    walk_counts_t  walk_counts;
    logic          due_carry;        // entry time plus dwell minus one, low half first
    ts_t           due_sum;
    due_end_t      due_end_low;      // low bits of the first entry time past the last bucket
    logic          due_past_end;     // the due bucket would lie past the end of 64-bit time
  } book_ev_t;

  // items a book stage event emits from stage 7
  typedef enum logic [3:0] {
    ITEM_NONE,
    ITEM_REJECT,
    ITEM_ACK_NEW,
    ITEM_ACK_CANCEL,
    ITEM_ACK_REPLACE,
    ITEM_CANCELLED,
    ITEM_OLD_LEVEL,
    ITEM_NEW_LEVEL,
    ITEM_ADMIN,
    ITEM_STATE,
    ITEM_SUMMARY,
    ITEM_DEFERRED,
    ITEM_DEFER_LATE
  } item_e;

  // results of stage 6 that stages 7 to 9 need
  typedef struct packed {
    handle_t                   handle;
    logic                      append_late;    // move or requeue, links to the new tail in stage 8
    level_ptr_t                old_ptr;
    agg_qty_t                  old_agg;
    level_mrt_t                old_mrt;
    logic                      old_write;
    logic                      old_clear;
    level_ptr_t                new_ptr;
    agg_qty_t                  new_agg;
    logic                      rest_new;
    reason_e                   cancel_reason;
    item_e [ItemsPerEvent-1:0] items;
    logic [1:0]                item_count;
  } update_t;

  // crossing order handed to the fill loop
  typedef struct packed {
    logic        dry;              // FOK pass that writes nothing
    logic        ends_event;       // no item follows the fill loop's own
    logic        side;             // aggressor side
    instr_t      instrument;
    level_t      start_level;
    level_t      limit_level;
    qty_t        leaves;
    qty_t        filled;
    order_type_e order_type;
    lane_t       lane;
    session_t    session;
    coid_t       coid;
    seq_t        seq;
    ts_t         ts;
    price_t      band_low;
    price_t      tick;
    account_t    account;          // message account, or the stored one for a replace
    stp_mode_e   stp_mode;
    mrt_mode_e   mrt_mode;
    ts_t         entry_limit;      // latest eligible entry time
    logic        limit_underflow;
  } fill_start_t;

  typedef struct packed {
    logic killed;   // FOK pass found too little
    logic stopped;  // self-trade prevention cancelled the remainder
    qty_t leaves;
    qty_t filled;
  } fill_result_t;

  // level found by the fill loop's lookahead, with its head order
  typedef struct packed {
    level_t     level;
    price_t     price;
    level_ptr_t ptr;
    agg_qty_t   agg;
    order_rec_t rec;
    order_qty_t qty;
  } level_ctx_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic core_op_e core_op(input event_t ev);
    core_op_e op;
    logic     unused_fields;
    unused_fields = ^ev;
    unique case (ev.kind)
      EV_ADMIN:     op = OP_ADMIN;
      EV_LANE_DOWN: op = OP_LANE_DOWN;
      EV_TIME:      op = OP_TIME;
      default: begin
        unique case (ev.msg.kind)
          MSG_CANCEL:      op = OP_CANCEL;
          MSG_REPLACE:     op = OP_REPLACE;
          MSG_MASS_CANCEL: op = OP_MASS_CANCEL;
          default:         op = OP_NEW;
        endcase
      end
    endcase
    return op;
  endfunction

  // at the smaller sizes only the low bits of the session field name a session
  function automatic gsession_t global_session(input lane_t lane, input session_t session);
    logic unused_bits;
    unused_bits = ^session;
    return {lane, session[LaneSessionWidth-1:0]};
  endfunction

  function automatic level_addr_t level_address(input instr_t instrument, input logic side,
                                                input level_t level);
    return {instrument, side, level};
  endfunction

  function automatic instr_field_t instrument_field(input instr_t instrument);
    instr_field_t field;
    field = '0;
    field[InstrWidth-1:0] = instrument;
    return field;
  endfunction

  // ---------------------------------------------------------------------------
  // REPORT AND MARKET-DATA BUILDERS
  // ---------------------------------------------------------------------------
  // report of the event's own order, with the message fields filled in
  function automatic report_t message_report(input vevent_t vev, input report_type_e rtype,
                                             input reason_e reason);
    report_t report;
    logic    unused_fields;
    unused_fields     = ^vev;
    report            = '0;
    report.rtype      = rtype;
    report.reason     = reason;
    report.side       = vev.ev.msg.side;
    report.order_type = vev.ev.msg.order_type;
    report.instrument = vev.ev.msg.instrument;
    report.lane       = vev.ev.lane;
    report.session    = vev.ev.msg.session;
    report.event_seq  = vev.ev.seq;
    report.ts         = vev.ev.ts;
    report.coid       = vev.ev.msg.coid;
    report.price      = vev.ev.msg.price;
    report.qty        = vev.ev.msg.qty;
    return report;
  endfunction

  // report on the order an event removes or defers, with its type, price and quantities
  function automatic report_t removal_report(input book_ev_t e, input report_type_e rtype,
                                             input reason_e reason);
    report_t report;
    logic    unused_fields;
    unused_fields     = ^e;
    report            = message_report(e.vev, rtype, reason);
    report.order_type = e.rec.order_type;
    report.price      = e.old_price;
    report.qty        = e.old_leaves;
    report.filled     = e.qty.filled;
    return report;
  endfunction

  // as above for an order named by handle, whose own key and side stand in the report
  function automatic report_t order_report(input book_ev_t e, input report_type_e rtype,
                                           input reason_e reason);
    report_t report;
    report            = removal_report(e, rtype, reason);
    report.side       = {1'b0, e.rec.side};
    report.instrument = instrument_field(e.rec.instrument);
    report.lane       = e.rec.lane;
    report.session    = e.rec.session;
    report.coid       = e.rec.coid;
    return report;
  endfunction

  function automatic report_t admin_report(input vevent_t vev);
    report_t report;
    logic    unused_fields;
    unused_fields     = ^vev;
    report            = '0;
    report.rtype      = RPT_ADMIN;
    report.instrument = vev.ev.admin.instrument;
    report.lane       = vev.ev.admin.lane[LaneWidth-1:0];
    report.session    = vev.ev.admin.session;
    report.event_seq  = vev.ev.seq;
    report.ts         = vev.ev.ts;
    report.aux        = {vev.admin_status, 4'b0000, vev.ev.admin.op, vev.ev.admin.tag};
    return report;
  endfunction

  function automatic md_t level_md(input logic side, input instr_t instrument, input seq_t seq,
                                   input price_t price, input agg_qty_t qty, input count_t count);
    md_t md;
    md            = '0;
    md.mtype      = MD_LEVEL;
    md.side       = side;
    md.instrument = instrument_field(instrument);
    md.event_seq  = seq;
    md.price      = price;
    md.qty        = qty;
    md.count      = 32'(count);
    return md;
  endfunction

  function automatic md_t trade_md(input logic side, input instr_t instrument, input seq_t seq,
                                   input price_t price, input qty_t qty,
                                   input logic [MatchIdWidth-1:0] match_id);
    md_t md;
    md            = '0;
    md.mtype      = MD_TRADE;
    md.side       = side;
    md.instrument = instrument_field(instrument);
    md.event_seq  = seq;
    md.price      = price;
    md.qty        = AggQtyWidth'(qty);
    md.count      = 32'(match_id);
    return md;
  endfunction

  function automatic md_t state_md(input vevent_t vev);
    md_t  md;
    logic unused_fields;
    unused_fields = ^vev;
    md            = '0;
    md.mtype      = MD_STATE;
    md.instrument = vev.ev.admin.instrument;
    md.state      = vev.ev.admin.state;
    md.event_seq  = vev.ev.seq;
    return md;
  endfunction

  function automatic book_out_t report_item(input report_t report, input logic last);
    book_out_t item;
    item        = '0;
    item.last   = last;
    item.report = report;
    return item;
  endfunction

  function automatic book_out_t md_item(input md_t md, input logic last);
    book_out_t item;
    item       = '0;
    item.is_md = 1'b1;
    item.last  = last;
    item.md    = md;
    return item;
  endfunction

  // one item of a book stage event
  function automatic book_out_t build_item(input item_e kind, input book_ev_t e, input update_t u,
                                           input logic last);
    report_t   report;
    book_out_t result;
    logic      unused_fields;
    unused_fields = ^{e, u};
    result = '0;
    report = message_report(e.vev, RPT_REJECT, e.reason);
    unique case (kind)
      ITEM_REJECT: begin
        result = report_item(report, last);
      end
      ITEM_ACK_NEW: begin
        report        = message_report(e.vev, RPT_ACK_NEW, RSN_NONE);
        report.leaves = e.vev.ev.msg.qty;
        result        = report_item(report, last);
      end
      ITEM_ACK_CANCEL: begin
        result = report_item(removal_report(e, RPT_ACK_CANCEL, RSN_NONE), last);
      end
      ITEM_ACK_REPLACE: begin
        report            = message_report(e.vev, RPT_ACK_REPLACE, RSN_NONE);
        report.order_type = e.rec.order_type;
        report.leaves     = e.new_leaves;
        report.filled     = e.qty.filled;
        result            = report_item(report, last);
      end
      ITEM_CANCELLED: begin
        report        = message_report(e.vev, RPT_CANCELLED, u.cancel_reason);
        report.qty    = e.leaves;
        report.filled = e.filled;
        if (e.op == OP_REPLACE) begin
          report.order_type = e.rec.order_type;
        end
        if (e.op == OP_HCANCEL) begin
          report = order_report(e, RPT_CANCELLED, u.cancel_reason);
        end else if (u.cancel_reason == RSN_REPLACE_FILLED) begin
          report = removal_report(e, RPT_CANCELLED, u.cancel_reason);
        end
        result = report_item(report, last);
      end
      ITEM_OLD_LEVEL: begin
        result = md_item(
            level_md(
                e.rec.side, e.rec.instrument, e.vev.ev.seq, e.old_price, u.old_agg, u.old_ptr.count
            ),
            last
        );
      end
      ITEM_NEW_LEVEL: begin
        result = md_item(
            level_md(
                e.vev.ev.msg.side[0],
                e.vev.instrument,
                e.vev.ev.seq,
                e.vev.ev.msg.price,
                u.new_agg,
                u.new_ptr.count
            ),
            last
        );
      end
      ITEM_ADMIN: begin
        result = report_item(admin_report(e.vev), last);
      end
      ITEM_STATE: begin
        result = md_item(state_md(e.vev), last);
      end
      ITEM_DEFERRED: begin
        if (e.op == OP_HCANCEL) begin
          report = order_report(e, RPT_DEFERRED, RSN_MASS_CANCEL);
        end else begin
          report = removal_report(e, RPT_DEFERRED, RSN_NONE);
        end
        result = report_item(report, last);
      end
      ITEM_DEFER_LATE: begin
        report            = '0;
        report.rtype      = RPT_DEFER_LATE;
        report.side       = e.vev.ev.msg.side;
        report.instrument = instrument_field(e.vev.instrument);
        report.lane       = e.vev.ev.lane;
        report.session    = e.vev.ev.msg.session;
        report.event_seq  = e.vev.ev.seq;
        report.ts         = e.vev.ev.ts;
        report.coid       = e.vev.ev.msg.coid;
        result            = report_item(report, last);
      end
      ITEM_SUMMARY: begin
        if (e.vev.ev.kind == EV_LANE_DOWN) begin
          report           = '0;
          report.rtype     = RPT_MASS_SUMMARY;
          report.reason    = RSN_DISCONNECT;
          report.lane      = e.vev.ev.lane;
          report.event_seq = e.vev.ev.seq;
          report.ts        = e.vev.ev.ts;
        end else begin
          report       = message_report(e.vev, RPT_MASS_SUMMARY, RSN_MASS_CANCEL);
          report.price = '0;
          report.qty   = '0;
        end
        report.aux    = 32'(e.walk_counts.cancelled);
        report.qty    = 32'(e.walk_counts.deferred);
        report.leaves = 32'(e.walk_counts.kept);
        report.filled = 32'(e.walk_counts.skipped);
        result        = report_item(report, last);
      end
      default: begin
        result = '0;
      end
    endcase
    return result;
  endfunction

endpackage
