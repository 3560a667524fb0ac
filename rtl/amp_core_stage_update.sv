// Book stages 6 to 9: level, link, record and directory writes, then the event's reports.
module amp_core_stage_update
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic advance, // low while a crossing order waits for its fill loop

    input logic     decided_valid,
    input book_ev_t decided_event,

    // fill loop
    output logic         fill_go,
    output fill_start_t  fill_start,
    input  logic         fill_done,
    input  fill_result_t fill_result,

    // old level data, read in stage 4
    input  level_ptr_t                     ptr_rdata,
    input  logic                           ptr_rd_occupied,
    input  agg_qty_t                       agg_rdata,
    input  level_mrt_t                     mrt_rdata,
    output level_mrt_t                     mrt_old_stored,
    output logic                           mrt_old_occupied,
    output bucket_stamp_t                  mrt_old_stamp,
    input  level_mrt_t                     mrt_old_aligned,
    output bucket_stamp_t                  mrt_mass_stamp,      // of the event in stage 5
    output logic          [MrtBuckets-1:0] mrt_mass_live_mask,
    input  logic                           mrt_mass_clear,

    // level writes
    output logic        level_wr_en,
    output level_addr_t level_wr_addr,
    output level_ptr_t  ptr_wdata,
    output agg_qty_t    agg_wdata,
    output level_mrt_t  mrt_wdata,
    output book_ev_t    level_wr_event, // event behind the level write

    // order writes
    output logic        rec_wr_en,
    output handle_t     rec_wr_addr,
    output order_rec_t  rec_wdata,
    output logic        qty_wr_en,
    output handle_t     qty_wr_addr,
    output order_qty_t  qty_wdata,
    output logic        lnext_wr_en,
    output handle_t     lnext_wr_addr,
    output handle_ptr_t lnext_wdata,
    output logic        lprev_wr_en,
    output handle_t     lprev_wr_addr,
    output handle_ptr_t lprev_wdata,

    input  handle_t alloc_handle,
    output logic    alloc_take,

    output logic     dir_req_valid,
    output dir_req_t dir_req,

    output logic         sess_push,
    output session_req_t sess_push_req,
    output logic         free_push,
    output handle_t      free_push_handle,
    output logic         occ_push,
    output occ_req_t     occ_push_req,

    output logic      item_valid,
    output book_out_t item,

    // deferred cancels into the wheel
    input  bucket_shift_t bucket_shift,
    output logic          push_valid,
    output wheel_entry_t  push_entry,
    output bucket_t       push_due_bucket,

    // walks, started when their event leaves stage 9
    output logic        walk_start,
    output walk_cmd_t   walk_start_cmd,
    output vevent_t     walk_start_vev,
    output walk_count_e walk_count,

    output logic    count_event_done,
    output logic    count_reject,
    output reason_e count_reason,
    output logic    count_deferred,
    output logic    count_fired,
    output logic    count_fire_late,

    output logic   [UpdateStages-1:0] stage_valid,
    output logic   [UpdateStages-1:0] stage_book,
    output instr_t                    stage_instrument[UpdateStages],
    output logic   [UpdateStages-1:0] stage_replace,
    output logic   [UpdateStages-1:0] stage_defer
);

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  logic         valid_q                                         [    UpdateStages];
  book_ev_t     event_q                                         [    UpdateStages];
  update_t      update_q                                        [1:UpdateStages-1];
  update_t      update_d;
  update_t      update_7;
  book_ev_t     event_6;
  book_ev_t     event_6_out;
  logic         fresh_q;  // first cycle of the event in stage 6
  logic         done_q;  // fill loop result captured
  logic         mass_blocked_q;  // mass cancel held by MRT
  fill_result_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < UpdateStages; k++) begin
        valid_q[k] <= 1'b0;
      end
      fresh_q        <= 1'b0;
      done_q         <= 1'b0;
      mass_blocked_q <= 1'b0;
    end else begin
      if (advance) begin
        valid_q[0] <= decided_valid;
        for (int k = 1; k < UpdateStages; k++) begin
          valid_q[k] <= valid_q[k-1];
        end
        mass_blocked_q <= decided_valid && decided_event.op == OP_HCANCEL &&
                          decided_event.hc_kind == HC_MASS &&
                          (decided_event.hc_count == WALK_COUNT_DEFERRED ||
                           decided_event.hc_count == WALK_COUNT_KEPT);
      end
      fresh_q <= advance && decided_valid;
      if (advance) begin
        done_q <= 1'b0;
      end else if (fill_done) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      event_q[0]  <= decided_event;
      event_q[1]  <= event_6_out;
      update_q[1] <= update_d;
      event_q[2]  <= event_q[1];
      update_q[2] <= update_7;
      for (int k = 3; k < UpdateStages; k++) begin
        event_q[k]  <= event_q[k-1];
        update_q[k] <= update_q[k-1];
      end
    end
    if (fill_done) begin
      result_q <= fill_result;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: MASS CANCEL BY LEVEL BITMAP
  // ---------------------------------------------------------------------------
  // The order's level arrives only in stage 6, so stage 5 judges a mass
  // cancel's order by entry time alone and a clear level bitmap turns a
  // deferral or a kept order into a cancel here. A cancel by handle never
  // waits in stage 6, so the level is used as read. The ladder checks the
  // bitmap before its output register, with the bucket and mask of the event
  // then in stage 5, which is the event that the read belongs to.
  logic mass_bitmap_eligible;

  assign mrt_mass_stamp = decided_event.stamp;
  assign mrt_mass_live_mask = mrt_read_mask(decided_event.vev.cfg.mrt_clear_from);
  assign mass_bitmap_eligible = mass_blocked_q && mrt_mass_clear;

  always_comb begin
    event_6 = event_q[0];
    if (mass_bitmap_eligible) begin
      event_6.action   = ACT_CANCEL;
      event_6.hc_count = WALK_COUNT_CANCELLED;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: FILL LOOP HANDOFF
  // ---------------------------------------------------------------------------
  logic to_fill;

  assign to_fill = valid_q[0] && (event_q[0].action == ACT_FILL_NEW ||
                                  event_q[0].action == ACT_FILL_REPLACE);
  assign advance = !(to_fill && !done_q);
  assign fill_go = to_fill && fresh_q;

  always_comb begin
    fill_start = '0;
    fill_start.dry = event_6.op == OP_NEW && event_6.vev.ev.msg.order_type == ORD_FOK;
    fill_start.ends_event = event_6.op == OP_NEW;
    fill_start.side = event_6.vev.ev.msg.side[0];
    fill_start.instrument = event_6.vev.instrument;
    fill_start.start_level = event_6.start_level;
    fill_start.limit_level = event_6.limit_level;
    fill_start.leaves = event_6.leaves;
    fill_start.filled = event_6.filled;
    fill_start.order_type  = event_6.op == OP_NEW ? event_6.vev.ev.msg.order_type
                                                  : event_6.rec.order_type;
    fill_start.lane = event_6.vev.ev.lane;
    fill_start.session = event_6.vev.ev.msg.session;
    fill_start.coid = event_6.vev.ev.msg.coid;
    fill_start.seq = event_6.vev.ev.seq;
    fill_start.ts = event_6.vev.ev.ts;
    fill_start.band_low = event_6.vev.cfg.band_low;
    fill_start.tick = event_6.vev.cfg.tick;
    fill_start.account = event_6.op == OP_NEW ? event_6.vev.ev.msg.account : event_6.rec.account;
    fill_start.stp_mode = event_6.vev.cfg.stp_mode;
    fill_start.mrt_mode = event_6.vev.cfg.mrt_mode;
    fill_start.entry_limit = event_6.entry_limit;
    fill_start.limit_underflow = event_6.limit_underflow;
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: OUTCOME AFTER FILLS
  // ---------------------------------------------------------------------------
  qty_t leaves;
  qty_t filled;
  logic killed;
  logic stopped;  // self-trade prevention cancelled the remainder
  logic is_limit;
  logic rest_new;
  logic drop_new;
  logic move;
  logic remove;
  logic requeue;
  logic requeue_links;  // requeue of an order that is not yet the tail
  logic keep;
  logic defer;
  logic by_handle;
  logic fill_new_done;
  handle_t handle;

  always_comb begin
    leaves = to_fill ? result_q.leaves : event_6.leaves;
    filled = to_fill ? result_q.filled : event_6.filled;
    killed = to_fill && result_q.killed;
    stopped = to_fill && result_q.stopped;
    is_limit = event_6.vev.ev.msg.order_type == ORD_LIMIT;

    fill_new_done = event_6.action == ACT_FILL_NEW;
    rest_new = event_6.action == ACT_REST ||
               (fill_new_done && !killed && !stopped && leaves != '0 && is_limit);
    drop_new = event_6.action == ACT_NO_REST ||
               (fill_new_done && (killed || stopped || (leaves != '0 && !is_limit)));
    move = event_6.action == ACT_MOVE ||
           (event_6.action == ACT_FILL_REPLACE && leaves != '0 && !stopped);
    remove   = event_6.action == ACT_CANCEL || event_6.action == ACT_REPLACE_FILLED ||
               (event_6.action == ACT_FILL_REPLACE && (leaves == '0 || stopped));
    requeue = event_6.action == ACT_REQUEUE;
    requeue_links = requeue && event_6.next.valid;
    keep = event_6.action == ACT_KEEP;
    defer = event_6.action == ACT_DEFER;
    by_handle = event_6.op == OP_HCANCEL;
    handle = event_6.op == OP_NEW ? alloc_handle : event_6.dir.handle;
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: AGGREGATE SUMS
  // ---------------------------------------------------------------------------
  // The sums are registered from the operands of stage 5, and the sum of a
  // crossing order from the fill loop's result, so stage 6 only selects one.
  // A moved order has more quantity than it has filled, so its open quantity
  // is the message quantity minus the filled one without a wrap.
  agg_qty_t agg_leaves_sum_q;  // rest or move
  agg_qty_t agg_change_sum_q;  // requeue or keep
  agg_qty_t agg_fill_sum_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      agg_leaves_sum_q <= decided_event.new_agg + AggQtyWidth'(decided_event.vev.ev.msg.qty) -
                          (decided_event.op == OP_NEW ? '0 : AggQtyWidth'(decided_event.qty.filled));
      agg_change_sum_q <= decided_event.new_agg + AggQtyWidth'(decided_event.vev.ev.msg.qty) -
                          AggQtyWidth'(decided_event.qty.qty);
    end
    if (fill_done) begin
      agg_fill_sum_q <= event_q[0].new_agg + AggQtyWidth'(fill_result.leaves);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: NEW LEVEL RECORD
  // ---------------------------------------------------------------------------
  level_ptr_t new_ptr;
  agg_qty_t   new_agg;
  level_mrt_t new_mrt;

  always_comb begin
    new_ptr = event_6.new_ptr;
    new_agg = event_6.new_agg;
    new_mrt = event_6.new_mrt;
    if (rest_new || move) begin
      new_ptr.head      = event_6.new_occupied ? event_6.new_ptr.head : handle;
      new_ptr.tail      = handle;
      new_ptr.count     = event_6.new_occupied ? event_6.new_ptr.count + 1'b1 : count_t'(1);
      new_agg           = to_fill ? agg_fill_sum_q : agg_leaves_sum_q;
      new_mrt.bitmap[0] = 1'b1;
    end else if (requeue || keep) begin
      if (requeue_links) begin
        new_ptr.head = event_6.prev.valid ? event_6.new_ptr.head : event_6.next.handle;
        new_ptr.tail = handle;
      end
      new_agg = agg_change_sum_q;
      if (requeue) begin
        new_mrt.bitmap[0] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 7: OLD LEVEL RECORD
  // ---------------------------------------------------------------------------
  // The old level arrives in the first cycle of stage 6 and is held, since a
  // crossing replace stays there through its fill loop. The held aggregate has
  // the order's quantity taken off and the held bitmap is realigned to the
  // event's bucket, so stage 7 writes both without arithmetic.
  level_ptr_t old_ptr_held_q;
  agg_qty_t   old_agg_held_q;
  level_mrt_t old_mrt_held_q;

  assign mrt_old_stored   = mrt_rdata;
  assign mrt_old_occupied = ptr_rd_occupied;
  assign mrt_old_stamp    = event_q[0].stamp;

  always_ff @(posedge clk) begin
    if (fresh_q) begin
      old_ptr_held_q <= ptr_rdata;
      old_agg_held_q <= agg_rdata - AggQtyWidth'(event_q[0].old_leaves);
      old_mrt_held_q <= mrt_old_aligned;
    end
  end

  always_comb begin
    update_7               = update_q[1];
    update_7.old_ptr       = old_ptr_held_q;
    update_7.old_ptr.count = old_ptr_held_q.count - 1'b1;
    update_7.old_ptr.head  = event_q[1].prev.valid ? old_ptr_held_q.head : event_q[1].next.handle;
    update_7.old_ptr.tail  = event_q[1].next.valid ? old_ptr_held_q.tail : event_q[1].prev.handle;
    update_7.old_agg       = old_agg_held_q;
    update_7.old_mrt       = old_mrt_held_q;
    update_7.old_clear     = update_q[1].old_write && old_ptr_held_q.count == count_t'(1);
  end

  // ---------------------------------------------------------------------------
  // ITEM LIST AND REPORTS
  // ---------------------------------------------------------------------------
  item_e   [ItemsPerEvent-1:0] items;
  logic    [              1:0] item_count;
  reason_e                     cancel_reason;

  amp_core_update_items u_items (
      .event_6      (event_6),
      .rest_new     (rest_new),
      .drop_new     (drop_new),
      .move         (move),
      .stopped      (stopped),
      .by_handle    (by_handle),
      .fill_go      (fill_go),
      .items        (items),
      .item_count   (item_count),
      .cancel_reason(cancel_reason),
      .valid_q      (valid_q),
      .event_q      (event_q),
      .update_q     (update_q),
      .update_7     (update_7),
      .item_valid   (item_valid),
      .item         (item)
  );

  always_comb begin
    update_d = '0;
    update_d.handle = handle;
    update_d.append_late = move || requeue_links;
    update_d.old_write = remove || move;
    update_d.new_ptr = new_ptr;
    update_d.new_agg = new_agg;
    update_d.rest_new = rest_new;
    update_d.cancel_reason = by_handle ? event_6.hc_reason
                           : event_6.action == ACT_REPLACE_FILLED ? RSN_REPLACE_FILLED
                           : stopped ? RSN_STP : cancel_reason;
    update_d.items = items;
    update_d.item_count = item_count;
  end

  // the event record leaves stage 6 with the quantities after fills
  always_comb begin
    event_6_out = event_6;
    event_6_out.leaves = leaves;
    event_6_out.filled = filled;
    event_6_out.old_price = event_6.old_price + event_6.vev.cfg.band_low;
    event_6_out.due_sum[TsWidth-1:DwellWidth] = event_6.due_sum[TsWidth-1:DwellWidth] +
                                                (TsWidth - DwellWidth)'(event_6.due_carry);
  end

  // ---------------------------------------------------------------------------
  // LEVEL WRITES
  // ---------------------------------------------------------------------------
  // New level in stage 6, old level in stage 7. Whether stage 6 writes is
  // registered, from the stage-5 action or from the fill loop's result, since
  // the decode from event_6 reached every level RAM tile too late. The write
  // leaves out advance, which is always high while new_write_q is set.
  logic go_6;
  logic new_write_q;  // the event in stage 6 writes its new level

  assign go_6 = valid_q[0] && advance;

  always_ff @(posedge clk) begin
    if (advance) begin
      new_write_q <= decided_event.action == ACT_REST || decided_event.action == ACT_MOVE ||
                     decided_event.action == ACT_REQUEUE || decided_event.action == ACT_KEEP;
    end else if (fill_done) begin
      new_write_q <= fill_result.leaves != '0 && !fill_result.stopped &&
                     (event_q[0].action == ACT_FILL_REPLACE ||
                      (!fill_result.killed && event_q[0].vev.ev.msg.order_type == ORD_LIMIT));
    end
  end

  always_comb begin
    level_wr_en    = 1'b0;
    level_wr_event = event_q[1];
    level_wr_addr  = '0;
    ptr_wdata      = '0;
    agg_wdata      = '0;
    mrt_wdata      = '0;
    if (valid_q[0] && new_write_q) begin
      level_wr_en = 1'b1;
      level_wr_event = event_6;
      level_wr_addr =
          level_address(event_6.vev.instrument, event_6.vev.ev.msg.side[0], event_6.limit_level);
      ptr_wdata = new_ptr;
      agg_wdata = new_agg;
      mrt_wdata = new_mrt;
    end else if (valid_q[1] && update_7.old_write) begin
      level_wr_en = 1'b1;
      level_wr_addr =
          level_address(event_q[1].rec.instrument, event_q[1].rec.side, event_q[1].rec.level);
      ptr_wdata = update_7.old_ptr;
      agg_wdata = update_7.old_agg;
      mrt_wdata = update_7.old_mrt;
    end
  end

  // ---------------------------------------------------------------------------
  // LINK WRITES
  // ---------------------------------------------------------------------------
  // Stage 6 unlinks the order or links a new one behind the tail, stage 8
  // links a moved order behind the new tail, stage 9 ends the list at it.
  logic unlink;

  assign unlink = remove || move || requeue_links;

  always_comb begin
    lnext_wr_en   = 1'b0;
    lnext_wr_addr = '0;
    lnext_wdata   = '0;
    lprev_wr_en   = 1'b0;
    lprev_wr_addr = '0;
    lprev_wdata   = '0;
    if (go_6 && unlink) begin
      lnext_wr_en   = event_6.prev.valid;
      lnext_wr_addr = event_6.prev.handle;
      lnext_wdata   = event_6.next;
      lprev_wr_en   = event_6.next.valid;
      lprev_wr_addr = event_6.next.handle;
      lprev_wdata   = event_6.prev;
    end else if (go_6 && rest_new) begin
      lnext_wr_en   = event_6.new_occupied;
      lnext_wr_addr = event_6.new_ptr.tail;
      lnext_wdata   = '{valid: 1'b1, handle: handle};
      lprev_wr_en   = 1'b1;
      lprev_wr_addr = handle;
      lprev_wdata   = '{valid: event_6.new_occupied, handle: event_6.new_ptr.tail};
    end else if (valid_q[2] && update_q[2].rest_new) begin
      lnext_wr_en   = 1'b1;
      lnext_wr_addr = update_q[2].handle;
      lnext_wdata   = '0;
    end else if (valid_q[2] && update_q[2].append_late) begin
      lnext_wr_en   = event_q[2].new_occupied;
      lnext_wr_addr = event_q[2].new_ptr.tail;
      lnext_wdata   = '{valid: 1'b1, handle: update_q[2].handle};
      lprev_wr_en   = 1'b1;
      lprev_wr_addr = update_q[2].handle;
      lprev_wdata   = '{valid: event_q[2].new_occupied, handle: event_q[2].new_ptr.tail};
    end else if (valid_q[3] && update_q[3].append_late) begin
      lnext_wr_en   = 1'b1;
      lnext_wr_addr = update_q[3].handle;
      lnext_wdata   = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // RECORD AND QUANTITY WRITES
  // ---------------------------------------------------------------------------
  always_comb begin
    rec_wr_en   = go_6 && (rest_new || move || requeue);
    rec_wr_addr = handle;
    rec_wdata   = event_6.rec;
    if (event_6.op == OP_NEW) begin
      rec_wdata.instrument = event_6.vev.instrument;
      rec_wdata.side       = event_6.vev.ev.msg.side[0];
      rec_wdata.order_type = event_6.vev.ev.msg.order_type;
      rec_wdata.lane       = event_6.vev.ev.lane;
      rec_wdata.session    = event_6.vev.ev.msg.session;
      rec_wdata.account    = event_6.vev.ev.msg.account;
      rec_wdata.coid       = event_6.vev.ev.msg.coid;
    end
    rec_wdata.level = event_6.limit_level;
    rec_wdata.entry_ts = event_6.vev.ev.ts;
    rec_wdata.entry_seq = event_6.vev.ev.seq;

    // A deferral marks the order, and a cancel by handle clears the mark, so
    // a wheel entry of a forced cancel later finds the order gone.
    qty_wr_en = go_6 && (rest_new || move || requeue || keep || defer || (remove && by_handle));
    qty_wr_addr = handle;
    qty_wdata = '{qty: event_6.vev.ev.msg.qty, filled: filled, cancel_pending: 1'b0};
    if (defer || by_handle) begin
      qty_wdata = '{qty: event_6.qty.qty, filled: event_6.qty.filled, cancel_pending: defer};
    end
  end

  assign alloc_take = go_6 && rest_new;

  // ---------------------------------------------------------------------------
  // DIRECTORY, SESSION, FREE LIST AND OCCUPANCY
  // ---------------------------------------------------------------------------
  logic [2:0] key_lane;
  logic       cam_reserved;

  always_comb begin
    key_lane = '0;
    key_lane[LaneWidth-1:0] = event_6.vev.ev.lane;
  end

  assign cam_reserved = event_6.op == OP_NEW && !event_6.dir.hit && !event_6.dir.full &&
                        event_6.dir.insert_loc.cam;

  always_comb begin
    dir_req_valid = 1'b0;
    dir_req       = '0;
    dir_req.key   = dir_key(key_lane, event_6.vev.ev.msg.session, event_6.vev.ev.msg.coid);
    if (by_handle) begin
      dir_req.key = dir_key(3'(event_6.rec.lane), event_6.rec.session, event_6.rec.coid);
    end
    dir_req.set0   = event_6.vev.set0;
    dir_req.set1   = event_6.vev.set1;
    dir_req.handle = handle;
    if (go_6 && rest_new) begin
      dir_req_valid = 1'b1;
      dir_req.op    = DIR_INSERT;
      dir_req.loc   = event_6.dir.insert_loc;
    end else if (go_6 && remove) begin
      dir_req_valid = 1'b1;
      dir_req.op    = DIR_DELETE;
      dir_req.loc   = event_6.dir.hit_loc;
    end else if (go_6 && cam_reserved) begin
      dir_req_valid = 1'b1;
      dir_req.op    = DIR_RELEASE;
      dir_req.loc   = event_6.dir.insert_loc;
    end
  end

  logic admin_session;

  assign admin_session = event_6.action == ACT_ADMIN && event_6.vev.admin_status == CMT_OK &&
                         (event_6.vev.ev.admin.op == ADM_SESSION_UP ||
                          event_6.vev.ev.admin.op == ADM_SESSION_DOWN);

  always_comb begin
    sess_push_req            = '0;
    sess_push_req.session    = global_session(event_6.vev.ev.lane, event_6.vev.ev.msg.session);
    sess_push_req.handle     = handle;
    sess_push_req.instrument = event_6.vev.instrument;
    sess_push_req.side       = event_6.vev.ev.msg.side[0];
    sess_push                = go_6 && (rest_new || remove || admin_session);
    if (remove) begin
      sess_push_req.op = SESS_UNLINK;
      sess_push_req.session = global_session(event_6.rec.lane, event_6.rec.session);
      sess_push_req.instrument = event_6.rec.instrument;
      sess_push_req.side = event_6.rec.side;
    end else if (admin_session) begin
      sess_push_req.op = event_6.vev.ev.admin.op == ADM_SESSION_UP ? SESS_OPEN : SESS_CLOSE;
      sess_push_req.session =
          global_session(event_6.vev.ev.admin.lane[LaneWidth-1:0], event_6.vev.ev.admin.session);
      sess_push_req.handle = '0;
      sess_push_req.instrument = '0;
      sess_push_req.side = 1'b0;
    end else begin
      sess_push_req.op = SESS_LINK;
    end
  end

  assign free_push        = go_6 && remove;
  assign free_push_handle = handle;

  always_comb begin
    occ_push     = 1'b0;
    occ_push_req = '0;
    if (go_6 && (rest_new || move) && !event_6.new_occupied) begin
      occ_push                = 1'b1;
      occ_push_req.op         = OCC_SET;
      occ_push_req.instrument = event_6.vev.instrument;
      occ_push_req.side       = event_6.vev.ev.msg.side[0];
      occ_push_req.level      = event_6.limit_level;
    end else if (valid_q[1] && update_7.old_clear) begin
      occ_push                = 1'b1;
      occ_push_req.op         = OCC_CLEAR;
      occ_push_req.instrument = event_q[1].rec.instrument;
      occ_push_req.side       = event_q[1].rec.side;
      occ_push_req.level      = event_q[1].rec.level;
    end
  end

  // ---------------------------------------------------------------------------
  // WHEEL PUSH, WALKS AND COUNTERS
  // ---------------------------------------------------------------------------
  amp_core_update_retire u_retire (
      .clk             (clk),
      .advance         (advance),
      .valid_q         (valid_q),
      .event_q         (event_q),
      .bucket_shift    (bucket_shift),
      .push_valid      (push_valid),
      .push_entry      (push_entry),
      .push_due_bucket (push_due_bucket),
      .walk_start      (walk_start),
      .walk_start_cmd  (walk_start_cmd),
      .walk_start_vev  (walk_start_vev),
      .walk_count      (walk_count),
      .count_event_done(count_event_done),
      .count_reject    (count_reject),
      .count_reason    (count_reason),
      .count_deferred  (count_deferred),
      .count_fired     (count_fired),
      .count_fire_late (count_fire_late),
      .stage_valid     (stage_valid),
      .stage_book      (stage_book),
      .stage_instrument(stage_instrument),
      .stage_replace   (stage_replace),
      .stage_defer     (stage_defer)
  );

endmodule
