// Bound checks of amp_mrt_wheel: entry ownership, counts, push rules, the advance and fire order.
`ifndef SYNTHESIS
module amp_mrt_wheel_sva
  import amp_pkg::*;
#(
    parameter int unsigned Entries = WheelEntries
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input bucket_shift_t                              bucket_shift,
    input logic                                       push_valid,
    input bucket_t                                    push_due_bucket,
    input logic                                       adv_valid,
    input logic                                       adv_done,
    input logic                                       adv_busy,
    input logic                                       fire_valid,
    input logic                                       fire_ready,
    input bucket_t                                    fire_due_bucket,
    input wheel_count_t                               count,
    input wheel_count_t                               high_water,
    input logic                                       empty,
    input logic                                       full,
    input bucket_t                                    now_bucket_q,
    input bucket_t                                    target_q,
    input logic          [                       1:0] adv_state_q,
    input logic                                       shift_changed,
    input logic                                       ahead_q,
    input logic                                       far_q,
    input logic          [        WheelSlotWidth-1:0] near_q,
    input logic          [TsWidth-WheelSlotWidth-1:0] now_high_next_q,
    input logic          [TsWidth-WheelSlotWidth-1:0] target_high_next,
    input logic          [            WheelSlots-1:0] pending_q,
    input logic          [            WheelSlots-1:0] select_pending,
    input wheel_count_t                               slot_count_q    [WheelSlots],
    input logic          [       $clog2(Entries)-1:0] slot_head_q     [WheelSlots],
    input logic          [       $clog2(Entries)-1:0] slot_tail_q     [WheelSlots],
    input logic                                       push_q,
    input logic          [        WheelSlotWidth-1:0] push_slot_q,
    input logic          [       $clog2(Entries)-1:0] push_index_q,
    input logic                                       pick,
    input logic          [        WheelSlotWidth-1:0] pick_slot,
    input logic                                       list_first_q,
    input wheel_count_t                               list_left_q,
    input logic                                       read_issue,
    input logic          [       $clog2(Entries)-1:0] read_addr,
    input logic                                       read_q,
    input logic          [                       1:0] fire_queue_count,
    input logic                                       fire_queue_ready,
    input logic                                       spare_valid_q,
    input logic          [       $clog2(Entries)-1:0] spare_q,
    input wheel_count_t                               fresh_q,
    input wheel_count_t                               stack_count_q,
    input logic                                       stack_read_q,
    input logic          [       $clog2(Entries)-1:0] stack_rdata
);

  localparam int unsigned PushSpacing = 4;  // cycles from one push to the next, at least
  localparam logic [WheelSlotWidth:0] OwnerFree = (WheelSlotWidth + 1)'(WheelSlots);
  localparam int unsigned InFlight = 4;  // one read and three queued fires
  localparam logic [1:0] AdvSelect = 2'd2;
  localparam logic [1:0] AdvDrain = 2'd3;

  typedef logic [$clog2(Entries)-1:0] entry_index_t;

  // ---------------------------------------------------------------------------
  // SHADOW LISTS
  // ---------------------------------------------------------------------------
  // Each entry records the slot whose list holds it, or OwnerFree. A picked
  // slot keeps its entries until each is read, and next_q gives the push order.
  logic          [WheelSlotWidth:0] owner_q          [   Entries];
  entry_index_t                     next_q           [   Entries];
  int unsigned                      owned_q          [WheelSlots];
  entry_index_t                     tail_q           [WheelSlots];
  logic          [WheelSlotWidth:0] walk_slot_q;
  entry_index_t                     last_read_q;
  int unsigned                      since_push_q;
  bucket_t                          last_fire_q;
  logic                             empty_q;
  bucket_shift_t                    bucket_shift_q;
  logic                             fire_take;
  int unsigned                      listed;
  int unsigned                      in_slots;
  int unsigned                      free_total;
  bucket_t                          slot_due_q       [WheelSlots];
  bucket_t                          read_due_q       [  InFlight];
  logic          [             1:0] read_due_write_q;
  logic          [             1:0] read_due_read_q;
  logic                             shift_moved_q;
  logic                             compared;
  bucket_t                          distance;

  assign fire_take = fire_valid && fire_ready;

  always_ff @(posedge clk) begin
    empty_q        <= empty;
    bucket_shift_q <= bucket_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        owner_q[entry] <= OwnerFree;
      end
      for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
        owned_q[slot] <= 0;
      end
      walk_slot_q  <= OwnerFree;
      since_push_q <= PushSpacing;
      last_fire_q  <= '0;
    end else begin
      if (push_q) begin
        owner_q[push_index_q] <= (WheelSlotWidth + 1)'(push_slot_q);
        tail_q[push_slot_q]   <= push_index_q;
        if (owned_q[push_slot_q] != 0) begin
          next_q[tail_q[push_slot_q]] <= push_index_q;
        end
      end
      for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
        owned_q[slot] <= owned_q[slot] + int'(push_q && 32'(push_slot_q) == slot) -
            int'(read_issue && 32'(walk_slot_q) == slot);
      end
      if (pick) begin
        walk_slot_q <= (WheelSlotWidth + 1)'(pick_slot);
      end
      if (read_issue) begin
        owner_q[read_addr] <= OwnerFree;
        last_read_q <= read_addr;
      end
      since_push_q <= push_valid ? 1 : (since_push_q < PushSpacing ? since_push_q + 1 : since_push_q);
      if (fire_take) begin
        last_fire_q <= fire_due_bucket;
      end else if (bucket_shift != bucket_shift_q) begin
        last_fire_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_moved_q <= 1'b0;
    end else if (adv_valid && !adv_busy) begin
      shift_moved_q <= 1'b0;
    end else if (shift_changed) begin
      shift_moved_q <= 1'b1;
    end
  end

  assign compared = adv_state_q == AdvSelect || adv_state_q == AdvDrain;
  assign distance = target_q - now_bucket_q;

  // Every entry of a slot is due in the same bucket, which follows each read to its firing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_due_write_q <= '0;
      read_due_read_q  <= '0;
    end else begin
      if (push_valid) begin
        slot_due_q[push_due_bucket[WheelSlotWidth-1:0]] <= push_due_bucket;
      end
      if (read_issue) begin
        read_due_q[read_due_write_q] <= slot_due_q[walk_slot_q[WheelSlotWidth-1:0]];
        read_due_write_q <= read_due_write_q + 1'b1;
      end
      if (fire_take) begin
        read_due_read_q <= read_due_read_q + 1'b1;
      end
    end
  end

  always_comb begin
    listed = 0;
    for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
      listed += 32'(slot_count_q[slot]);
    end
    in_slots = listed + 32'(push_q) + 32'(list_left_q);
    free_total = 32'(stack_count_q) + 32'(spare_valid_q) + 32'(stack_read_q) + Entries -
        32'(fresh_q);
  end

  // Assertions read the arrays through these lookups, because Verilator copies every array that
  // an assertion names at each time step. Public lookups are kept apart from the assertions.
  logic         [WheelSlotWidth:0] spare_owner    /* verilator public_flat_rd */;
  logic         [WheelSlotWidth:0] stack_owner    /* verilator public_flat_rd */;
  logic         [WheelSlotWidth:0] read_owner     /* verilator public_flat_rd */;
  entry_index_t                    last_read_next /* verilator public_flat_rd */;

  assign spare_owner    = owner_q[spare_q];
  assign stack_owner    = owner_q[stack_rdata];
  assign read_owner     = owner_q[read_addr];
  assign last_read_next = next_q[last_read_q];

  // ---------------------------------------------------------------------------
  // OWNERSHIP
  // ---------------------------------------------------------------------------
  // Each antecedent also takes the sampled reset, because at the edge that
  // releases reset disable iff already sees it high while the sampled inputs
  // still belong to the reset cycle.
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && push_valid |-> spare_valid_q)
  else $error("%m: push without a spare entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && push_valid |-> spare_owner == OwnerFree)
  else $error("%m: push takes entry %0d of slot %0d", spare_q, owner_q[spare_q]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && stack_read_q |-> stack_owner == OwnerFree)
  else $error("%m: free list gives entry %0d of slot %0d", stack_rdata, owner_q[stack_rdata]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && read_issue |-> read_owner == walk_slot_q)
  else
    $error(
        "%m: walk of slot %0d reads entry %0d of slot %0d",
        walk_slot_q,
        read_addr,
        owner_q[read_addr]
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && read_issue && !list_first_q |-> read_addr == last_read_next)
  else $error("%m: walk reads entry %0d after %0d out of push order", read_addr, last_read_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pick |-> owned_q[pick_slot] == 32'(slot_count_q[pick_slot]))
  else $error("%m: slot %0d picked with count %0d", pick_slot, slot_count_q[pick_slot]);

  for (genvar slot = 0; slot < WheelSlots; slot++) begin : g_slot
    logic [WheelSlotWidth:0] head_owner /* verilator public_flat_rd */;
    logic [WheelSlotWidth:0] tail_owner /* verilator public_flat_rd */;

    assign head_owner = owner_q[slot_head_q[slot]];
    assign tail_owner = owner_q[slot_tail_q[slot]];

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && slot_count_q[slot] != '0 |->
        head_owner == slot && tail_owner == slot &&
        slot_tail_q[slot] == tail_q[slot] &&
        (slot_count_q[slot] != wheel_count_t'(1) || slot_head_q[slot] == slot_tail_q[slot]))
    else $error("%m: head or tail of slot %0d off its list", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> owned_q[slot] == 32'(slot_count_q[slot]) +
        (walk_slot_q == slot ? 32'(list_left_q) : 0))
    else $error("%m: slot %0d counts %0d, holds %0d", slot, slot_count_q[slot], owned_q[slot]);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && slot_count_q[slot] != '0 |->
        slot_due_q[slot] > now_bucket_q && slot_due_q[slot] - now_bucket_q <= bucket_t'(WheelSlots))
    else $error("%m: slot %0d due at %0d with now at %0d", slot, slot_due_q[slot], now_bucket_q);
  end

  // ---------------------------------------------------------------------------
  // COUNTS
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> in_slots + free_total == Entries)
  else $error("%m: %0d entries listed and %0d free", in_slots, free_total);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> 32'(count) == in_slots + 32'(read_q) + 32'(fire_queue_count))
  else $error("%m: count %0d, %0d entries held", count, in_slots);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> high_water >= count && empty == (count == '0) &&
      full == (32'(count) == Entries))
  else $error("%m: status flags disagree with count %0d", count);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && read_q |-> fire_queue_ready)
  else $error("%m: fire queue full when a read returned");

  // ---------------------------------------------------------------------------
  // PUSH AND ADVANCE RULES
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && push_valid |-> !full)
  else $error("%m: push while full");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && push_valid |-> !adv_valid && !adv_busy)
  else $error("%m: push during an advance");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && push_valid |-> since_push_q >= PushSpacing)
  else $error("%m: push %0d cycles after the last", since_push_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && push_valid |->
      push_due_bucket > now_bucket_q && push_due_bucket - now_bucket_q <= bucket_t'(WheelSlots))
  else $error("%m: push due at bucket %0d with now at %0d", push_due_bucket, now_bucket_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && adv_valid |-> !adv_busy)
  else $error("%m: advance while busy");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && adv_done |-> !adv_busy)
  else $error("%m: adv_done while busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bucket_shift != bucket_shift_q |-> empty_q)
  else $error("%m: bucket shift changed with entries in the wheel");

  // ---------------------------------------------------------------------------
  // ADVANCE
  // ---------------------------------------------------------------------------
  // A shift change restarts now_bucket under a running compare, and the wheel is empty then.
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> now_high_next_q == now_bucket_q[TsWidth-1:WheelSlotWidth] + 1'b1)
  else $error("%m: bucket above now_bucket %0d held wrong", now_bucket_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && compared |-> target_high_next == target_q[TsWidth-1:WheelSlotWidth] + 1'b1)
  else $error("%m: bucket above target %0d held wrong", target_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && compared && !shift_moved_q |-> ahead_q == (target_q > now_bucket_q) &&
      (!ahead_q || (far_q == (distance >= bucket_t'(WheelSlots)) &&
                    near_q == distance[WheelSlotWidth-1:0])))
  else $error("%m: compare of target %0d with now %0d wrong", target_q, now_bucket_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && adv_busy && shift_moved_q |-> adv_state_q == AdvSelect && count == '0)
  else $error("%m: shift changed during an advance with entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && adv_state_q == AdvDrain |-> ahead_q && pending_q == select_pending)
  else $error("%m: drain pending %b, due slots with entries %b", pending_q, select_pending);

  // ---------------------------------------------------------------------------
  // FIRE ORDER
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fire_valid |->
      adv_busy && fire_due_bucket > now_bucket_q && fire_due_bucket <= target_q)
  else $error("%m: fire due at %0d outside the advance", fire_due_bucket);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && push_valid && owned_q[push_due_bucket[WheelSlotWidth-1:0]] != 0 |->
      push_due_bucket == slot_due_q[push_due_bucket[WheelSlotWidth-1:0]])
  else $error("%m: push due at %0d joins a slot due at a different bucket", push_due_bucket);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fire_valid |-> fire_due_bucket == read_due_q[read_due_read_q])
  else
    $error("%m: fire due at %0d, pushed due at %0d", fire_due_bucket, read_due_q[read_due_read_q]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fire_valid |-> fire_due_bucket >= last_fire_q)
  else $error("%m: fire due at %0d after one due at %0d", fire_due_bucket, last_fire_q);

endmodule

bind amp_mrt_wheel amp_mrt_wheel_sva #(
    .Entries(Entries)
) u_amp_mrt_wheel_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bucket_shift(bucket_shift),
    .push_valid(push_valid),
    .push_due_bucket(push_due_bucket),
    .adv_valid(adv_valid),
    .adv_done(adv_done),
    .adv_busy(adv_busy),
    .fire_valid(fire_valid),
    .fire_ready(fire_ready),
    .fire_due_bucket(fire_due_bucket),
    .count(count),
    .high_water(high_water),
    .empty(empty),
    .full(full),
    .now_bucket_q(now_bucket_q),
    .target_q(target_q),
    .adv_state_q(adv_state_q),
    .shift_changed(shift_changed),
    .ahead_q(ahead_q),
    .far_q(far_q),
    .near_q(near_q),
    .now_high_next_q(now_high_next_q),
    .target_high_next(target_high_next),
    .pending_q(pending_q),
    .select_pending(select_pending),
    .slot_count_q(slot_count_q),
    .slot_head_q(slot_head_q),
    .slot_tail_q(slot_tail_q),
    .push_q(push_q),
    .push_slot_q(push_slot_q),
    .push_index_q(push_index_q),
    .pick(pick),
    .pick_slot(pick_slot),
    .list_first_q(list_first_q),
    .list_left_q(list_left_q),
    .read_issue(read_issue),
    .read_addr(read_addr),
    .read_q(read_q),
    .fire_queue_count(fire_queue_count),
    .fire_queue_ready(fire_queue_ready),
    .spare_valid_q(spare_valid_q),
    .spare_q(spare_q),
    .fresh_q(fresh_q),
    .stack_count_q(stack_count_q),
    .stack_read_q(stack_read_q),
    .stack_rdata(stack_rdata)
);
`endif
