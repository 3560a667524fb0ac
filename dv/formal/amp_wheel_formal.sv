// Formal harness of the timer wheel alone at the proof size.
module amp_wheel_formal
  import amp_pkg::*;
#(
    parameter int unsigned Group   = 0,            // properties asserted by this task
    parameter int unsigned Entries = WheelEntries  // pool size
) (
    input logic          clk,
    input logic          rst_n,
    input bucket_shift_t bucket_shift,
    input logic          defer_request,    // the caller defers a cancel
    input wheel_entry_t  push_entry,
    input bucket_t       push_due_bucket,
    input logic          adv_valid,
    input bucket_t       adv_bucket,
    input logic          fire_ready,
    input logic          watch_push        // follow this push until it fires
);

  localparam int unsigned PushSpacing = 4;
  localparam int unsigned FireDepth = 3;
  localparam int unsigned SumWidth = 6;
  localparam int unsigned GroupPool = 0;
  localparam int unsigned GroupLinks = 1;
  localparam int unsigned GroupPlaces = 2;
  localparam int unsigned GroupEnds = 3;
  localparam int unsigned GroupPhases = 4;
  localparam int unsigned GroupWatch = 5;
  localparam int unsigned GroupFire = 6;
  localparam int unsigned GroupDue = 7;
  localparam int unsigned GroupAll = 8;
  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned HighWidth = TsWidth - WheelSlotWidth;

  typedef logic [IndexWidth-1:0] entry_index_t;
  typedef logic [HighWidth-1:0] bucket_high_t;
  typedef logic [WheelSlotWidth-1:0] slot_t;
  typedef logic [WheelSlotWidth:0] owner_t;  // slot, walk or none
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [$bits(wheel_entry_t)+WheelSlotWidth-1:0] fire_word_t;

  localparam owner_t OwnerWalk = owner_t'(WheelSlots);
  localparam owner_t OwnerNone = owner_t'(WheelSlots + 1);
  localparam logic [1:0] AdvIdle = 2'd0;
  localparam logic [1:0] AdvSelect = 2'd2;
  localparam logic [1:0] AdvDrain = 2'd3;

  typedef enum logic [2:0] {
    WATCH_IDLE   = 3'd0,
    WATCH_PUSH   = 3'd1,  // slot update in flight
    WATCH_LISTED = 3'd2,  // on its slot list or the walked list
    WATCH_READ   = 3'd3,  // payload read returning
    WATCH_QUEUED = 3'd4
  } watch_state_e;

  // ---------------------------------------------------------------------------
  // WHEEL
  // ---------------------------------------------------------------------------
  logic         adv_done;
  logic         adv_busy;
  logic         fire_valid;
  wheel_entry_t fire_entry;
  bucket_t      fire_due_bucket;
  wheel_count_t count;
  wheel_count_t high_water;
  logic         empty;
  logic         full;

  logic         push_valid;

  amp_mrt_wheel #(
      .Entries(Entries)
  ) u_wheel (
      .clk            (clk),
      .rst_n          (rst_n),
      .bucket_shift   (bucket_shift),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .push_due_bucket(push_due_bucket),
      .adv_valid      (adv_valid),
      .adv_bucket     (adv_bucket),
      .adv_done       (adv_done),
      .adv_busy       (adv_busy),
      .fire_valid     (fire_valid),
      .fire_ready     (fire_ready),
      .fire_entry     (fire_entry),
      .fire_due_bucket(fire_due_bucket),
      .count          (count),
      .high_water     (high_water),
      .empty          (empty),
      .full           (full)
  );

  // ---------------------------------------------------------------------------
  // WHEEL STATE
  // ---------------------------------------------------------------------------
  wheel_count_t       slot_count          [WheelSlots];
  entry_index_t       slot_head           [WheelSlots];
  entry_index_t       slot_tail           [WheelSlots];
  entry_index_t       link_word           [   Entries];
  entry_index_t       stack_word          [   Entries];
  wheel_entry_t       payload_word        [   Entries];
  fire_word_t         queue_word          [ FireDepth];
  logic               queue_valid         [ FireDepth];
  slot_t              queue_slot          [ FireDepth];
  logic         [1:0] adv_state;
  logic               push_q;
  slot_t              push_slot;
  entry_index_t       push_index;
  logic               pick;
  slot_t              pick_slot;
  logic               read_issue;
  entry_index_t       read_addr;
  logic               read_q;
  slot_t              read_slot;
  wheel_count_t       list_left;
  entry_index_t       list_next;
  slot_t              list_slot;
  logic               spare_valid;
  entry_index_t       spare;
  wheel_count_t       fresh;
  wheel_count_t       stack_count;
  logic               stack_read_q;
  entry_index_t       stack_rdata;
  logic         [1:0] queue_count;
  logic         [1:0] queue_read_pointer;
  logic         [1:0] queue_write_pointer;
  logic               fire_take;
  slot_t              fire_slot;
  bucket_t            now_bucket;
  bucket_t            target;
  bucket_high_t       now_high_next;

  always_comb begin
    for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
      slot_count[slot] = u_wheel.slot_count_q[slot];
      slot_head[slot]  = u_wheel.slot_head_q[slot];
      slot_tail[slot]  = u_wheel.slot_tail_q[slot];
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      link_word[entry]    = u_wheel.u_link_ram.u_array.g_flops.u_flops.word_q[entry];
      stack_word[entry]   = u_wheel.u_stack_ram.u_array.g_flops.u_flops.word_q[entry];
      payload_word[entry] = u_wheel.u_payload_ram.u_array.g_flops.u_flops.word_q[entry];
    end
  end

  assign adv_state           = u_wheel.adv_state_q;
  assign push_q              = u_wheel.push_q;
  assign push_slot           = u_wheel.push_slot_q;
  assign push_index          = u_wheel.push_index_q;
  assign pick                = u_wheel.pick;
  assign pick_slot           = u_wheel.pick_slot;
  assign read_issue          = u_wheel.read_issue;
  assign read_addr           = u_wheel.read_addr;
  assign read_q              = u_wheel.read_q;
  assign read_slot           = u_wheel.read_slot_q;
  assign list_left           = u_wheel.list_left_q;
  assign list_next           = u_wheel.list_first_q ? u_wheel.list_head_q : u_wheel.link_rdata;
  assign list_slot           = u_wheel.list_slot_q;
  assign spare_valid         = u_wheel.spare_valid_q;
  assign spare               = u_wheel.spare_q;
  assign fresh               = u_wheel.fresh_q;
  assign stack_count         = u_wheel.stack_count_q;
  assign stack_read_q        = u_wheel.stack_read_q;
  assign stack_rdata         = u_wheel.stack_rdata;
  assign queue_count         = u_wheel.u_fire_queue.count_q;
  assign queue_read_pointer  = u_wheel.u_fire_queue.read_pointer_q;
  assign queue_write_pointer = u_wheel.u_fire_queue.write_pointer_q;
  assign fire_take           = fire_valid && fire_ready;
  assign fire_slot           = fire_due_bucket[WheelSlotWidth-1:0];
  assign now_bucket          = u_wheel.now_bucket_q;
  assign target              = u_wheel.target_q;
  assign now_high_next       = u_wheel.now_high_next_q;

  function automatic logic [1:0] queue_step(input logic [1:0] pointer, input logic [1:0] step);
    logic [2:0] sum;
    sum = {1'b0, pointer} + {1'b0, step};
    return (sum >= 3'(FireDepth)) ? 2'(sum - 3'(FireDepth)) : sum[1:0];
  endfunction

  // queue words from the oldest
  always_comb begin
    for (int unsigned place = 0; place < FireDepth; place++) begin
      queue_word[place]  = u_wheel.u_fire_queue.slot_q[queue_step(queue_read_pointer, 2'(place))];
      queue_valid[place] = place < 32'(queue_count);
      queue_slot[place]  = queue_word[place][WheelSlotWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // Reset is low in the first cycle and free after it.
  logic       started_q = 1'b0;
  logic [2:0] since_push_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_push_q <= 3'(PushSpacing);
    end else if (push_valid) begin
      since_push_q <= 3'd1;
    end else if (since_push_q < 3'(PushSpacing)) begin
      since_push_q <= since_push_q + 3'd1;
    end
  end

  // Caller guarantees, as found in the match core:
  // - The lookup stage refuses a deferral with WHEEL_FULL while full is high, so the request
  //   reaches push_valid only with room. It decides as the event leaves stage 5 and pushes as it
  //   leaves stage 8, and the stages move in lockstep four apart, so the push before it is
  //   already counted.
  // - Events enter the book stages on phase 0 of the four-cycle issue slot only.
  // - The drain logic raises adv_valid only with no deferral in the stages and the wheel idle,
  //   and holds the next event back while the wheel drains.
  // - The drain advances the wheel to the bucket of an event before the event runs, so a
  //   deferral is due 1 to 16 buckets after now_bucket.
  // - The bucket shift changes only by admin command, refused while a deferred cancel waits.
  assign push_valid = defer_request && !full;

  always_comb begin
    assume (started_q || !rst_n);
    if (rst_n) begin
      assume (!defer_request || since_push_q >= 3'(PushSpacing));
      assume (!defer_request || (!adv_valid && !adv_busy));
      assume (!push_valid || (push_due_bucket > now_bucket &&
                              push_due_bucket - now_bucket <= bucket_t'(WheelSlots)));
      assume (bucket_shift == u_wheel.shift_q || (empty && !defer_request));
    end
  end

  // ---------------------------------------------------------------------------
  // SHADOW LISTS
  // ---------------------------------------------------------------------------
  // Every entry records the list that holds it and its place from that list's head. A picked
  // slot moves its entries to the walked list, whose places shift down at each read.
  owner_t       owner_q   [Entries];
  entry_index_t position_q[Entries];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        owner_q[entry]    <= OwnerNone;
        position_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (read_issue && read_addr == entry_index_t'(entry)) begin
          owner_q[entry] <= OwnerNone;
        end else if (read_issue && owner_q[entry] == OwnerWalk) begin
          position_q[entry] <= position_q[entry] - 1'b1;
        end else if (pick && owner_q[entry] == owner_t'(pick_slot)) begin
          owner_q[entry] <= OwnerWalk;
        end else if (push_q && push_index == entry_index_t'(entry)) begin
          owner_q[entry]    <= owner_t'(push_slot);
          position_q[entry] <= entry_index_t'(slot_count[push_slot]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTS OF THE SHADOW
  // ---------------------------------------------------------------------------
  sum_t slot_members [WheelSlots];
  sum_t walk_members;
  sum_t places       [   Entries];
  sum_t listed;
  sum_t free_total;
  sum_t in_flight;

  always_comb begin
    walk_members = '0;
    listed = '0;
    for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
      slot_members[slot] = '0;
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
        slot_members[slot] += sum_t'(owner_q[entry] == owner_t'(slot));
      end
      walk_members += sum_t'(owner_q[entry] == OwnerWalk);
      listed += sum_t'(owner_q[entry] != OwnerNone);
    end
  end

  // places of an entry: lists, push in flight, spare, stack read, stack and never used
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      places[entry] = sum_t'(owner_q[entry] != OwnerNone) +
          sum_t'(push_q && push_index == entry_index_t'(entry)) +
          sum_t'(spare_valid && spare == entry_index_t'(entry)) +
          sum_t'(stack_read_q && stack_rdata == entry_index_t'(entry)) +
          sum_t'(32'(fresh) <= entry);
      for (int unsigned depth = 0; depth < Entries; depth++) begin
        places[entry] += sum_t'(depth < 32'(stack_count) &&
                                stack_word[depth] == entry_index_t'(entry));
      end
    end
    free_total = sum_t'(spare_valid) + sum_t'(stack_read_q) + sum_t'(stack_count) +
        sum_t'(Entries) - sum_t'(fresh);
    in_flight = sum_t'(read_q) + sum_t'(queue_count);
  end

  // ---------------------------------------------------------------------------
  // POOL PROPERTIES
  // ---------------------------------------------------------------------------
  logic                       drain;
  logic                       spare_open;
  logic         [Entries-1:0] entry_once;
  logic                       pool_ok;
  logic                       refill_ok;
  logic                       count_ok;
  logic                       high_water_ok;
  logic                       checked_q;
  wheel_count_t               high_water_q;

  assign drain      = adv_state == AdvDrain;
  assign spare_open = !spare_valid && !stack_read_q;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      entry_once[entry] = places[entry] == sum_t'(1) && owner_q[entry] <= OwnerNone;
    end
  end

  assign pool_ok = listed + sum_t'(push_q) + free_total == sum_t'(Entries) &&
      stack_count <= wheel_count_t'(Entries) && fresh <= wheel_count_t'(Entries);

  // The spare is missing only in the cycle after a push or with the pool used up.
  assign refill_ok = push_q == (since_push_q == 3'd1) && since_push_q != '0 &&
      since_push_q <= 3'(PushSpacing) &&
      (!stack_read_q || (since_push_q == 3'd2 && !spare_valid)) &&
      (!spare_open || since_push_q == 3'd1 ||
       (stack_count == '0 && fresh == wheel_count_t'(Entries))) &&
      (!push_valid || spare_valid);

  // Entries read but not yet fired are back in the pool and still counted.
  assign count_ok = sum_t'(count) == listed + sum_t'(push_q) + in_flight &&
      (!drain || in_flight <= free_total) &&
      count <= wheel_count_t'(Entries) &&
      (adv_state != AdvIdle || full == (free_total == '0)) &&
      empty == (count == '0) && full == (count == wheel_count_t'(Entries));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
    end else begin
      checked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    high_water_q <= high_water;
  end

  assign high_water_ok = high_water >= count && high_water <= wheel_count_t'(Entries) &&
      (!checked_q || (high_water >= high_water_q &&
                      (high_water == high_water_q || high_water == count)));

  // ---------------------------------------------------------------------------
  // LIST PROPERTIES
  // ---------------------------------------------------------------------------
  logic [   Entries-1:0] entry_linked;
  logic [   Entries-1:0] entry_unique;
  logic [WheelSlots-1:0] slot_ok;
  logic [ FireDepth-1:0] queue_drained;
  logic                  walk_ok;
  logic                  phase_ok;
  logic                  queue_ok;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic                       walked;
    logic                       listed_in_slot;
    owner_t                     next_owner;
    entry_index_t               next_position;
    wheel_count_t               list_length;
    logic         [Entries-1:0] differs;

    assign walked = owner_q[entry] == OwnerWalk;
    assign listed_in_slot = owner_q[entry] != OwnerWalk && owner_q[entry] != OwnerNone;
    assign next_owner = owner_q[link_word[entry]];
    assign next_position = position_q[link_word[entry]];
    assign list_length = walked ? list_left : slot_count[owner_q[entry][WheelSlotWidth-1:0]];

    // place below the length, and the link to the next place unless last
    assign entry_linked[entry] = (!walked && !listed_in_slot) ||
        (wheel_count_t'(position_q[entry]) < list_length &&
         (wheel_count_t'(position_q[entry]) + 1'b1 == list_length ||
          (next_owner == owner_q[entry] && next_position == position_q[entry] + 1'b1)));

    for (genvar other = 0; other < Entries; other++) begin : g_other
      if (other > entry) begin : g_pair
        assign differs[other] = owner_q[entry] == OwnerNone ||
            owner_q[entry] != owner_q[other] || position_q[entry] != position_q[other];
      end else begin : g_self
        assign differs[other] = 1'b1;
      end
    end

    assign entry_unique[entry] = &differs;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
      slot_ok[slot] = slot_members[slot] == sum_t'(slot_count[slot]) &&
          (slot_count[slot] == '0 ||
           (owner_q[slot_head[slot]] == owner_t'(slot) && position_q[slot_head[slot]] == '0 &&
            owner_q[slot_tail[slot]] == owner_t'(slot) &&
            position_q[slot_tail[slot]] == entry_index_t'(slot_count[slot] - 1'b1)));
    end
    for (int unsigned place = 0; place < FireDepth; place++) begin
      queue_drained[place] = !queue_valid[place] || slot_count[queue_slot[place]] == '0;
    end
  end

  // Reads take the head of the walked list, so each slot drains in push order.
  assign walk_ok = walk_members == sum_t'(list_left) &&
      (list_left == '0 || (owner_q[list_next] == OwnerWalk && position_q[list_next] == '0)) &&
      (!read_issue || (owner_q[read_addr] == OwnerWalk && position_q[read_addr] == '0));

  assign phase_ok = (drain || (list_left == '0 && !read_q && queue_count == '0 &&
                               u_wheel.pending_q == '0)) &&
      (!push_q || adv_state == AdvIdle) &&
      (list_left == '0 || slot_count[list_slot] == '0) &&
      (!read_q || slot_count[read_slot] == '0);

  assign queue_ok = 32'(queue_count) + 32'(read_q) <= FireDepth &&
      queue_read_pointer < 2'(FireDepth) &&
      queue_write_pointer == queue_step(
      queue_read_pointer, queue_count
  );

  // ---------------------------------------------------------------------------
  // WATCHED ENTRY
  // ---------------------------------------------------------------------------
  // One push chosen by the solver is followed to its firing. ahead_q counts the entries of its
  // slot that must fire before it, and queue_place_q its place in the fire queue.
  watch_state_e       watch_q;
  entry_index_t       watch_index_q;
  wheel_entry_t       watch_entry_q;
  slot_t              watch_slot_q;
  bucket_t            watch_due_q;
  logic               watch_alias_q;  // pushed into the slot of now_bucket
  logic               watch_stayed_q;  // stayed listed through an advance
  wheel_count_t       ahead_q;
  logic         [1:0] queue_place_q;
  logic               watch_fires;
  logic               watch_in_slot;
  logic               same_slot_fires;
  sum_t               same_in_flight;
  sum_t               same_before;

  assign watch_fires = fire_take && watch_q == WATCH_QUEUED && queue_place_q == '0;
  assign watch_in_slot = watch_q == WATCH_PUSH ||
      (watch_q == WATCH_LISTED && owner_q[watch_index_q] != OwnerWalk);
  assign same_slot_fires = fire_take && watch_q != WATCH_IDLE && fire_slot == watch_slot_q;

  always_comb begin
    same_in_flight = sum_t'(read_q && read_slot == watch_slot_q);
    same_before = '0;
    for (int unsigned place = 0; place < FireDepth; place++) begin
      same_in_flight += sum_t'(queue_valid[place] && queue_slot[place] == watch_slot_q);
      same_before += sum_t'(place < 32'(queue_place_q) && queue_slot[place] == watch_slot_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= WATCH_IDLE;
    end else begin
      if (same_slot_fires && !watch_fires) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (watch_in_slot && u_wheel.advance_finish && u_wheel.ahead_q) begin
        watch_stayed_q <= 1'b1;
      end
      unique case (watch_q)
        WATCH_IDLE: begin
          if (push_valid && watch_push) begin
            watch_q        <= WATCH_PUSH;
            watch_index_q  <= spare;
            watch_entry_q  <= push_entry;
            watch_slot_q   <= push_due_bucket[WheelSlotWidth-1:0];
            watch_due_q    <= push_due_bucket;
            watch_alias_q  <= push_due_bucket - now_bucket == bucket_t'(WheelSlots);
            watch_stayed_q <= 1'b0;
            ahead_q        <= slot_count[push_due_bucket[WheelSlotWidth-1:0]];
          end
        end
        WATCH_PUSH: begin
          watch_q <= WATCH_LISTED;
        end
        WATCH_LISTED: begin
          if (read_issue && read_addr == watch_index_q) begin
            watch_q <= WATCH_READ;
          end
        end
        WATCH_READ: begin
          watch_q       <= WATCH_QUEUED;
          queue_place_q <= queue_count - 2'(fire_take);
        end
        default: begin
          if (watch_fires) begin
            watch_q <= WATCH_IDLE;
          end else if (fire_take) begin
            queue_place_q <= queue_place_q - 1'b1;
          end
        end
      endcase
    end
  end

  // The watched entry fires with its own data once the entries ahead of it have fired.
  logic watch_ok;
  logic watch_place_ok;

  always_comb begin
    unique case (watch_q)
      WATCH_IDLE: watch_place_ok = 1'b1;
      WATCH_PUSH: begin
        watch_place_ok = push_q && push_index == watch_index_q && push_slot == watch_slot_q &&
            payload_word[watch_index_q] == watch_entry_q && ahead_q == slot_count[watch_slot_q];
      end
      WATCH_LISTED: begin
        watch_place_ok = (owner_q[watch_index_q] == owner_t'(watch_slot_q) ||
                          (owner_q[watch_index_q] == OwnerWalk && list_slot == watch_slot_q)) &&
            payload_word[watch_index_q] == watch_entry_q &&
            sum_t'(ahead_q) == sum_t'(position_q[watch_index_q]) + same_in_flight;
      end
      WATCH_READ: begin
        watch_place_ok = read_q && read_slot == watch_slot_q &&
            u_wheel.payload_rdata == watch_entry_q && sum_t'(ahead_q) == same_in_flight - 1'b1;
      end
      WATCH_QUEUED: begin
        watch_place_ok = 32'(queue_place_q) < 32'(queue_count) &&
            queue_word[queue_place_q] == {watch_entry_q, watch_slot_q} &&
            sum_t'(ahead_q) == same_before;
      end
      default: watch_place_ok = 1'b0;
    endcase
  end

  assign watch_ok = (!watch_fires || (fire_entry == watch_entry_q && fire_slot == watch_slot_q &&
                                       ahead_q == '0)) &&
      (watch_fires || !same_slot_fires || ahead_q != '0);

  // ---------------------------------------------------------------------------
  // DUE BUCKET
  // ---------------------------------------------------------------------------
  // The compare results match the distance from now_bucket to the target, and the drain holds
  // exactly the due slots with entries that are not yet picked. A shift change restarts
  // now_bucket under a running compare, which is harmless because the wheel is empty then.
  logic    shift_moved_q;  // the shift changed since the advance was taken
  logic    compared;
  bucket_t distance;
  logic    compare_ok;
  logic    advance_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_moved_q <= 1'b0;
    end else if (adv_valid && !adv_busy) begin
      shift_moved_q <= 1'b0;
    end else if (bucket_shift != u_wheel.shift_q) begin
      shift_moved_q <= 1'b1;
    end
  end

  assign compared = adv_state == AdvSelect || drain;
  assign distance = target - now_bucket;

  assign compare_ok = u_wheel.ahead_q == (target > now_bucket) &&
      (!u_wheel.ahead_q || (u_wheel.far_q == (distance >= bucket_t'(WheelSlots)) &&
                            u_wheel.near_q == distance[WheelSlotWidth-1:0]));

  assign advance_ok = now_high_next == now_bucket[TsWidth-1:WheelSlotWidth] + 1'b1 &&
      (!compared || u_wheel.target_high_next == target[TsWidth-1:WheelSlotWidth] + 1'b1) &&
      (adv_state == AdvIdle || !shift_moved_q || (adv_state == AdvSelect && count == '0)) &&
      (!compared || shift_moved_q || compare_ok) &&
      (!drain || (u_wheel.ahead_q && u_wheel.pending_q == u_wheel.select_pending));

  // now_bucket stays below the due bucket of the watched entry until it fires. The entry leaves
  // its slot only in an advance whose target reaches that bucket, and fires with it.
  logic due_window_ok;
  logic due_ok;

  assign due_window_ok = watch_due_q > now_bucket &&
      watch_due_q - now_bucket <= bucket_t'(WheelSlots) &&
      watch_due_q[WheelSlotWidth-1:0] == watch_slot_q;

  assign due_ok = (watch_q == WATCH_IDLE ||
                   (due_window_ok && (watch_in_slot || watch_due_q <= target))) &&
      (!watch_fires || fire_due_bucket == watch_due_q);

  // ---------------------------------------------------------------------------
  // COVERS
  // ---------------------------------------------------------------------------
  logic [1:0] slots_drained_q;  // slots picked in this advance, up to 3

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_drained_q <= '0;
    end else if (adv_valid && !adv_busy) begin
      slots_drained_q <= '0;
    end else if (pick && slots_drained_q != 2'd3) begin
      slots_drained_q <= slots_drained_q + 2'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      pool_full : cover (full);
      full_refused : cover (defer_request && full);
      push_after_full : cover (push_valid && high_water == wheel_count_t'(Entries));
      drain_several_slots : cover (adv_done && slots_drained_q >= 2'd2);
      drain_far_jump : cover (adv_done && slots_drained_q >= 2'd2 && u_wheel.far_q);
      alias_fires_late : cover (watch_fires && watch_alias_q && watch_stayed_q);
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Each task asserts one group in the current cycle and assumes every group in the cycle
  // before. Together the tasks prove that all groups, taken as one invariant, hold after reset
  // and are kept by every step.
  logic all_ok;
  logic all_ok_q;

  assign all_ok = &entry_once && pool_ok && refill_ok && count_ok && high_water_ok &&
      &entry_linked && &entry_unique && &slot_ok && &queue_drained && walk_ok && phase_ok &&
      queue_ok && watch_place_ok && watch_ok && advance_ok && due_ok;

  always_ff @(posedge clk) begin
    all_ok_q <= all_ok;
  end

  always_comb begin
    if (rst_n && checked_q) begin
      assume (all_ok_q);
    end
    if (rst_n) begin
      if (Group == GroupPool || Group == GroupAll) begin
        entries_on_one_list : assert (&entry_once);
        pool_counts : assert (pool_ok);
        spare_refill : assert (refill_ok);
        in_use_count : assert (count_ok);
        high_water_count : assert (high_water_ok);
      end
      if (Group == GroupLinks || Group == GroupAll) begin
        entries_linked : assert (&entry_linked);
      end
      if (Group == GroupPlaces || Group == GroupAll) begin
        places_unique : assert (&entry_unique);
      end
      if (Group == GroupEnds || Group == GroupAll) begin
        slot_ends : assert (&slot_ok);
        walk_from_head : assert (walk_ok);
      end
      if (Group == GroupPhases || Group == GroupAll) begin
        queue_slots_drained : assert (&queue_drained);
        drain_phases : assert (phase_ok);
        queue_room : assert (queue_ok);
      end
      if (Group == GroupWatch || Group == GroupAll) begin
        watch_place : assert (watch_place_ok);
      end
      if (Group == GroupFire || Group == GroupAll) begin
        watch_fires_pushed : assert (watch_ok);
      end
      if (Group == GroupDue || Group == GroupAll) begin
        advance_compare : assert (advance_ok);
        watch_due_bucket : assert (due_ok);
      end
    end
  end

endmodule
