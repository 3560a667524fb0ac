// Testbench of the order directory against an associative-array model of its placement rules.
`timescale 1ns / 1ps
module amp_order_directory_tb;
  import amp_pkg::*;

  localparam realtime ClockPeriod = 2.5ns;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned PairWidth = 2 * DirSetWidth;

  typedef logic [PairWidth-1:0] set_pair_t;  // {set0, set1}

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic                     sweep_done;
  logic                     req_valid;
  dir_req_t                 req;
  logic                     resp_valid;
  dir_resp_t                resp;
  logic                     hold;
  logic                     relocated;
  logic      [NumLanes-1:0] cam_used;

  amp_order_directory dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .req_valid(req_valid),
      .req(req),
      .resp_valid(resp_valid),
      .resp(resp),
      .hold(hold),
      .relocated(relocated),
      .cam_used(cam_used)
  );

  `include "amp_front_check.svh"

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  handle_t model_handle[dir_key_t];
  dir_loc_t model_loc[dir_key_t];
  bit [DirWays-1:0] model_ways[DirBanks][DirSetsPerBank];
  dir_key_t model_resident[int];  // key in each used way
  bit model_cam_valid[NumLanes];
  bit model_reserved[NumLanes];
  bit prior_valid;  // sets of the last lookup
  dir_set_t prior_set[DirBanks];
  int unsigned cam_peak;
  int unsigned probes;
  int unsigned moves;

  function automatic void model_reset();
    model_handle.delete();
    model_loc.delete();
    model_resident.delete();
    for (int bank = 0; bank < DirBanks; bank++)
    for (int set = 0; set < DirSetsPerBank; set++) model_ways[bank][set] = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      model_cam_valid[lane] = 1'b0;
      model_reserved[lane]  = 1'b0;
    end
    prior_valid = 1'b0;
  endfunction

  function automatic int way_index(input dir_loc_t loc);
    return (int'(loc.bank) * DirSetsPerBank + int'(loc.set)) * DirWays + int'(loc.way);
  endfunction

  function automatic void model_place(input dir_key_t key, input dir_loc_t loc);
    model_loc[key] = loc;
    if (loc.cam) begin
      model_cam_valid[loc.set] = 1'b1;
    end else begin
      model_ways[loc.bank][loc.set][loc.way] = 1'b1;
      model_resident[way_index(loc)] = key;
    end
  endfunction

  function automatic void model_unplace(input dir_loc_t loc);
    if (loc.cam) begin
      model_cam_valid[loc.set] = 1'b0;
    end else begin
      model_ways[loc.bank][loc.set][loc.way] = 1'b0;
      model_resident.delete(way_index(loc));
    end
  endfunction

  // Bank hashes of the specification, MSB-first CRC over {3'b0, key}. The CRC is kept out of line
  // with a bit count read at run time, because a copy unrolled at every call made the coverage
  // build take many minutes.
  int unsigned hash_word_bits;

  initial begin
    if (!$value$plusargs("hash_word_bits=%d", hash_word_bits)) hash_word_bits = 80;
  end

  function automatic dir_set_t crc_hash(input dir_key_t key, input logic [31:0] poly,
                                        input int unsigned word_bits);
    logic [31:0] crc = '0;
    logic [79:0] word = {3'b000, key};
    /* verilator no_inline_task */
    for (int i = int'(word_bits) - 1; i >= 0; i--) begin
      crc = (crc << 1) ^ (poly & {32{crc[31] ^ word[i]}});
    end
    return crc[DirSetWidth-1:0];
  endfunction

  function automatic dir_set_t hash0(input dir_key_t key);
    return crc_hash(key, DirHashPoly0, hash_word_bits);
  endfunction

  function automatic dir_set_t hash1(input dir_key_t key);
    return crc_hash(key, DirHashPoly1, hash_word_bits);
  endfunction

  function automatic dir_set_t bank_hash(input dir_key_t key, input int bank);
    return bank == 0 ? hash0(key) : hash1(key);
  endfunction

  function automatic int unsigned key_lane(input dir_key_t key);
    return int'(key[DirKeyWidth-1-:3]);
  endfunction

  function automatic int unsigned count_ways(input bit [DirWays-1:0] ways);
    return $countones(ways);
  endfunction

  // Move the first resident of the two full sets whose set in the other bank
  // has a free way, skipping the sets of the lookup before this one.
  function automatic bit model_move(input dir_set_t sets[DirBanks], output dir_loc_t freed);
    for (int bank = 0; bank < DirBanks; bank++) begin
      for (int way = 0; way < DirWays; way++) begin
        dir_loc_t from = '{cam: 1'b0, bank: 1'(bank), way: DirWayWidth'(way), set: sets[bank]};
        dir_key_t resident = model_resident[way_index(from)];
        int other = 1 - bank;
        dir_set_t target = bank_hash(resident, other);
        bit [DirWays-1:0] used = model_ways[other][target];
        if (used != '1 && !(prior_valid && target == prior_set[other])) begin
          int free_way = 0;
          while (used[free_way]) free_way++;
          model_unplace(from);
          model_place(resident,
                      '{cam: 1'b0, bank: 1'(other), way: DirWayWidth'(free_way), set: target});
          freed = from;
          return 1'b1;
        end
      end
    end
    freed = '0;
    return 1'b0;
  endfunction

  // expected response of a lookup, with the moves and reservations it makes
  function automatic dir_resp_t model_lookup(input dir_key_t key, input bit for_add,
                                             output bit probe, output bit moved);
    dir_resp_t expected;
    dir_set_t sets[DirBanks];
    int unsigned count0;
    int unsigned count1;
    int unsigned lane = key_lane(key);
    sets[0] = hash0(key);
    sets[1] = hash1(key);
    count0 = count_ways(model_ways[0][sets[0]]);
    count1 = count_ways(model_ways[1][sets[1]]);
    expected = '0;
    probe = 1'b0;
    moved = 1'b0;
    if (model_handle.exists(key)) begin
      expected.hit = 1'b1;
      expected.handle = model_handle[key];
      expected.hit_loc = model_loc[key];
    end
    if (count0 == DirWays && count1 == DirWays && for_add && !expected.hit) begin
      dir_loc_t freed;
      probe = 1'b1;
      probes++;
      moved = model_move(sets, freed);
      if (moved) begin
        moves++;
        expected.insert_loc = freed;
      end else begin
        expected.insert_loc = '{cam: 1'b1, bank: 1'b0, way: '0, set: dir_set_t'(lane)};
        if (model_cam_valid[lane] || model_reserved[lane]) expected.full = 1'b1;
        else model_reserved[lane] = 1'b1;
      end
    end else if (count0 == DirWays && count1 == DirWays) begin
      expected.insert_loc = '{cam: 1'b1, bank: 1'b0, way: '0, set: dir_set_t'(lane)};
      expected.full = !expected.hit && (model_cam_valid[lane] || model_reserved[lane]);
    end else begin
      int bank = (count1 < count0) ? 1 : 0;
      bit [DirWays-1:0] ways = model_ways[bank][sets[bank]];
      int way = 0;
      while (ways[way]) way++;
      expected.insert_loc = '{
          cam: 1'b0,
          bank: 1'(bank),
          way: DirWayWidth'(way),
          set: sets[bank]
      };
    end
    prior_valid = 1'b1;
    prior_set   = sets;
    return expected;
  endfunction

  function automatic void model_insert(input dir_key_t key, input handle_t handle,
                                       input dir_loc_t loc);
    model_handle[key] = handle;
    model_place(key, loc);
    model_reserved[key_lane(key)] = 1'b0;
  endfunction

  function automatic void model_delete(input dir_key_t key);
    model_unplace(model_loc[key]);
    model_handle.delete(key);
    model_loc.delete(key);
  endfunction

  // ---------------------------------------------------------------------------
  // REQUEST DRIVER AND RESPONSE CHECK
  // ---------------------------------------------------------------------------
  typedef struct {
    dir_resp_t expected;
    dir_key_t  key;
    bit        for_add;
    bit        probe;
    bit        moved;
  } pending_t;

  pending_t pending[$];
  dir_resp_t last_resp;
  int unsigned lookups_checked;
  longint unsigned hold_cycles;

  // Responses are checked at the latency the model gives by this block, and a
  // hold is expected exactly while the oldest lookup probes.
  longint unsigned lookup_cycles[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req.op == DIR_LOOKUP) lookup_cycles.push_back(cycle);
      if (hold) hold_cycles++;
      if (req_valid && hold) fail("request driven during a hold");
      if (relocated && !resp_valid) fail("relocation pulse without a response");
      if (resp_valid) begin
        pending_t item;
        longint unsigned issued;
        if (pending.size() == 0 || lookup_cycles.size() == 0) begin
          fail("response without a lookup");
        end else begin
          longint unsigned latency;
          item    = pending.pop_front();
          issued  = lookup_cycles.pop_front();
          latency = DirLookupLatency + (item.probe ? DirHoldCycles : 0);
          if (cycle - issued != latency) begin
            fail(
                $sformatf(
                "key %h: response after %0d cycles, expected %0d", item.key, cycle - issued, latency
                ));
          end
          if (relocated !== item.moved) begin
            fail($sformatf(
                 "key %h: relocation pulse %b, expected %b", item.key, relocated, item.moved));
          end
          check_resp(item, resp);
          last_resp = resp;
          lookups_checked++;
        end
      end
    end
  end

  function automatic void check_resp(input pending_t item, input dir_resp_t got);
    dir_resp_t expected = item.expected;
    dir_resp_t masked = got;
    if (!expected.hit) begin
      masked.handle  = '0;
      masked.hit_loc = '0;
    end
    // the insert place matters only to an add that missed
    if (expected.hit || !item.for_add) begin
      masked.full = expected.full;
      masked.insert_loc = expected.insert_loc;
    end
    if (masked !== expected) begin
      fail($sformatf("key %h: got %p, expected %p", item.key, got, expected));
    end
  endfunction

  // Requests change by blocking assignment at the falling edge and are sampled at the rising
  // edge. The drivers use no nonblocking assignments, because a task that makes two of them to one
  // signal in one time step loses the later one in Verilator 5.052.
  task automatic idle_cycle();
    req_valid = 1'b0;
    req = dir_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    @(negedge clk);
  endtask

  // One request in the next free cycle. No request goes out during a hold, and
  // no lookup in the two cycles after a lookup for an add. A delete carries the
  // handle of its key and whatever location the caller gives.
  longint unsigned add_lookup_cycle;
  bit              add_lookup_seen;

  task automatic issue(input dir_op_e op, input dir_key_t key, input bit for_add = 1'b0,
                       input dir_loc_t loc = '0, input handle_t handle = '0);
    pending_t item;
    while (hold || (op == DIR_LOOKUP && add_lookup_seen && cycle - add_lookup_cycle < 3)) begin
      idle_cycle();
    end
    req_valid = 1'b1;
    req.op = op;
    req.for_add = for_add;
    req.key = key;
    req.set0 = hash0(key);
    req.set1 = hash1(key);
    req.loc = loc;
    req.handle = (op == DIR_DELETE) ? model_handle[key] : handle;
    case (op)
      DIR_LOOKUP: begin
        item.key = key;
        item.for_add = for_add;
        item.expected = model_lookup(key, for_add, item.probe, item.moved);
        pending.push_back(item);
        if (for_add) begin
          add_lookup_seen  = 1'b1;
          add_lookup_cycle = cycle;
        end
      end
      DIR_INSERT: model_insert(key, handle, loc);
      DIR_DELETE: model_delete(key);
      DIR_RELEASE: model_reserved[key_lane(key)] = 1'b0;
      default: ;
    endcase
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic wait_responses();
    req_valid = 1'b0;
    while (pending.size() != 0) @(negedge clk);
  endtask

  // an add as the match core does it: lookup, then insert at the chosen place or release
  task automatic add_key(input dir_key_t key, input handle_t handle, output bit full,
                         output dir_loc_t loc);
    issue(DIR_LOOKUP, key, 1'b1);
    wait_responses();
    full = last_resp.full;
    loc  = last_resp.insert_loc;
    if (last_resp.hit || last_resp.full) begin
      issue(DIR_RELEASE, key);
    end else begin
      issue(DIR_INSERT, key, 1'b0, last_resp.insert_loc, handle);
    end
  endtask

  task automatic remove_key(input dir_key_t key);
    issue(DIR_LOOKUP, key);
    wait_responses();
    if (last_resp.hit) issue(DIR_DELETE, key, 1'b0, last_resp.hit_loc);
  endtask

  function automatic dir_key_t random_key(input int lane = -1);
    int unsigned chosen = (lane < 0) ? $urandom_range(NumLanes - 1) : lane;
    return dir_key(3'(chosen), session_t'($urandom()), {$urandom(), $urandom()});
  endfunction

  function automatic int unsigned cam_count();
    int unsigned count = 0;
    for (int lane = 0; lane < NumLanes; lane++) count += model_cam_valid[lane];
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // COLLIDING KEYS
  // ---------------------------------------------------------------------------
  // The hashes are linear in the key, so client order IDs that differ by a
  // vector of the joint null space share both sets.
  set_pair_t        pivot_vector[PairWidth];
  logic      [63:0] pivot_mask  [PairWidth];
  bit               pivot_used  [PairWidth];
  logic      [63:0] null_masks  [        $];

  function automatic set_pair_t pair_of(input dir_key_t key);
    return {hash0(key), hash1(key)};
  endfunction

  // The loop bound is read at run time so that the coverage build does not unroll the
  // elimination at each call, which made that build take many minutes.
  function automatic void build_null_space();
    int unsigned coid_bits;
    if (!$value$plusargs("coid_bits=%d", coid_bits)) coid_bits = CoidWidth;
    null_masks.delete();
    for (int b = 0; b < PairWidth; b++) pivot_used[b] = 1'b0;
    for (int i = 0; i < coid_bits; i++) begin
      set_pair_t vector = pair_of(dir_key_t'(1) << i);
      logic [63:0] mask = 64'd1 << i;
      for (int b = PairWidth - 1; b >= 0; b--) begin
        if (vector[b]) begin
          if (pivot_used[b]) begin
            vector = vector ^ pivot_vector[b];
            mask   = mask ^ pivot_mask[b];
          end else begin
            pivot_used[b]   = 1'b1;
            pivot_vector[b] = vector;
            pivot_mask[b]   = mask;
            break;
          end
        end
      end
      if (vector == '0) null_masks.push_back(mask);
    end
  endfunction

  // client order ID bits whose hash pair is target
  function automatic logic [63:0] solve_pair(input set_pair_t target);
    logic [63:0] mask = '0;
    set_pair_t vector = target;
    for (int b = PairWidth - 1; b >= 0; b--) begin
      if (vector[b]) begin
        if (!pivot_used[b]) $fatal(1, "hash pair not reachable through the client order ID");
        vector = vector ^ pivot_vector[b];
        mask   = mask ^ pivot_mask[b];
      end
    end
    return mask;
  endfunction

  // a key of lane with a random session whose sets are set0 and set1
  function automatic dir_key_t key_for_pair(input dir_set_t set0, input dir_set_t set1,
                                            input int lane);
    dir_key_t base = dir_key(3'(lane), session_t'($urandom()), 64'd0);
    logic [63:0] coid = solve_pair({set0, set1} ^ pair_of(base));
    dir_key_t key;
    for (int j = 0; j < null_masks.size(); j++) if ($urandom_range(1)) coid ^= null_masks[j];
    key = dir_key(3'(lane), base[CoidWidth+:SessionWidth], coid);
    if (pair_of(key) != {set0, set1}) $fatal(1, "built key misses its sets");
    return key;
  endfunction

  function automatic void pair_keys(input dir_set_t set0, input dir_set_t set1, input int lane,
                                    input int count, ref dir_key_t keys[$]);
    keys.delete();
    for (int i = 0; i < count; i++) keys.push_back(key_for_pair(set0, set1, lane));
  endfunction

  // count keys of lane sharing both sets with anchor
  function automatic void colliding_keys(input dir_key_t anchor, input int lane, input int count,
                                         ref dir_key_t keys[$]);
    pair_keys(hash0(anchor), hash1(anchor), lane, count, keys);
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    pending.delete();
    lookup_cycles.delete();
    model_reset();
    probes = 0;
    moves = 0;
    hold_cycles = 0;
    add_lookup_seen = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    while (!sweep_done) @(negedge clk);
  endtask

  task automatic test_random();
    dir_key_t live_keys[$];
    handle_t next_handle = 0;
    for (int step = 0; step < 20000; step++) begin
      int unsigned pick = $urandom_range(99);
      if (pick < 45 || live_keys.size() < 10) begin
        dir_key_t key = random_key();
        bit full;
        dir_loc_t loc;
        add_key(key, next_handle, full, loc);
        if (!full && !model_handle.exists(key)) fail("add did not land");
        live_keys.push_back(key);
        next_handle++;
      end else if (pick < 75) begin
        int index = $urandom_range(live_keys.size() - 1);
        remove_key(live_keys[index]);
        live_keys.delete(index);
      end else if (pick < 85) begin
        bit full;
        dir_loc_t loc;
        add_key(live_keys[$urandom_range(live_keys.size()-1)], next_handle, full, loc);
      end else if (pick < 95) begin
        issue(DIR_LOOKUP, live_keys[$urandom_range(live_keys.size()-1)]);
      end else begin
        issue(DIR_LOOKUP, random_key());
      end
      if ($urandom_range(3) == 0) idle_cycle();
    end
    wait_responses();
  endtask

  // both sets full, then the lane's overflow entry, then full
  task automatic test_collide();
    dir_key_t anchor = random_key(1);
    dir_key_t lane1_keys[$];
    dir_key_t lane2_keys[$];
    dir_key_t lane3_keys[$];
    dir_key_t other_keys[$];
    bit full;
    dir_loc_t loc;
    build_null_space();
    $display("joint null space of the client order ID: %0d vectors", null_masks.size());
    colliding_keys(anchor, 1, 12, lane1_keys);
    colliding_keys(anchor, 2, 3, lane2_keys);

    for (int i = 0; i < 2 * DirWays; i++) begin
      add_key(lane1_keys[i], handle_t'(100 + i), full, loc);
      if (full || loc.cam) fail($sformatf("key %0d of the set pair did not get a way", i));
      if (loc.bank != 1'(i % 2) || loc.way != DirWayWidth'(i / 2)) begin
        fail($sformatf("key %0d placed in bank %0d way %0d", i, loc.bank, loc.way));
      end
    end
    add_key(lane1_keys[8], 108, full, loc);
    if (full || !loc.cam || loc.set != dir_set_t'(1))
      fail("ninth key did not take the lane 1 overflow entry");
    add_key(lane1_keys[9], 109, full, loc);
    if (!full) fail("tenth key of lane 1 was not refused");
    add_key(lane2_keys[0], 200, full, loc);
    if (full || !loc.cam || loc.set != dir_set_t'(2))
      fail("lane 2 did not get its own overflow entry");
    add_key(lane2_keys[1], 201, full, loc);
    if (!full) fail("second overflow key of lane 2 was not refused");
    if (cam_used !== NumLanes'(6)) fail($sformatf("cam_used %b", cam_used));

    // every colliding key is found where it was put
    for (int i = 0; i < 9; i++) issue(DIR_LOOKUP, lane1_keys[i]);
    issue(DIR_LOOKUP, lane2_keys[0]);
    issue(DIR_LOOKUP, lane1_keys[9]);
    wait_responses();

    // a freed way is taken again before the overflow entry
    remove_key(lane1_keys[3]);
    add_key(lane1_keys[9], 109, full, loc);
    if (full || loc.cam || loc.bank != 1'b1 || loc.way != 1) fail("freed way not reused");
    remove_key(lane1_keys[8]);
    add_key(lane1_keys[10], 110, full, loc);
    if (full || !loc.cam) fail("freed overflow entry not reused");

    // reservation: two adds of lane 3 into two full set pairs, back to back
    begin
      dir_key_t second_anchor = random_key(4);
      dir_key_t second_keys[$];
      colliding_keys(anchor, 3, 2, lane3_keys);
      colliding_keys(second_anchor, 4, 8, second_keys);
      for (int i = 0; i < 8; i++) add_key(second_keys[i], handle_t'(300 + i), full, loc);
      colliding_keys(second_anchor, 3, 2, other_keys);
      issue(DIR_LOOKUP, lane3_keys[0], 1'b1);
      issue(DIR_LOOKUP, other_keys[0], 1'b1);
      wait_responses();
      if (!last_resp.full) fail("second add of lane 3 was given the reserved entry");
      issue(DIR_INSERT, lane3_keys[0], 1'b0,
            '{cam: 1'b1, bank: 1'b0, way: '0, set: dir_set_t'(3)}, 400);
      issue(DIR_LOOKUP, other_keys[0], 1'b1);
      wait_responses();
      if (!last_resp.full) fail("lane 3 got a second overflow entry");
      issue(DIR_LOOKUP, lane3_keys[0]);
      remove_key(lane3_keys[0]);
      issue(DIR_LOOKUP, other_keys[1], 1'b1);
      wait_responses();
      if (last_resp.full || !last_resp.insert_loc.cam) fail("reserved entry not given");
      issue(DIR_RELEASE, other_keys[1]);
      add_key(other_keys[0], 401, full, loc);
      if (full || !loc.cam) fail("released entry not given");
    end
    wait_responses();
  endtask

  // 32,768 random orders at full size and no full response
  task automatic test_capacity();
    dir_key_t keys[$];
    int unsigned full_count = 0;
    for (int i = 0; i < NumOrders; i++) begin
      dir_key_t key = random_key();
      bit full;
      dir_loc_t loc;
      add_key(key, handle_t'(i), full, loc);
      if (full) full_count++;
      if (cam_count() > cam_peak) cam_peak = cam_count();
      keys.push_back(key);
    end
    $display("capacity: %0d orders, %0d refused, overflow entries at most %0d", NumOrders,
             full_count, cam_peak);
    if (full_count != 0)
      fail($sformatf("%0d adds refused below %0d orders", full_count, NumOrders));
    for (int i = 0; i < keys.size(); i += 7) issue(DIR_LOOKUP, keys[i]);
    wait_responses();
  endtask

  // a delete by location in a full set leaves the other ways alone
  task automatic test_delete_way();
    build_null_space();
    for (int round = 0; round < 8; round++) begin
      dir_key_t keys[$];
      bit full;
      dir_loc_t locs[$];
      colliding_keys(random_key(round % NumLanes), round % NumLanes, 8, keys);
      for (int i = 0; i < 8; i++) begin
        dir_loc_t loc;
        add_key(keys[i], handle_t'(16 * round + i), full, loc);
        if (full || loc.cam) fail("set pair did not fill");
        locs.push_back(loc);
      end
      issue(DIR_DELETE, keys[round], 1'b0, locs[round]);
      for (int i = 0; i < 8; i++) issue(DIR_LOOKUP, keys[i]);
      wait_responses();
      for (int i = 0; i < 8; i++) if (i != round) remove_key(keys[i]);
    end
  endtask

  // writes seen by a lookup in the very next cycle
  task automatic test_forward();
    for (int i = 0; i < 2000; i++) begin
      dir_key_t key = random_key();
      dir_key_t neighbour;
      bit full;
      dir_loc_t loc;
      issue(DIR_LOOKUP, key, 1'b1);
      wait_responses();
      loc = last_resp.insert_loc;
      issue(DIR_INSERT, key, 1'b0, loc, handle_t'(i));
      issue(DIR_LOOKUP, key);
      issue(DIR_LOOKUP, key, 1'b1);
      wait_responses();
      if (!last_resp.hit) fail("insert not seen by the next lookup");
      if ($urandom_range(1)) begin
        issue(DIR_DELETE, key, 1'b0, loc);
        issue(DIR_LOOKUP, key, 1'b1);
        wait_responses();
        if (last_resp.hit) fail("delete not seen by the next lookup");
        issue(DIR_RELEASE, key);
      end
    end
    // lookups every cycle over a mixed population
    begin
      dir_key_t keys[$];
      for (int i = 0; i < 200; i++) keys.push_back(random_key());
      for (int i = 0; i < 3000; i++) begin
        dir_key_t key = keys[$urandom_range(keys.size()-1)];
        if (model_handle.exists(key) && $urandom_range(3) == 0) begin
          issue(DIR_DELETE, key, 1'b0, model_loc[key]);
        end else if (!model_handle.exists(key) && $urandom_range(1) == 0) begin
          bit full;
          dir_loc_t loc;
          add_key(key, handle_t'(2000 + i), full, loc);
        end else begin
          issue(DIR_LOOKUP, key);
        end
      end
      wait_responses();
    end
  endtask

  // reset with traffic in flight, then a lookup in the first cycle after the sweep
  task automatic test_reset();
    fork
      test_random();
      begin
        repeat (5000 + $urandom_range(5000)) @(negedge clk);
      end
    join_any
    disable fork;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    #(ClockPeriod);
    if (sweep_done !== 1'b0 || resp_valid !== 1'b0) fail("outputs not cleared by reset");
    reset_all();
    issue(DIR_LOOKUP, random_key(), 1'b1);
    wait_responses();
    if (cam_used !== '0) fail("overflow entries survived reset");
    test_random();
  endtask

  // ---------------------------------------------------------------------------
  // RELOCATION
  // ---------------------------------------------------------------------------
  function automatic void expect_loc(input string label, input dir_loc_t got,
                                     input dir_loc_t expected);
    if (got !== expected) fail($sformatf("%s: place %p, expected %p", label, got, expected));
  endfunction

  function automatic dir_loc_t way_loc(input int bank, input dir_set_t set, input int way);
    return '{cam: 1'b0, bank: 1'(bank), way: DirWayWidth'(way), set: set};
  endfunction

  task automatic add_all(ref dir_key_t keys[$], input int first_handle);
    for (int i = 0; i < keys.size(); i++) begin
      bit full;
      dir_loc_t loc;
      add_key(keys[i], handle_t'(first_handle + i), full, loc);
      if (full || loc.cam) fail($sformatf("setup key %h did not get a way", keys[i]));
    end
  endtask

  // key of keys that sits in bank at way
  function automatic dir_key_t resident_of(ref dir_key_t keys[$], input int bank, input int way);
    foreach (keys[i]) begin
      if (model_handle.exists(
              keys[i]
          ) && !model_loc[keys[i]].cam && model_loc[keys[i]].bank == 1'(bank) &&
              model_loc[keys[i]].way == DirWayWidth'(way))
        return keys[i];
    end
    $fatal(1, "no resident in bank %0d way %0d", bank, way);
  endfunction

  // Set a (bank 0) holds keys whose bank 1 set is x, set b (bank 1) keys whose
  // bank 0 set is y, and x and y start full. Adds of pair (a, b) then find both
  // sets full and can move only into x or y.
  task automatic test_relocate();
    dir_set_t a = dir_set_t'(101);
    dir_set_t b = dir_set_t'(202);
    dir_set_t c = dir_set_t'(303);
    dir_set_t x = dir_set_t'(404);
    dir_set_t y = dir_set_t'(505);
    dir_set_t w = dir_set_t'(606);
    dir_set_t z = dir_set_t'(707);
    dir_set_t q = dir_set_t'(808);
    dir_key_t cx[$];
    dir_key_t ax[$];
    dir_key_t yw[$];
    dir_key_t yb[$];
    dir_key_t ab[$];
    dir_key_t zq[$];
    dir_key_t moved;
    dir_key_t freed_key;
    dir_loc_t moved_from;
    bit full;
    dir_loc_t loc;
    build_null_space();
    pair_keys(c, x, 1, 8, cx);
    pair_keys(a, x, 2, 4, ax);
    pair_keys(y, w, 3, 8, yw);
    pair_keys(y, b, 4, 4, yb);
    pair_keys(a, b, 5, 6, ab);
    pair_keys(z, q, 6, 8, zq);
    add_all(cx, 1000);
    add_all(ax, 1100);
    add_all(yw, 1200);
    add_all(yb, 1300);
    add_all(zq, 1400);
    foreach (ax[i]) if (model_loc[ax[i]] !== way_loc(0, a, i)) fail("set a not filled in order");
    foreach (yb[i]) if (model_loc[yb[i]] !== way_loc(1, b, i)) fail("set b not filled in order");

    // every target full: the overflow entry, then DIRECTORY_FULL
    add_key(ab[0], 1500, full, loc);
    if (full || !loc.cam || loc.set != dir_set_t'(5)) fail("no move and no overflow entry");
    add_key(ab[1], 1501, full, loc);
    if (!full) fail("every target and the overflow entry full, but not refused");

    // a way of x freed by the lookup just before: x is not a target
    freed_key = resident_of(cx, 1, 1);
    remove_key(freed_key);
    add_key(ab[1], 1501, full, loc);
    if (!full) fail("moved into the set of the lookup just before");

    // the same add after another lookup moves bank 0 way 0 into x
    issue(DIR_LOOKUP, random_key());
    moved = ax[0];
    moved_from = model_loc[moved];
    add_key(ab[1], 1501, full, loc);
    if (full) fail("refused although a resident could move");
    expect_loc("add after a move", loc, way_loc(0, a, 0));
    expect_loc("moved entry", model_loc[moved], way_loc(1, x, 1));
    issue(DIR_LOOKUP, moved);
    issue(DIR_LOOKUP, ab[1]);
    wait_responses();
    expect_loc("moved entry found", last_resp.hit_loc, way_loc(0, a, 0));

    // a delete by handle clears the new place, not the old one it was given
    issue(DIR_DELETE, moved, 1'b0, moved_from);
    issue(DIR_LOOKUP, moved);
    issue(DIR_LOOKUP, ab[1]);
    wait_responses();
    if (!last_resp.hit) fail("delete after a move cleared the old place");

    // x full again, a way of y free: bank 1 way 0 moves into y
    add_key(freed_key, 1001, full, loc);
    expect_loc("x filled again", loc, way_loc(1, x, 1));
    remove_key(resident_of(yw, 0, 2));
    issue(DIR_LOOKUP, random_key());
    moved = yb[0];
    add_key(ab[2], 1502, full, loc);
    expect_loc("add after a bank 1 move", loc, way_loc(1, b, 0));
    expect_loc("bank 1 entry moved", model_loc[moved], way_loc(0, y, 2));
    remove_key(moved);

    // The lookup just before adds into y and inserts right behind this one.
    // y is not a target, so the add is refused whether or not the insert lands
    // before the probe.
    begin
      dir_key_t  into_y = key_for_pair(y, q, 6);
      dir_resp_t first;
      issue(DIR_LOOKUP, into_y, 1'b1);
      wait_responses();
      first = last_resp;
      expect_loc("add into y", first.insert_loc, way_loc(0, y, 2));
      issue(DIR_LOOKUP, ab[3], 1'b1);
      idle_cycle();
      issue(DIR_INSERT, into_y, 1'b0, first.insert_loc, 1600);
      wait_responses();
      if (!last_resp.full) fail("add moved into the set of a pending insert");
      issue(DIR_RELEASE, ab[3]);

      // the same with a delete by handle right behind
      issue(DIR_LOOKUP, into_y);
      issue(DIR_LOOKUP, ab[3], 1'b1);
      idle_cycle();
      issue(DIR_DELETE, into_y, 1'b0, '0);
      wait_responses();
      if (!last_resp.full) fail("add moved into the set of a pending delete");
      issue(DIR_RELEASE, ab[3]);
    end
    $display("relocation: %0d probes, %0d moves", probes, moves);
    if (moves != 2) fail($sformatf("%0d moves, expected 2", moves));
  endtask

  localparam int PoolSets = 6;
  dir_set_t pool_set[DirBanks][PoolSets];

  function automatic dir_key_t pool_key();
    int first = $urandom_range(PoolSets - 1);
    int second = $urandom_range(PoolSets - 1);
    int lane = $urandom_range(NumLanes - 1);
    return key_for_pair(pool_set[0][first], pool_set[1][second], lane);
  endfunction

  // Keys over six sets per bank keep both sets of many adds full, so moves,
  // refused targets, overflow entries and DIRECTORY_FULL all occur. An add's
  // insert may follow the next lookup by two cycles, as in the match core,
  // when the two share no set.
  task automatic test_churn();
    dir_key_t live_keys[$];
    handle_t free_handles[$];
    int unsigned refused = 0;
    build_null_space();
    for (int i = 0; i < PoolSets; i++) begin
      pool_set[0][i] = dir_set_t'(37 * i + 11);
      pool_set[1][i] = dir_set_t'(53 * i + 7);
    end
    for (int h = 0; h < 256; h++) free_handles.push_back(handle_t'(h));
    for (int step = 0; step < 20000; step++) begin
      int unsigned pick = $urandom_range(99);
      dir_key_t key = pool_key();
      if (live_keys.size() > 0 && (pick < 30 || live_keys.size() > 60)) begin
        int index = $urandom_range(live_keys.size() - 1);
        dir_key_t gone = live_keys[index];
        free_handles.push_back(model_handle[gone]);
        if ($urandom_range(1)) remove_key(gone);
        else issue(DIR_DELETE, gone, 1'b0, dir_loc_t'($urandom()));
        live_keys.delete(index);
      end else if (pick < 75) begin
        bit full;
        dir_loc_t loc;
        add_key(key, free_handles[0], full, loc);
        if (full) refused++;
        else live_keys.push_back(key);
        if (!full) void'(free_handles.pop_front());
      end else if (pick < 90) begin
        // add whose insert lands behind the next lookup
        dir_key_t  next = pool_key();
        dir_resp_t first;
        issue(DIR_LOOKUP, key, 1'b1);
        wait_responses();
        first = last_resp;
        if (live_keys.size() > 0 && $urandom_range(1))
          next = live_keys[$urandom_range(live_keys.size()-1)];
        if (hash0(next) == hash0(key) || hash1(next) == hash1(key)) next = random_key();
        issue(DIR_LOOKUP, next, !model_handle.exists(next));
        idle_cycle();
        if (first.hit || first.full) begin
          issue(DIR_RELEASE, key);
          if (first.full) refused++;
        end else begin
          issue(DIR_INSERT, key, 1'b0, first.insert_loc, free_handles.pop_front());
          live_keys.push_back(key);
        end
        wait_responses();
        if (!last_resp.hit) issue(DIR_RELEASE, next);
      end else begin
        issue(DIR_LOOKUP, key);
      end
    end
    wait_responses();
    $display("churn: %0d probes, %0d moves, %0d adds refused, %0d keys live", probes, moves,
             refused, live_keys.size());
    if (moves < 100 || refused < 10) fail("churn too light to cover moves and refusals");
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    lookups_checked = 0;
    cam_peak = 0;
    reset_all();
    case (test_name)
      "random": test_random();
      "collide": test_collide();
      "capacity": test_capacity();
      "delete": test_delete_way();
      "forward": test_forward();
      "reset": test_reset();
      "relocate": test_relocate();
      "churn": test_churn();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (5) @(posedge clk);
    if (pending.size() != 0) fail($sformatf("%0d lookups never answered", pending.size()));
    $display("%0d lookups checked, %0d cycles held", lookups_checked, hold_cycles);
    if (hold_cycles != longint'(probes) * DirHoldCycles)
      fail("hold cycles do not match the probes");
    finish_test();
  end

endmodule
