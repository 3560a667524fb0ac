// Timer wheel of deferred cancels, with sixteen bucket slots of linked entries in one pool.
module amp_mrt_wheel
  import amp_pkg::*;
#(
    parameter int unsigned Entries = WheelEntries  // pool entries, fewer in the proof
) (
    input logic          clk,
    input logic          rst_n,
    input bucket_shift_t bucket_shift,

    // deferred cancel into its due slot
    input logic         push_valid,
    input wheel_entry_t push_entry,
    input bucket_t      push_due_bucket,

    // engine time advance
    input  logic    adv_valid,
    input  bucket_t adv_bucket,
    output logic    adv_done,
    output logic    adv_busy,

    // due entries, oldest bucket first
    output logic         fire_valid,
    input  logic         fire_ready,
    output wheel_entry_t fire_entry,
    output bucket_t      fire_due_bucket,

    // status
    output wheel_count_t count,
    output wheel_count_t high_water,
    output logic         empty,
    output logic         full
);

  localparam int unsigned EntryWidth = $bits(wheel_entry_t);
  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned FireDepth = 3;  // one read in flight and two queued keep one per cycle
  localparam int unsigned FireCountWidth = $clog2(FireDepth + 1);
  localparam int unsigned SpanWidth = WheelSlotWidth + 1;
  localparam int unsigned CompareChunk = 15;  // bits of one carry chain in the bucket compare
  localparam int unsigned HighWidth = TsWidth - WheelSlotWidth;  // bucket bits above the slot
  localparam int unsigned HighSplit = HighWidth / 2;  // increment of those bits in two stages

  typedef logic [IndexWidth-1:0] entry_index_t;
  typedef logic [WheelSlotWidth-1:0] slot_t;
  typedef logic [HighWidth-1:0] bucket_high_t;

  typedef struct packed {
    wheel_entry_t entry;
    slot_t        slot;
  } fire_t;

  typedef enum logic [1:0] {
    ADV_IDLE    = 2'd0,
    ADV_COMPARE = 2'd1,  // distance from now_bucket to the target
    ADV_SELECT  = 2'd2,  // due slots that hold entries
    ADV_DRAIN   = 2'd3
  } adv_state_e;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  // slots
  wheel_count_t slot_count_q[WheelSlots];
  entry_index_t slot_head_q[WheelSlots];
  entry_index_t slot_tail_q[WheelSlots];

  // push stage
  logic push_q;
  slot_t push_slot_q;
  entry_index_t push_index_q;
  logic push_link;

  // advance
  adv_state_e adv_state_q;
  bucket_t now_bucket_q;
  bucket_t target_q;
  bucket_high_t now_high_next_q;  // now_bucket above the slot bits, plus one
  logic ahead_q;  // target past now_bucket
  logic far_q;  // target WheelSlots buckets or more ahead
  slot_t near_q;  // low bits of the distance
  logic [HighSplit-1:0] target_next_low_q;
  logic target_next_carry_q;
  bucket_high_t target_high_next;
  bucket_high_t target_high;
  bucket_high_t now_high;
  slot_t target_low;
  slot_t now_low;
  logic high_same;
  logic high_next;
  logic high_later;
  logic adv_done_q;
  logic adv_take;
  logic [SpanWidth-1:0] select_span;
  logic [WheelSlots-1:0] select_pending;
  logic drain_finish;
  logic advance_finish;
  slot_t base_slot;

  // walk of the due lists
  logic [WheelSlots-1:0] pending_q;  // bit i: the slot i buckets past now_bucket + 1
  wheel_count_t list_left_q;
  entry_index_t list_head_q;
  logic list_first_q;
  slot_t list_slot_q;
  logic pick;
  slot_t pick_distance;
  slot_t pick_slot;
  logic read_issue;
  entry_index_t read_addr;
  logic read_q;
  slot_t read_slot_q;

  // pool RAMs
  wheel_entry_t payload_rdata;
  entry_index_t link_rdata;

  // fire queue
  fire_t fire_queue_in;
  fire_t fire_queue_out;
  logic fire_queue_ready;
  logic [FireCountWidth-1:0] fire_queue_count;
  logic fire_take;

  // free list
  logic spare_valid_q;  // the entry the next push takes
  entry_index_t spare_q;
  wheel_count_t fresh_q;  // entries from here up never used since reset
  wheel_count_t stack_count_q;
  logic stack_read_q;
  logic spare_open;
  logic free_valid;
  logic free_bypass;
  logic stack_write;
  logic stack_read;
  logic fresh_take;
  entry_index_t stack_addr;
  entry_index_t stack_rdata;

  // status
  wheel_count_t count_q;
  wheel_count_t count_next;
  wheel_count_t high_water_q;

  // ---------------------------------------------------------------------------
  // PUSH
  // ---------------------------------------------------------------------------
  // The payload is written in the push cycle at the spare entry. The slot
  // update and the link from the old tail follow one cycle later, from flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      push_slot_q  <= push_due_bucket[WheelSlotWidth-1:0];
      push_index_q <= spare_q;
    end
  end

  assign push_link = push_q && slot_count_q[push_slot_q] != '0;

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  // A picked slot empties at once, and the walk keeps its remaining count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
        slot_count_q[slot] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
        if (push_q && push_slot_q == slot_t'(slot)) begin
          slot_count_q[slot] <= slot_count_q[slot] + 1'b1;
        end else if (pick && pick_slot == slot_t'(slot)) begin
          slot_count_q[slot] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < WheelSlots; slot++) begin
      if (push_q && push_slot_q == slot_t'(slot)) begin
        slot_tail_q[slot] <= push_index_q;
        if (slot_count_q[slot] == '0) begin
          slot_head_q[slot] <= push_index_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ADVANCE
  // ---------------------------------------------------------------------------
  assign adv_take = adv_valid && adv_state_q == ADV_IDLE;

  // The wheel is empty when the shift changes. Engine buckets in the new unit
  // may lie below now_bucket, so it restarts at 0 like the engine's own copy.
  bucket_shift_t shift_q;
  logic          shift_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else begin
      shift_q <= bucket_shift;
    end
  end

  assign shift_changed = shift_q != bucket_shift;
  assign base_slot = now_bucket_q[WheelSlotWidth-1:0] + 1'b1;

  // A 64-bit carry chain misses 2.5 ns, so the compare looks at the bits
  // above the slot with equality tests against now_bucket and its successor,
  // and with a later-than test built from short chains.
  function automatic logic later_than(input bucket_high_t left, input bucket_high_t right);
    logic later;
    later = 1'b0;
    for (int unsigned low = 0; low < HighWidth; low += CompareChunk) begin
      later = left[low+:CompareChunk] > right[low+:CompareChunk] ||
          (left[low+:CompareChunk] == right[low+:CompareChunk] && later);
    end
    return later;
  endfunction

  assign target_high = target_q[TsWidth-1:WheelSlotWidth];
  assign target_low = target_q[WheelSlotWidth-1:0];
  assign now_high = now_bucket_q[TsWidth-1:WheelSlotWidth];
  assign now_low = now_bucket_q[WheelSlotWidth-1:0];
  assign high_same = target_high == now_high;
  assign high_next = target_high == now_high_next_q;
  assign high_later = later_than(target_high, now_high);

  // A distance of WheelSlots buckets or more makes every slot due.
  assign select_span = far_q ? SpanWidth'(WheelSlots) : SpanWidth'(near_q);

  // The bucket bits above the slot, plus one, for the fire buckets of the next
  // advance. The low half is added in the compare stage.
  assign target_high_next = {
    target_q[TsWidth-1:WheelSlotWidth+HighSplit] + (HighWidth - HighSplit)'(target_next_carry_q),
    target_next_low_q
  };

  always_comb begin
    for (int unsigned distance = 0; distance < WheelSlots; distance++) begin
      select_pending[distance] = SpanWidth'(distance) < select_span &&
          slot_count_q[base_slot+slot_t'(distance)] != '0;
    end
  end

  assign drain_finish = adv_state_q == ADV_DRAIN && pending_q == '0 && list_left_q == '0 &&
      !read_q && fire_queue_count == '0;
  assign advance_finish = drain_finish ||
      (adv_state_q == ADV_SELECT && (!ahead_q || select_pending == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_state_q     <= ADV_IDLE;
      now_bucket_q    <= '0;
      now_high_next_q <= bucket_high_t'(1);
      adv_done_q      <= 1'b0;
      pending_q       <= '0;
    end else begin
      adv_done_q <= advance_finish;
      if (shift_changed) begin
        now_bucket_q    <= '0;
        now_high_next_q <= bucket_high_t'(1);
      end else if (advance_finish && ahead_q) begin
        now_bucket_q    <= target_q;
        now_high_next_q <= target_high_next;
      end
      if (pick) begin
        pending_q[pick_distance] <= 1'b0;
      end
      unique case (adv_state_q)
        ADV_IDLE: begin
          if (adv_take) begin
            adv_state_q <= ADV_COMPARE;
          end
        end
        ADV_COMPARE: begin
          adv_state_q <= ADV_SELECT;
        end
        ADV_SELECT: begin
          if (advance_finish) begin
            adv_state_q <= ADV_IDLE;
          end else begin
            adv_state_q <= ADV_DRAIN;
            pending_q   <= select_pending;
          end
        end
        default: begin
          if (drain_finish) begin
            adv_state_q <= ADV_IDLE;
          end
        end
      endcase
    end
  end

  // The compare results are held until the drain ends, so ahead_q stays
  // valid for the bucket update in the final cycle.
  always_ff @(posedge clk) begin
    if (adv_take) begin
      target_q <= adv_bucket;
    end
    if (adv_state_q == ADV_COMPARE) begin
      ahead_q <= high_later || (high_same && target_low > now_low);
      far_q <= (high_later && !high_next) || (high_next && target_low >= now_low);
      near_q <= target_low - now_low;
      {target_next_carry_q, target_next_low_q} <=
          {1'b0, target_q[WheelSlotWidth+:HighSplit]} + 1'b1;
    end
  end

  assign adv_done = adv_done_q;
  assign adv_busy = adv_state_q != ADV_IDLE;

  // ---------------------------------------------------------------------------
  // WALK
  // ---------------------------------------------------------------------------
  // The next list is picked in the cycle that reads the last entry of the
  // current one, so slots follow each other without a gap. After the head,
  // each read address is the link word of the read before, which the RAM
  // holds through stalls.
  function automatic slot_t first_set(input logic [WheelSlots-1:0] bits);
    first_set = '0;
    for (int distance = WheelSlots - 1; distance >= 0; distance--) begin
      if (bits[distance]) begin
        first_set = slot_t'(distance);
      end
    end
  endfunction

  assign pick_distance = first_set(pending_q);
  assign pick_slot = base_slot + pick_distance;
  assign pick = adv_state_q == ADV_DRAIN && pending_q != '0 &&
      (list_left_q == '0 || (list_left_q == wheel_count_t'(1) && read_issue));

  assign read_issue = adv_state_q == ADV_DRAIN && list_left_q != '0 &&
      (FireCountWidth + 1)'(fire_queue_count) + (FireCountWidth + 1)'(read_q) <
      (FireCountWidth + 1)'(FireDepth);
  assign read_addr = list_first_q ? list_head_q : link_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_left_q <= '0;
      read_q      <= 1'b0;
    end else begin
      read_q <= read_issue;
      if (pick) begin
        list_left_q <= slot_count_q[pick_slot];
      end else if (read_issue) begin
        list_left_q <= list_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      list_head_q <= slot_head_q[pick_slot];
      list_slot_q <= pick_slot;
    end
    if (pick || read_issue) begin
      list_first_q <= pick;
    end
    if (read_issue) begin
      read_slot_q <= list_slot_q;
    end
  end

  // ---------------------------------------------------------------------------
  // POOL RAMS
  // ---------------------------------------------------------------------------
  // Pushes and drains never overlap, so each RAM has one port.
  amp_ram_sp #(
      .Depth(Entries),
      .Width(EntryWidth)
  ) u_payload_ram (
      .clk(clk),
      .en(push_valid || read_issue),
      .we(!read_issue),
      .addr(read_issue ? read_addr : spare_q),
      .wdata(push_entry),
      .rdata(payload_rdata)
  );

  amp_ram_sp #(
      .Depth(Entries),
      .Width(IndexWidth)
  ) u_link_ram (
      .clk(clk),
      .en(push_link || read_issue),
      .we(!read_issue),
      .addr(read_issue ? read_addr : slot_tail_q[push_slot_q]),
      .wdata(push_index_q),
      .rdata(link_rdata)
  );

  // ---------------------------------------------------------------------------
  // FIRE QUEUE
  // ---------------------------------------------------------------------------
  // Reads are issued only with room for them, so the queue is never full when
  // data arrives. An entry carries its slot, and its due bucket is the one
  // bucket of that slot past now_bucket.
  assign fire_queue_in = '{entry: payload_rdata, slot: read_slot_q};

  amp_fifo #(
      .Width($bits(fire_t)),
      .Depth(FireDepth)
  ) u_fire_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_q),
      .in_ready(fire_queue_ready),
      .in_data(fire_queue_in),
      .out_valid(fire_valid),
      .out_ready(fire_ready),
      .out_data(fire_queue_out),
      .count(fire_queue_count)
  );

  assign fire_entry = fire_queue_out.entry;
  assign fire_due_bucket = {
    (fire_queue_out.slot <= now_low) ? now_high_next_q : now_high, fire_queue_out.slot
  };
  assign fire_take = fire_valid && fire_ready;

  // ---------------------------------------------------------------------------
  // FREE LIST
  // ---------------------------------------------------------------------------
  // An entry returns to the free list when its read is issued. One spare entry
  // waits in flops for the next push. When the spare is missing, a returning
  // entry takes its place directly, else the stack RAM or the never-used
  // entries refill it, so the stack port never sees a read and a write at once.
  assign free_valid = read_issue;
  assign spare_open = !spare_valid_q && !stack_read_q;
  assign free_bypass = free_valid && spare_open;
  assign stack_write = free_valid && !spare_open;
  assign stack_read = spare_open && !free_valid && stack_count_q != '0;
  assign fresh_take = spare_open && !free_valid && stack_count_q == '0 &&
      fresh_q != wheel_count_t'(Entries);
  assign stack_addr = stack_write ? entry_index_t'(stack_count_q) :
      entry_index_t'(stack_count_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b1;
      spare_q       <= '0;
      fresh_q       <= wheel_count_t'(1);
      stack_count_q <= '0;
      stack_read_q  <= 1'b0;
    end else begin
      stack_read_q  <= stack_read;
      stack_count_q <= stack_count_q + wheel_count_t'(stack_write) - wheel_count_t'(stack_read);
      if (fresh_take) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (stack_read_q) begin
        spare_valid_q <= 1'b1;
        spare_q       <= stack_rdata;
      end else if (free_bypass) begin
        spare_valid_q <= 1'b1;
        spare_q       <= read_addr;
      end else if (fresh_take) begin
        spare_valid_q <= 1'b1;
        spare_q       <= entry_index_t'(fresh_q);
      end else if (push_valid) begin
        spare_valid_q <= 1'b0;
      end
    end
  end

  amp_ram_sp #(
      .Depth(Entries),
      .Width(IndexWidth)
  ) u_stack_ram (
      .clk(clk),
      .en(stack_write || stack_read),
      .we(stack_write),
      .addr(stack_addr),
      .wdata(read_addr),
      .rdata(stack_rdata)
  );

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  // An entry counts until it is fired, so entries on their way out still count.
  assign count_next = count_q + wheel_count_t'(push_valid) - wheel_count_t'(fire_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      high_water_q <= '0;
    end else begin
      count_q <= count_next;
      if (count_next > high_water_q) begin
        high_water_q <= count_next;
      end
    end
  end

  assign count = count_q;
  assign high_water = high_water_q;
  assign empty = count_q == '0;
  assign full = count_q == wheel_count_t'(Entries);

  logic unused_ok;
  assign unused_ok = &{1'b0, fire_queue_ready};

endmodule
