// Ownership, aggregate and crossing invariants of the book, read from its RAM words.
module amp_book_check
  import amp_pkg::*;
  import amp_ladder_pkg::*;
  import amp_core_pkg::*;
#(
    localparam int unsigned LevelDepth = 2 ** $bits(level_addr_t),
    localparam int unsigned PrefetchDepth = 2,
    localparam int unsigned PrefetchPointerWidth = 1,
    localparam int unsigned PrefetchCountWidth = 2,
    localparam int unsigned ReturnDepth = 8,
    localparam int unsigned ReturnPointerWidth = 3,
    localparam int unsigned ReturnCountWidth = 4,
    localparam int unsigned PlaceWidth = $clog2(2 * NumOrders + ReturnDepth + PrefetchDepth + 3)
) (
    // order store
    input handle_ptr_t level_next[NumOrders],
    input handle_ptr_t level_prev[NumOrders],
    input order_rec_t  records   [NumOrders],
    input order_qty_t  quantities[NumOrders],

    // free queue of the match core and free list of the store
    input logic    [         ReturnDepth-1:0][HandleWidth-1:0] return_slots,
    input logic    [  ReturnPointerWidth-1:0]                  return_read_pointer,
    input logic    [    ReturnCountWidth-1:0]                  return_count,
    input handle_t                                             free_words           [NumOrders],
    input count_t                                              free_stack_count,
    input count_t                                              free_high_water,
    input logic                                                free_read_pending,
    input handle_t                                             free_read_data,
    input logic    [       PrefetchDepth-1:0][HandleWidth-1:0] prefetch_slots,
    input logic    [PrefetchPointerWidth-1:0]                  prefetch_read_pointer,
    input logic    [  PrefetchCountWidth-1:0]                  prefetch_count,

    // price ladder
    input level_ptr_t                pointers       [    LevelDepth],
    input agg_qty_t                  aggregates     [    LevelDepth],
    input logic       [OccDepth-1:0] summary,
    input occ_word_t                 occupancy_words[      OccDepth],
    input best_t                     best_bid       [NumInstruments],
    input best_t                     best_ask       [NumInstruments],

    // handle and level under check
    input handle_t     handle_select,
    input level_addr_t level_select,

    output logic handle_once,    // on its own level list or the free list, or not yet issued
    output logic list_linked,    // selected level list well formed and consistent with its records
    output logic aggregate_sum,  // selected level aggregate is the sum of its open quantities
    output logic open_positive,  // every order of the selected level has open quantity
    output logic uncrossed,      // best bid below best ask on every instrument
    output logic best_match      // best prices agree with the occupancy bits
);

  // ---------------------------------------------------------------------------
  // OCCUPANCY
  // ---------------------------------------------------------------------------
  logic [LevelDepth-1:0] occupied;

  always_comb begin
    for (int unsigned address = 0; address < LevelDepth; address++) begin
      level_addr_t address_bits;
      instr_t      instrument;
      occ_addr_t   word_address;
      address_bits = level_addr_t'(address);
      instrument = address_bits[$bits(level_addr_t)-1:LevelWidth+1];
      word_address =
          occ_addr_of(instrument, address_bits[LevelWidth], word_of(address_bits[LevelWidth-1:0]));
      occupied[address] = 32'(instrument) < NumInstruments && summary[word_address] &&
          occupancy_words[word_address][address_bits[BitIndexWidth-1:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // HANDLE OWNERSHIP
  // ---------------------------------------------------------------------------
  // Every order on a level list names that level in its record, or the list
  // check of that level fails. So the selected handle can only be on the list
  // its record names, and its places are counted there and in the free list.
  level_addr_t                  home;
  level_ptr_t                   home_pointer;
  handle_t                      home_walk    [NumOrders];
  logic        [PlaceWidth-1:0] places;

  always_comb begin
    home = level_address(records[handle_select].instrument, records[handle_select].side,
                         records[handle_select].level);
    home_pointer = pointers[home];
    home_walk[0] = home_pointer.head;
    for (int unsigned k = 1; k < NumOrders; k++) begin
      home_walk[k] = level_next[home_walk[k-1]].handle;
    end
  end

  always_comb begin
    places = '0;
    for (int unsigned k = 0; k < NumOrders; k++) begin
      places = places + PlaceWidth'(occupied[home] && count_t'(k) < home_pointer.count &&
                                           home_walk[k] == handle_select);
    end
    for (int unsigned index = 0; index < NumOrders; index++) begin
      places = places + PlaceWidth'(count_t'(index) < free_stack_count &&
                                           free_words[index] == handle_select);
    end
    for (int unsigned k = 0; k < ReturnDepth; k++) begin
      places = places + PlaceWidth'(ReturnCountWidth'(k) < return_count &&
          return_slots[(32'(return_read_pointer) + k) % ReturnDepth] == handle_select);
    end
    places = places + PlaceWidth'(free_read_pending && free_read_data == handle_select);
    for (int unsigned k = 0; k < PrefetchDepth; k++) begin
      places = places + PlaceWidth'(PrefetchCountWidth'(k) < prefetch_count &&
          prefetch_slots[(32'(prefetch_read_pointer) + k) % PrefetchDepth] == handle_select);
    end
    places = places + PlaceWidth'(count_t'(handle_select) >= free_high_water);
  end

  assign handle_once = places == PlaceWidth'(1) &&
      free_stack_count <= count_t'(NumOrders) && free_high_water <= count_t'(NumOrders);

  // ---------------------------------------------------------------------------
  // SELECTED LEVEL
  // ---------------------------------------------------------------------------
  level_ptr_t select_pointer;
  handle_t    select_walk    [NumOrders];
  logic       select_on      [NumOrders];
  agg_qty_t   select_sum;

  always_comb begin
    select_pointer = pointers[level_select];
    select_walk[0] = select_pointer.head;
    for (int unsigned k = 1; k < NumOrders; k++) begin
      select_walk[k] = level_next[select_walk[k-1]].handle;
    end
    for (int unsigned k = 0; k < NumOrders; k++) begin
      select_on[k] = count_t'(k) < select_pointer.count;
    end
  end

  // links both ways, the tail at the last position, and records that name this level
  always_comb begin
    handle_t     handle;
    handle_ptr_t back;
    list_linked = select_pointer.count != '0 && select_pointer.count <= count_t'(NumOrders) &&
        !level_prev[select_pointer.head].valid && !level_next[select_pointer.tail].valid;
    back = '0;
    for (int unsigned k = 0; k < NumOrders; k++) begin
      handle = select_walk[k];
      if (select_on[k]) begin
        if (level_address(
                records[handle].instrument, records[handle].side, records[handle].level
            ) != level_select) begin
          list_linked = 1'b0;
        end
        if (k + 1 == 32'(select_pointer.count) && handle != select_pointer.tail) begin
          list_linked = 1'b0;
        end
        if (back.valid && (!level_next[back.handle].valid || level_prev[handle] != back)) begin
          list_linked = 1'b0;
        end
      end
      back = '{valid: 1'b1, handle: handle};
    end
    if (!occupied[level_select]) begin
      list_linked = 1'b1;
    end
  end

  always_comb begin
    select_sum    = '0;
    open_positive = 1'b1;
    for (int unsigned k = 0; k < NumOrders; k++) begin
      handle_t handle;
      handle = select_walk[k];
      if (select_on[k]) begin
        select_sum = select_sum + AggQtyWidth'(quantities[handle].qty - quantities[handle].filled);
        if (quantities[handle].filled >= quantities[handle].qty) begin
          open_positive = 1'b0;
        end
      end
    end
    if (!occupied[level_select]) begin
      open_positive = 1'b1;
    end
  end

  assign aggregate_sum = !occupied[level_select] || aggregates[level_select] == select_sum;

  // ---------------------------------------------------------------------------
  // BEST PRICES
  // ---------------------------------------------------------------------------
  // A higher level has a higher price, so levels compare as prices do.
  always_comb begin
    uncrossed  = 1'b1;
    best_match = 1'b1;
    for (int unsigned instrument = 0; instrument < NumInstruments; instrument++) begin
      best_t top_bid;
      best_t low_ask;
      top_bid = '0;
      low_ask = '0;
      for (int unsigned level = 0; level < NumLevels; level++) begin
        if (occupied[level_address(instr_t'(instrument), 1'b0, level_t'(level))]) begin
          top_bid = '{valid: 1'b1, level: level_t'(level)};
        end
      end
      for (int level = NumLevels - 1; level >= 0; level--) begin
        if (occupied[level_address(instr_t'(instrument), 1'b1, level_t'(level))]) begin
          low_ask = '{valid: 1'b1, level: level_t'(level)};
        end
      end
      if (best_bid[instrument].valid && best_ask[instrument].valid &&
          best_bid[instrument].level >= best_ask[instrument].level) begin
        uncrossed = 1'b0;
      end
      if (best_bid[instrument].valid != top_bid.valid ||
          (top_bid.valid && best_bid[instrument].level != top_bid.level)) begin
        best_match = 1'b0;
      end
      if (best_ask[instrument].valid != low_ask.valid ||
          (low_ask.valid && best_ask[instrument].level != low_ask.level)) begin
        best_match = 1'b0;
      end
    end
  end

  // Only the level fields of a record and the open quantity of an order matter here.
  logic unused_fields;

  always_comb begin
    unused_fields = 1'b0;
    for (int unsigned h = 0; h < NumOrders; h++) begin
      unused_fields = unused_fields ^ (^records[h]) ^ quantities[h].cancel_pending;
    end
  end

endmodule
