// Proof harness of the book: legal sequenced events into the engine and its invariants when settled.
`ifndef BOOK_SEED
`define BOOK_SEED 0
`endif
`ifndef BOOK_FREE_START
`define BOOK_FREE_START 200
`endif

module amp_book_formal
  import amp_pkg::*;
  import amp_ladder_pkg::*;
#(
    localparam int unsigned LevelDepth = 2 ** $bits(level_addr_t)
) (
    input logic clk,

    // free choices of the solver, one set a cycle
    input logic        [1:0] kind_pick,
    input logic        [1:0] order_type_pick,
    input logic        [1:0] side_pick,
    input logic              all_instruments,
    input logic              lane_pick,
    input logic              session_pick,
    input logic        [1:0] coid_pick,
    input logic signed [4:0] price_pick,
    input logic        [2:0] qty_pick,
    input logic        [1:0] time_pick,
    input logic              account_pick,
    input logic              time_event,
    input handle_t           handle_select,
    input level_addr_t       level_select
);

  // ---------------------------------------------------------------------------
  // INSTRUMENT SETTINGS
  // ---------------------------------------------------------------------------
  // Band 0 to 7 with tick and lot 1 gives every level a price, and a price
  // pick of five bits reaches beyond both ends of the band. A quantity pick
  // of three bits reaches zero and beyond the largest quantity. Engine time
  // moves on by zero to three nanoseconds per free event, past a dwell of
  // two, so a cancel can come before the dwell, at it and after it.
  //
  // The deferred book runs defer mode with STP cancel both and a dwell of
  // three. Its script defers cancels due at the bucket that starts at 2^32
  // and others due a whole bucket later, so a due bucket rounded down instead
  // of up would fire them while young.
  localparam logic Deferred = `BOOK_SEED == 2;
  localparam logic [31:0] Tick = 32'd1;
  localparam logic [31:0] Lot = 32'd1;
  localparam logic [31:0] BandLow = 32'd0;
  localparam logic [31:0] BandHigh = 32'(NumLevels - 1);
  localparam logic [31:0] MaxQty = 32'd6;
  localparam logic [31:0] Dwell = Deferred ? 32'd3 : 32'd2;
  localparam logic [31:0] Modes = Deferred ? {26'd0, STP_BOTH, 2'd0, MRT_DEFER} : 32'(MRT_REJECT);
  localparam int unsigned ShadowWrites = 8;

  // Free events start two nanoseconds below 2^32, so a cancel at exactly the
  // dwell borrows across the halves of the age subtraction, and the bucket
  // stamp moves on. The deferred script starts a nanosecond earlier.
  localparam ts_t StartTs = Deferred ? 64'h0000_0000_FFFF_FFFD : 64'h0000_0000_FFFF_FFFE;
  localparam int unsigned FreeStart = `BOOK_FREE_START;

  // ---------------------------------------------------------------------------
  // RESET AND START OF THE FREE EVENTS
  // ---------------------------------------------------------------------------
  // Only this flop has a start value. Reset in the first cycle clears the
  // control state of the engine and of the harness, and every other engine
  // register and RAM word starts free. The proof scripts simulate the first
  // FreeStart cycles, which depend on no free choice, and start the solver
  // from their end state. Checks begin there.
  logic       started_q = 1'b0;
  logic       rst_n;
  logic [8:0] cycle_q;
  logic       open;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;
  assign open  = rst_n && cycle_q == 9'(FreeStart);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (!open) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // SHADOW WRITES
  // ---------------------------------------------------------------------------
  logic          [3:0] shadow_step_q;
  logic                shadow_done;
  shadow_write_t       shadow_wr;

  assign shadow_done = shadow_step_q == 4'(ShadowWrites);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_step_q <= '0;
    end else if (!shadow_done) begin
      shadow_step_q <= shadow_step_q + 1'b1;
    end
  end

  always_comb begin
    shadow_wr       = '0;
    shadow_wr.valid = rst_n && !shadow_done;
    shadow_wr.field = shadow_step_q;
    unique case (shadow_step_q)
      4'd0: shadow_wr.data = Tick;
      4'd1: shadow_wr.data = Lot;
      4'd2: shadow_wr.data = BandLow;
      4'd3: shadow_wr.data = BandHigh;
      4'd4: shadow_wr.data = MaxQty;
      4'd6: shadow_wr.data = Dwell;
      4'd7: shadow_wr.data = Modes;
      default: shadow_wr.data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // SCRIPT
  // ---------------------------------------------------------------------------
  // The script commits the instrument, makes it continuous, opens session 0
  // of both lanes and may rest a seed book. Session 1 stays closed. The
  // deferred script then cancels one order of lane 0 and mass cancels lane
  // 1, all too young, so four cancels wait in the wheel.
  localparam int unsigned AdminEvents = 4;
  localparam int unsigned SeedOrders = (`BOOK_SEED == 0) ? 0 : 6;
  localparam int unsigned DeferEvents = Deferred ? 2 : 0;
  localparam int unsigned ScriptEvents = AdminEvents + SeedOrders + DeferEvents;
  localparam int unsigned LateSeed = Deferred ? 3 : ScriptEvents;  // first seed a nanosecond later

  logic   [3:0] script_q;
  logic         script_done;
  event_t       script_ev;

  assign script_done = script_q == 4'(ScriptEvents);

  // The seed book rests bids at levels 1 and 2 (two orders) and asks at
  // levels 4 (two orders) and 5, with client order IDs 0 to 2 of both lanes
  // in session 0. ID 3 is left for new orders.
  function automatic event_t seed_order(input logic [3:0] index);
    event_t seed;
    seed                = '0;
    seed.kind           = EV_MESSAGE;
    seed.lane           = lane_t'(index[0]);
    seed.msg.kind       = MSG_NEW;
    seed.msg.order_type = ORD_LIMIT;
    seed.msg.account    = account_t'(index[0]);
    seed.msg.coid       = coid_t'(index[2:1]);
    unique case (index)
      4'd0: {seed.msg.side, seed.msg.price, seed.msg.qty} = {SIDE_BUY, 32'sd1, 32'd2};
      4'd1: {seed.msg.side, seed.msg.price, seed.msg.qty} = {SIDE_BUY, 32'sd2, 32'd2};
      4'd2: {seed.msg.side, seed.msg.price, seed.msg.qty} = {SIDE_BUY, 32'sd2, 32'd3};
      4'd3: {seed.msg.side, seed.msg.price, seed.msg.qty} = {SIDE_SELL, 32'sd4, 32'd1};
      4'd4: {seed.msg.side, seed.msg.price, seed.msg.qty} = {SIDE_SELL, 32'sd4, 32'd2};
      4'd5: {seed.msg.side, seed.msg.price, seed.msg.qty} = {SIDE_SELL, 32'sd5, 32'd2};
      4'd6: begin
        seed.msg.kind  = MSG_CANCEL;
        seed.lane      = '0;
        seed.msg.coid  = coid_t'(1);
        seed.msg.price = '0;
      end
      default: begin
        seed.msg.kind    = MSG_MASS_CANCEL;
        seed.lane        = lane_t'(1);
        seed.msg.account = account_t'(1);
        seed.msg.coid    = '0;
        seed.msg.side    = SIDE_BOTH;
      end
    endcase
    return seed;
  endfunction

  always_comb begin
    script_ev             = '0;
    script_ev.kind        = EV_ADMIN;
    script_ev.admin.tag   = 16'(script_q);
    script_ev.admin.state = TS_CONTINUOUS;
    unique case (script_q)
      4'd0: script_ev.admin.op = ADM_COMMIT;
      4'd1: script_ev.admin.op = ADM_STATE;
      4'd2: script_ev.admin.op = ADM_SESSION_UP;
      4'd3: begin
        script_ev.admin.op   = ADM_SESSION_UP;
        script_ev.admin.lane = 3'd1;
      end
      default: script_ev = seed_order(script_q - 4'(AdminEvents));
    endcase
  end

  // ---------------------------------------------------------------------------
  // FREE EVENTS
  // ---------------------------------------------------------------------------
  // The account is that of the lane, but free in the deferred book, where
  // STP is on and time events may come alone.
  event_t free_ev;

  always_comb begin
    free_ev                = '0;
    free_ev.kind           = EV_MESSAGE;
    free_ev.lane           = lane_t'(lane_pick);
    free_ev.msg.order_type = order_type_e'(order_type_pick);
    free_ev.msg.side       = side_scope_e'(side_pick);
    free_ev.msg.session    = session_t'(session_pick);
    free_ev.msg.account    = account_t'(Deferred ? account_pick : lane_pick);
    unique case (kind_pick)
      2'd0: free_ev.msg.kind = MSG_NEW;
      2'd1: free_ev.msg.kind = MSG_CANCEL;
      2'd2: free_ev.msg.kind = MSG_REPLACE;
      default: free_ev.msg.kind = MSG_MASS_CANCEL;
    endcase
    if (free_ev.msg.kind == MSG_MASS_CANCEL) begin
      free_ev.msg.instrument = all_instruments ? InstrAll : '0;
    end else begin
      free_ev.msg.coid = coid_t'(coid_pick);
    end
    if (free_ev.msg.kind == MSG_NEW || free_ev.msg.kind == MSG_REPLACE) begin
      free_ev.msg.price = price_t'(price_pick);
      free_ev.msg.qty   = qty_t'(qty_pick);
    end
    if (free_ev.msg.kind != MSG_NEW) begin
      free_ev.msg.order_type = ORD_LIMIT;
    end
    if (Deferred && time_event) begin
      free_ev      = '0;
      free_ev.kind = EV_TIME;
    end
  end

  // side 2 only for a mass cancel
  always_comb begin
    if (rst_n) begin
      assume (side_pick != 2'd3);
      assume (side_pick != 2'd2 || kind_pick == 2'd3);
    end
  end

  // ---------------------------------------------------------------------------
  // EVENT PORT
  // ---------------------------------------------------------------------------
  // A free event goes as soon as instrument control has handed the previous
  // one to the match core. That keeps few symbolic events in flight, while the
  // match core still holds the next event behind the one in the book stages,
  // so events meet the densest spacing the book allows. The egress never
  // stalls.
  logic         ev_valid;
  logic         ev_ready;
  event_t       ev;
  logic         sweep_done;
  logic         held_q;
  event_t       held_ev_q;
  seq_t         seq_q;
  logic   [5:0] time_q;
  logic   [5:0] time_next;
  logic         pending_q;
  logic         core_take;
  logic         next_valid;
  event_t       next_ev;

  assign core_take  = u_engine.ctrl_core_vev_valid && u_engine.core_ctrl_vev_ready;
  assign next_valid = script_done ? open && !pending_q : sweep_done && shadow_done;
  always_comb begin
    time_next = time_q;
    if (!script_done) begin
      time_next = 6'(script_q >= 4'(AdminEvents + LateSeed));
    end else if (time_q + 6'(time_pick) >= time_q) begin
      time_next = time_q + 6'(time_pick);
    end
  end

  always_comb begin
    next_ev     = script_done ? free_ev : script_ev;
    next_ev.seq = seq_q;
    next_ev.ts  = StartTs + ts_t'(time_next);
  end

  // an event offered to the engine stays unchanged until it is taken
  assign ev_valid = rst_n && (held_q || next_valid);
  assign ev       = held_q ? held_ev_q : next_ev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      seq_q     <= seq_t'(1);
      time_q    <= '0;
      script_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      if (ev_valid && ev_ready) begin
        held_q <= 1'b0;
        seq_q  <= seq_q + 1'b1;
        time_q <= 6'(ev.ts - StartTs);
        if (!script_done) begin
          script_q <= script_q + 1'b1;
        end
      end else if (ev_valid) begin
        held_q <= 1'b1;
      end
      if (ev_valid && ev_ready) begin
        pending_q <= 1'b1;
      end else if (core_take) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!held_q) begin
      held_ev_q <= next_ev;
    end
  end

  // ---------------------------------------------------------------------------
  // ENGINE
  // ---------------------------------------------------------------------------
  logic                          out_valid;
  book_out_t                     out;
  logic           [        31:0] shadow_rd_data;
  logic           [        31:0] live_rd_data;
  logic                          dir_relocated;
  wheel_status_t                 wheel_status;
  commit_status_e                last_commit_status;
  instr_field_t                  last_commit_instrument;
  bucket_shift_t                 bucket_shift;
  trading_state_e                instr_state            [NumInstruments];
  book_count_t                   count;
  logic           [NumLanes-1:0] cam_used;
  count_t                        live_orders;

  amp_engine u_engine (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ev_valid              (ev_valid),
      .ev_ready              (ev_ready),
      .ev                    (ev),
      .out_valid             (out_valid),
      .out_ready             (1'b1),
      .out                   (out),
      .shadow_wr             (shadow_wr),
      .shadow_rd_en          (1'b0),
      .shadow_rd_instrument  ('0),
      .shadow_rd_field       ('0),
      .shadow_rd_data        (shadow_rd_data),
      .live_rd_en            (1'b0),
      .live_rd_instrument    ('0),
      .live_rd_field         ('0),
      .live_rd_data          (live_rd_data),
      .last_commit_status    (last_commit_status),
      .last_commit_instrument(last_commit_instrument),
      .bucket_shift          (bucket_shift),
      .instr_state           (instr_state),
      .count                 (count),
      .cam_used              (cam_used),
      .dir_relocated         (dir_relocated),
      .live_orders           (live_orders),
      .sweep_done            (sweep_done),
      .wheel_status          (wheel_status)
  );

  logic unused_ok;

  assign unused_ok = ^{out_valid, out, shadow_rd_data, live_rd_data, last_commit_status, last_commit_instrument,
                       bucket_shift, count, cam_used, dir_relocated, live_orders, wheel_status};

  // ---------------------------------------------------------------------------
  // BOOK STATE
  // ---------------------------------------------------------------------------
  handle_ptr_t level_next     [ NumOrders];
  handle_ptr_t level_prev     [ NumOrders];
  order_rec_t  records        [ NumOrders];
  order_qty_t  quantities     [ NumOrders];
  handle_t     free_words     [ NumOrders];
  level_ptr_t  pointers       [LevelDepth];
  agg_qty_t    aggregates     [LevelDepth];
  occ_word_t   occupancy_words[  OccDepth];

  for (genvar h = 0; h < NumOrders; h++) begin : g_order
    assign level_next[h] =
        u_engine.u_order_store.u_level_next_ram.u_array.g_flops.u_flops.word_q[h];
    assign level_prev[h] =
        u_engine.u_order_store.u_level_prev_ram.u_array.g_flops.u_flops.word_q[h];
    assign records[h] = u_engine.u_order_store.u_record_ram.u_array.g_flops.u_flops.word_q[h];
    assign quantities[h] = u_engine.u_order_store.u_quantity_ram.u_array.g_flops.u_flops.word_q[h];
    assign free_words[h] =
        u_engine.u_order_store.u_free_list.u_list_ram.u_array.g_flops.u_flops.word_q[h];
  end

  for (genvar a = 0; a < LevelDepth; a++) begin : g_level
    assign pointers[a] = u_engine.u_price_ladder.u_pointer_ram.u_array.g_flops.u_flops.word_q[a];
    assign aggregates[a] =
        u_engine.u_price_ladder.u_aggregate_ram.u_array.g_flops.u_flops.word_q[a];
  end

  for (genvar w = 0; w < OccDepth; w++) begin : g_word
    assign occupancy_words[w] =
        u_engine.u_price_ladder.u_occupancy.u_word_ram.g_array.u_array.g_flops.u_flops.word_q[w];
  end

  logic handle_once;
  logic list_linked;
  logic aggregate_sum;
  logic open_positive;
  logic uncrossed;
  logic best_match;

  amp_book_check u_check (
      .level_next           (level_next),
      .level_prev           (level_prev),
      .records              (records),
      .quantities           (quantities),
      .return_slots         (u_engine.u_match_core.u_queues.u_free_queue.slot_q),
      .return_read_pointer  (u_engine.u_match_core.u_queues.u_free_queue.read_pointer_q),
      .return_count         (u_engine.u_match_core.u_queues.u_free_queue.count_q),
      .free_words           (free_words),
      .free_stack_count     (u_engine.u_order_store.u_free_list.stack_count_q),
      .free_high_water      (u_engine.u_order_store.u_free_list.high_water_q),
      .free_read_pending    (u_engine.u_order_store.u_free_list.read_pending_q),
      .free_read_data       (u_engine.u_order_store.u_free_list.list_rdata),
      .prefetch_slots       (u_engine.u_order_store.u_free_list.u_prefetch.slot_q),
      .prefetch_read_pointer(u_engine.u_order_store.u_free_list.u_prefetch.read_pointer_q),
      .prefetch_count       (u_engine.u_order_store.u_free_list.u_prefetch.count_q),
      .pointers             (pointers),
      .aggregates           (aggregates),
      .summary              (u_engine.u_price_ladder.u_occupancy.summary_q),
      .occupancy_words      (occupancy_words),
      .best_bid             (u_engine.ladder_core_best_bid),
      .best_ask             (u_engine.ladder_core_best_ask),
      .handle_select        (handle_select),
      .level_select         (level_select),
      .handle_once          (handle_once),
      .list_linked          (list_linked),
      .aggregate_sum        (aggregate_sum),
      .open_positive        (open_positive),
      .uncrossed            (uncrossed),
      .best_match           (best_match)
  );

  // ---------------------------------------------------------------------------
  // REMOVALS
  // ---------------------------------------------------------------------------
  // An order leaves the book when the match core returns its handle. The
  // update stages act for the event in stage 6, the fill loop for the event
  // it serves there, and the uncross for its state command. The script sends
  // no message before its state command, so an uncross judges age at time 0.
  // A deferred cancel that fires is judged at the time of the event that made
  // it due, which the match core took last, and not at its report's stamp,
  // the start of its due bucket. No free event commits, so every removal
  // keeps the live dwell.
  logic                       removal_valid;
  logic                       removal_fired;
  logic                       removal_uncross;
  ts_t                        core_ts_q;
  logic                       removal_judged;
  handle_t                    removal_handle;
  seq_t                       removal_seq;
  order_rec_t                 removal_record;
  amp_instr_pkg::instr_live_t removal_live;
  logic                       item_valid;
  logic                       dwell_ok;
  logic                       cancel_ok;
  logic                       removal_ok;
  logic                       removal_room;

  assign removal_valid = u_engine.u_match_core.update_free_push ||
      u_engine.u_match_core.loop_free_push;
  assign removal_fired = u_engine.u_match_core.update_free_push &&
      u_engine.u_match_core.u_update.event_q[0].op == amp_core_pkg::OP_HCANCEL &&
      u_engine.u_match_core.u_update.event_q[0].hc_kind == amp_core_pkg::HC_FIRE;
  assign removal_uncross = !u_engine.u_match_core.update_free_push &&
      u_engine.u_match_core.uncross_busy;
  assign removal_judged = removal_fired || removal_uncross;

  always_ff @(posedge clk) begin
    if (core_take) begin
      core_ts_q <= u_engine.ctrl_core_vev.ev.ts;
    end
  end

  assign removal_handle = u_engine.u_match_core.update_free_push ?
      u_engine.u_match_core.update_free_handle : u_engine.u_match_core.loop_free_handle;
  assign removal_seq = removal_uncross ? u_engine.u_match_core.uncross_vev.ev.seq :
      u_engine.u_match_core.u_update.event_q[0].vev.ev.seq;
  assign removal_record = records[removal_handle];
  assign removal_live = u_engine.u_instrument_ctrl.u_table.live_q[removal_record.instrument];
  assign item_valid = u_engine.u_match_core.u_report.push &&
      u_engine.u_match_core.u_report.push_ready;

  amp_book_mrt_check #(
      .Depth(4)
  ) u_mrt_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .removal_valid    (removal_valid),
      .removal_seq      (removal_seq),
      .removal_record   (removal_record),
      .removal_dwell    (removal_live.cfg.dwell),
      .removal_mode     (removal_live.cfg.mrt_mode),
      .removal_judged   (removal_judged),
      .removal_judged_ts(removal_fired ? core_ts_q : '0),
      .item_valid       (item_valid),
      .item             (u_engine.u_match_core.u_report.push_item),
      .dwell_ok         (dwell_ok),
      .cancel_ok        (cancel_ok),
      .removal_ok       (removal_ok),
      .room_ok          (removal_room)
  );

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // The book is settled when no event that reads or writes it is in the
  // stages, the fill loop is idle and every occupancy change has reached the
  // best prices. That holds whenever the book is idle, and also between two
  // events of the instrument under full load. While it stays settled only
  // the free list moves, so a settled cycle is checked when the book has just
  // settled or the free list or a book RAM changed in the cycle before. The
  // handle and level under check are free in every cycle, so each property
  // covers all of them.
  logic settled;
  logic settled_q;
  logic book_write;
  logic book_write_q;
  logic check;

  typedef struct packed {
    count_t     stack_count;
    count_t     high_water;
    logic       read_pending;
    logic       prefetch_read_pointer;
    logic [1:0] prefetch_count;
    logic [2:0] return_read_pointer;
    logic [2:0] return_write_pointer;
    logic [3:0] return_count;
  } free_view_t;

  free_view_t free_view;
  free_view_t free_view_q;

  assign settled = u_engine.u_match_core.stage_book == '0 &&
      !u_engine.u_match_core.fill_active && !u_engine.u_match_core.uncross_busy &&
      u_engine.u_match_core.u_queues.occ_count == '0 && u_engine.u_match_core.occ_pending == '0;

  assign book_write = (u_engine.core_store_rec_en && u_engine.core_store_rec_we) ||
      (u_engine.core_store_qty_en && u_engine.core_store_qty_we) ||
      (u_engine.core_store_lnext_en && u_engine.core_store_lnext_we) ||
      (u_engine.core_store_lprev_en && u_engine.core_store_lprev_we) ||
      (u_engine.core_ladder_ptr_en && u_engine.core_ladder_ptr_we) ||
      (u_engine.core_ladder_agg_en && u_engine.core_ladder_agg_we) ||
      u_engine.u_price_ladder.write_en;

  always_comb begin
    free_view.stack_count           = u_engine.u_order_store.u_free_list.stack_count_q;
    free_view.high_water            = u_engine.u_order_store.u_free_list.high_water_q;
    free_view.read_pending          = u_engine.u_order_store.u_free_list.read_pending_q;
    free_view.prefetch_read_pointer = u_engine.u_order_store.u_free_list.u_prefetch.read_pointer_q;
    free_view.prefetch_count        = u_engine.u_order_store.u_free_list.u_prefetch.count_q;
    free_view.return_read_pointer   = u_engine.u_match_core.u_queues.u_free_queue.read_pointer_q;
    free_view.return_write_pointer  = u_engine.u_match_core.u_queues.u_free_queue.write_pointer_q;
    free_view.return_count          = u_engine.u_match_core.u_queues.u_free_queue.count_q;
  end

  always_ff @(posedge clk) begin
    settled_q    <= settled;
    book_write_q <= book_write;
    free_view_q  <= free_view;
  end

  assign check = open && settled && (!settled_q || book_write_q || free_view != free_view_q);

  handle_on_one_list :
  assert property (@(posedge clk) !check || handle_once);

  level_list_linked :
  assert property (@(posedge clk) !check || list_linked);

  level_aggregate_sum :
  assert property (@(posedge clk) !check || aggregate_sum);

  level_open_positive :
  assert property (@(posedge clk) !check || open_positive);

  book_uncrossed :
  assert property (@(posedge clk) !check || uncrossed);

  best_from_occupancy :
  assert property (@(posedge clk) !check || best_match);

  removal_after_dwell :
  assert property (@(posedge clk) !open || dwell_ok);

  cancel_names_removal :
  assert property (@(posedge clk) !open || cancel_ok);

  removal_reported :
  assert property (@(posedge clk) !open || removal_ok);

  removal_queue_room :
  assert property (@(posedge clk) !open || removal_room);

endmodule
