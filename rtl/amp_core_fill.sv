// Fill loop of a crossing order: walks the opposite side from the best level with a level lookahead.
module amp_core_fill
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,   // directory hold of the crossing order in stage 3

    // stage 0 of a crossing order, six cycles ahead of go
    input  logic         prime_valid,
    input  book_ev_t     prime_event,
    input  logic         go,
    input  fill_start_t  start,
    output logic         done,
    output fill_result_t result,
    output logic         active,

    // shared match ID counter, last ID given
    input  logic [MatchIdWidth-1:0] match_id,
    output logic                    match_take,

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
    output logic        lprev_wr_en,
    output handle_t     lprev_wr_addr,
    output handle_ptr_t lprev_wdata,

    // removal of filled resting orders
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
    output logic      count_stp_cancel
);

  localparam int unsigned GoDelay = 6;  // stage 0 to stage 6

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_PRIMED,  // reads under way, waiting for go
    WALK_RUN,
    WALK_FINISH,
    WALK_REPRIME  // FOK dry pass succeeded, start again for real
  } walk_state_e;

  // ---------------------------------------------------------------------------
  // RHYTHM
  // ---------------------------------------------------------------------------
  // A fill takes phases 0 to 3. The walker reads the order port in phase 1,
  // the lookahead in phase 0 (regular levels) or 3 (the first level), so the
  // two never meet. Priming happens in stage 0 of the crossing order, which
  // is phase 1, so the first fill starts in stage 7. A directory hold of the
  // crossing order in stage 3 stops the phase at 0 and the go count, so go
  // still comes in phase 3 and no lookahead read replaces its own level read.
  walk_state_e       state_q;
  logic        [1:0] phase_q;
  logic        [1:0] phase;
  logic              first_prime;
  logic              reprime_now;
  logic              prime;  // first level read this cycle
  logic        [2:0] go_count_q;
  fill_start_t       start_q;
  logic              dry_q;
  logic              flush;
  logic              decide;  // phase 3 of a running loop
  logic              finish_go;

  assign first_prime = prime_valid && state_q == WALK_IDLE;
  assign reprime_now = state_q == WALK_REPRIME && phase_q == 2'd1;
  assign prime       = first_prime || reprime_now;
  assign phase       = first_prime ? 2'd1 : phase_q;
  assign active      = state_q != WALK_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 2'd0;
    end else begin
      phase_q <= phase + 2'(!hold);
    end
  end

  // Fields of the aggressor known at stage 0 are held from the prime, the
  // rest from go.
  always_ff @(posedge clk) begin
    if (first_prime) begin
      start_q             <= '0;
      start_q.side        <= prime_event.vev.ev.msg.side[0];
      start_q.instrument  <= prime_event.vev.instrument;
      start_q.start_level <= prime_event.start_level;
      start_q.limit_level <= prime_event.limit_level;
      start_q.band_low    <= prime_event.vev.cfg.band_low;
      start_q.tick        <= prime_event.vev.cfg.tick;
    end else if (go) begin
      start_q <= start;
    end
  end

  logic   side_book;  // side being taken
  level_t start_level;
  instr_t instrument;
  level_t limit_level;
  price_t fill_tick;
  price_t fill_band_low;

  assign side_book     = first_prime ? !prime_event.vev.ev.msg.side[0] : !start_q.side;
  assign start_level   = first_prime ? prime_event.start_level : start_q.start_level;
  assign instrument    = first_prime ? prime_event.vev.instrument : start_q.instrument;
  assign limit_level   = start_q.limit_level;
  assign fill_tick     = start_q.tick;
  assign fill_band_low = start_q.band_low;

  // ---------------------------------------------------------------------------
  // LOOKAHEAD
  // ---------------------------------------------------------------------------
  logic       lookahead_on;
  logic       head_rd_en;
  logic       queue_valid;
  logic       queue_pop;
  logic       last_level;  // nothing more to take
  level_ctx_t queue_head;

  assign lookahead_on = state_q == WALK_PRIMED || state_q == WALK_RUN;

  amp_core_fill_lookahead u_lookahead (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookahead_on     (lookahead_on),
      .flush            (flush),
      .prime            (prime),
      .phase            (phase),
      .side_book        (side_book),
      .instrument       (instrument),
      .start_level      (start_level),
      .limit_level      (limit_level),
      .fill_tick        (fill_tick),
      .fill_band_low    (fill_band_low),
      .level_rd_en      (level_rd_en),
      .level_rd_addr    (level_rd_addr),
      .ptr_rdata        (ptr_rdata),
      .agg_rdata        (agg_rdata),
      .search_valid     (search_valid),
      .search_req       (search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp      (search_resp),
      .head_rd_en       (head_rd_en),
      .rec_rdata        (rec_rdata),
      .qty_rdata        (qty_rdata),
      .queue_pop        (queue_pop),
      .queue_valid      (queue_valid),
      .queue_head       (queue_head),
      .drained          (last_level)
  );

  // ---------------------------------------------------------------------------
  // WALKER
  // ---------------------------------------------------------------------------
  logic loaded_q;  // current order held
  logic step_q;  // a fill, a cancel or a stop is under way in phases 1 to 3
  logic fill_step_q;
  logic cancel_step_q;  // self-trade prevention cancels the resting order
  logic stop_q;  // self-trade prevention cancels the aggressor after this step
  logic touched_q;  // the current level was taken from or cancelled on
  level_t level_q;
  price_t price_q;
  handle_t tail_q;
  count_t count_left_q;  // orders left at the level, the current one included
  agg_qty_t agg_left_q;
  handle_t current_q;
  order_rec_t current_rec_q;
  order_qty_t current_qty_q;
  qty_t current_leaves_q;
  handle_t next_q;
  order_rec_t next_rec_q;
  order_qty_t next_qty_q;
  qty_t leaves_q;  // aggressor
  qty_t filled_q;
  qty_t fill_qty_q;
  logic rest_full_q;
  logic [MatchIdWidth-1:0] fill_match_q;
  logic level_md_q;  // an emptied level still owes its update
  price_t level_md_price_q;
  logic survivor_q;  // the loop ended inside a level

  qty_t resting_leaves;
  qty_t fill_qty;
  logic stp_cancel_resting;
  logic stp_cancel_aggressor;
  logic room_ok;
  logic step_start;
  logic level_empty;
  logic load_level;
  logic finish_now;
  logic prefetch;

  assign resting_leaves = current_leaves_q;
  assign fill_qty = resting_leaves < leaves_q ? resting_leaves : leaves_q;
  assign room_ok        = dry_q || (out_room >= 6'(ItemsPerFill + 1) && sess_room != '0 &&
                                    free_room != '0 && occ_room != '0);
  assign step_start = state_q == WALK_RUN && phase == 2'd0 && loaded_q && room_ok;
  assign level_empty = rest_full_q && count_left_q == count_t'(1);
  assign decide = phase == 2'd3 && (state_q == WALK_RUN || (state_q == WALK_PRIMED && go));
  assign prefetch = count_left_q > count_t'(1);

  amp_core_stp u_stp (
      .stp_mode         (start_q.stp_mode),
      .mrt_mode         (start_q.mrt_mode),
      .aggressor_account(start_q.account),
      .entry_limit      (start_q.entry_limit),
      .limit_underflow  (start_q.limit_underflow),
      .resting_account  (current_rec_q.account),
      .resting_entry_ts (current_rec_q.entry_ts),
      .cancel_resting   (stp_cancel_resting),
      .cancel_aggressor (stp_cancel_aggressor)
  );

  always_comb begin
    load_level = 1'b0;
    finish_now = 1'b0;
    if (decide) begin
      if (step_q && (leaves_q == '0 || stop_q)) begin
        finish_now = 1'b1;
      end else if (!loaded_q || go || (step_q && level_empty)) begin
        if (queue_valid) begin
          load_level = 1'b1;
        end else if (last_level) begin
          finish_now = 1'b1;
        end
      end
    end
  end

  assign queue_pop = load_level;
  assign match_take = step_start && !dry_q && !stp_cancel_resting && !stp_cancel_aggressor;
  assign finish_go = state_q == WALK_FINISH && phase == 2'd1 &&
                     (dry_q || out_room >= 6'(ItemsPerEvent));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= WALK_IDLE;
      loaded_q   <= 1'b0;
      step_q     <= 1'b0;
      stop_q     <= 1'b0;
      touched_q  <= 1'b0;
      level_md_q <= 1'b0;
      survivor_q <= 1'b0;
      go_count_q <= '0;
      dry_q      <= 1'b0;
    end else begin
      unique case (state_q)
        WALK_IDLE: begin
          if (first_prime) begin
            state_q    <= WALK_PRIMED;
            go_count_q <= 3'd1;
          end
        end
        WALK_PRIMED: begin
          go_count_q <= go_count_q + 3'(!hold);
          if (go) begin
            state_q    <= WALK_RUN;
            dry_q      <= start.dry;
            level_md_q <= 1'b0;
            survivor_q <= 1'b0;
            stop_q     <= 1'b0;
          end else if (go_count_q == 3'(GoDelay)) begin
            state_q <= WALK_IDLE;
          end
        end
        WALK_RUN: begin
          if (step_start) begin
            step_q     <= 1'b1;
            level_md_q <= 1'b0;
            stop_q     <= stp_cancel_aggressor;
          end else if (phase == 2'd3) begin
            step_q <= 1'b0;
          end
          if (decide && step_q && level_empty) begin
            level_md_q       <= 1'b1;
            level_md_price_q <= price_q;
          end
          if (finish_now) begin
            state_q    <= WALK_FINISH;
            survivor_q <= touched_q && !(step_q && level_empty);
          end
        end
        WALK_FINISH: begin
          if (finish_go) begin
            state_q <= dry_q && leaves_q == '0 ? WALK_REPRIME : WALK_IDLE;
          end
        end
        WALK_REPRIME: begin
          if (reprime_now) begin
            state_q    <= WALK_RUN;
            dry_q      <= 1'b0;
            level_md_q <= 1'b0;
            survivor_q <= 1'b0;
            stop_q     <= 1'b0;
          end
        end
        default: state_q <= WALK_IDLE;
      endcase

      if (flush || go || reprime_now || (decide && step_q && level_empty)) begin
        loaded_q <= 1'b0;
      end
      if (load_level) begin
        loaded_q <= 1'b1;
      end

      // a stop alone leaves its level as it was
      if (flush || go || reprime_now || load_level || (decide && step_q && level_empty)) begin
        touched_q <= 1'b0;
      end else if (step_start && (stp_cancel_resting || !stp_cancel_aggressor)) begin
        touched_q <= 1'b1;
      end
    end
  end

  assign flush = (state_q == WALK_PRIMED && !go && go_count_q == 3'(GoDelay)) || finish_go;

  // aggressor quantities
  always_ff @(posedge clk) begin
    if (go) begin
      leaves_q <= start.leaves;
      filled_q <= start.filled;
    end else if (reprime_now) begin
      leaves_q <= start_q.leaves;
      filled_q <= start_q.filled;
    end else if (step_q && phase == 2'd1 && fill_step_q) begin
      leaves_q <= leaves_q - fill_qty_q;
      filled_q <= filled_q + fill_qty_q;
    end
  end

  // step of phase 0: a fill, a cancel of the resting order, or a stop that
  // leaves the resting order untouched
  always_ff @(posedge clk) begin
    if (step_start) begin
      fill_step_q   <= !stp_cancel_resting && !stp_cancel_aggressor;
      cancel_step_q <= stp_cancel_resting;
      if (stp_cancel_resting) begin
        fill_qty_q  <= resting_leaves;
        rest_full_q <= 1'b1;
      end else if (stp_cancel_aggressor) begin
        fill_qty_q  <= '0;
        rest_full_q <= 1'b0;
      end else begin
        fill_qty_q  <= fill_qty;
        rest_full_q <= resting_leaves <= leaves_q;
      end
      fill_match_q <= stp_cancel_resting || stp_cancel_aggressor ? '0 : match_id + 1'b1;
    end
  end

  // current level and order
  always_ff @(posedge clk) begin
    if (load_level) begin
      level_q          <= queue_head.level;
      price_q          <= queue_head.price;
      tail_q           <= queue_head.ptr.tail;
      count_left_q     <= queue_head.ptr.count;
      agg_left_q       <= queue_head.agg;
      current_q        <= queue_head.ptr.head;
      current_rec_q    <= queue_head.rec;
      current_qty_q    <= queue_head.qty;
      current_leaves_q <= queue_head.qty.qty - queue_head.qty.filled;
    end else if (decide && step_q) begin
      agg_left_q <= agg_left_q - AggQtyWidth'(fill_qty_q);
      if (rest_full_q) begin
        count_left_q     <= count_left_q - 1'b1;
        current_q        <= next_q;
        current_rec_q    <= next_rec_q;
        current_qty_q    <= next_qty_q;
        current_leaves_q <= next_qty_q.qty - next_qty_q.filled;
      end else begin
        current_qty_q.filled <= current_qty_q.filled + fill_qty_q;
        current_leaves_q <= current_leaves_q - fill_qty_q;
      end
    end
  end

  // next order of the level, read in phases 0 to 2
  always_ff @(posedge clk) begin
    if (step_q && phase == 2'd1) begin
      next_q <= lnext_rdata.handle;
    end
    if (step_q && phase == 2'd2) begin
      next_rec_q <= rec_rdata;
      next_qty_q <= qty_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  // The loop ended inside a level. The current order is its head now, so its
  // previous link is cleared even when it was the head already.
  logic finish_write;
  logic removal;

  assign finish_write = finish_go && survivor_q && !dry_q;
  assign removal      = step_q && phase == 2'd2 && rest_full_q && !dry_q;

  always_comb begin
    order_rd_en   = 1'b0;
    order_rd_addr = '0;
    if (head_rd_en) begin
      order_rd_en   = 1'b1;
      order_rd_addr = ptr_rdata.head;
    end else if (step_q && phase == 2'd1 && prefetch) begin
      order_rd_en   = 1'b1;
      order_rd_addr = lnext_rdata.handle;
    end

    lnext_rd_en   = step_start && prefetch;
    lnext_rd_addr = current_q;

    level_wr_en   = finish_write;
    level_wr_addr = level_address(start_q.instrument, !start_q.side, level_q);
    ptr_wdata     = '{head: current_q, tail: tail_q, count: count_left_q};
    agg_wdata     = agg_left_q;

    // A removed order's quantity word must show it gone to a deferred cancel
    // that fires later, so it is written filled or with the pending flag clear.
    qty_wr_en     = removal || (finish_write && !rest_full_q && fill_step_q);
    qty_wr_addr   = current_q;
    qty_wdata     = current_qty_q;
    if (removal) begin
      qty_wdata.filled         = fill_step_q ? current_qty_q.qty : current_qty_q.filled;
      qty_wdata.cancel_pending = 1'b0;
    end

    lprev_wr_en   = finish_write;
    lprev_wr_addr = current_q;
    lprev_wdata   = '0;
  end

  // ---------------------------------------------------------------------------
  // REMOVAL OF FILLED AND CANCELLED RESTING ORDERS
  // ---------------------------------------------------------------------------
  always_comb begin
    dir_req_valid = removal;
    dir_req = '0;
    dir_req.op = DIR_DELETE;
    dir_req.key = dir_key(3'(current_rec_q.lane), current_rec_q.session, current_rec_q.coid);
    dir_req.handle = current_q;

    sess_push = removal;
    sess_push_req = '0;
    sess_push_req.op = SESS_UNLINK;
    sess_push_req.session = global_session(current_rec_q.lane, current_rec_q.session);
    sess_push_req.handle = current_q;
    sess_push_req.instrument = current_rec_q.instrument;
    sess_push_req.side = current_rec_q.side;

    free_push = removal;
    free_push_handle = current_q;

    occ_push = decide && step_q && level_empty && !dry_q;
    occ_push_req = '0;
    occ_push_req.op = OCC_CLEAR;
    occ_push_req.instrument = start_q.instrument;
    occ_push_req.side = !start_q.side;
    occ_push_req.level = level_q;
  end

  // ---------------------------------------------------------------------------
  // ITEMS
  // ---------------------------------------------------------------------------
  // Phase 0 carries the update of a level emptied by the previous step,
  // phases 1 to 3 the two fills and the trade, or phase 2 alone the cancel of
  // the resting order. The finish carries the last level update, which ends
  // the event unless the stages add more.
  report_t fill_report;
  logic    final_last;

  assign final_last = start_q.ends_event && leaves_q == '0;

  always_comb begin
    fill_report            = '0;
    fill_report.rtype      = RPT_FILL;
    fill_report.instrument = instrument_field(start_q.instrument);
    fill_report.event_seq  = start_q.seq;
    fill_report.ts         = start_q.ts;
    fill_report.price      = price_q;
    fill_report.qty        = fill_qty_q;
    fill_report.match_id   = fill_match_q;
    if (phase == 2'd1) begin
      fill_report.side       = {1'b0, start_q.side};
      fill_report.order_type = start_q.order_type;
      fill_report.lane       = start_q.lane;
      fill_report.session    = start_q.session;
      fill_report.coid       = start_q.coid;
      fill_report.leaves     = leaves_q - fill_qty_q;
      fill_report.filled     = filled_q + fill_qty_q;
    end else begin
      fill_report.side       = {1'b0, !start_q.side};
      fill_report.order_type = current_rec_q.order_type;
      fill_report.lane       = current_rec_q.lane;
      fill_report.session    = current_rec_q.session;
      fill_report.coid       = current_rec_q.coid;
      fill_report.leaves     = current_leaves_q - fill_qty_q;
      fill_report.filled     = current_qty_q.filled + fill_qty_q;
    end
    // a cancel takes the whole open quantity, so quantity and leaves come out right
    if (cancel_step_q) begin
      fill_report.rtype  = RPT_CANCELLED;
      fill_report.reason = RSN_STP;
      fill_report.filled = current_qty_q.filled;
    end
  end

  always_comb begin
    item_valid = 1'b0;
    item       = '0;
    if (!dry_q && state_q == WALK_RUN && step_start && level_md_q) begin
      item_valid = 1'b1;
      item = md_item(
          level_md(!start_q.side, start_q.instrument, start_q.seq, level_md_price_q, '0, '0), 1'b0);
    end else if (!dry_q && step_q && phase != 2'd0) begin
      item_valid = fill_step_q || (cancel_step_q && phase == 2'd2);
      if (phase == 2'd3) begin
        item = md_item(
          trade_md(
            start_q.side, start_q.instrument, start_q.seq, price_q, fill_qty_q, fill_match_q
          ),
          1'b0
        );
      end else begin
        item = report_item(fill_report, 1'b0);
      end
    end else if (!dry_q && finish_go) begin
      item_valid = survivor_q || level_md_q;
      if (survivor_q) begin
        item = md_item(
          level_md(
            !start_q.side, start_q.instrument, start_q.seq, price_q, agg_left_q, count_left_q
          ),
          final_last
        );
      end else begin
        item = md_item(
          level_md(
            !start_q.side, start_q.instrument, start_q.seq, level_md_price_q, '0, '0
          ),
          final_last
        );
      end
    end
  end

  assign count_fill = !dry_q && state_q == WALK_RUN && step_q && phase == 2'd3 && fill_step_q;
  assign count_stp_cancel = !dry_q && ((state_q == WALK_RUN && step_q && phase == 2'd2 &&
                                        cancel_step_q) || (finish_go && stop_q));

  logic unused_fields;

  assign unused_fields = ^{prime_event, lnext_rdata.valid, start_q.dry, current_rec_q};

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  assign done = finish_go && !(dry_q && leaves_q == '0);

  // a killed FOK order reports its quantity as it came
  always_comb begin
    result         = '0;
    result.killed  = dry_q;
    result.stopped = !dry_q && stop_q;
    result.leaves  = dry_q ? start_q.leaves : leaves_q;
    result.filled  = dry_q ? start_q.filled : filled_q;
  end

endmodule
