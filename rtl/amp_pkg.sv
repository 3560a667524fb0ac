// Shared parameters, message layouts, records and reason codes of the engine.
package amp_pkg;

  // ---------------------------------------------------------------------------
  // SIZE CONFIGURATION
  // ---------------------------------------------------------------------------
`ifdef AMP_CFG_PROOF
  localparam int unsigned NumLanes = 2;
  localparam int unsigned NumInstruments = 1;
  localparam int unsigned NumLevels = 8;
  localparam int unsigned NumOrders = 16;
  localparam int unsigned DirSetsPerBank = 2;
  localparam int unsigned SessionsPerLane = 4;
  localparam int unsigned LaneBufferDepth = 4;
  localparam int unsigned WheelEntries = 16;
`elsif AMP_CFG_PNR
  localparam int unsigned NumLanes = 8;
  localparam int unsigned NumInstruments = 4;
  localparam int unsigned NumLevels = 512;
  localparam int unsigned NumOrders = 2048;
  localparam int unsigned DirSetsPerBank = 512;
  localparam int unsigned SessionsPerLane = 1024;
  localparam int unsigned LaneBufferDepth = 64;
  localparam int unsigned WheelEntries = 4096;
`else
  localparam int unsigned NumLanes = 8;
  localparam int unsigned NumInstruments = 64;
  localparam int unsigned NumLevels = 512;
  localparam int unsigned NumOrders = 32768;
  localparam int unsigned DirSetsPerBank = 8192;
  localparam int unsigned SessionsPerLane = 1024;
  localparam int unsigned LaneBufferDepth = 64;
  localparam int unsigned WheelEntries = 4096;
`endif

  localparam int unsigned DirBanks = 2;
  localparam int unsigned DirWays = 4;
  localparam int unsigned MrtBuckets = 16;
  localparam int unsigned WheelSlots = 16;
  localparam int unsigned NumSides = 2;

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned TsWidth = 64;
  localparam int unsigned SeqWidth = 48;
  localparam int unsigned PriceWidth = 32;
  localparam int unsigned QtyWidth = 32;
  localparam int unsigned AggQtyWidth = 48;
  localparam int unsigned CoidWidth = 64;
  localparam int unsigned AccountWidth = 16;
  localparam int unsigned SessionWidth = 10;  // session field of a lane, as carried in messages
  localparam int unsigned InstrFieldWidth = 8;  // instrument field of messages and reports
  localparam int unsigned ReasonWidth = 8;
  localparam int unsigned LaneWidth = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned LaneSessionWidth = $clog2(SessionsPerLane);
  localparam int unsigned GlobalSessionWidth = LaneWidth + LaneSessionWidth;
  localparam int unsigned InstrWidth = (NumInstruments > 1) ? $clog2(NumInstruments) : 1;
  localparam int unsigned LevelWidth = $clog2(NumLevels);
  localparam int unsigned HandleWidth = $clog2(NumOrders);
  localparam int unsigned CountWidth = HandleWidth + 1;
  localparam int unsigned WheelIndexWidth = $clog2(WheelEntries);
  localparam int unsigned WheelCountWidth = WheelIndexWidth + 1;
  localparam int unsigned WheelSlotWidth = $clog2(WheelSlots);
  localparam int unsigned DirSetWidth = (DirSetsPerBank > 1) ? $clog2(DirSetsPerBank) : 1;
  localparam int unsigned DirWayWidth = $clog2(DirWays);
  localparam int unsigned DirKeyWidth = 3 + SessionWidth + CoidWidth;  // 77 bits: lane, session, client order ID
  localparam int unsigned DwellWidth = 32;
  localparam int unsigned BucketShiftWidth = 5;
  localparam int unsigned BucketStampWidth = 16;
  localparam int unsigned HoldWindowWidth = 15;  // ns, 64 to 16,384
  localparam int unsigned TimeoutWidth = 32;  // cycles
  localparam int unsigned SkewWidth = 32;  // ns
  localparam int unsigned MatchIdWidth = 32;
  localparam int unsigned TagWidth = 16;

  localparam int unsigned MessageBytes = 64;
  localparam int unsigned IngressDataWidth = 64;
  localparam int unsigned MessageBeats = MessageBytes * 8 / IngressDataWidth;  // 8
  localparam int unsigned ReportBytes = 64;
  localparam int unsigned ReportDataWidth = 256;
  localparam int unsigned ReportBeats = ReportBytes * 8 / ReportDataWidth;  // 2
  localparam int unsigned MdBytes = 32;
  localparam int unsigned MdDataWidth = 128;
  localparam int unsigned MdBeats = MdBytes * 8 / MdDataWidth;  // 2
  localparam int unsigned AxilAddrWidth = 16;
  localparam int unsigned AxilDataWidth = 32;

  localparam int unsigned HoldWindowMin = 64;
  localparam int unsigned HoldWindowMax = 16384;
  localparam int unsigned MaxLevelSpan = NumLevels - 1;  // band width limit in ticks

  typedef logic [TsWidth-1:0] ts_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic signed [PriceWidth-1:0] price_t;
  typedef logic [QtyWidth-1:0] qty_t;
  typedef logic [AggQtyWidth-1:0] agg_qty_t;
  typedef logic [CoidWidth-1:0] coid_t;
  typedef logic [AccountWidth-1:0] account_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [SessionWidth-1:0] session_t;
  typedef logic [GlobalSessionWidth-1:0] gsession_t;
  typedef logic [InstrWidth-1:0] instr_t;
  typedef logic [InstrFieldWidth-1:0] instr_field_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [HandleWidth-1:0] handle_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ReasonWidth-1:0] reason_t;
  typedef logic [DwellWidth-1:0] dwell_t;
  typedef logic [BucketShiftWidth-1:0] bucket_shift_t;
  typedef logic [BucketStampWidth-1:0] bucket_stamp_t;
  typedef logic [DirSetWidth-1:0] dir_set_t;
  typedef logic [DirKeyWidth-1:0] dir_key_t;  // {lane (3 bits), session (10), client order ID (64)}
  typedef logic [TsWidth-1:0] bucket_t;  // engine time shifted right by the bucket shift
  typedef logic [WheelCountWidth-1:0] wheel_count_t;

  // ---------------------------------------------------------------------------
  // INGRESS MESSAGE
  // ---------------------------------------------------------------------------
  // Bytes are little-endian, byte 8k+j of a message travels in tdata[8j+7:8j]
  // of beat k. The CRC covers bytes 0 to 59 and is stored in bytes 60 to 63.
  typedef enum logic [7:0] {
    MSG_NEW         = 8'h01,
    MSG_CANCEL      = 8'h02,
    MSG_REPLACE     = 8'h03,
    MSG_MASS_CANCEL = 8'h04,
    MSG_HEARTBEAT   = 8'h05
  } msg_type_e;

  typedef enum logic [1:0] {
    ORD_LIMIT  = 2'd0,
    ORD_IOC    = 2'd1,
    ORD_FOK    = 2'd2,
    ORD_MARKET = 2'd3
  } order_type_e;

  typedef enum logic [1:0] {
    SIDE_BUY  = 2'd0,
    SIDE_SELL = 2'd1,
    SIDE_BOTH = 2'd2   // mass cancel scope only
  } side_scope_e;

  localparam logic [InstrFieldWidth-1:0] InstrAll = 8'hFF;  // mass cancel scope

  // byte offsets of the message fields
  localparam int unsigned MsgOffType = 0;  // 1 byte
  localparam int unsigned MsgOffOrderType = 1;  // 1 byte
  localparam int unsigned MsgOffSide = 2;  // 1 byte
  localparam int unsigned MsgOffInstrument = 3;  // 1 byte
  localparam int unsigned MsgOffSession = 4;  // 2 bytes
  localparam int unsigned MsgOffTimestamp = 8;  // 8 bytes
  localparam int unsigned MsgOffCoid = 16;  // 8 bytes
  localparam int unsigned MsgOffPrice = 24;  // 4 bytes, two's complement
  localparam int unsigned MsgOffQuantity = 28;  // 4 bytes
  localparam int unsigned MsgOffCrc = 60;  // 4 bytes
  // bytes 6-7, 32-59 are reserved in every type

  localparam logic [31:0] CrcPoly = 32'h04C1_1DB7;  // CRC-32, reflected, init and xorout all ones

  // accepted message, lane checker to sequencer
  typedef struct packed {
    msg_type_e    kind;
    order_type_e  order_type;
    side_scope_e  side;
    instr_field_t instrument;
    session_t     session;
    account_t     account;     // from the lane session table
    ts_t          ts;
    coid_t        coid;
    price_t       price;
    qty_t         qty;
  } lane_msg_t;

  // ---------------------------------------------------------------------------
  // REASON CODES
  // ---------------------------------------------------------------------------
  // Lane checks run in the order listed, so one reason is given per reject.
  typedef enum logic [7:0] {
    RSN_NONE           = 8'd0,
    RSN_TRUNCATED      = 8'd1,
    RSN_OVERLONG       = 8'd2,
    RSN_CRC            = 8'd3,
    RSN_TYPE           = 8'd4,
    RSN_RESERVED       = 8'd5,
    RSN_FIELD          = 8'd6,
    RSN_SESSION        = 8'd7,
    RSN_TS_REGRESSION  = 8'd8,
    RSN_TS_FUTURE      = 8'd9,
    RSN_LATE           = 8'd10,
    RSN_SESSION_CLOSED = 8'd16,
    RSN_STATE          = 8'd17,
    RSN_QTY_ZERO       = 8'd18,
    RSN_QTY_MAX        = 8'd19,
    RSN_PRICE_BAND     = 8'd20,
    RSN_TICK           = 8'd21,
    RSN_LOT            = 8'd22,
    RSN_DUPLICATE_ID   = 8'd23,
    RSN_UNKNOWN_ID     = 8'd24,
    RSN_MISMATCH       = 8'd25,
    RSN_CANCEL_PENDING = 8'd26,
    RSN_MRT            = 8'd27,
    RSN_WHEEL_FULL     = 8'd28,
    RSN_STORE_FULL     = 8'd29,
    RSN_DIRECTORY_FULL = 8'd30,
    // reasons of unsolicited cancels
    RSN_IOC_REMAINDER  = 8'd48,
    RSN_FOK_KILL       = 8'd49,
    RSN_MARKET_REMAIN  = 8'd50,
    RSN_STP            = 8'd51,
    RSN_PURGE          = 8'd52,
    RSN_DISCONNECT     = 8'd53,
    RSN_DEFERRED       = 8'd54,
    RSN_REPLACE_FILLED = 8'd55,
    RSN_MASS_CANCEL    = 8'd56
  } reason_e;

  localparam int unsigned NumReasonCounters = 64;

  // ---------------------------------------------------------------------------
  // INSTRUMENT SETTINGS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TS_HALTED     = 2'd0,
    TS_CONTINUOUS = 2'd1,
    TS_AUCTION    = 2'd2
  } trading_state_e;

  typedef enum logic [1:0] {
    MRT_OFF    = 2'd0,
    MRT_REJECT = 2'd1,
    MRT_DEFER  = 2'd2
  } mrt_mode_e;

  typedef enum logic [1:0] {
    STP_OFF       = 2'd0,
    STP_RESTING   = 2'd1,
    STP_AGGRESSOR = 2'd2,
    STP_BOTH      = 2'd3
  } stp_mode_e;

  // software-visible fields, as held in the shadow and live tables
  typedef struct packed {
    price_t    tick;       // price units per tick, at least 1
    qty_t      lot;        // quantity units per lot, at least 1
    price_t    band_low;
    price_t    band_high;
    qty_t      max_qty;
    price_t    ref_price;
    dwell_t    dwell;      // ns
    mrt_mode_e mrt_mode;
    stp_mode_e stp_mode;
  } instr_cfg_t;

  typedef enum logic [7:0] {
    CMT_OK              = 8'd0,
    CMT_NOT_HALTED      = 8'd1,
    CMT_BOOK_NOT_EMPTY  = 8'd2,
    CMT_BAD_TICK        = 8'd3,
    CMT_BAD_LOT         = 8'd4,
    CMT_BAD_BAND        = 8'd5,
    CMT_BAND_TOO_WIDE   = 8'd6,
    CMT_DWELL_TOO_LONG  = 8'd7,
    CMT_BAD_INSTRUMENT  = 8'd8,
    CMT_WHEEL_NOT_EMPTY = 8'd9,
    CMT_BAD_SHIFT       = 8'd10,
    CMT_BAD_STATE       = 8'd11,
    CMT_BOOK_CROSSED    = 8'd12
  } commit_status_e;

  // settings that travel with an event through the book stages
  typedef struct packed {
    trading_state_e state;
    price_t         band_low;
    price_t         tick;
    level_t         top_level;       // (band_high - band_low) / tick
    mrt_mode_e      mrt_mode;
    dwell_t         dwell;
    logic [4:0]     mrt_clear_from;  // lowest bitmap bit that cannot hold an ineligible order
    stp_mode_e      stp_mode;
  } event_cfg_t;

  // ---------------------------------------------------------------------------
  // ADMIN COMMANDS AND EVENTS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ADM_NOP          = 4'd0,
    ADM_STATE        = 4'd1,  // instrument, state, purge
    ADM_COMMIT       = 4'd2,  // instrument
    ADM_SESSION_UP   = 4'd3,  // lane, session
    ADM_SESSION_DOWN = 4'd4,  // lane, session, cancel
    ADM_BUCKET_SHIFT = 4'd5   // shift
  } admin_op_e;

  typedef struct packed {
    admin_op_e           op;
    logic [TagWidth-1:0] tag;         // echoed in the admin report
    instr_field_t        instrument;
    trading_state_e      state;
    logic                purge;
    logic [2:0]          lane;
    session_t            session;
    logic                cancel;
    bucket_shift_t       shift;
  } admin_cmd_t;

  typedef enum logic [1:0] {
    EV_MESSAGE   = 2'd0,
    EV_ADMIN     = 2'd1,
    EV_LANE_DOWN = 2'd2,
    EV_TIME      = 2'd3
  } event_kind_e;

  // sequencer to book
  typedef struct packed {
    event_kind_e kind;
    seq_t        seq;
    ts_t         ts;     // engine time of the event
    lane_t       lane;
    lane_msg_t   msg;
    admin_cmd_t  admin;
  } event_t;

  // validated event, instrument control to the book stages
  typedef struct packed {
    event_t         ev;
    event_cfg_t     cfg;           // copy of the instrument's live settings
    instr_t         instrument;
    level_t         level;         // level of the message price, where it has one
    reason_e        reject;        // RSN_NONE when validation passed
    dir_set_t       set0;
    dir_set_t       set1;
    commit_status_e admin_status;  // outcome of a state, commit or bucket-shift command
    logic           uncross;       // state command into continuous, the uncross gives the status
    price_t         ref_price;     // live reference price
  } vevent_t;

  // reject record of a lane checker or of the sequencer (late)
  typedef struct packed {
    reason_e      reason;
    lane_t        lane;
    logic [7:0]   msg_type;    // raw fields as received, zero where the frame ended early
    logic [15:0]  session;
    instr_field_t instrument;
    ts_t          ts;
    coid_t        coid;
  } lane_reject_t;

  // ---------------------------------------------------------------------------
  // ORDER DIRECTORY
  // ---------------------------------------------------------------------------

  // bank hashes: MSB-first CRC over the 80-bit word {3'b0, key}, init zero, no reflection or xorout;
  // the set index is the low DirSetWidth bits of the remainder
  localparam logic [31:0] DirHashPoly0 = 32'h04C1_1DB7;
  localparam logic [31:0] DirHashPoly1 = 32'h1EDC_6F41;

  typedef struct packed {
    logic                   cam;
    logic                   bank;
    logic [DirWayWidth-1:0] way;
    dir_set_t               set;
  } dir_loc_t;  // CAM entries are addressed by lane in the set field

  typedef enum logic [2:0] {
    DIR_NOP     = 3'd0,
    DIR_LOOKUP  = 3'd1,  // find key; for an add also choose the insert place, moving an entry
    DIR_INSERT  = 3'd2,  // write key and handle at loc
    DIR_DELETE  = 3'd3,  // clear the entry of handle, wherever it is now
    DIR_RELEASE = 3'd4   // drop the CAM reservation of lane after a lookup that did not insert
  } dir_op_e;

  typedef struct packed {
    dir_op_e  op;
    logic     for_add;  // lookup may move an entry or reserve a CAM place when both sets are full
    dir_key_t key;
    dir_set_t set0;
    dir_set_t set1;
    dir_loc_t loc;
    handle_t  handle;
  } dir_req_t;

  typedef struct packed {
    logic     hit;
    handle_t  handle;
    dir_loc_t hit_loc;
    logic     full;        // no way and no CAM place free
    dir_loc_t insert_loc;
  } dir_resp_t;

  localparam int unsigned DirLookupLatency = 3;  // request cycle to response cycle
  localparam int unsigned DirHoldCycles = DirWays + 3;  // hash, one read per way, capture, move

  // ---------------------------------------------------------------------------
  // ORDER STORE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    instr_t      instrument;
    logic        side;        // 0 buy, 1 sell
    level_t      level;
    order_type_e order_type;
    lane_t       lane;
    session_t    session;
    account_t    account;
    coid_t       coid;
    ts_t         entry_ts;
    seq_t        entry_seq;
  } order_rec_t;

  typedef struct packed {
    qty_t qty;  // total order quantity
    qty_t filled;
    logic cancel_pending;  // a deferred cancel waits in the wheel
  } order_qty_t;

  typedef struct packed {
    logic    valid;
    handle_t handle;
  } handle_ptr_t;

  // session list link with the order's scope beside it
  typedef struct packed {
    handle_ptr_t ptr;
    instr_t      instrument;
    logic        side;
  } session_link_t;

  // engine session table entry
  typedef struct packed {
    handle_ptr_t head;
    handle_ptr_t tail;
    count_t      count;
  } session_entry_t;

  // per-lane bitmap of the sessions holding orders, kept in words
  localparam int unsigned SessionWordBits = (SessionsPerLane < 32) ? SessionsPerLane : 32;
  localparam int unsigned SessionWordsPerLane = SessionsPerLane / SessionWordBits;
  localparam int unsigned SessionWordWidth = (SessionWordsPerLane > 1) ? $clog2(
      SessionWordsPerLane
  ) : 1;

  typedef logic [LaneWidth+SessionWordWidth-1:0] lane_word_addr_t;  // {lane, word}

  // lane word read: the word's order flags and, for the whole lane, which words have any
  typedef struct packed {
    logic [SessionWordsPerLane-1:0] word_summary;
    logic [SessionWordBits-1:0]     order_flags;
  } lane_word_rd_t;

  typedef enum logic [1:0] {
    SESS_LINK   = 2'd0,  // append handle at the tail of the session list
    SESS_UNLINK = 2'd1,  // remove handle from the session list
    SESS_OPEN   = 2'd2,
    SESS_CLOSE  = 2'd3
  } session_op_e;

  typedef struct packed {
    session_op_e op;
    gsession_t   session;
    handle_t     handle;
    instr_t      instrument;
    logic        side;
  } session_req_t;

  // ---------------------------------------------------------------------------
  // TIMER WHEEL
  // ---------------------------------------------------------------------------
  // deferred cancel waiting for its due bucket
  typedef struct packed {
    handle_t  handle;
    instr_t   instrument;
    logic     side;
    seq_t     entry_seq;   // entry of the order it cancels, to spot a reused handle
    seq_t     cancel_seq;  // sequence number of the deferred cancel message
    lane_t    lane;        // key of the cancel, for a late report after the handle is reused
    session_t session;
    coid_t    coid;
  } wheel_entry_t;

  // ---------------------------------------------------------------------------
  // PRICE LADDER
  // ---------------------------------------------------------------------------
  typedef logic [InstrWidth+1+LevelWidth-1:0] level_addr_t;  // {instrument, side, level}

  typedef struct packed {
    handle_t head;
    handle_t tail;
    count_t  count;
  } level_ptr_t;

  typedef struct packed {
    logic [MrtBuckets-1:0] bitmap;  // bit k: an order entered in bucket stamp-k
    bucket_stamp_t         stamp;
  } level_mrt_t;

  typedef struct packed {
    logic   valid;
    level_t level;
  } best_t;

  typedef enum logic [1:0] {
    OCC_SET   = 2'd0,
    OCC_CLEAR = 2'd1
  } occ_op_e;

  typedef struct packed {
    occ_op_e op;
    instr_t  instrument;
    logic    side;
    level_t  level;
  } occ_req_t;

  // next occupied level strictly behind from_level, away from the best price
  typedef struct packed {
    instr_t instrument;
    logic   side;
    level_t from_level;
  } level_search_req_t;

  typedef struct packed {
    logic   found;
    level_t level;
  } level_search_resp_t;

  // ---------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    RPT_ACK_NEW      = 8'd1,
    RPT_ACK_CANCEL   = 8'd2,
    RPT_ACK_REPLACE  = 8'd3,
    RPT_FILL         = 8'd4,
    RPT_CANCELLED    = 8'd5,
    RPT_REJECT       = 8'd6,
    RPT_DEFERRED     = 8'd7,
    RPT_DEFER_LATE   = 8'd8,
    RPT_MASS_SUMMARY = 8'd9,
    RPT_ADMIN        = 8'd10,
    RPT_LANE_REJECT  = 8'd11
  } report_type_e;

  // byte offsets of the 64-byte report
  localparam int unsigned RptOffType = 0;
  localparam int unsigned RptOffReason = 1;
  localparam int unsigned RptOffSide = 2;
  localparam int unsigned RptOffOrderType = 3;
  localparam int unsigned RptOffInstrument = 4;
  localparam int unsigned RptOffLane = 5;
  localparam int unsigned RptOffSession = 6;  // 2 bytes
  localparam int unsigned RptOffStreamSeq = 8;  // 8 bytes, 48 used
  localparam int unsigned RptOffEventSeq = 16;  // 8 bytes, 48 used
  localparam int unsigned RptOffTimestamp = 24;  // 8 bytes
  localparam int unsigned RptOffCoid = 32;  // 8 bytes
  localparam int unsigned RptOffPrice = 40;  // 4 bytes
  localparam int unsigned RptOffQuantity = 44;  // 4 bytes
  localparam int unsigned RptOffLeaves = 48;  // 4 bytes
  localparam int unsigned RptOffFilled = 52;  // 4 bytes
  localparam int unsigned RptOffMatchId = 56;  // 4 bytes
  localparam int unsigned RptOffAux = 60;  // 4 bytes

  // engine report request, book to publisher
  typedef struct packed {
    report_type_e            rtype;
    reason_e                 reason;
    logic [1:0]              side;
    order_type_e             order_type;
    instr_field_t            instrument;
    lane_t                   lane;
    session_t                session;
    seq_t                    event_seq;
    ts_t                     ts;
    coid_t                   coid;
    price_t                  price;
    qty_t                    qty;
    qty_t                    leaves;
    qty_t                    filled;
    logic [MatchIdWidth-1:0] match_id;
    logic [31:0]             aux;
  } report_t;

  // ---------------------------------------------------------------------------
  // MARKET DATA
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    MD_LEVEL = 8'd1,
    MD_TRADE = 8'd2,
    MD_STATE = 8'd3
  } md_type_e;

  // byte offsets of the 32-byte market-data message
  localparam int unsigned MdOffType = 0;
  localparam int unsigned MdOffSide = 1;
  localparam int unsigned MdOffInstrument = 2;
  localparam int unsigned MdOffState = 3;
  localparam int unsigned MdOffStreamSeq = 4;  // 6 bytes
  localparam int unsigned MdOffEventSeq = 10;  // 6 bytes
  localparam int unsigned MdOffPrice = 16;  // 4 bytes
  localparam int unsigned MdOffQuantity = 20;  // 8 bytes, 48 used
  localparam int unsigned MdOffCount = 28;  // 4 bytes

  typedef struct packed {
    md_type_e       mtype;
    logic           side;        // level side, or aggressor side of a trade
    instr_field_t   instrument;
    trading_state_e state;
    seq_t           event_seq;
    price_t         price;
    agg_qty_t       qty;
    logic [31:0]    count;       // orders at the level, or the match ID of a trade
  } md_t;

  // book output item: every report and market-data message of one event leaves together
  typedef struct packed {
    logic    is_md;
    logic    last;    // last item of the event
    report_t report;
    md_t     md;
  } book_out_t;

  // ---------------------------------------------------------------------------
  // CONFIGURATION AND STATUS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [HoldWindowWidth-1:0] hold_window;           // ns
    logic [SkewWidth-1:0]       skew_bound;            // ns
    logic [TimeoutWidth-1:0]    lane_timeout;          // cycles
    logic [NumLanes-1:0]        cancel_on_disconnect;
    logic [NumLanes-1:0]        lane_enable;
  } seq_cfg_t;

  typedef struct packed {
    logic     valid;
    lane_t    lane;
    session_t session;
    logic     enable;
    account_t account;
  } session_write_t;

  typedef struct packed {
    logic        valid;
    instr_t      instrument;
    logic [3:0]  field;       // word index of instr_cfg_t fields in register order
    logic [31:0] data;
  } shadow_write_t;

  typedef struct packed {
    logic                                 live;
    logic [$clog2(LaneBufferDepth+1)-1:0] level;
    ts_t                                  watermark;
  } lane_health_t;

  // per-event counter pulses for the register block
  typedef struct packed {
    logic    event_done;
    logic    fill;
    logic    reject;
    reason_e reason;
    logic    mass_cancel;  // a mass cancel finished its walk
    logic    deferred;     // a cancel went into the wheel
    logic    fired;        // a deferred cancel took effect
    logic    fire_late;    // a deferred cancel found its order gone
    logic    stp_cancel;   // self-trade prevention cancelled an order
    logic    uncross;      // a state command finished its uncross
  } book_count_t;

  typedef struct packed {
    wheel_count_t count;
    wheel_count_t high_water;
  } wheel_status_t;

  // ---------------------------------------------------------------------------
  // FUNCTIONS
  // ---------------------------------------------------------------------------
  function automatic dir_set_t dir_hash(input dir_key_t key, input logic [31:0] poly);
    logic [31:0] crc;
    logic [79:0] word;
    crc  = '0;
    word = {3'b000, key};
    for (int i = 79; i >= 0; i--) begin
      crc = (crc[31] ^ word[i]) ? ((crc << 1) ^ poly) : (crc << 1);
    end
    return crc[DirSetWidth-1:0];
  endfunction

  function automatic dir_key_t dir_key(input logic [2:0] lane, input session_t session,
                                       input coid_t coid);
    return {lane, session, coid};
  endfunction

  // bitmap bits that can still hold an ineligible order under the live dwell
  function automatic logic [MrtBuckets-1:0] mrt_read_mask(input logic [4:0] clear_from);
    return MrtBuckets'((17'd1 << clear_from) - 17'd1);
  endfunction

  // An empty level reads as a fresh record. Realignment only moves the bits
  // by the bucket distance, and the live dwell is applied when the bitmap is
  // read, so a commit never has to touch the level records. A distance that
  // aliases modulo the stamp width leaves extra bits set, which is safe.
  function automatic logic [MrtBuckets-1:0] mrt_realign(
      input level_mrt_t stored, input logic occupied, input bucket_stamp_t now);
    bucket_stamp_t distance;

    distance = now - stored.stamp;
    if (!occupied || distance >= BucketStampWidth'(MrtBuckets)) begin
      return '0;
    end
    return stored.bitmap << distance[3:0];
  endfunction

endpackage
