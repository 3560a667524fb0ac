// Bound checks of the book in amp_engine at every size, the twins of the book proofs.
`ifndef SYNTHESIS
module amp_book_sva
  import amp_pkg::*;
  import amp_ladder_pkg::*;
  import amp_core_pkg::*;
  import amp_instr_pkg::*;
#(
    localparam int unsigned LevelDepth = 2 ** $bits(level_addr_t),
    localparam int unsigned TableDepth = 2 ** InstrWidth,
    localparam int unsigned PrefetchDepth = 2,
    localparam int unsigned ReturnDepth = 8
) (
    input logic clk,
    input logic rst_n,

    // book activity
    input logic [    BookStages-1:0] stage_book,
    input logic                      fill_active,
    input logic                      uncross_busy,
    input logic [               3:0] occ_count,
    input logic [NumInstruments-1:0] occ_pending,

    // order store writes
    input logic        rec_en,
    input logic        rec_we,
    input handle_t     rec_addr,
    input order_rec_t  rec_wdata,
    input logic        qty_en,
    input logic        qty_we,
    input handle_t     qty_addr,
    input order_qty_t  qty_wdata,
    input logic        lnext_en,
    input logic        lnext_we,
    input handle_t     lnext_addr,
    input handle_ptr_t lnext_wdata,
    input logic        lprev_en,
    input logic        lprev_we,
    input handle_t     lprev_addr,
    input handle_ptr_t lprev_wdata,

    // price ladder writes and best prices
    input logic                       ptr_en,
    input logic                       ptr_we,
    input level_addr_t                ptr_addr,
    input level_ptr_t                 ptr_wdata,
    input logic                       agg_en,
    input logic                       agg_we,
    input level_addr_t                agg_addr,
    input agg_qty_t                   agg_wdata,
    input logic                       word_we,
    input occ_addr_t                  word_addr,
    input occ_word_t                  word_wdata,
    input logic        [OccDepth-1:0] summary,
    input best_t                      best_bid  [NumInstruments],
    input best_t                      best_ask  [NumInstruments],

    // free list of the store and free queue of the match core
    input logic                                         free_accept,
    input logic                                         refill_read,
    input handle_t                                      list_addr,
    input handle_t                                      list_wdata,
    input count_t                                       stack_count,
    input count_t                                       high_water,
    input logic                                         read_pending,
    input handle_t                                      list_rdata,
    input logic    [PrefetchDepth-1:0][HandleWidth-1:0] prefetch_slots,
    input logic                                         prefetch_read_pointer,
    input logic    [              1:0]                  prefetch_count,
    input logic                                         prefetch_write_slot,
    input logic                                         alloc_accept,
    input handle_t                                      alloc_handle,
    input count_t                                       live_orders,
    input logic    [  ReturnDepth-1:0][HandleWidth-1:0] return_slots,
    input logic    [              2:0]                  return_read_pointer,
    input logic    [              3:0]                  return_count,

    // handles returned by the update stages, the fill loop and the uncross
    input logic           update_free_push,
    input handle_t        update_free_handle,
    input logic           loop_free_push,
    input handle_t        loop_free_handle,
    input seq_t           decision_seq,
    input core_op_e       decision_op,
    input hcancel_kind_e  decision_hc_kind,
    input seq_t           uncross_seq,
    input logic           defer_push,
    input wheel_entry_t   defer_entry,
    input instr_live_t    live              [    TableDepth],
    input trading_state_e instr_state       [NumInstruments],

    // events in, events into the match core, items into the output queue
    input logic      ev_valid,
    input logic      ev_ready,
    input event_t    ev,
    input logic      core_take,
    input ts_t       core_ts,
    input logic      held_valid,
    input logic      admin_wait,
    input ts_t       admin_ts,
    input logic      item_valid,
    input book_out_t item
);

  // ---------------------------------------------------------------------------
  // RAM COPIES
  // ---------------------------------------------------------------------------
  // The copies follow the write ports, which works for flop and macro RAMs
  // alike. A word not written since reset counts as unknown.
  order_rec_t                 records        [   NumOrders];
  order_qty_t                 quantities     [   NumOrders];
  handle_ptr_t                level_next     [   NumOrders];
  handle_ptr_t                level_prev     [   NumOrders];
  logic                       record_known   [   NumOrders];
  logic                       quantity_known [   NumOrders];
  logic                       next_known     [   NumOrders];
  logic                       prev_known     [   NumOrders];
  handle_t                    stack_words    [   NumOrders];
  level_ptr_t                 pointers       [  LevelDepth];
  agg_qty_t                   aggregates     [  LevelDepth];
  logic                       pointer_known  [  LevelDepth];
  logic                       aggregate_known[  LevelDepth];
  occ_word_t                  words          [    OccDepth];

  // ---------------------------------------------------------------------------
  // BOOKKEEPING
  // ---------------------------------------------------------------------------
  // places[h] counts the lists that hold handle h: the level list it was
  // found on at its level's last walk, the free stack, the free queue, the
  // prefetch queue, a stack read in flight, and the range above the high
  // water counter. A level is walked again at the first settled cycle after
  // anything that could change its list.
  int                         places         [   NumOrders];
  logic                       on_level       [   NumOrders];
  level_addr_t                member_level   [   NumOrders];
  handle_t                    members        [level_addr_t] [$];
  bit                         dirty          [level_addr_t];
  bit                         dirty_instr    [     instr_t];
  bit                         touched        [    handle_t];
  handle_t                    small_lists    [           $];
  count_t                     high_water_q;
  logic        [OccDepth-1:0] summary_q;

  logic                       settled;
  logic                       checked_q;
  logic                       handle_ok_q;
  logic                       linked_ok_q;
  logic                       aggregate_ok_q;
  logic                       open_ok_q;
  logic                       uncrossed_ok_q;
  logic                       best_ok_q;
  string                      failure_q;

  assign settled = stage_book == '0 && !fill_active && !uncross_busy && occ_count == '0 &&
      occ_pending == '0;

  function automatic instr_t instrument_of(level_addr_t address);
    return instr_t'(address >> (LevelWidth + 1));
  endfunction

  function automatic logic occupied(level_addr_t address);
    occ_addr_t word_address;
    word_address =
        occ_addr_of(instrument_of(address), address[LevelWidth], word_of(address[LevelWidth-1:0]));
    return summary[word_address] && words[word_address][address[BitIndexWidth-1:0]] === 1'b1;
  endfunction

  function automatic level_addr_t word_level(occ_addr_t word_address, int unsigned position);
    instr_t      instrument;
    logic        side;
    word_index_t word;
    {instrument, side, word} = word_address;
    return level_address(instrument, side, level_of(word, bit_index_t'(position)));
  endfunction

  function automatic void mark_level(level_addr_t address);
    dirty[address] = 1'b1;
    dirty_instr[instrument_of(address)] = 1'b1;
  endfunction

  function automatic void mark_handle(handle_t handle);
    if (on_level[handle]) begin
      mark_level(member_level[handle]);
    end
    if (record_known[handle]) begin
      mark_level(level_address(
                 records[handle].instrument, records[handle].side, records[handle].level));
    end
  endfunction

  function automatic void move_place(handle_t handle, int change);
    places[handle] += change;
    touched[handle] = 1'b1;
  endfunction

  // handles of the free queue, the prefetch queue and a stack read in flight
  function automatic void update_small_lists();
    foreach (small_lists[k]) move_place(small_lists[k], -1);
    small_lists = {};
    for (int k = 0; k < int'(return_count); k++) begin
      small_lists.push_back(return_slots[(int'(return_read_pointer)+k)%ReturnDepth]);
    end
    for (int k = 0; k < int'(prefetch_count); k++) begin
      small_lists.push_back(prefetch_slots[(int'(prefetch_read_pointer)+k)%PrefetchDepth]);
    end
    if (read_pending) begin
      small_lists.push_back(list_rdata);
    end
    foreach (small_lists[k]) move_place(small_lists[k], 1);
  endfunction

  // ---------------------------------------------------------------------------
  // LEVEL WALK
  // ---------------------------------------------------------------------------
  function automatic void walk_level(level_addr_t address);
    handle_t  handle;
    handle_t  previous;
    agg_qty_t sum;
    count_t   count;
    if (members.exists(address)) begin
      handle_t old_members[$];
      old_members = members[address];
      foreach (old_members[k]) begin
        on_level[old_members[k]] = 1'b0;
        move_place(old_members[k], -1);
      end
      members.delete(address);
    end
    if (!occupied(address)) begin
      return;
    end
    if (!pointer_known[address] || !aggregate_known[address]) begin
      linked_ok_q = 1'b0;
      failure_q   = $sformatf("occupied level %0h never written", address);
      return;
    end
    count = pointers[address].count;
    if (count == '0 || count > count_t'(NumOrders)) begin
      linked_ok_q = 1'b0;
      failure_q   = $sformatf("level %0h holds %0d orders", address, count);
      return;
    end
    handle = pointers[address].head;
    sum    = '0;
    for (int k = 0; k < int'(count); k++) begin
      if (!record_known[handle] || !quantity_known[handle] || !next_known[handle] ||
          !prev_known[handle]) begin
        linked_ok_q = 1'b0;
        failure_q   = $sformatf("level %0h reaches handle %0d, never written", address, handle);
        return;
      end
      if (level_address(
              records[handle].instrument, records[handle].side, records[handle].level
          ) != address) begin
        linked_ok_q = 1'b0;
        failure_q   = $sformatf("handle %0d on level %0h names another level", handle, address);
      end
      if (k == 0 ? level_prev[handle].valid : level_prev[handle] != handle_ptr_t
'{valid: 1'b1, handle: previous}
          ) begin
        linked_ok_q = 1'b0;
        failure_q = $sformatf("handle %0d on level %0h has a wrong previous link", handle, address);
      end
      if (k == int'(count) - 1 && (level_next[handle].valid ||
                                   handle != pointers[address].tail)) begin
        linked_ok_q = 1'b0;
        failure_q   = $sformatf("level %0h does not end at its tail", address);
      end
      if (k < int'(count) - 1 && !level_next[handle].valid) begin
        linked_ok_q = 1'b0;
        failure_q   = $sformatf("level %0h ends before its count", address);
      end
      if (quantities[handle].filled >= quantities[handle].qty) begin
        open_ok_q = 1'b0;
        failure_q = $sformatf("handle %0d rests without open quantity", handle);
      end
      sum += AggQtyWidth'(quantities[handle].qty - quantities[handle].filled);
      members[address].push_back(handle);
      on_level[handle]     = 1'b1;
      member_level[handle] = address;
      move_place(handle, 1);
      previous = handle;
      handle   = level_next[handle].handle;
    end
    if (aggregates[address] != sum) begin
      aggregate_ok_q = 1'b0;
      failure_q =
          $sformatf("level %0h aggregate %0d, orders %0d", address, aggregates[address], sum);
    end
  endfunction

  // best levels from the occupancy bits
  function automatic void check_best(instr_t instrument);
    best_t top_bid;
    best_t low_ask;
    top_bid = '0;
    low_ask = '0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      if (occupied(level_address(instrument, 1'b0, level_t'(level)))) begin
        top_bid = '{valid: 1'b1, level: level_t'(level)};
      end
      if (!low_ask.valid && occupied(level_address(instrument, 1'b1, level_t'(level)))) begin
        low_ask = '{valid: 1'b1, level: level_t'(level)};
      end
    end
    if (best_bid[instrument] != top_bid || best_ask[instrument] != low_ask) begin
      best_ok_q = 1'b0;
      failure_q =
          $sformatf("instrument %0d best prices differ from the occupancy bits", instrument);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // TRACKING AND CHECKS
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NumOrders; h++) begin
        places[h]         = 1;
        on_level[h]       = 1'b0;
        record_known[h]   = 1'b0;
        quantity_known[h] = 1'b0;
        next_known[h]     = 1'b0;
        prev_known[h]     = 1'b0;
      end
      for (int a = 0; a < LevelDepth; a++) begin
        pointer_known[a]   = 1'b0;
        aggregate_known[a] = 1'b0;
      end
      members.delete();
      dirty.delete();
      dirty_instr.delete();
      touched.delete();
      small_lists    = {};
      high_water_q   = '0;
      summary_q      = '0;
      checked_q      = 1'b0;
      handle_ok_q    = 1'b1;
      linked_ok_q    = 1'b1;
      aggregate_ok_q = 1'b1;
      open_ok_q      = 1'b1;
      uncrossed_ok_q = 1'b1;
      best_ok_q      = 1'b1;
    end else begin
      logic [OccDepth-1:0] summary_change;

      // Registers and summary bits are taken as they were in the cycle that
      // ends here, RAM writes and stack moves as they happen at its end.
      summary_change = summary ^ summary_q;
      if (summary_change != '0) begin
        for (int w = 0; w < OccDepth; w++) begin
          if (summary_change[w]) begin
            for (int b = 0; b < WordBits; b++) mark_level(word_level(occ_addr_t'(w), b));
          end
        end
      end
      summary_q = summary;
      for (count_t h = high_water_q; h < high_water; h++) begin
        move_place(handle_t'(h), -1);
      end
      high_water_q = high_water;
      update_small_lists();

      // checks of the cycle, reported in the next
      checked_q      = 1'b0;
      handle_ok_q    = 1'b1;
      linked_ok_q    = 1'b1;
      aggregate_ok_q = 1'b1;
      open_ok_q      = 1'b1;
      uncrossed_ok_q = 1'b1;
      best_ok_q      = 1'b1;

      if (settled && (dirty.num() != 0 || touched.num() != 0)) begin
        foreach (dirty[address]) walk_level(address);
        foreach (touched[handle]) begin
          if (places[handle] != 1) begin
            handle_ok_q = 1'b0;
            failure_q   = $sformatf("handle %0d is on %0d lists", handle, places[handle]);
          end
        end
        foreach (dirty_instr[instrument]) check_best(instrument);
        for (int i = 0; i < NumInstruments; i++) begin
          if (instr_state[i] == TS_CONTINUOUS && best_bid[i].valid && best_ask[i].valid &&
              best_bid[i].level >= best_ask[i].level) begin
            uncrossed_ok_q = 1'b0;
            failure_q = $sformatf(
                "instrument %0d crossed, bid level %0d ask level %0d",
                i,
                best_bid[i].level,
                best_ask[i].level
            );
          end
        end
        dirty.delete();
        dirty_instr.delete();
        touched.delete();
        checked_q = 1'b1;
      end

      // order store copies
      if (rec_en && rec_we) begin
        mark_handle(rec_addr);
        records[rec_addr]      = rec_wdata;
        record_known[rec_addr] = 1'b1;
        mark_handle(rec_addr);
      end
      if (qty_en && qty_we) begin
        quantities[qty_addr]     = qty_wdata;
        quantity_known[qty_addr] = 1'b1;
        mark_handle(qty_addr);
      end
      if (lnext_en && lnext_we) begin
        level_next[lnext_addr] = lnext_wdata;
        next_known[lnext_addr] = 1'b1;
        mark_handle(lnext_addr);
      end
      if (lprev_en && lprev_we) begin
        level_prev[lprev_addr] = lprev_wdata;
        prev_known[lprev_addr] = 1'b1;
        mark_handle(lprev_addr);
      end

      // ladder copies
      if (ptr_en && ptr_we) begin
        pointers[ptr_addr]      = ptr_wdata;
        pointer_known[ptr_addr] = 1'b1;
        mark_level(ptr_addr);
      end
      if (agg_en && agg_we) begin
        aggregates[agg_addr]      = agg_wdata;
        aggregate_known[agg_addr] = 1'b1;
        mark_level(agg_addr);
      end
      if (word_we) begin
        for (int b = 0; b < WordBits; b++) begin
          if (words[word_addr][b] !== word_wdata[b]) begin
            mark_level(word_level(word_addr, b));
          end
        end
        words[word_addr] = word_wdata;
      end

      // free stack
      if (free_accept) begin
        stack_words[list_addr] = list_wdata;
        move_place(list_wdata, 1);
      end
      if (refill_read) begin
        move_place(stack_words[handle_t'(stack_count-1'b1)], -1);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> handle_ok_q)
  else $error("%m: %s", failure_q);

  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> linked_ok_q)
  else $error("%m: %s", failure_q);

  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> aggregate_ok_q)
  else $error("%m: %s", failure_q);

  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> open_ok_q)
  else $error("%m: %s", failure_q);

  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> uncrossed_ok_q)
  else $error("%m: %s", failure_q);

  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> best_ok_q)
  else $error("%m: %s", failure_q);

  // ---------------------------------------------------------------------------
  // FREE LIST
  // ---------------------------------------------------------------------------
  // A handle is held from its allocation until it is freed. The free list
  // moves handles only between its stack, a stack read and the prefetch
  // queue, so its handles stay distinct and unheld when every freed handle
  // was held and no allocated one was. Those are checked as handles come and
  // go, and the counts in every cycle.
  logic held       [NumOrders];
  int   held_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NumOrders; h++) held[h] = 1'b0;
      held_count = 0;
    end else begin
      if (alloc_accept) begin
        held[alloc_handle] = 1'b1;
        held_count++;
      end
      if (free_accept) begin
        held[list_wdata] = 1'b0;
        held_count--;
      end
    end
  end

  // Assertions read the arrays through these lookups, because Verilator copies every array that
  // an assertion names at each time step. Public lookups are kept apart from the assertions.
  logic free_held  /* verilator public_flat_rd */;
  logic alloc_held /* verilator public_flat_rd */;

  assign free_held  = held[list_wdata];
  assign alloc_held = held[alloc_handle];

  assert property (@(posedge clk) disable iff (!rst_n) free_accept |-> free_held)
  else $error("%m: handle %0d freed while not held", $sampled(list_wdata));

  assert property (@(posedge clk) disable iff (!rst_n) alloc_accept |-> !alloc_held)
  else $error("%m: handle %0d allocated while held", $sampled(alloc_handle));

  assert property (@(posedge clk) disable iff (!rst_n)
      free_accept |-> count_t'(list_wdata) < high_water)
  else $error("%m: handle %0d freed at or above the high-water mark", $sampled(list_wdata));

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_accept |-> count_t'(alloc_handle) < high_water)
  else $error("%m: handle %0d allocated at or above the high-water mark", $sampled(alloc_handle));

  assert property (@(posedge clk) disable iff (!rst_n)
      stack_count <= count_t'(NumOrders) && high_water <= count_t'(NumOrders) &&
      int'(prefetch_count) + int'(read_pending) <= PrefetchDepth)
  else $error("%m: free list counts out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_write_slot == (prefetch_read_pointer ^ prefetch_count[0]))
  else $error("%m: prefetch pointers disagree with its count");

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(stack_count) + int'(read_pending) + int'(prefetch_count) + held_count ==
      int'(high_water))
  else $error("%m: free and held handles do not add up to the high-water mark");

  assert property (@(posedge clk) disable iff (!rst_n) int'(live_orders) == held_count)
  else $error("%m: live order count %0d, held handles %0d", $sampled(live_orders), held_count);

  // ---------------------------------------------------------------------------
  // MINIMUM RESTING TIME
  // ---------------------------------------------------------------------------
  // A deferred cancel keeps the dwell of the cycle it entered the wheel, and
  // is judged at the time of the event that made it due, since its report
  // carries the start of the due bucket. That event is the one held at issue,
  // the last the match core took, or else an admin command waiting in
  // instrument control for the quiet point.
  // An uncross judges age at the last message event before its command.
  typedef struct packed {
    seq_t    seq;
    handle_t handle;
  } deferral_t;

  logic        removal_valid;
  handle_t     removal_handle;
  seq_t        removal_seq;
  instr_live_t removal_live;
  logic        removal_deferred;
  dwell_t      removal_dwell;
  mrt_mode_e   removal_mode;
  logic        removal_judged;
  ts_t         removal_judged_ts;
  dwell_t      deferred_dwell    [deferral_t];
  ts_t         message_ts;
  ts_t         core_ts_q;
  logic        removal_uncross;
  logic        removal_fired;
  ts_t         state_message_ts  [     seq_t];
  logic        dwell_ok;
  logic        cancel_ok;
  logic        removal_ok;
  logic        removal_room;

  assign removal_valid = update_free_push || loop_free_push;
  assign removal_handle = update_free_push ? update_free_handle : loop_free_handle;
  assign removal_uncross = !update_free_push && uncross_busy;
  assign removal_fired = update_free_push && decision_op == OP_HCANCEL && decision_hc_kind == HC_FIRE;
  assign removal_judged = removal_uncross || removal_fired;
  assign removal_seq = removal_uncross ? uncross_seq : decision_seq;
  assign removal_live = live[records[removal_handle].instrument];
  assign removal_deferred = deferred_dwell.exists(
      deferral_t'{seq: removal_seq, handle: removal_handle}
  );

  always_comb begin
    removal_dwell     = removal_live.cfg.dwell;
    removal_mode      = removal_live.cfg.mrt_mode;
    removal_judged_ts = '0;
    if (removal_deferred) begin
      removal_dwell = deferred_dwell[deferral_t'{seq:removal_seq, handle:removal_handle}];
      removal_mode  = MRT_DEFER;
    end
    if (removal_uncross && state_message_ts.exists(removal_seq)) begin
      removal_judged_ts = state_message_ts[removal_seq];
    end
    if (removal_fired) begin
      removal_judged_ts = (admin_wait && !held_valid) ? admin_ts : core_ts_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_dwell.delete();
      state_message_ts.delete();
      message_ts = '0;
    end else begin
      if (defer_push) begin
        deferred_dwell[deferral_t
'{seq:defer_entry.cancel_seq, handle:defer_entry.handle}
        ] = live[defer_entry.instrument].cfg.dwell;
      end
      if (removal_valid && removal_deferred) begin
        deferred_dwell.delete(deferral_t'{seq: removal_seq, handle: removal_handle});
      end
      if (ev_valid && ev_ready && ev.kind == EV_MESSAGE) begin
        message_ts = ev.ts;
      end
      if (core_take) begin
        core_ts_q = core_ts;
      end
      if (ev_valid && ev_ready && ev.kind == EV_ADMIN && ev.admin.op == ADM_STATE) begin
        state_message_ts[ev.seq] = message_ts;
      end
    end
  end

  amp_book_mrt_check #(
      .Depth(64)
  ) u_mrt_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .removal_valid    (removal_valid),
      .removal_seq      (removal_seq),
      .removal_record   (records[removal_handle]),
      .removal_dwell    (removal_dwell),
      .removal_mode     (removal_mode),
      .removal_judged   (removal_judged),
      .removal_judged_ts(removal_judged_ts),
      .item_valid       (item_valid),
      .item             (item),
      .dwell_ok         (dwell_ok),
      .cancel_ok        (cancel_ok),
      .removal_ok       (removal_ok),
      .room_ok          (removal_room)
  );

  assert property (@(posedge clk) disable iff (!rst_n) dwell_ok)
  else
    $error(
        "%m: order %0h of lane %0d left the book before its dwell, event %0d at %0d ns",
        $sampled(
            item.report.coid
        ),
        $sampled(
            item.report.lane
        ),
        $sampled(
            item.report.event_seq
        ),
        $sampled(
            item.report.ts
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) cancel_ok)
  else
    $error(
        "%m: a cancel of a resting order in event %0d names no order that left the book",
        $sampled(
            u_mrt_check.last_seq_q
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) removal_ok)
  else
    $error(
        "%m: an order left the book in event %0d without a report naming it",
        $sampled(
            u_mrt_check.last_seq_q
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) removal_room)
  else $error("%m: more than 64 removals or reports wait for their partner");

endmodule

bind amp_engine amp_book_sva u_amp_book_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .stage_book           (u_match_core.stage_book),
    .fill_active          (u_match_core.fill_active),
    .uncross_busy         (u_match_core.uncross_busy),
    .occ_count            (u_match_core.u_queues.occ_count),
    .occ_pending          (u_match_core.occ_pending),
    .rec_en               (core_store_rec_en),
    .rec_we               (core_store_rec_we),
    .rec_addr             (core_store_rec_addr),
    .rec_wdata            (core_store_rec_wdata),
    .qty_en               (core_store_qty_en),
    .qty_we               (core_store_qty_we),
    .qty_addr             (core_store_qty_addr),
    .qty_wdata            (core_store_qty_wdata),
    .lnext_en             (core_store_lnext_en),
    .lnext_we             (core_store_lnext_we),
    .lnext_addr           (core_store_lnext_addr),
    .lnext_wdata          (core_store_lnext_wdata),
    .lprev_en             (core_store_lprev_en),
    .lprev_we             (core_store_lprev_we),
    .lprev_addr           (core_store_lprev_addr),
    .lprev_wdata          (core_store_lprev_wdata),
    .ptr_en               (core_ladder_ptr_en),
    .ptr_we               (core_ladder_ptr_we),
    .ptr_addr             (core_ladder_ptr_addr),
    .ptr_wdata            (core_ladder_ptr_wdata),
    .agg_en               (core_ladder_agg_en),
    .agg_we               (core_ladder_agg_we),
    .agg_addr             (core_ladder_agg_addr),
    .agg_wdata            (core_ladder_agg_wdata),
    .word_we              (u_price_ladder.write_en),
    .word_addr            (u_price_ladder.write_addr),
    .word_wdata           (u_price_ladder.write_data),
    .summary              (u_price_ladder.summary),
    .best_bid             (ladder_core_best_bid),
    .best_ask             (ladder_core_best_ask),
    .free_accept          (u_order_store.u_free_list.free_accept),
    .refill_read          (u_order_store.u_free_list.refill_read),
    .list_addr            (u_order_store.u_free_list.list_addr),
    .list_wdata           (u_order_store.u_free_list.free_handle),
    .stack_count          (u_order_store.u_free_list.stack_count_q),
    .high_water           (u_order_store.u_free_list.high_water_q),
    .read_pending         (u_order_store.u_free_list.read_pending_q),
    .list_rdata           (u_order_store.u_free_list.list_rdata),
    .prefetch_slots       (u_order_store.u_free_list.u_prefetch.slot_q),
    .prefetch_read_pointer(u_order_store.u_free_list.u_prefetch.read_pointer_q),
    .prefetch_count       (u_order_store.u_free_list.u_prefetch.count_q),
    .prefetch_write_slot  (u_order_store.u_free_list.u_prefetch.write_pointer_q),
    .alloc_accept         (u_order_store.u_free_list.alloc_accept),
    .alloc_handle         (u_order_store.u_free_list.alloc_handle),
    .live_orders          (u_order_store.u_free_list.live_q),
    .return_slots         (u_match_core.u_queues.u_free_queue.slot_q),
    .return_read_pointer  (u_match_core.u_queues.u_free_queue.read_pointer_q),
    .return_count         (u_match_core.u_queues.u_free_queue.count_q),
    .update_free_push     (u_match_core.update_free_push),
    .update_free_handle   (u_match_core.update_free_handle),
    .loop_free_push       (u_match_core.loop_free_push),
    .loop_free_handle     (u_match_core.loop_free_handle),
    .decision_seq         (u_match_core.u_update.event_q[0].vev.ev.seq),
    .decision_op          (u_match_core.u_update.event_q[0].op),
    .decision_hc_kind     (u_match_core.u_update.event_q[0].hc_kind),
    .uncross_seq          (u_match_core.uncross_vev.ev.seq),
    .defer_push           (u_match_core.push_valid),
    .defer_entry          (u_match_core.push_entry),
    .live                 (u_instrument_ctrl.u_table.live_q),
    .instr_state          (instr_state),
    .ev_valid             (ev_valid),
    .ev_ready             (ev_ready),
    .ev                   (ev),
    .core_take            (ctrl_core_vev_valid && core_ctrl_vev_ready),
    .core_ts              (ctrl_core_vev.ev.ts),
    .held_valid           (u_match_core.held_valid),
    .admin_wait           (u_match_core.admin_wait),
    .admin_ts             (u_match_core.admin_ts),
    .item_valid           (u_match_core.u_report.push && u_match_core.u_report.push_ready),
    .item                 (u_match_core.u_report.push_item)
);
`endif
