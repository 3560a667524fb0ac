// One side of the uncross: order and level look-ahead, removals, links and level records.
module amp_auction_side
  import amp_pkg::*;
  import amp_core_pkg::*;
  import amp_auction_pkg::*;
#(
    parameter bit          Side             = 1'b0,  // 0 bids from the best down, 1 asks up
    parameter int unsigned LevelReadLatency = 2
) (
    input logic clk,
    input logic rst_n,

    // pass
    input logic   start,
    input phase_t phase,
    input instr_t instrument,
    input level_t best_level,
    input level_t limit_level,
    input price_t band_low,
    input price_t tick,
    input seq_t   seq,

    // pairing step of phase 0
    input  logic        step,
    input  unx_action_e action,
    input  qty_t        fill_qty,
    input  logic        stop,
    output logic        current_valid,
    output unx_order_t  current,
    output logic        exhausted,
    output logic        idle,
    output unx_retire_t retire,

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

    output logic      item_valid,
    output book_out_t item
);

  // ---------------------------------------------------------------------------
  // PORT SLOTS
  // ---------------------------------------------------------------------------
  // The two sides own alternate cycles of every port. Phase 0 decides, phase
  // 1 takes the step's arithmetic, and each side then reads and writes in its
  // own slots, asks one cycle after bids.
  localparam phase_t LoadPhase = phase_t'(1 + Side);
  localparam phase_t HeadPhase = phase_t'(1 + Side + LevelReadLatency);
  localparam phase_t WritePhase = phase_t'((5 + Side) % FillPhases);
  localparam int unsigned SearchLatency = 3;

  if (1 + 1 + LevelReadLatency + 1 > FillPhases - 1) begin : g_slot_error
    $error("amp_auction_side: the level read does not fit the step");
  end

  typedef struct packed {
    level_t   level;
    price_t   price;
    handle_t  tail;
    count_t   count;       // orders resting at the level
    agg_qty_t agg;
    logic     changed;     // an order left or was filled
    logic     gap;         // the last order passed was removed
    logic     kept_any;    // orders were passed over
    handle_t  first_kept;
    handle_t  last_kept;
  } level_state_t;

  logic is_load;
  logic is_head;
  logic is_write;

  assign is_load  = phase == LoadPhase;
  assign is_head  = phase == HeadPhase;
  assign is_write = phase == WritePhase;

  // ---------------------------------------------------------------------------
  // LEVEL LOOK-AHEAD
  // ---------------------------------------------------------------------------
  // A search runs from the newest level found while the level before it is
  // read, so the next level's head is loaded before the current level ends.
  logic                             found_valid_q;
  level_t                           found_level_q;
  level_t                           base_level_q;
  logic                             search_needed_q;
  logic                             search_end_q;
  logic        [ SearchLatency-1:0] search_wait_q;
  logic        [LevelReadLatency:0] fetch_q;  // level read under way, head read one cycle ago
  logic                             ctx_valid_q;
  level_t                           ctx_level_q;
  price_t                           ctx_offset_q;
  price_t                           ctx_price_q;
  level_ptr_t                       ctx_ptr_q;
  agg_qty_t                         ctx_agg_q;
  order_rec_t                       ctx_rec_q;
  order_qty_t                       ctx_qty_q;
  handle_ptr_t                      ctx_link_q;
  logic                             fetch_busy;
  logic                             resp_in_range;
  logic                             found_push;

  assign fetch_busy = |fetch_q;
  assign level_rd_en = is_load && found_valid_q && !ctx_valid_q && !fetch_busy;
  assign level_rd_addr = level_address(instrument, Side, found_level_q);
  assign resp_in_range = Side ? search_resp.level <= limit_level : search_resp.level >= limit_level;
  assign found_push = search_wait_q[0] && search_resp_valid && search_resp.found && resp_in_range;

  always_comb begin
    search_valid          = is_load && search_needed_q && !search_end_q && search_wait_q == '0 &&
                            (!found_valid_q || level_rd_en);
    search_req = '0;
    search_req.instrument = instrument;
    search_req.side = Side;
    search_req.from_level = base_level_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid_q   <= 1'b0;
      search_needed_q <= 1'b0;
      search_end_q    <= 1'b0;
      search_wait_q   <= '0;
      fetch_q         <= '0;
    end else if (start) begin
      found_valid_q   <= 1'b1;
      search_needed_q <= 1'b1;
      search_end_q    <= 1'b0;
      search_wait_q   <= '0;
      fetch_q         <= '0;
    end else begin
      search_wait_q <= {search_valid, search_wait_q[SearchLatency-1:1]};
      fetch_q       <= {fetch_q[LevelReadLatency-1:0], level_rd_en};
      if (search_valid) begin
        search_needed_q <= 1'b0;
      end
      if (found_push) begin
        found_valid_q   <= 1'b1;
        search_needed_q <= 1'b1;
      end else if (level_rd_en) begin
        found_valid_q <= 1'b0;
      end
      if (search_wait_q[0] && !found_push) begin
        search_end_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      found_level_q <= best_level;
      base_level_q  <= best_level;
    end else if (found_push) begin
      found_level_q <= search_resp.level;
      base_level_q  <= search_resp.level;
    end
    if (level_rd_en) begin
      ctx_level_q <= found_level_q;
    end
    ctx_offset_q <= price_t'(ctx_level_q) * tick;
    ctx_price_q  <= band_low + ctx_offset_q;
    if (fetch_q[LevelReadLatency-1]) begin
      ctx_ptr_q <= ptr_rdata;
      ctx_agg_q <= agg_rdata;
    end
    if (fetch_q[LevelReadLatency]) begin
      ctx_rec_q  <= rec_rdata;
      ctx_qty_q  <= qty_rdata;
      ctx_link_q <= lnext_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // CURRENT AND NEXT ORDER
  // ---------------------------------------------------------------------------
  logic         current_valid_q;
  unx_order_t   current_q;
  logic         touched_q;  // filled in part during this pass
  logic         next_valid_q;
  logic         next_load_q;
  unx_order_t   next_q;
  handle_ptr_t  link_q;  // successor of the newest order loaded
  count_t       rest_q;  // orders of the level behind the current one
  level_state_t level_q;
  logic         retire_now;
  logic         advance;
  logic         take_next;
  logic         take_ctx;
  logic         next_load;

  assign retire_now = step && (action == UNX_FILL || action == UNX_CANCEL || action == UNX_KEEP);
  assign advance    = phase == '0 && (retire_now || !current_valid_q);
  assign take_next  = advance && rest_q != '0 && next_valid_q;
  assign take_ctx   = advance && rest_q == '0 && ctx_valid_q;
  assign next_load  = is_load && rest_q != '0 && !next_valid_q && !next_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q     <= 1'b0;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      next_load_q     <= 1'b0;
      rest_q          <= '0;
    end else if (start) begin
      ctx_valid_q     <= 1'b0;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      next_load_q     <= 1'b0;
      rest_q          <= '0;
    end else begin
      next_load_q <= next_load;
      if (fetch_q[LevelReadLatency]) begin
        ctx_valid_q <= 1'b1;
      end else if (take_ctx) begin
        ctx_valid_q <= 1'b0;
      end
      if (advance) begin
        current_valid_q <= take_next || take_ctx;
      end
      if (take_next) begin
        rest_q <= rest_q - 1'b1;
      end else if (take_ctx) begin
        rest_q <= ctx_ptr_q.count - 1'b1;
      end
      if (next_load_q) begin
        next_valid_q <= 1'b1;
      end else if (advance) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_load_q) begin
      next_q.handle <= link_q.handle;
      next_q.rec    <= rec_rdata;
      next_q.qty    <= qty_rdata;
      next_q.leaves <= qty_rdata.qty - qty_rdata.filled;
      next_q.price  <= level_q.price;
      link_q        <= lnext_rdata;
    end else if (take_ctx) begin
      link_q <= ctx_link_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STEP SNAPSHOT AND ARITHMETIC
  // ---------------------------------------------------------------------------
  logic         snap_valid_q;
  unx_action_e  snap_action_q;
  qty_t         snap_qty_q;
  unx_order_t   snap_order_q;
  logic         snap_touched_q;
  logic         snap_leave_q;
  level_state_t snap_level_q;
  logic         post_valid_q;
  unx_action_e  post_action_q;
  logic         post_touched_q;
  logic         post_leave_q;
  level_state_t post_level_q;
  level_state_t post_level;
  agg_qty_t     post_taken;
  logic         snap_removed;
  logic         snap_fills;

  assign snap_removed = snap_action_q == UNX_FILL || snap_action_q == UNX_CANCEL;
  assign snap_fills   = snap_action_q == UNX_FILL || snap_action_q == UNX_PARTIAL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
      post_valid_q <= 1'b0;
    end else if (start) begin
      snap_valid_q <= 1'b0;
      post_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= step && phase == '0 && action != UNX_NONE;
      if (snap_valid_q) begin
        post_valid_q <= 1'b1;
      end else if (is_write) begin
        post_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step && phase == '0) begin
      snap_action_q  <= action;
      snap_qty_q     <= fill_qty;
      snap_order_q   <= current_q;
      snap_touched_q <= touched_q;
      snap_leave_q   <= rest_q == '0;
      snap_level_q   <= level_q;
    end
  end

  // level after the step
  assign post_taken = snap_fills ? AggQtyWidth'(snap_qty_q)
                    : snap_action_q == UNX_CANCEL ? AggQtyWidth'(snap_order_q.leaves) : '0;

  always_comb begin
    post_level = snap_level_q;
    post_level.agg = snap_level_q.agg - post_taken;
    post_level.count = snap_level_q.count - count_t'(snap_removed);
    post_level.changed = snap_level_q.changed || snap_removed || snap_fills;
    if (snap_removed) begin
      post_level.gap = 1'b1;
    end else if (snap_action_q == UNX_KEEP) begin
      post_level.gap = 1'b0;
      post_level.kept_any = 1'b1;
      post_level.last_kept = snap_order_q.handle;
      if (!snap_level_q.kept_any) begin
        post_level.first_kept = snap_order_q.handle;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snap_valid_q) begin
      post_action_q <= snap_action_q;
      post_touched_q <= snap_touched_q || snap_fills;
      post_leave_q <= snap_leave_q && snap_action_q != UNX_PARTIAL;
      post_level_q <= post_level;
      retire.order <= snap_order_q;
      retire.order.qty.filled <= snap_fills ? snap_order_q.qty.filled + snap_qty_q
                                            : snap_order_q.qty.filled;
      retire.leaves <= snap_fills ? snap_order_q.leaves - snap_qty_q : snap_order_q.leaves;
      retire.filled <= snap_fills ? snap_order_q.qty.filled + snap_qty_q : snap_order_q.qty.filled;
    end
  end

  // LIVE STATE
  // A level left by the step is replaced in phase 0, so only a level still
  // current takes the step's result.
  always_ff @(posedge clk) begin
    if (start) begin
      level_q.changed  <= 1'b0;
      level_q.gap      <= 1'b0;
      level_q.kept_any <= 1'b0;
    end else if (take_ctx) begin
      level_q.level    <= ctx_level_q;
      level_q.price    <= ctx_price_q;
      level_q.tail     <= ctx_ptr_q.tail;
      level_q.count    <= ctx_ptr_q.count;
      level_q.agg      <= ctx_agg_q;
      level_q.changed  <= 1'b0;
      level_q.gap      <= 1'b0;
      level_q.kept_any <= 1'b0;
    end else if (snap_valid_q && !(snap_leave_q && snap_action_q != UNX_PARTIAL)) begin
      level_q <= post_level;
    end
  end

  always_ff @(posedge clk) begin
    if (take_ctx) begin
      current_q.handle <= ctx_ptr_q.head;
      current_q.rec    <= ctx_rec_q;
      current_q.qty    <= ctx_qty_q;
      current_q.leaves <= ctx_qty_q.qty - ctx_qty_q.filled;
      current_q.price  <= ctx_price_q;
      touched_q        <= 1'b0;
    end else if (take_next) begin
      current_q <= next_q;
      touched_q <= 1'b0;
    end else if (snap_valid_q && snap_action_q == UNX_PARTIAL) begin
      current_q.leaves     <= current_q.leaves - snap_qty_q;
      current_q.qty.filled <= current_q.qty.filled + snap_qty_q;
      touched_q            <= 1'b1;
    end
  end

  assign current_valid = current_valid_q;
  assign current       = current_q;

  // ---------------------------------------------------------------------------
  // FINISH
  // ---------------------------------------------------------------------------
  logic finish_owed_q;
  logic finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_owed_q <= 1'b0;
    end else if (start) begin
      finish_owed_q <= 1'b0;
    end else if (stop && phase == '0) begin
      finish_owed_q <= 1'b1;
    end else if (is_write) begin
      finish_owed_q <= 1'b0;
    end
  end

  // The current order stays, so the level keeps it and everything behind it.
  assign finish = is_write && finish_owed_q && current_valid_q && level_q.changed;

  assign exhausted = !current_valid_q && rest_q == '0 && !ctx_valid_q && !fetch_busy &&
                     !found_valid_q && search_end_q && search_wait_q == '0;
  assign idle = search_wait_q == '0 && !fetch_busy && !post_valid_q && !finish_owed_q &&
                !snap_valid_q;

  // ---------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------
  always_comb begin
    order_rd_en   = 1'b0;
    order_rd_addr = link_q.handle;
    if (next_load) begin
      order_rd_en = 1'b1;
    end else if (is_head && fetch_q[LevelReadLatency-1]) begin
      order_rd_en   = 1'b1;
      order_rd_addr = ptr_rdata.head;
    end
    lnext_rd_en   = order_rd_en;
    lnext_rd_addr = order_rd_addr;
  end

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  logic       write_step;
  logic       removal;
  logic       keep;
  logic       leave;
  unx_order_t gone;

  assign write_step = is_write && post_valid_q;
  assign removal    = write_step && (post_action_q == UNX_FILL || post_action_q == UNX_CANCEL);
  assign keep       = write_step && post_action_q == UNX_KEEP;
  assign leave      = write_step && post_leave_q;
  assign gone       = retire.order;

  always_comb begin
    qty_wr_en = 1'b0;
    qty_wr_addr = gone.handle;
    qty_wdata = '{qty: gone.qty.qty, filled: retire.filled, cancel_pending: 1'b0};
    level_wr_en = 1'b0;
    level_wr_addr = level_address(instrument, Side, post_level_q.level);
    ptr_wdata = '{
        head: post_level_q.first_kept,
        tail: post_level_q.last_kept,
        count: post_level_q.count
    };
    agg_wdata = post_level_q.agg;
    lnext_wr_en = 1'b0;
    lnext_wr_addr = snap_level_q.last_kept;
    lnext_wdata = '{valid: 1'b1, handle: gone.handle};
    lprev_wr_en = 1'b0;
    lprev_wr_addr = gone.handle;
    lprev_wdata = '{valid: snap_level_q.kept_any, handle: snap_level_q.last_kept};

    if (removal) begin
      qty_wr_en = 1'b1;
    end
    if (keep) begin
      // A kept order filled in part keeps its pending flag.
      qty_wr_en   = post_touched_q;
      qty_wdata   = gone.qty;
      lprev_wr_en = snap_level_q.gap;
      lnext_wr_en = snap_level_q.gap && snap_level_q.kept_any;
    end
    if (leave && post_level_q.kept_any) begin
      level_wr_en = post_level_q.changed;
      if (post_level_q.gap) begin
        lnext_wr_en   = 1'b1;
        lnext_wr_addr = post_level_q.last_kept;
        lnext_wdata   = '0;
      end
    end

    if (finish) begin
      qty_wr_en = touched_q;
      qty_wr_addr = current_q.handle;
      qty_wdata = current_q.qty;
      level_wr_en = 1'b1;
      level_wr_addr = level_address(instrument, Side, level_q.level);
      ptr_wdata = '{
          head: level_q.kept_any ? level_q.first_kept : current_q.handle,
          tail: level_q.tail,
          count: level_q.count
      };
      agg_wdata = level_q.agg;
      lnext_wr_en = level_q.kept_any && level_q.gap;
      lnext_wr_addr = level_q.last_kept;
      lnext_wdata = '{valid: 1'b1, handle: current_q.handle};
      lprev_wr_en = level_q.gap;
      lprev_wr_addr = current_q.handle;
      lprev_wdata = '{valid: level_q.kept_any, handle: level_q.last_kept};
    end
  end

  // removal requests
  always_comb begin
    dir_req_valid            = removal;
    dir_req                  = '0;
    dir_req.op               = DIR_DELETE;
    dir_req.key              = dir_key(3'(gone.rec.lane), gone.rec.session, gone.rec.coid);
    dir_req.handle           = gone.handle;

    sess_push                = removal;
    sess_push_req            = '0;
    sess_push_req.op         = SESS_UNLINK;
    sess_push_req.session    = global_session(gone.rec.lane, gone.rec.session);
    sess_push_req.handle     = gone.handle;
    sess_push_req.instrument = gone.rec.instrument;
    sess_push_req.side       = gone.rec.side;

    free_push                = removal;
    free_push_handle         = gone.handle;

    occ_push                 = leave && !post_level_q.kept_any;
    occ_push_req             = '0;
    occ_push_req.op          = OCC_CLEAR;
    occ_push_req.instrument  = instrument;
    occ_push_req.side        = Side;
    occ_push_req.level       = post_level_q.level;
  end

  // level update when the step leaves a level, or the pass ends in one
  always_comb begin
    item_valid = (leave && post_level_q.changed) || finish;
    if (finish) begin
      item =
          md_item(level_md(Side, instrument, seq, level_q.price, level_q.agg, level_q.count), 1'b0);
    end else begin
      item = md_item(
        level_md(
          Side, instrument, seq, post_level_q.price, post_level_q.agg, post_level_q.count
        ),
        1'b0
      );
    end
  end

  logic unused_fields;

  assign unused_fields = ^{link_q.valid, ctx_link_q.valid, ctx_ptr_q, lnext_rdata.valid,
                           next_q.price, snap_level_q, post_level_q, gone};

endmodule
