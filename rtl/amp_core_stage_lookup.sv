// Book stages 0 to 5: directory lookup, order and level reads, checks and the decision.
module amp_core_stage_lookup
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic     issue_valid,
    input book_ev_t issue_event,

    // directory
    output logic      dir_req_valid,
    output dir_req_t  dir_req,
    input  logic      dir_resp_valid,
    input  dir_resp_t dir_resp,

    // order store
    output logic        open_rd_en,
    output gsession_t   open_rd_session,
    input  logic        open_rd_data,
    output logic        order_rd_en,      // record, quantity and both level links
    output handle_t     order_rd_addr,
    input  order_rec_t  rec_rdata,
    input  order_qty_t  qty_rdata,
    input  handle_ptr_t lnext_rdata,
    input  handle_ptr_t lprev_rdata,
    input  logic        alloc_valid,

    // price ladder, one read of pointer, aggregate and bitmap together
    output logic        level_rd_en,
    output level_addr_t level_rd_addr,
    input  level_ptr_t  ptr_rdata,
    input  logic        ptr_rd_occupied,
    input  agg_qty_t    agg_rdata,
    input  level_mrt_t  mrt_rdata,

    // minimum resting time
    output ts_t                                    mrt_stamp_ts,
    input  bucket_stamp_t                          mrt_stamp,
    output logic          [        DwellWidth-1:0] mrt_limit_low_ts,
    output dwell_t                                 mrt_limit_low_dwell,
    input  logic          [          DwellWidth:0] mrt_limit_low,
    output logic          [TsWidth-DwellWidth-1:0] mrt_limit_high_ts,
    output logic                                   mrt_limit_high_borrow,
    input  logic          [          DwellWidth:0] mrt_limit_high,
    output ts_t                                    mrt_check_entry_ts,
    output ts_t                                    mrt_check_limit,
    output logic                                   mrt_check_underflow,
    output mrt_mode_e                              mrt_check_mode,
    input  logic                                   mrt_check_eligible,
    output level_mrt_t                             mrt_new_stored,
    output logic                                   mrt_new_occupied,
    output bucket_stamp_t                          mrt_new_stamp,
    input  level_mrt_t                             mrt_new_aligned,

    // deferred cancels
    input logic          wheel_full,
    input bucket_shift_t bucket_shift,

    // fill loop priming in stage 0
    output logic     prime_valid,
    output book_ev_t prime_event,

    // scoreboard view
    output logic [LookupStages-1:0] stage_valid,
    output logic [LookupStages-1:0] stage_book,
    output instr_t stage_instrument[LookupStages],
    output logic [LookupStages-1:0] stage_directory,
    output dir_set_t stage_set0[LookupStages],
    output dir_set_t stage_set1[LookupStages],
    output lane_t stage_lane[LookupStages],
    output logic [LookupStages-1:0] stage_cam,
    output logic [LookupStages-1:0] stage_hc,  // cancel by handle, sets not known yet
    output logic [LookupStages-1:0] stage_replace,
    output logic [LookupStages-1:0] stage_defer,  // may still push into the wheel

    output logic     decided_valid,
    output book_ev_t decided_event
);

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  logic     valid_q[LookupStages];
  book_ev_t event_q[LookupStages];
  book_ev_t event_d[LookupStages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LookupStages; k++) begin
        valid_q[k] <= 1'b0;
      end
    end else if (advance) begin
      valid_q[0] <= issue_valid;
      for (int k = 1; k < LookupStages; k++) begin
        valid_q[k] <= valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      event_q[0] <= issue_event;
      for (int k = 1; k < LookupStages; k++) begin
        event_q[k] <= event_d[k-1];
      end
    end
  end

  // per-stage kinds
  logic [LookupStages-1:0] is_message;
  logic [LookupStages-1:0] uses_directory;
  logic [LookupStages-1:0] by_handle;
  logic                    new_level_1;  // new or replace, reads the level of its price
  logic                    new_level_3;
  logic                    order_read_3;  // cancel or replace, reads its order

  always_comb begin
    for (int k = 0; k < LookupStages; k++) begin
      is_message[k] = event_q[k].vev.ev.kind == EV_MESSAGE;
      uses_directory[k] = valid_q[k] && is_message[k] && event_q[k].vev.reject == RSN_NONE &&
                          (event_q[k].op == OP_NEW || event_q[k].op == OP_CANCEL ||
                           event_q[k].op == OP_REPLACE);
      by_handle[k] = valid_q[k] && event_q[k].op == OP_HCANCEL;
    end
  end

  assign new_level_1  = uses_directory[1] && event_q[1].op != OP_CANCEL;
  assign new_level_3  = uses_directory[3] && event_q[3].op != OP_CANCEL;
  assign order_read_3 = uses_directory[3] && event_q[3].op != OP_NEW;

  // ---------------------------------------------------------------------------
  // STAGE 0: DIRECTORY LOOKUP AND SESSION FLAG
  // ---------------------------------------------------------------------------
  logic [2:0] key_lane;

  always_comb begin
    key_lane = '0;
    key_lane[LaneWidth-1:0] = event_q[0].vev.ev.lane;
  end

  always_comb begin
    dir_req_valid   = uses_directory[0];
    dir_req         = '0;
    dir_req.op      = DIR_LOOKUP;
    dir_req.for_add = event_q[0].op == OP_NEW;
    dir_req.key     = dir_key(key_lane, event_q[0].vev.ev.msg.session, event_q[0].vev.ev.msg.coid);
    dir_req.set0    = event_q[0].vev.set0;
    dir_req.set1    = event_q[0].vev.set1;
  end

  // a crossing order starts the fill loop's reads of the best opposite level
  assign prime_valid     = valid_q[0] && event_q[0].crossing;
  assign prime_event     = event_q[0];

  assign open_rd_en      = valid_q[0] && is_message[0];
  assign open_rd_session = global_session(event_q[0].vev.ev.lane, event_q[0].vev.ev.msg.session);
  assign mrt_stamp_ts    = event_q[0].vev.ev.ts;

  always_comb begin
    event_d[0]       = event_q[0];
    event_d[0].stamp = mrt_stamp;
  end

  // ---------------------------------------------------------------------------
  // STAGE 1: LEVEL OF THE MESSAGE PRICE
  // ---------------------------------------------------------------------------
  assign mrt_limit_low_ts    = event_q[1].vev.ev.ts[DwellWidth-1:0];
  assign mrt_limit_low_dwell = event_q[1].vev.cfg.dwell;

  always_comb begin
    event_d[1] = event_q[1];
    event_d[1].closed = is_message[1] && !open_rd_data;
    {event_d[1].limit_borrow, event_d[1].entry_limit[DwellWidth-1:0]} = mrt_limit_low;
  end

  // ---------------------------------------------------------------------------
  // STAGE 2
  // ---------------------------------------------------------------------------
  assign mrt_limit_high_ts     = event_q[2].vev.ev.ts[TsWidth-1:DwellWidth];
  assign mrt_limit_high_borrow = event_q[2].limit_borrow;

  always_comb begin
    event_d[2] = event_q[2];
    {event_d[2].limit_underflow, event_d[2].entry_limit[TsWidth-1:DwellWidth]} = mrt_limit_high;
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: DIRECTORY RESPONSE AND ORDER READS
  // ---------------------------------------------------------------------------
  assign order_rd_en      = (order_read_3 && dir_resp_valid && dir_resp.hit) || by_handle[3];
  assign order_rd_addr    = by_handle[3] ? event_q[3].dir.handle : dir_resp.handle;

  assign mrt_new_stored   = mrt_rdata;
  assign mrt_new_occupied = ptr_rd_occupied;
  assign mrt_new_stamp    = event_q[3].stamp;

  // An order that entered at or after 2^64 - 2^shift - dwell + 1 would fall
  // due past the last bucket of time. The high bits of that bound are all
  // ones, so only its low bits travel on, and stage 4 needs a compare alone.
  due_end_t due_end_low;

  assign due_end_low = DueEndWidth'(1) - (DueEndWidth'(1) << bucket_shift) -
                       DueEndWidth'(event_q[3].vev.cfg.dwell);

  always_comb begin
    event_d[3] = event_q[3];
    if (uses_directory[3]) begin
      event_d[3].dir = dir_resp;
    end
    if (new_level_3) begin
      event_d[3].new_occupied = ptr_rd_occupied;
      event_d[3].new_ptr      = ptr_rd_occupied ? ptr_rdata : '0;
      event_d[3].new_agg      = ptr_rd_occupied ? agg_rdata : '0;
      event_d[3].new_mrt      = mrt_new_aligned;
    end
    event_d[3].due_end_low = due_end_low;
  end

  // ---------------------------------------------------------------------------
  // STAGES 1 AND 4: LEVEL READS
  // ---------------------------------------------------------------------------
  // The new level is read in stage 1 and the order's own level in stage 4,
  // two cycles apart on the phase grid, so the ladder port sees one each.
  logic order_found_4;

  assign order_found_4 = (uses_directory[4] && event_q[4].op != OP_NEW && event_q[4].dir.hit) ||
                         by_handle[4];

  always_comb begin
    level_rd_en   = 1'b0;
    level_rd_addr = '0;
    if (new_level_1) begin
      level_rd_en = 1'b1;
      level_rd_addr = level_address(event_q[1].vev.instrument, event_q[1].vev.ev.msg.side[0],
                                    event_q[1].limit_level);
    end else if (order_found_4) begin
      level_rd_en   = 1'b1;
      level_rd_addr = level_address(rec_rdata.instrument, rec_rdata.side, rec_rdata.level);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: ORDER CHECKS
  // ---------------------------------------------------------------------------
  // Only compares work on the records as read, the arithmetic follows in
  // stage 5 from registers.
  assign mrt_check_entry_ts  = rec_rdata.entry_ts;
  assign mrt_check_limit     = event_q[4].entry_limit;
  assign mrt_check_underflow = event_q[4].limit_underflow;
  assign mrt_check_mode      = event_q[4].vev.cfg.mrt_mode;

  always_comb begin
    event_d[4] = event_q[4];
    if (order_found_4) begin
      event_d[4].rec = rec_rdata;
      event_d[4].qty = qty_rdata;
      event_d[4].next = lnext_rdata;
      event_d[4].prev = lprev_rdata;
      event_d[4].eligible = mrt_check_eligible;
      event_d[4].due_past_end = &rec_rdata.entry_ts[TsWidth-1:DueEndWidth] &&
                                rec_rdata.entry_ts[DueEndWidth-1:0] >= event_q[4].due_end_low;
      event_d[4].mismatch   = rec_rdata.instrument != event_q[4].vev.instrument ||
                              rec_rdata.side != event_q[4].vev.ev.msg.side[0];
      event_d[4].same_level = rec_rdata.level == event_q[4].limit_level;
      event_d[4].qty_filled = event_q[4].vev.ev.msg.qty <= qty_rdata.filled;
      event_d[4].qty_lower = event_q[4].vev.ev.msg.qty < qty_rdata.qty;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: DECISION
  // ---------------------------------------------------------------------------
  book_ev_t     decide_in;
  core_action_e action;
  reason_e      reason;
  walk_count_e  walk_count;
  logic         mrt_blocks;
  logic         defer_mode;
  qty_t         old_leaves;
  qty_t         new_leaves;
  logic         same_entry;  // the order a firing was deferred for still rests
  logic         other_session;

  assign decide_in = event_q[5];
  assign mrt_blocks = !decide_in.eligible;
  assign defer_mode = decide_in.vev.cfg.mrt_mode == MRT_DEFER;
  assign old_leaves = decide_in.qty.qty - decide_in.qty.filled;
  assign new_leaves = decide_in.vev.ev.msg.qty - decide_in.qty.filled;
  assign same_entry = decide_in.rec.entry_seq == decide_in.hc_entry_seq &&
                      decide_in.qty.cancel_pending && decide_in.qty.filled < decide_in.qty.qty;
  assign other_session = global_session(
      decide_in.rec.lane, decide_in.rec.session
  ) != global_session(
      decide_in.vev.ev.lane, decide_in.vev.ev.msg.session
  );

  always_comb begin
    action     = ACT_NONE;
    reason     = RSN_NONE;
    walk_count = WALK_COUNT_NONE;
    unique case (decide_in.op)
      OP_NEW: begin
        if (decide_in.closed) begin
          reason = RSN_SESSION_CLOSED;
        end else if (decide_in.vev.reject != RSN_NONE) begin
          reason = decide_in.vev.reject;
        end else if (decide_in.dir.hit) begin
          reason = RSN_DUPLICATE_ID;
        end else if (!alloc_valid) begin
          reason = RSN_STORE_FULL;
        end else if (decide_in.dir.full) begin
          reason = RSN_DIRECTORY_FULL;
        end else if (decide_in.crossing) begin
          action = ACT_FILL_NEW;
        end else if (decide_in.vev.ev.msg.order_type == ORD_LIMIT) begin
          action = ACT_REST;
        end else begin
          action = ACT_NO_REST;
        end
      end
      OP_CANCEL, OP_REPLACE: begin
        if (decide_in.closed) begin
          reason = RSN_SESSION_CLOSED;
        end else if (decide_in.vev.reject != RSN_NONE) begin
          reason = decide_in.vev.reject;
        end else if (!decide_in.dir.hit) begin
          reason = RSN_UNKNOWN_ID;
        end else if (decide_in.mismatch) begin
          reason = RSN_MISMATCH;
        end else if (decide_in.qty.cancel_pending) begin
          reason = RSN_CANCEL_PENDING;
        end else if (mrt_blocks && decide_in.op == OP_CANCEL && defer_mode &&
                     !decide_in.due_past_end) begin
          if (wheel_full) begin
            reason = RSN_WHEEL_FULL;
          end else begin
            action = ACT_DEFER;
          end
        end else if (mrt_blocks) begin
          reason = RSN_MRT;
        end else if (decide_in.op == OP_CANCEL) begin
          action = ACT_CANCEL;
        end else if (decide_in.qty_filled) begin
          action = ACT_REPLACE_FILLED;
        end else if (decide_in.same_level && decide_in.qty_lower) begin
          action = ACT_KEEP;
        end else if (decide_in.same_level) begin
          action = ACT_REQUEUE;
        end else if (decide_in.crossing) begin
          action = ACT_FILL_REPLACE;
        end else begin
          action = ACT_MOVE;
        end
      end
      OP_MASS_CANCEL: begin
        if (decide_in.closed) begin
          reason = RSN_SESSION_CLOSED;
        end else if (decide_in.vev.reject != RSN_NONE) begin
          reason = decide_in.vev.reject;
        end
      end
      OP_HCANCEL: begin
        unique case (decide_in.hc_kind)
          HC_FIRE: begin
            action = same_entry ? ACT_CANCEL : ACT_LATE;
          end
          HC_MASS: begin
            if (decide_in.hc_filter && other_session) begin
              action = ACT_NONE;
            end else if (decide_in.qty.cancel_pending) begin
              walk_count = WALK_COUNT_SKIPPED;
            end else if (!mrt_blocks) begin
              action     = ACT_CANCEL;
              walk_count = WALK_COUNT_CANCELLED;
            end else if (defer_mode && !wheel_full && !decide_in.due_past_end) begin
              action     = ACT_DEFER;
              walk_count = WALK_COUNT_DEFERRED;
            end else begin
              walk_count = WALK_COUNT_KEPT;
            end
          end
          default: begin
            action     = ACT_CANCEL;
            walk_count = WALK_COUNT_CANCELLED;
          end
        endcase
      end
      OP_ADMIN: begin
        action = ACT_ADMIN;
      end
      OP_WALK_END: begin
        if (decide_in.walk_kind == WALK_MASS || decide_in.walk_kind == WALK_LANE) begin
          action = ACT_SUMMARY;
        end
      end
      default: action = ACT_NONE;
    endcase
    if (reason != RSN_NONE) begin
      action = ACT_REJECT;
    end
  end

  // The due bucket of a deferral starts here from the stored entry time,
  // the low half of entry time plus dwell minus one in this stage.
  logic [DwellWidth:0] due_low;

  assign due_low = {1'b0, decide_in.rec.entry_ts[DwellWidth-1:0]} +
                   {1'b0, decide_in.vev.cfg.dwell} - (DwellWidth + 1)'(1);

  always_comb begin
    event_d[5] = decide_in;
    event_d[5].action = action;
    event_d[5].reason = reason;
    event_d[5].hc_count = walk_count;
    event_d[5].due_carry = due_low[DwellWidth];
    event_d[5].due_sum = {decide_in.rec.entry_ts[TsWidth-1:DwellWidth], due_low[DwellWidth-1:0]};
    event_d[5].old_leaves = old_leaves;
    event_d[5].new_leaves = new_leaves;
    event_d[5].old_price = price_t'(decide_in.rec.level) * decide_in.vev.cfg.tick;
    unique case (decide_in.op)
      OP_NEW: begin
        event_d[5].leaves = decide_in.vev.ev.msg.qty;
        event_d[5].filled = '0;
      end
      OP_CANCEL, OP_HCANCEL: begin
        event_d[5].leaves = old_leaves;
        event_d[5].filled = decide_in.qty.filled;
      end
      OP_REPLACE: begin
        event_d[5].leaves = new_leaves;
        event_d[5].filled = decide_in.qty.filled;
      end
      default: begin
        event_d[5].leaves = '0;
        event_d[5].filled = '0;
      end
    endcase
  end

  assign decided_valid = valid_q[LookupStages-1];
  assign decided_event = event_d[LookupStages-1];

  // ---------------------------------------------------------------------------
  // SCOREBOARD VIEW
  // ---------------------------------------------------------------------------
  // Until its response is back, an event of the lane may yet free or take the
  // lane's CAM place, so a new order of that lane waits.
  always_comb begin
    for (int k = 0; k < LookupStages; k++) begin
      stage_valid[k] = valid_q[k];
      stage_book[k] = uses_directory[k] || by_handle[k];
      stage_instrument[k] = event_q[k].vev.instrument;
      stage_directory[k] = uses_directory[k];
      stage_set0[k] = event_q[k].vev.set0;
      stage_set1[k] = event_q[k].vev.set1;
      stage_lane[k] = event_q[k].vev.ev.lane;
      stage_hc[k] = by_handle[k];
      stage_replace[k] = uses_directory[k] && event_q[k].op == OP_REPLACE;
      stage_defer[k]      = (uses_directory[k] && event_q[k].op == OP_CANCEL &&
                             event_q[k].vev.cfg.mrt_mode == MRT_DEFER) ||
                            (by_handle[k] && event_q[k].hc_kind == HC_MASS);
      if (k < 3) begin
        stage_cam[k] = uses_directory[k];
      end else if (k == 3) begin
        stage_cam[k] = uses_directory[k] &&
                       ((dir_resp.hit && dir_resp.hit_loc.cam) ||
                        (!dir_resp.hit && !dir_resp.full && dir_resp.insert_loc.cam));
      end else begin
        stage_cam[k] = uses_directory[k] &&
                       ((event_q[k].dir.hit && event_q[k].dir.hit_loc.cam) ||
                        (!event_q[k].dir.hit && !event_q[k].dir.full &&
                         event_q[k].dir.insert_loc.cam));
      end
    end
  end

endmodule
