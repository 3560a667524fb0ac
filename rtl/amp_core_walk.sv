// Walker that turns a mass cancel, disconnect or purge into the orders to cancel, one by one.
module amp_core_walk
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // walk command
    input  logic      cmd_valid,
    output logic      cmd_ready,
    input  walk_cmd_t cmd,

    // orders to cancel
    output logic     hc_valid,
    input  logic     hc_ready,
    output hcancel_t hc,

    output logic busy,
    output logic done,

    input count_t side_count[NumInstruments][2],

    // session unit
    output logic            stab_rd_en,
    output gsession_t       stab_rd_session,
    input  session_entry_t  stab_rd_data,
    output logic            snext_rd_en,
    output handle_t         snext_rd_addr,
    input  session_link_t   snext_rd_data,
    output logic            lane_rd_en,
    output lane_word_addr_t lane_rd_addr,
    input  lane_word_rd_t   lane_rd_data,

    // live settings
    output logic       cfg_rd_en,
    output instr_t     cfg_rd_instrument,
    input  event_cfg_t cfg_rd_data,

    // price ladder
    input  best_t              best_bid         [NumInstruments],
    input  best_t              best_ask         [NumInstruments],
    output logic               search_valid,
    output level_search_req_t  search_req,
    input  logic               search_resp_valid,
    input  level_search_resp_t search_resp,
    input  logic               level_rd_gnt,
    output logic               level_rd_en,
    output level_addr_t        level_rd_addr,
    input  level_ptr_t         ptr_rdata,
    input  logic               ptr_rd_occupied,

    // level links
    input  logic        lnext_rd_gnt,
    output logic        lnext_rd_en,
    output handle_t     lnext_rd_addr,
    input  handle_ptr_t lnext_rdata
);

  localparam int unsigned FlagIndexWidth = $clog2(SessionWordBits);

  typedef logic [SessionWordWidth-1:0] word_index_t;
  typedef logic [FlagIndexWidth-1:0] flag_index_t;
  typedef logic [CountWidth:0] order_total_t;  // both sides of an instrument

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_TABLE,       // session table data
    ST_LANE,        // lane word data
    ST_PICK,        // next session of the lane
    ST_SIDE,        // best level of a side
    ST_LEVEL_READ,  // level pointer read, when granted
    ST_LEVEL_WAIT,
    ST_LEVEL_DATA,
    ST_HEAD,        // first link read of a list, when granted
    ST_CHASE,
    ST_NEXT_LEVEL,
    ST_DRAIN
  } walk_state_e;

  // order whose own link has been read
  typedef struct packed {
    handle_t     handle;
    instr_t      instrument;
    logic        side;
    handle_ptr_t next;
    logic        last;        // end of its list
    logic        in_scope;
  } walk_order_t;

  // order waiting for its settings
  typedef struct packed {
    handle_t   handle;
    instr_t    instrument;
    logic      side;
    logic      session_filter;
    gsession_t session;
  } walk_cancel_t;

  function automatic logic order_in_scope(input walk_cmd_t command, input instr_t instrument,
                                          input logic side);
    logic instrument_ok;
    logic side_ok;
    logic unused_fields;
    unused_fields = ^command;
    instrument_ok = command.instrument == InstrAll ||
        command.instrument == instrument_field(instrument);
    side_ok = command.side == SIDE_BOTH || command.side == side_scope_e'({1'b0, side});
    return command.kind != WALK_MASS || (instrument_ok && side_ok);
  endfunction

  function automatic hcancel_t walk_hcancel(input walk_cmd_t command, input walk_cancel_t order,
                                            input event_cfg_t cfg);
    hcancel_t result;
    logic     unused_fields;
    unused_fields         = ^command;
    result                = '0;
    result.kind           = (command.kind == WALK_MASS) ? HC_MASS : HC_FORCE;
    result.handle         = order.handle;
    result.instrument     = order.instrument;
    result.side           = order.side;
    result.seq            = command.seq;
    result.ts             = command.ts;
    result.session_filter = order.session_filter;
    result.session        = order.session;
    result.cfg            = cfg;
    unique case (command.kind)
      WALK_MASS:  result.reason = RSN_MASS_CANCEL;
      WALK_PURGE: result.reason = RSN_PURGE;
      default:    result.reason = RSN_DISCONNECT;
    endcase
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // COMMAND
  // ---------------------------------------------------------------------------
  walk_state_e  state_q;
  walk_state_e  state_d;
  logic         busy_q;
  logic         done_q;
  walk_cmd_t    cmd_q;
  order_total_t levels_q;  // orders of the named side or sides
  order_total_t cmd_levels;
  order_total_t cmd_buy_orders;
  order_total_t cmd_sell_orders;
  instr_t       cmd_instrument;
  logic         accept;
  logic         finish;
  logic         lane_walk;

  assign cmd_ready = !busy_q;
  assign accept = cmd_valid && cmd_ready;
  assign busy = busy_q;
  assign done = done_q;
  assign cmd_instrument = instr_t'(cmd.instrument);
  assign lane_walk = cmd_q.kind == WALK_LANE;
  assign cmd_buy_orders = order_total_t'(side_count[cmd_instrument][0]);
  assign cmd_sell_orders = order_total_t'(side_count[cmd_instrument][1]);

  always_comb begin
    unique case (cmd.side)
      SIDE_BUY:  cmd_levels = cmd_buy_orders;
      SIDE_SELL: cmd_levels = cmd_sell_orders;
      default:   cmd_levels = cmd_buy_orders + cmd_sell_orders;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= finish;
      if (accept) begin
        busy_q <= 1'b1;
      end else if (finish) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      cmd_q    <= cmd;
      levels_q <= cmd_levels;
    end
  end

  // ---------------------------------------------------------------------------
  // LANE WORDS
  // ---------------------------------------------------------------------------
  logic        [    SessionWordBits-1:0] word_flags_q;  // sessions of the word still to walk
  logic        [SessionWordsPerLane-1:0] word_summary_q;
  logic        [SessionWordsPerLane-1:0] words_behind;
  word_index_t                           word_q;
  logic                                  flag_found;
  flag_index_t                           flag_index;
  logic                                  word_found;
  word_index_t                           next_word;
  gsession_t                             picked_session;

  always_comb begin
    for (int unsigned word = 0; word < SessionWordsPerLane; word++) begin
      words_behind[word] = word_summary_q[word] && (word > 32'(word_q));
    end
  end

  amp_ladder_encode #(
      .Width(SessionWordBits)
  ) u_flag_encode (
      .bits(word_flags_q),
      .highest(1'b0),
      .found(flag_found),
      .index(flag_index)
  );

  amp_ladder_encode #(
      .Width(SessionWordsPerLane)
  ) u_word_encode (
      .bits(words_behind),
      .highest(1'b0),
      .found(word_found),
      .index(next_word)
  );

  assign picked_session = {cmd_q.lane, LaneSessionWidth'({word_q, flag_index})};

  // ---------------------------------------------------------------------------
  // WALK POSITION
  // ---------------------------------------------------------------------------
  logic         level_mode_q;  // lists are level queues
  logic         both_sides_q;  // sell side follows the buy side
  gsession_t    session_q;
  instr_t       instrument_q;
  logic         side_q;
  level_t       level_q;
  handle_t      head_q;
  handle_t      tail_q;
  logic         search_wait_q;
  logic         next_known_q;
  logic         next_found_q;
  level_t       next_level_q;
  best_t        side_best;
  logic         sell_next;  // sell side still to walk
  walk_state_e  session_next;  // state after a session's list
  logic         mass_by_levels;
  logic         level_orders;

  // ---------------------------------------------------------------------------
  // LIST WALK
  // ---------------------------------------------------------------------------
  // A list is read one link ahead of the cancels: an order's own link is read
  // before its cancel is offered, and never again after. Unlinking an order
  // rewrites only its neighbours' links, so a link read here cannot be stale.
  // Level records and table entries read later belong to levels and sessions
  // that no earlier cancel of the walk touches.
  logic         fetch_valid_q;  // link data arrives
  handle_t      fetch_handle_q;
  logic         cur_valid_q;
  walk_order_t  cur_q;
  walk_order_t  fetched;
  logic         link_fetch;
  handle_t      fetch_handle;
  logic         advance;
  logic         cancel_enter;
  logic         cancel_room;
  logic         cancel_valid_q;
  walk_cancel_t cancel_q;
  logic         hc_valid_q;
  hcancel_t     hc_q;

  assign cancel_room = !cancel_valid_q && (!hc_valid_q || hc_ready);
  assign advance = state_q == ST_CHASE && cur_valid_q &&
                   (cur_q.last || !level_mode_q || lnext_rd_gnt) &&
                   (!cur_q.in_scope || cancel_room);
  assign cancel_enter = advance && cur_q.in_scope;

  always_comb begin
    fetched = '0;
    fetched.handle = fetch_handle_q;
    if (level_mode_q) begin
      fetched.instrument = instrument_q;
      fetched.side       = side_q;
      fetched.next       = lnext_rdata;
      fetched.last       = fetch_handle_q == tail_q || !lnext_rdata.valid;
      fetched.in_scope   = 1'b1;
    end else begin
      fetched.instrument = snext_rd_data.instrument;
      fetched.side       = snext_rd_data.side;
      fetched.next       = snext_rd_data.ptr;
      fetched.last       = !snext_rd_data.ptr.valid;
      fetched.in_scope   = order_in_scope(cmd_q, snext_rd_data.instrument, snext_rd_data.side);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      cur_valid_q   <= 1'b0;
    end else begin
      fetch_valid_q <= link_fetch;
      cur_valid_q   <= fetch_valid_q || (cur_valid_q && !advance);
    end
  end

  always_ff @(posedge clk) begin
    if (link_fetch) begin
      fetch_handle_q <= fetch_handle;
    end
    if (fetch_valid_q) begin
      cur_q <= fetched;
    end
  end

  assign side_best = side_q ? best_ask[instrument_q] : best_bid[instrument_q];
  assign sell_next = both_sides_q && !side_q;
  assign session_next = lane_walk ? ST_PICK : ST_DRAIN;
  assign mass_by_levels = cmd_q.kind == WALK_MASS && cmd_q.instrument != InstrAll &&
                          levels_q < order_total_t'(stab_rd_data.count);
  assign level_orders = ptr_rd_occupied && ptr_rdata.count != '0;

  always_comb begin
    state_d         = state_q;
    finish          = 1'b0;
    link_fetch      = 1'b0;
    fetch_handle    = cur_q.next.handle;
    stab_rd_en      = 1'b0;
    stab_rd_session = picked_session;
    lane_rd_en      = 1'b0;
    lane_rd_addr    = {cmd_q.lane, next_word};
    level_rd_en     = 1'b0;
    level_rd_addr   = level_address(instrument_q, side_q, level_q);
    search_valid    = 1'b0;
    search_req      = '{instrument: instrument_q, side: side_q, from_level: level_q};

    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          unique case (cmd.kind)
            WALK_LANE: begin
              lane_rd_en   = 1'b1;
              lane_rd_addr = {cmd.lane, word_index_t'(0)};
              state_d      = ST_LANE;
            end
            WALK_PURGE: begin
              state_d = ST_SIDE;
            end
            default: begin
              stab_rd_en      = 1'b1;
              stab_rd_session = global_session(cmd.lane, cmd.session);
              state_d         = ST_TABLE;
            end
          endcase
        end
      end

      ST_TABLE: begin
        if (mass_by_levels) begin
          state_d = ST_SIDE;
        end else if (stab_rd_data.head.valid) begin
          state_d = ST_HEAD;
        end else begin
          state_d = session_next;
        end
      end

      ST_LANE: begin
        state_d = ST_PICK;
      end

      ST_PICK: begin
        if (flag_found) begin
          stab_rd_en = 1'b1;
          state_d    = ST_TABLE;
        end else if (word_found) begin
          lane_rd_en = 1'b1;
          state_d    = ST_LANE;
        end else begin
          state_d = ST_DRAIN;
        end
      end

      ST_SIDE: begin
        if (side_best.valid) begin
          state_d = ST_LEVEL_READ;
        end else if (!sell_next) begin
          state_d = ST_DRAIN;
        end
      end

      ST_LEVEL_READ: begin
        level_rd_en = level_rd_gnt;
        if (level_rd_gnt) begin
          state_d = ST_LEVEL_WAIT;
        end
      end

      ST_LEVEL_WAIT: begin
        state_d = ST_LEVEL_DATA;
      end

      ST_LEVEL_DATA: begin
        search_valid = 1'b1;
        if (!level_orders) begin
          state_d = ST_NEXT_LEVEL;
        end else if (lnext_rd_gnt) begin
          link_fetch   = 1'b1;
          fetch_handle = ptr_rdata.head;
          state_d      = ST_CHASE;
        end else begin
          state_d = ST_HEAD;
        end
      end

      ST_HEAD: begin
        link_fetch   = !level_mode_q || lnext_rd_gnt;
        fetch_handle = head_q;
        if (link_fetch) begin
          state_d = ST_CHASE;
        end
      end

      ST_CHASE: begin
        if (advance && !cur_q.last) begin
          link_fetch = 1'b1;
        end else if (advance) begin
          state_d = level_mode_q ? ST_NEXT_LEVEL : session_next;
        end
      end

      ST_NEXT_LEVEL: begin
        level_rd_addr = level_address(instrument_q, side_q, next_level_q);
        if (next_known_q && next_found_q) begin
          level_rd_en = level_rd_gnt;
          state_d     = level_rd_gnt ? ST_LEVEL_WAIT : ST_LEVEL_READ;
        end else if (next_known_q) begin
          state_d = sell_next ? ST_SIDE : ST_DRAIN;
        end
      end

      ST_DRAIN: begin
        finish = cancel_room;
        if (finish) begin
          state_d = ST_IDLE;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  assign snext_rd_en   = link_fetch && !level_mode_q;
  assign snext_rd_addr = fetch_handle;
  assign lnext_rd_en   = link_fetch && level_mode_q;
  assign lnext_rd_addr = fetch_handle;

  always_ff @(posedge clk) begin
    if (accept) begin
      level_mode_q <= cmd.kind == WALK_PURGE;
      both_sides_q <= cmd.kind == WALK_PURGE || cmd.side == SIDE_BOTH;
      side_q       <= cmd.kind != WALK_PURGE && cmd.side == SIDE_SELL;
      instrument_q <= cmd_instrument;
      session_q    <= (cmd.kind == WALK_PURGE) ? '0 : global_session(cmd.lane, cmd.session);
      word_q       <= '0;
    end
    if (state_q == ST_TABLE) begin
      level_mode_q <= mass_by_levels;
      head_q       <= stab_rd_data.head.handle;
    end
    if (state_q == ST_LANE) begin
      word_flags_q   <= lane_rd_data.order_flags;
      word_summary_q <= lane_rd_data.word_summary;
    end
    if (state_q == ST_PICK && flag_found) begin
      session_q                <= picked_session;
      word_flags_q[flag_index] <= 1'b0;
    end
    if (state_q == ST_PICK && !flag_found) begin
      word_q <= next_word;
    end
    if (state_q == ST_SIDE && side_best.valid) begin
      level_q <= side_best.level;
    end
    if (state_q == ST_SIDE && !side_best.valid) begin
      side_q <= 1'b1;
    end
    if (state_q == ST_LEVEL_DATA) begin
      head_q <= ptr_rdata.head;
      tail_q <= ptr_rdata.tail;
    end
    if (state_q == ST_NEXT_LEVEL && next_known_q) begin
      level_q <= next_level_q;
      if (!next_found_q) begin
        side_q <= 1'b1;
      end
    end
    if (search_wait_q && search_resp_valid) begin
      next_found_q <= search_resp.found;
      next_level_q <= search_resp.level;
    end
  end

  // the search of the next level runs while the current level is walked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_wait_q <= 1'b0;
      next_known_q  <= 1'b0;
    end else if (search_valid) begin
      search_wait_q <= 1'b1;
      next_known_q  <= 1'b0;
    end else if (search_wait_q && search_resp_valid) begin
      search_wait_q <= 1'b0;
      next_known_q  <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CANCELS
  // ---------------------------------------------------------------------------
  // An order enters only when the output register will be free in the next
  // cycle, because the settings read is not held.
  assign cfg_rd_en         = cancel_enter;
  assign cfg_rd_instrument = cur_q.instrument;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_q <= 1'b0;
      hc_valid_q     <= 1'b0;
    end else begin
      cancel_valid_q <= cancel_enter;
      hc_valid_q     <= cancel_valid_q || (hc_valid_q && !hc_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_enter) begin
      cancel_q <= '{
          handle: cur_q.handle,
          instrument: cur_q.instrument,
          side: cur_q.side,
          session_filter: cmd_q.kind == WALK_MASS && level_mode_q,
          session: session_q
      };
    end
    if (cancel_valid_q) begin
      hc_q <= walk_hcancel(cmd_q, cancel_q, cfg_rd_data);
    end
  end

  assign hc_valid = hc_valid_q;
  assign hc = hc_q;

  logic unused_ok;

  assign unused_ok = &{1'b0, stab_rd_data.tail};

endmodule
