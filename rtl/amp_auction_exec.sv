// Uncross execution at a fixed level: pairs bids and asks in price-time order with self-trade prevention.
module amp_auction_exec
  import amp_pkg::*;
  import amp_core_pkg::*;
  import amp_auction_pkg::*;
#(
    parameter int unsigned LevelReadLatency = 2
) (
    input logic clk,
    input logic rst_n,

    // pass
    input  logic                          start,
    input  instr_t                        instrument,
    input  level_t                        uncross_level,
    input  price_t                        uncross_price,
    input  agg_qty_t                      volume,
    input  level_t                        best_bid,
    input  level_t                        best_ask,
    input  event_cfg_t                    cfg,
    input  seq_t                          seq,
    input  ts_t                           ts,
    input  logic       [MatchIdWidth-1:0] match_id_start,
    output logic                          busy,
    output logic                          done,
    output logic                          filled_any,
    output logic                          changed_any,
    output logic       [MatchIdWidth-1:0] match_id,

    // price ladder
    output logic               level_rd_en,
    output level_addr_t        level_rd_addr,
    input  level_ptr_t         ptr_rdata,
    input  agg_qty_t           agg_rdata,
    output logic               level_wr_en,
    output level_addr_t        level_wr_addr,
    output level_ptr_t         ptr_wdata,
    output agg_qty_t           agg_wdata,
    output logic               search_valid,
    output level_search_req_t  search_req,
    input  logic               search_resp_valid,
    input  level_search_resp_t search_resp,

    // order store
    output logic        order_rd_en,
    output handle_t     order_rd_addr,
    input  order_rec_t  rec_rdata,
    input  order_qty_t  qty_rdata,
    output logic        qty_wr_en,
    output handle_t     qty_wr_addr,
    output order_qty_t  qty_wdata,
    output logic        lnext_rd_en,
    output handle_t     lnext_rd_addr,
    input  handle_ptr_t lnext_rdata,
    output logic        lnext_wr_en,
    output handle_t     lnext_wr_addr,
    output handle_ptr_t lnext_wdata,
    output logic        lprev_wr_en,
    output handle_t     lprev_wr_addr,
    output handle_ptr_t lprev_wdata,

    // removal of orders
    output logic         dir_req_valid,
    output dir_req_t     dir_req,
    output logic         sess_push,
    output session_req_t sess_push_req,
    output logic         free_push,
    output handle_t      free_push_handle,
    output logic         occ_push,
    output occ_req_t     occ_push_req,

    input logic [5:0] out_room,
    input logic [3:0] sess_room,
    input logic [3:0] free_room,
    input logic [3:0] occ_room,

    output logic      item_valid,
    output book_out_t item,
    output logic      count_fill,
    output logic      count_stp
);

  // ---------------------------------------------------------------------------
  // PASS CONTROL
  // ---------------------------------------------------------------------------
  logic       active_q;
  logic       stopping_q;
  phase_t     phase_q;
  instr_t     instrument_q;
  price_t     price_q;
  event_cfg_t cfg_q;
  seq_t       seq_q;
  ts_t        ts_q;
  logic       side_start;
  logic       decide;
  logic       stop;
  logic       step;
  logic       bid_idle;
  logic       ask_idle;

  assign side_start = start && !active_q;
  assign decide     = active_q && !stopping_q && phase_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      stopping_q <= 1'b0;
      phase_q    <= '0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      if (side_start) begin
        active_q   <= 1'b1;
        stopping_q <= 1'b0;
        phase_q    <= '0;
      end else if (active_q) begin
        phase_q <= phase_q == phase_t'(FillPhases - 1) ? '0 : phase_q + 1'b1;
        if (stop) begin
          stopping_q <= 1'b1;
        end
        if (stopping_q && phase_q == phase_t'(FillPhases - 1) && bid_idle && ask_idle) begin
          active_q <= 1'b0;
          done     <= 1'b1;
        end
      end
    end
  end

  assign busy = active_q;

  always_ff @(posedge clk) begin
    if (side_start) begin
      instrument_q <= instrument;
      price_q      <= uncross_price;
      cfg_q        <= cfg;
      seq_q        <= seq;
      ts_q         <= ts;
    end
  end

  // MRT LIMIT
  // An order is eligible when it entered at or before the event time less the dwell.
  ts_t  limit_q;
  logic limit_under_q;

  always_ff @(posedge clk) begin
    limit_q       <= ts_q - ts_t'(cfg_q.dwell);
    limit_under_q <= ts_q < ts_t'(cfg_q.dwell);
  end

  // ---------------------------------------------------------------------------
  // SIDES
  // ---------------------------------------------------------------------------
  logic              bid_valid;
  logic              ask_valid;
  unx_order_t        bid;
  unx_order_t        ask;
  logic              bid_exhausted;
  logic              ask_exhausted;
  unx_retire_t       bid_retire;
  unx_retire_t       ask_retire;
  unx_action_e       bid_action;
  unx_action_e       ask_action;
  qty_t              step_qty;

  logic              bid_level_rd_en;
  level_addr_t       bid_level_rd_addr;
  logic              bid_level_wr_en;
  level_addr_t       bid_level_wr_addr;
  level_ptr_t        bid_ptr_wdata;
  agg_qty_t          bid_agg_wdata;
  logic              bid_search_valid;
  level_search_req_t bid_search_req;
  logic              bid_order_rd_en;
  handle_t           bid_order_rd_addr;
  logic              bid_qty_wr_en;
  handle_t           bid_qty_wr_addr;
  order_qty_t        bid_qty_wdata;
  logic              bid_lnext_rd_en;
  handle_t           bid_lnext_rd_addr;
  logic              bid_lnext_wr_en;
  handle_t           bid_lnext_wr_addr;
  handle_ptr_t       bid_lnext_wdata;
  logic              bid_lprev_wr_en;
  handle_t           bid_lprev_wr_addr;
  handle_ptr_t       bid_lprev_wdata;
  logic              bid_dir_valid;
  dir_req_t          bid_dir_req;
  logic              bid_sess_push;
  session_req_t      bid_sess_req;
  logic              bid_free_push;
  handle_t           bid_free_handle;
  logic              bid_occ_push;
  occ_req_t          bid_occ_req;
  logic              bid_item_valid;
  book_out_t         bid_item;

  logic              ask_level_rd_en;
  level_addr_t       ask_level_rd_addr;
  logic              ask_level_wr_en;
  level_addr_t       ask_level_wr_addr;
  level_ptr_t        ask_ptr_wdata;
  agg_qty_t          ask_agg_wdata;
  logic              ask_search_valid;
  level_search_req_t ask_search_req;
  logic              ask_order_rd_en;
  handle_t           ask_order_rd_addr;
  logic              ask_qty_wr_en;
  handle_t           ask_qty_wr_addr;
  order_qty_t        ask_qty_wdata;
  logic              ask_lnext_rd_en;
  handle_t           ask_lnext_rd_addr;
  logic              ask_lnext_wr_en;
  handle_t           ask_lnext_wr_addr;
  handle_ptr_t       ask_lnext_wdata;
  logic              ask_lprev_wr_en;
  handle_t           ask_lprev_wr_addr;
  handle_ptr_t       ask_lprev_wdata;
  logic              ask_dir_valid;
  dir_req_t          ask_dir_req;
  logic              ask_sess_push;
  session_req_t      ask_sess_req;
  logic              ask_free_push;
  handle_t           ask_free_handle;
  logic              ask_occ_push;
  occ_req_t          ask_occ_req;
  logic              ask_item_valid;
  book_out_t         ask_item;

  amp_auction_side #(
      .Side(1'b0),
      .LevelReadLatency(LevelReadLatency)
  ) u_bid (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (side_start),
      .phase            (phase_q),
      .instrument       (instrument_q),
      .best_level       (best_bid),
      .limit_level      (uncross_level),
      .band_low         (cfg_q.band_low),
      .tick             (cfg_q.tick),
      .seq              (seq_q),
      .step             (step),
      .action           (bid_action),
      .fill_qty         (step_qty),
      .stop             (stop),
      .current_valid    (bid_valid),
      .current          (bid),
      .exhausted        (bid_exhausted),
      .idle             (bid_idle),
      .retire           (bid_retire),
      .level_rd_en      (bid_level_rd_en),
      .level_rd_addr    (bid_level_rd_addr),
      .ptr_rdata        (ptr_rdata),
      .agg_rdata        (agg_rdata),
      .level_wr_en      (bid_level_wr_en),
      .level_wr_addr    (bid_level_wr_addr),
      .ptr_wdata        (bid_ptr_wdata),
      .agg_wdata        (bid_agg_wdata),
      .search_valid     (bid_search_valid),
      .search_req       (bid_search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp      (search_resp),
      .order_rd_en      (bid_order_rd_en),
      .order_rd_addr    (bid_order_rd_addr),
      .rec_rdata        (rec_rdata),
      .qty_rdata        (qty_rdata),
      .qty_wr_en        (bid_qty_wr_en),
      .qty_wr_addr      (bid_qty_wr_addr),
      .qty_wdata        (bid_qty_wdata),
      .lnext_rd_en      (bid_lnext_rd_en),
      .lnext_rd_addr    (bid_lnext_rd_addr),
      .lnext_rdata      (lnext_rdata),
      .lnext_wr_en      (bid_lnext_wr_en),
      .lnext_wr_addr    (bid_lnext_wr_addr),
      .lnext_wdata      (bid_lnext_wdata),
      .lprev_wr_en      (bid_lprev_wr_en),
      .lprev_wr_addr    (bid_lprev_wr_addr),
      .lprev_wdata      (bid_lprev_wdata),
      .dir_req_valid    (bid_dir_valid),
      .dir_req          (bid_dir_req),
      .sess_push        (bid_sess_push),
      .sess_push_req    (bid_sess_req),
      .free_push        (bid_free_push),
      .free_push_handle (bid_free_handle),
      .occ_push         (bid_occ_push),
      .occ_push_req     (bid_occ_req),
      .item_valid       (bid_item_valid),
      .item             (bid_item)
  );

  amp_auction_side #(
      .Side(1'b1),
      .LevelReadLatency(LevelReadLatency)
  ) u_ask (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (side_start),
      .phase            (phase_q),
      .instrument       (instrument_q),
      .best_level       (best_ask),
      .limit_level      (uncross_level),
      .band_low         (cfg_q.band_low),
      .tick             (cfg_q.tick),
      .seq              (seq_q),
      .step             (step),
      .action           (ask_action),
      .fill_qty         (step_qty),
      .stop             (stop),
      .current_valid    (ask_valid),
      .current          (ask),
      .exhausted        (ask_exhausted),
      .idle             (ask_idle),
      .retire           (ask_retire),
      .level_rd_en      (ask_level_rd_en),
      .level_rd_addr    (ask_level_rd_addr),
      .ptr_rdata        (ptr_rdata),
      .agg_rdata        (agg_rdata),
      .level_wr_en      (ask_level_wr_en),
      .level_wr_addr    (ask_level_wr_addr),
      .ptr_wdata        (ask_ptr_wdata),
      .agg_wdata        (ask_agg_wdata),
      .search_valid     (ask_search_valid),
      .search_req       (ask_search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp      (search_resp),
      .order_rd_en      (ask_order_rd_en),
      .order_rd_addr    (ask_order_rd_addr),
      .rec_rdata        (rec_rdata),
      .qty_rdata        (qty_rdata),
      .qty_wr_en        (ask_qty_wr_en),
      .qty_wr_addr      (ask_qty_wr_addr),
      .qty_wdata        (ask_qty_wdata),
      .lnext_rd_en      (ask_lnext_rd_en),
      .lnext_rd_addr    (ask_lnext_rd_addr),
      .lnext_rdata      (lnext_rdata),
      .lnext_wr_en      (ask_lnext_wr_en),
      .lnext_wr_addr    (ask_lnext_wr_addr),
      .lnext_wdata      (ask_lnext_wdata),
      .lprev_wr_en      (ask_lprev_wr_en),
      .lprev_wr_addr    (ask_lprev_wr_addr),
      .lprev_wdata      (ask_lprev_wdata),
      .dir_req_valid    (ask_dir_valid),
      .dir_req          (ask_dir_req),
      .sess_push        (ask_sess_push),
      .sess_push_req    (ask_sess_req),
      .free_push        (ask_free_push),
      .free_push_handle (ask_free_handle),
      .occ_push         (ask_occ_push),
      .occ_push_req     (ask_occ_req),
      .item_valid       (ask_item_valid),
      .item             (ask_item)
  );

  // ---------------------------------------------------------------------------
  // PAIR COMPARES
  // ---------------------------------------------------------------------------
  // Registered every cycle; the current orders settle by phase 2, so phase 0
  // sees compares of the pair it decides.
  logic account_equal_q;
  logic bid_later_q;
  logic bid_smaller_q;  // bid leaves at or below the ask's
  logic ask_smaller_q;
  logic bid_eligible_q;
  logic ask_eligible_q;
  logic mrt_on;

  assign mrt_on = cfg_q.mrt_mode != MRT_OFF;

  always_ff @(posedge clk) begin
    account_equal_q <= bid.rec.account == ask.rec.account;
    bid_later_q     <= bid.rec.entry_seq > ask.rec.entry_seq;
    bid_smaller_q   <= bid.leaves <= ask.leaves;
    ask_smaller_q   <= ask.leaves <= bid.leaves;
    bid_eligible_q  <= !mrt_on || (!limit_under_q && bid.rec.entry_ts <= limit_q);
    ask_eligible_q  <= !mrt_on || (!limit_under_q && ask.rec.entry_ts <= limit_q);
  end

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  logic     room_ok;
  logic     remaining_zero_q;
  agg_qty_t remaining_q;
  logic     self_trade;
  logic     later_eligible;
  logic     earlier_eligible;
  logic     cancel_later;
  logic     cancel_earlier;
  logic     keep_later;
  logic     step_fill;

  // The ask side of the last step still pushes in phase 0, so one more place is kept free.
  assign room_ok = out_room >= 6'(ItemsPerStep + 1) && sess_room >= 4'd3 && free_room >= 4'd3 &&
                   occ_room >= 4'd3;
  assign stop = decide && room_ok && (remaining_zero_q || bid_exhausted || ask_exhausted);
  assign step = decide && room_ok && !stop && bid_valid && ask_valid;
  assign self_trade = cfg_q.stp_mode != STP_OFF && account_equal_q;
  assign later_eligible = bid_later_q ? bid_eligible_q : ask_eligible_q;
  assign earlier_eligible = bid_later_q ? ask_eligible_q : bid_eligible_q;

  always_comb begin
    cancel_later   = 1'b0;
    cancel_earlier = 1'b0;
    unique case (cfg_q.stp_mode)
      STP_RESTING: begin
        cancel_earlier = earlier_eligible;
        cancel_later   = !earlier_eligible && later_eligible;
      end
      STP_AGGRESSOR: begin
        cancel_later   = later_eligible;
        cancel_earlier = !later_eligible && earlier_eligible;
      end
      STP_BOTH: begin
        cancel_earlier = earlier_eligible;
        cancel_later   = later_eligible;
      end
      default: ;
    endcase
    keep_later = !cancel_earlier && !cancel_later;
  end

  unx_action_e later_action;
  unx_action_e earlier_action;

  assign step_fill      = !self_trade;
  assign later_action   = cancel_later ? UNX_CANCEL : keep_later ? UNX_KEEP : UNX_NONE;
  assign earlier_action = cancel_earlier ? UNX_CANCEL : UNX_NONE;
  assign step_qty       = bid_smaller_q ? bid.leaves : ask.leaves;

  always_comb begin
    if (step_fill) begin
      bid_action = bid_smaller_q ? UNX_FILL : UNX_PARTIAL;
      ask_action = ask_smaller_q ? UNX_FILL : UNX_PARTIAL;
    end else if (bid_later_q) begin
      bid_action = later_action;
      ask_action = earlier_action;
    end else begin
      bid_action = earlier_action;
      ask_action = later_action;
    end
  end

  // STEP RECORD
  logic                    step_valid_q;
  logic                    step_fill_q;
  logic                    step_bid_later_q;
  logic                    step_cancel_later_q;
  logic                    step_cancel_earlier_q;
  qty_t                    step_qty_q;
  logic [MatchIdWidth-1:0] match_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      match_id_q   <= '0;
      filled_any   <= 1'b0;
      changed_any  <= 1'b0;
    end else begin
      if (step) begin
        step_valid_q <= 1'b1;
      end else if (phase_q == phase_t'(FillPhases - 1)) begin
        step_valid_q <= 1'b0;
      end
      if (side_start) begin
        match_id_q  <= match_id_start;
        filled_any  <= 1'b0;
        changed_any <= 1'b0;
      end else if (step) begin
        if (step_fill) begin
          match_id_q <= match_id_q + 1'b1;
          filled_any <= 1'b1;
        end
        if (step_fill || cancel_later || cancel_earlier) begin
          changed_any <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      step_fill_q           <= step_fill;
      step_bid_later_q      <= bid_later_q;
      step_cancel_later_q   <= !step_fill && cancel_later;
      step_cancel_earlier_q <= !step_fill && cancel_earlier;
      step_qty_q            <= step_qty;
    end
  end

  assign match_id = match_id_q;

  // remaining volume
  always_ff @(posedge clk) begin
    if (side_start) begin
      remaining_q      <= volume;
      remaining_zero_q <= volume == '0;
    end else begin
      if (step_valid_q && step_fill_q && phase_q == phase_t'(1)) begin
        remaining_q <= remaining_q - AggQtyWidth'(step_qty_q);
      end
      if (phase_q == phase_t'(2)) begin
        remaining_zero_q <= remaining_q == '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ITEMS
  // ---------------------------------------------------------------------------
  // Phases 2 to 4 carry the two fills and the trade, or the self-trade
  // cancels, earlier-entered order first. Each side gives its level update in
  // its write slot.
  unx_retire_t later_retire;
  unx_retire_t earlier_retire;
  logic        later_side;

  assign later_side     = !step_bid_later_q;
  assign later_retire   = step_bid_later_q ? bid_retire : ask_retire;
  assign earlier_retire = step_bid_later_q ? ask_retire : bid_retire;

  // a fill at the uncross price, or a self-trade cancel of the open quantity
  function automatic report_t order_report(
      input unx_retire_t retired, input logic side, input logic stp_cancel, input instr_t instr,
      input seq_t event_seq, input ts_t event_ts, input price_t fill_price, input qty_t fill_qty,
      input logic [MatchIdWidth-1:0] fill_match);
    report_t report;
    logic    unused_part;
    unused_part       = ^retired;
    report            = '0;
    report.side       = {1'b0, side};
    report.order_type = retired.order.rec.order_type;
    report.instrument = instrument_field(instr);
    report.lane       = retired.order.rec.lane;
    report.session    = retired.order.rec.session;
    report.event_seq  = event_seq;
    report.ts         = event_ts;
    report.coid       = retired.order.rec.coid;
    report.filled     = retired.filled;
    if (stp_cancel) begin
      report.rtype  = RPT_CANCELLED;
      report.reason = RSN_STP;
      report.price  = retired.order.price;
      report.qty    = retired.leaves;
    end else begin
      report.rtype    = RPT_FILL;
      report.price    = fill_price;
      report.qty      = fill_qty;
      report.leaves   = retired.leaves;
      report.match_id = fill_match;
    end
    return report;
  endfunction

  report_t later_fill;
  report_t earlier_fill;
  report_t first_cancel;
  report_t second_cancel;

  always_comb begin
    later_fill = order_report(later_retire, later_side, 1'b0, instrument_q, seq_q, ts_q, price_q,
                              step_qty_q, match_id_q);
    earlier_fill = order_report(earlier_retire, !later_side, 1'b0, instrument_q, seq_q, ts_q,
                                price_q, step_qty_q, match_id_q);
    first_cancel = order_report(
      step_cancel_earlier_q ? earlier_retire : later_retire,
      step_cancel_earlier_q ? !later_side : later_side,
      1'b1,
      instrument_q,
      seq_q,
      ts_q,
      price_q,
      step_qty_q,
      match_id_q
    );
    second_cancel = order_report(later_retire, later_side, 1'b1, instrument_q, seq_q, ts_q, price_q,
                                 step_qty_q, match_id_q);
  end

  logic      step_item_valid;
  book_out_t step_item;
  logic      two_cancels;

  assign two_cancels = step_cancel_earlier_q && step_cancel_later_q;

  always_comb begin
    step_item_valid = 1'b0;
    step_item       = '0;
    count_fill      = 1'b0;
    count_stp       = 1'b0;
    if (step_valid_q && step_fill_q) begin
      unique case (phase_q)
        phase_t'(2): begin
          step_item_valid = 1'b1;
          step_item       = report_item(later_fill, 1'b0);
        end
        phase_t'(3): begin
          step_item_valid = 1'b1;
          step_item       = report_item(earlier_fill, 1'b0);
        end
        phase_t'(4): begin
          step_item_valid = 1'b1;
          step_item = md_item(
              trade_md(later_side, instrument_q, seq_q, price_q, step_qty_q, match_id_q), 1'b0);
          count_fill = 1'b1;
        end
        default: ;
      endcase
    end else if (step_valid_q) begin
      if (phase_q == phase_t'(2) && (step_cancel_earlier_q || step_cancel_later_q)) begin
        step_item_valid = 1'b1;
        step_item       = report_item(first_cancel, 1'b0);
        count_stp       = 1'b1;
      end else if (phase_q == phase_t'(3) && two_cancels) begin
        step_item_valid = 1'b1;
        step_item       = report_item(second_cancel, 1'b0);
        count_stp       = 1'b1;
      end
    end
  end

  always_comb begin
    item_valid = step_item_valid || bid_item_valid || ask_item_valid;
    item       = bid_item_valid ? bid_item : ask_item_valid ? ask_item : step_item;
  end

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  // Each side uses a port only in its own slots, so the two never meet.
  always_comb begin
    level_rd_en      = bid_level_rd_en || ask_level_rd_en;
    level_rd_addr    = bid_level_rd_en ? bid_level_rd_addr : ask_level_rd_addr;
    level_wr_en      = bid_level_wr_en || ask_level_wr_en;
    level_wr_addr    = bid_level_wr_en ? bid_level_wr_addr : ask_level_wr_addr;
    ptr_wdata        = bid_level_wr_en ? bid_ptr_wdata : ask_ptr_wdata;
    agg_wdata        = bid_level_wr_en ? bid_agg_wdata : ask_agg_wdata;
    search_valid     = bid_search_valid || ask_search_valid;
    search_req       = bid_search_valid ? bid_search_req : ask_search_req;

    order_rd_en      = bid_order_rd_en || ask_order_rd_en;
    order_rd_addr    = bid_order_rd_en ? bid_order_rd_addr : ask_order_rd_addr;
    qty_wr_en        = bid_qty_wr_en || ask_qty_wr_en;
    qty_wr_addr      = bid_qty_wr_en ? bid_qty_wr_addr : ask_qty_wr_addr;
    qty_wdata        = bid_qty_wr_en ? bid_qty_wdata : ask_qty_wdata;
    lnext_rd_en      = bid_lnext_rd_en || ask_lnext_rd_en;
    lnext_rd_addr    = bid_lnext_rd_en ? bid_lnext_rd_addr : ask_lnext_rd_addr;
    lnext_wr_en      = bid_lnext_wr_en || ask_lnext_wr_en;
    lnext_wr_addr    = bid_lnext_wr_en ? bid_lnext_wr_addr : ask_lnext_wr_addr;
    lnext_wdata      = bid_lnext_wr_en ? bid_lnext_wdata : ask_lnext_wdata;
    lprev_wr_en      = bid_lprev_wr_en || ask_lprev_wr_en;
    lprev_wr_addr    = bid_lprev_wr_en ? bid_lprev_wr_addr : ask_lprev_wr_addr;
    lprev_wdata      = bid_lprev_wr_en ? bid_lprev_wdata : ask_lprev_wdata;

    dir_req_valid    = bid_dir_valid || ask_dir_valid;
    dir_req          = bid_dir_valid ? bid_dir_req : ask_dir_req;
    sess_push        = bid_sess_push || ask_sess_push;
    sess_push_req    = bid_sess_push ? bid_sess_req : ask_sess_req;
    free_push        = bid_free_push || ask_free_push;
    free_push_handle = bid_free_push ? bid_free_handle : ask_free_handle;
    occ_push         = bid_occ_push || ask_occ_push;
    occ_push_req     = bid_occ_push ? bid_occ_req : ask_occ_req;
  end

  logic unused_fields;

  assign unused_fields = ^{cfg_q, bid, ask, later_retire.order.qty, earlier_retire.order.qty};

endmodule
