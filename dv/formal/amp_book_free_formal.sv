// Proof harness of the free list alone, for a caller that frees only handles it holds.
module amp_book_free_formal
  import amp_pkg::*;
#(
    localparam int unsigned PrefetchDepth = 2
) (
    input logic    clk,
    input logic    alloc_take,
    input logic    free_valid,
    input handle_t free_handle
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ---------------------------------------------------------------------------
  // FREE LIST
  // ---------------------------------------------------------------------------
  logic    alloc_valid;
  handle_t alloc_handle;
  logic    free_ready;
  count_t  live_orders;

  amp_store_free_list u_free_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_handle(alloc_handle),
      .alloc_take  (alloc_take),
      .free_valid  (free_valid),
      .free_handle (free_handle),
      .free_ready  (free_ready),
      .live_orders (live_orders)
  );

  // ---------------------------------------------------------------------------
  // HANDLES HELD BY THE CALLER
  // ---------------------------------------------------------------------------
  // The caller frees only a handle it holds, which is what the book proof
  // shows of the match core.
  logic [NumOrders-1:0] held_q;
  logic                 alloc_accept;
  logic                 free_accept;

  assign alloc_accept = alloc_valid && alloc_take;
  assign free_accept  = free_valid && free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (alloc_accept) begin
        held_q[alloc_handle] <= 1'b1;
      end
      if (free_accept) begin
        held_q[free_handle] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && free_valid) begin
      assume (held_q[free_handle]);
    end
  end

  // ---------------------------------------------------------------------------
  // FREE HANDLES
  // ---------------------------------------------------------------------------
  handle_t                                      words                  [NumOrders];
  logic    [PrefetchDepth-1:0][HandleWidth-1:0] prefetch_slots;
  logic                                         prefetch_read_pointer;
  logic                                         prefetch_write_pointer;
  logic    [              1:0]                  prefetch_count;
  count_t                                       stack_count;
  count_t                                       high_water;
  logic                                         read_pending;
  handle_t                                      read_data;
  count_t                                       held_count;

  for (genvar h = 0; h < NumOrders; h++) begin : g_word
    assign words[h] = u_free_list.u_list_ram.u_array.g_flops.u_flops.word_q[h];
  end

  assign prefetch_slots         = u_free_list.u_prefetch.slot_q;
  assign prefetch_read_pointer  = u_free_list.u_prefetch.read_pointer_q;
  assign prefetch_write_pointer = u_free_list.u_prefetch.write_pointer_q;
  assign prefetch_count         = u_free_list.u_prefetch.count_q;
  assign stack_count            = u_free_list.stack_count_q;
  assign high_water             = u_free_list.high_water_q;
  assign read_pending           = u_free_list.read_pending_q;
  assign read_data              = u_free_list.list_rdata;

  // A held handle or one in the stack, the prefetch queue or a stack read
  // sits below the high-water mark. With the free ones distinct and none
  // held, a count of all of them equal to the mark shows that none is lost.
  // This is far easier for the solvers than a count of places per handle.
  localparam int unsigned NumPlaces = NumOrders + PrefetchDepth + 1;

  logic    [NumPlaces-1:0] place_used;
  handle_t                 place_handle[NumPlaces];
  logic                    distinct;
  logic                    below;
  logic                    not_held;
  count_t                  place_count;

  always_comb begin
    place_used[0]   = read_pending;
    place_handle[0] = read_data;
    for (int unsigned k = 0; k < PrefetchDepth; k++) begin
      place_used[1+k]   = 2'(k) < prefetch_count;
      place_handle[1+k] = prefetch_slots[prefetch_read_pointer^1'(k)];
    end
    for (int unsigned index = 0; index < NumOrders; index++) begin
      place_used[1+PrefetchDepth+index]   = count_t'(index) < stack_count;
      place_handle[1+PrefetchDepth+index] = words[index];
    end
  end

  always_comb begin
    distinct    = 1'b1;
    below       = 1'b1;
    not_held    = 1'b1;
    place_count = '0;
    held_count  = '0;
    for (int unsigned a = 0; a < NumPlaces; a++) begin
      if (place_used[a]) begin
        below       = below && count_t'(place_handle[a]) < high_water;
        not_held    = not_held && !held_q[place_handle[a]];
        place_count = place_count + 1'b1;
        for (int unsigned b = a + 1; b < NumPlaces; b++) begin
          if (place_used[b] && place_handle[a] == place_handle[b]) begin
            distinct = 1'b0;
          end
        end
      end
    end
    for (int unsigned h = 0; h < NumOrders; h++) begin
      if (held_q[h]) begin
        below      = below && count_t'(h) < high_water;
        held_count = held_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Immediate assertions, so the induction step sees each in the cycle it holds.
  always_comb begin
    if (rst_n) begin
      free_distinct : assert (distinct);
      free_below_high_water : assert (below);
      free_not_held : assert (not_held);
      free_complete : assert (32'(place_count) + 32'(held_count) == 32'(high_water));
      free_counts_in_range :
      assert (stack_count <= count_t'(NumOrders) && high_water <= count_t'(NumOrders) &&
              32'(prefetch_count) + 32'(read_pending) <= PrefetchDepth);
      free_prefetch_pointers :
      assert (prefetch_write_pointer == (prefetch_read_pointer ^ prefetch_count[0]));
      free_live_count : assert (live_orders == held_count);
    end
  end

endmodule
