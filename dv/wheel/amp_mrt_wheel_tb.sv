// Timer wheel testbench: pushes, advances and the fire stream against a queue model.
`timescale 1ns / 1ps

module amp_mrt_wheel_tb;
  import amp_pkg::*;

  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam longint unsigned AdvanceLimit = 2 * WheelEntries + 64;  // ready cycles of an advance
  localparam int unsigned PushSpacing = 4;
  localparam bucket_t BucketCeiling = '1;
  localparam realtime DriveDelay = 0.1;  // ns after the clock edge

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  bucket_shift_t bucket_shift = 5'd10;
  logic          push_valid = 1'b0;
  wheel_entry_t  push_entry = '0;
  bucket_t       push_due_bucket = '0;
  logic          adv_valid = 1'b0;
  bucket_t       adv_bucket = '0;
  logic          adv_done;
  logic          adv_busy;
  logic          fire_valid;
  logic          fire_ready = 1'b0;
  wheel_entry_t  fire_entry;
  bucket_t       fire_due_bucket;
  wheel_count_t  count;
  wheel_count_t  high_water;
  logic          empty;
  logic          full;

  always #1.25 clk = !clk;

  amp_mrt_wheel dut (
      .clk(clk),
      .rst_n(rst_n),
      .bucket_shift(bucket_shift),
      .push_valid(push_valid),
      .push_entry(push_entry),
      .push_due_bucket(push_due_bucket),
      .adv_valid(adv_valid),
      .adv_bucket(adv_bucket),
      .adv_done(adv_done),
      .adv_busy(adv_busy),
      .fire_valid(fire_valid),
      .fire_ready(fire_ready),
      .fire_entry(fire_entry),
      .fire_due_bucket(fire_due_bucket),
      .count(count),
      .high_water(high_water),
      .empty(empty),
      .full(full)
  );

  `include "amp_store_tb_common.svh"

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  // Entries wait per due bucket in push order. An advance moves every entry
  // of the buckets it passes to the expected fire list, oldest bucket first.
  typedef wheel_entry_t entry_queue_t[$];

  typedef struct {
    wheel_entry_t entry;
    bucket_t      due_bucket;
  } fire_t;

  entry_queue_t    waiting                                                      [bucket_t];
  fire_t           expected                                                     [       $];
  bucket_t         model_now;
  bucket_t         model_target;
  int unsigned     model_count;
  int unsigned     model_high_water;
  bit              advancing;
  longint          last_push_cycle;

  // statistics of the advance under way and of the whole run
  longint          advance_start;
  longint          advance_ready_cycles;
  longint          first_fire_cycle;
  longint          last_fire_cycle;
  int unsigned     advance_fires;
  bit              advance_ready;  // fire_ready stayed high through the advance
  longint unsigned total_pushes;
  longint unsigned total_fires;
  longint unsigned total_advances;
  longint unsigned rate_checks;
  longint unsigned most_fires;
  longint unsigned full_cycles;
  int unsigned     resets_in_drain;

  function automatic void model_reset();
    waiting.delete();
    expected.delete();
    model_now = '0;
    model_target = '0;
    model_count = 0;
    model_high_water = 0;
    advancing = 1'b0;
    last_push_cycle = -longint'(PushSpacing);
  endfunction

  function automatic void model_push(bucket_t due, wheel_entry_t entry);
    if (!(due > model_now && due - model_now <= bucket_t'(WheelSlots))) begin
      fail($sformatf("test pushed bucket %0d with now at %0d", due, model_now));
    end
    waiting[due].push_back(entry);
    model_count++;
    if (model_count > model_high_water) model_high_water = model_count;
    last_push_cycle = cycle;
    total_pushes++;
  endfunction

  function automatic void model_advance(bucket_t target);
    bucket_t span;
    model_target = target;
    advancing = 1'b1;
    advance_start = cycle;
    advance_ready_cycles = 0;
    advance_fires = 0;
    advance_ready = 1'b1;
    total_advances++;
    if (target <= model_now) return;
    span = (target - model_now > bucket_t'(WheelSlots)) ? bucket_t'(WheelSlots) : target - model_now;
    for (int unsigned distance = 1; distance <= 32'(span); distance++) begin
      bucket_t bucket = model_now + bucket_t'(distance);
      if (waiting.exists(bucket)) begin
        foreach (waiting[bucket][i]) begin
          expected.push_back('{entry: waiting[bucket][i], due_bucket: bucket});
        end
        waiting.delete(bucket);
      end
    end
  endfunction

  function automatic void model_done();
    if (!advancing) begin
      fail("adv_done without an advance");
      return;
    end
    if (expected.size() != 0) begin
      fail($sformatf("adv_done with %0d fires missing", expected.size()));
      expected.delete();
    end
    if (model_target > model_now) model_now = model_target;
    if (advance_ready && advance_fires > 1) begin
      rate_checks++;
      if (last_fire_cycle - first_fire_cycle + 1 != longint'(advance_fires)) begin
        fail($sformatf(
             "%0d fires with fire_ready high took %0d cycles",
             advance_fires,
             last_fire_cycle - first_fire_cycle + 1
             ));
      end
    end
    if (advance_fires > most_fires) most_fires = advance_fires;
    advancing = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  function automatic void monitor();
    if (32'(count) != model_count) begin
      fail($sformatf("count %0d, expected %0d", count, model_count));
    end
    if (32'(high_water) != model_high_water) begin
      fail($sformatf("high_water %0d, expected %0d", high_water, model_high_water));
    end
    if (empty != (model_count == 0) || full != (model_count == WheelEntries)) begin
      fail($sformatf("empty %0b full %0b with %0d entries", empty, full, model_count));
    end
    if (full) full_cycles++;
    if (adv_busy != (advancing && !adv_done)) begin
      fail($sformatf("adv_busy %0b with an advance %0s", adv_busy, advancing ? "open" : "closed"));
    end
    if (advancing && fire_ready) advance_ready_cycles++;
    if (advancing && advance_ready_cycles > longint'(AdvanceLimit)) begin
      fail($sformatf("advance open for %0d cycles", cycle - advance_start));
      advancing = 1'b0;
    end

    // fire stream
    if (advancing && !fire_ready) advance_ready = 1'b0;
    if (fire_valid && expected.size() == 0) begin
      fail($sformatf("unexpected fire due at %0d", fire_due_bucket));
    end else if (fire_valid && fire_ready) begin
      fire_t front = expected.pop_front();
      if (fire_entry !== front.entry || fire_due_bucket !== front.due_bucket) begin
        fail($sformatf(
             "fire %h due at %0d, expected %h due at %0d",
             fire_entry,
             fire_due_bucket,
             front.entry,
             front.due_bucket
             ));
      end
      if (advance_fires == 0) first_fire_cycle = cycle;
      last_fire_cycle = cycle;
      advance_fires++;
      total_fires++;
      model_count--;
    end

    if (adv_done) model_done();
    if (adv_valid) begin
      if (advancing) fail("test started an advance while one was open");
      model_advance(adv_bucket);
    end
    if (push_valid) model_push(push_due_bucket, push_entry);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!in_reset) monitor();
    monitor_count++;
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  int unsigned ready_percent = 100;

  function automatic wheel_entry_t random_entry();
    wheel_entry_t entry;
    for (int unsigned low = 0; low < $bits(wheel_entry_t); low += 32) begin
      logic [31:0] word = $urandom;
      for (int unsigned b = 0; b < 32 && low + b < $bits(wheel_entry_t); b++) begin
        entry[low+b] = word[b];
      end
    end
    return entry;
  endfunction

  // Inputs change a little after the clock edge, so that a request set twice
  // in one step settles before the next edge samples it.
  task automatic settle();
    step();
    #(DriveDelay);
  endtask

  // One cycle: requests drop after their cycle, fire_ready is drawn again.
  task automatic next_cycle();
    settle();
    push_valid = 1'b0;
    adv_valid  = 1'b0;
    fire_ready = chance(ready_percent);
  endtask

  function automatic bit push_allowed();
    return !advancing && model_count < WheelEntries &&
        cycle + 1 - last_push_cycle >= longint'(PushSpacing) && model_now <= BucketCeiling - 16;
  endfunction

  // due is a distance past now, 1 to 16
  // A push that the wheel could never take is left out.
  task automatic push(int unsigned distance);
    if (model_count >= WheelEntries || model_now > BucketCeiling - 16) return;
    while (!push_allowed()) next_cycle();
    push_valid      = 1'b1;
    push_due_bucket = model_now + bucket_t'(distance);
    push_entry      = random_entry();
    next_cycle();
  endtask

  task automatic start_advance(bucket_t target);
    while (advancing) next_cycle();
    adv_valid  = 1'b1;
    adv_bucket = target;
    next_cycle();
  endtask

  task automatic advance_to(bucket_t target);
    start_advance(target);
    while (advancing) next_cycle();
  endtask

  function automatic bucket_t jump_target(bucket_t jump);
    return (BucketCeiling - model_now < jump) ? BucketCeiling : model_now + jump;
  endfunction

  task automatic advance_by(bucket_t jump);
    advance_to(jump_target(jump));
  endtask

  task automatic push_random(int unsigned pushes);
    repeat (pushes) push(chance(10) ? WheelSlots : 1 + random_below(WheelSlots));
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Pushes and advances in random order, jumps of 1 to 20 buckets with a few
  // backward, standing and long ones.
  task automatic test_random(int unsigned operations);
    $display("random: pushes and advances");
    for (int unsigned i = 0; i < operations; i++) begin
      int unsigned pick = random_below(100);
      if (i % 200 == 0) ready_percent = (i % 600 == 0) ? 100 : 20 + random_below(81);
      if (pick < 55) begin
        push_random(1);
      end else if (pick < 90) begin
        advance_by(1 + random_below(20));
      end else if (pick < 94) begin
        advance_to(model_now < 2 ? model_now : model_now - bucket_t'(random_below(3)));
      end else if (pick < 97) begin
        advance_by(bucket_t'(WheelSlots) + random_below(1000));
      end else begin
        repeat (random_below(8)) next_cycle();
      end
    end
    advance_by(WheelSlots);
  endtask

  // An entry due 16 buckets ahead shares the slot of the current bucket.
  task automatic test_alias();
    $display("alias: entries due 16 buckets ahead");
    ready_percent = 100;
    for (int unsigned round = 0; round < 2 * WheelSlots; round++) begin
      push(WheelSlots);
      push(1);
      push(WheelSlots - 1);
      push(WheelSlots);
      advance_by(WheelSlots - 1);  // the alias entries stay
      if (model_count != 2) fail($sformatf("%0d entries left, expected 2", model_count));
      push(WheelSlots);
      push(1);
      advance_by(1 + random_below(2));
      advance_by(WheelSlots);
    end
    // the alias slot drained by a jump of exactly 16
    repeat (4) begin
      push(WheelSlots);
      push(1 + random_below(WheelSlots));
      advance_by(WheelSlots);
    end
  endtask

  // Every slot due in one jump, and runs of due slots with empty ones between,
  // from every start slot.
  task automatic test_multi();
    $display("multi: several slots due in one jump");
    for (int unsigned start = 0; start < 2 * WheelSlots; start++) begin
      ready_percent = (start % 2 == 0) ? 100 : 60;
      advance_by(1);
      for (int unsigned distance = 1; distance <= WheelSlots; distance++) begin
        if (chance(60) && model_count + 2 <= WheelEntries) begin
          push(distance);
          if (chance(50)) push(distance);
        end
      end
      advance_by(2 + random_below(WheelSlots + 4));
      advance_by(WheelSlots);
    end
  endtask

  // Fill the pool, drain it, then refill from the free list and drain in parts.
  task automatic test_full();
    $display("full: fill to %0d entries and drain", WheelEntries);
    ready_percent = 100;
    advance_by(1);
    while (model_count < WheelEntries) push_random(1);
    repeat (PushSpacing) next_cycle();
    if (!full) fail("full low with every entry in use");
    advance_by(WheelSlots);
    if (!empty) fail("empty low after the drain");

    ready_percent = 70;
    while (model_count < WheelEntries) push_random(1);
    repeat (PushSpacing) next_cycle();
    for (int unsigned step_size = 1; step_size <= 3; step_size++) begin
      repeat (4) advance_by(step_size);
      while (model_count < WheelEntries) push_random(1);
    end
    advance_by(WheelSlots);
  endtask

  // Bucket values near the top of the 64-bit range.
  task automatic test_large();
    bucket_t backward_steps[6] = '{1, 15, 16, 17, 64'h1_0000_0000, 64'h7FFF_0000_0000_0000};
    $display("large: bucket values near 2^63 and 2^64");
    ready_percent = 80;
    advance_to(64'h7FFF_FFFF_FFFF_FFF3);
    test_random(300);
    // backward targets, within the slot bits and across them
    push_random(4);
    foreach (backward_steps[i]) advance_to(model_now - backward_steps[i]);
    advance_to('0);
    advance_to(BucketCeiling - 64'd200 - bucket_t'(random_below(16)));
    test_random(400);
    advance_to(BucketCeiling - 64'd16);
    push_random(8);
    advance_to(BucketCeiling);
  endtask

  // Sparse fire_ready, and long stretches with it low.
  task automatic test_backpressure();
    $display("backpressure: fire_ready mostly low");
    for (int unsigned round = 0; round < 20; round++) begin
      ready_percent = 100;
      push_random(WheelEntries < 40 ? WheelEntries : 40);
      ready_percent = (round % 2 == 0) ? 5 : 30;
      advance_by(WheelSlots / 2 + random_below(WheelSlots));
      push_random(1);
      ready_percent = 0;
      start_advance(jump_target(WheelSlots));
      repeat (20 + random_below(200)) next_cycle();
      ready_percent = 100;
      while (advancing) next_cycle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // The first cycle after reset takes a push.
  task automatic apply_reset();
    in_reset = 1'b1;
    rst_n = 1'b0;
    push_valid = 1'b0;
    adv_valid = 1'b0;
    repeat (3) settle();
    model_reset();
    rst_n           = 1'b1;
    push_valid      = 1'b1;
    push_due_bucket = bucket_t'(1 + random_below(WheelSlots));
    push_entry      = random_entry();
    in_reset        = 1'b0;
    next_cycle();
    if (model_count != 1) fail("push in the first cycle after reset not taken");
  endtask

  // Reset while an advance drains a long list under backpressure.
  task automatic test_reset();
    $display("reset: in the middle of a drain");
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned wait_cycles = 1 + random_below(40);
      ready_percent = 100;
      push_random(WheelEntries < 24 ? WheelEntries - 1 : 24);
      ready_percent = 30;
      while (advancing) next_cycle();
      adv_valid  = 1'b1;
      adv_bucket = jump_target(WheelSlots);
      next_cycle();
      while (advancing && advance_fires == 0) next_cycle();
      repeat (wait_cycles) begin
        if (advancing) next_cycle();
      end
      if (advancing && expected.size() != 0) resets_in_drain++;
      apply_reset();
      ready_percent = 100;
      test_random(60);
    end
    if (resets_in_drain == 0) fail("no reset came in the middle of a drain");
  endtask

  // Push and advance in the cycle of adv_done, driven at the falling edge.
  task automatic test_back_to_back();
    $display("back to back: requests in the cycle of adv_done");
    ready_percent = 100;
    repeat (16) begin
      push_random(3);
      while (advancing) next_cycle();
      adv_valid  = 1'b1;
      adv_bucket = jump_target(1 + random_below(WheelSlots));
      next_cycle();
      do @(negedge clk); while (!adv_done);
      if (chance(50) && model_count < WheelEntries) begin
        push_valid      = 1'b1;
        push_due_bucket = model_target + bucket_t'(1 + random_below(WheelSlots));
        push_entry      = random_entry();
      end else begin
        adv_valid  = 1'b1;
        adv_bucket = jump_target(WheelSlots);
      end
      @(negedge clk);
      push_valid = 1'b0;
      adv_valid  = 1'b0;
      step();
      while (advancing) next_cycle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    model_reset();
    apply_reset();

    if (test_name == "all" || test_name == "random") test_random(4000);
    if (test_name == "all" || test_name == "alias") test_alias();
    if (test_name == "all" || test_name == "multi") test_multi();
    if (test_name == "all" || test_name == "full") test_full();
    if (test_name == "all" || test_name == "backpressure") test_backpressure();
    if (test_name == "all" || test_name == "back_to_back") test_back_to_back();
    if (test_name == "all" || test_name == "reset") test_reset();
    if (test_name == "all" || test_name == "large") test_large();

    advance_by(WheelSlots);
    repeat (8) next_cycle();
    if (model_count != 0 || count != '0) fail("entries left at the end");
    $display("%0d pushes, %0d fires in %0d advances, longest %0d, %0d rate checks, %0d full cycles",
             total_pushes, total_fires, total_advances, most_fires, rate_checks, full_cycles);
    finish_test();
  end

endmodule
