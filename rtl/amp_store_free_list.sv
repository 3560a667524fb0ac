// Free handle list of the order store, a stack in its own RAM behind a prefetch queue.
module amp_store_free_list
  import amp_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    output logic    alloc_valid,
    output handle_t alloc_handle,
    input  logic    alloc_take,
    input  logic    free_valid,
    input  handle_t free_handle,
    output logic    free_ready,
    output count_t  live_orders
);

  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);

  count_t                           stack_count_q;  // handles in the list RAM
  count_t                           high_water_q;  // handles never allocated start here
  logic                             read_pending_q;
  logic                             refill_turn_q;  // a free was taken last cycle
  count_t                           live_q;
  logic    [PrefetchCountWidth-1:0] prefetch_count;
  logic                             prefetch_push;
  logic                             prefetch_ready;
  handle_t                          prefetch_data;
  logic                             prefetch_room;
  logic                             refill_want;
  logic                             refill_read;
  logic                             high_water_push;
  logic                             free_accept;
  logic                             alloc_accept;
  handle_t                          list_rdata;

  // ---------------------------------------------------------------------------
  // REFILL AND FREE ARBITRATION
  // ---------------------------------------------------------------------------
  // One list access per cycle. A free has the port unless it took it in the
  // previous cycle and a refill is waiting, so frees get at least every
  // second cycle and the prefetch queue still refills under a free burst.
  assign prefetch_room = prefetch_ready &&
      ((prefetch_count + PrefetchCountWidth'(read_pending_q)) < PrefetchCountWidth'(PrefetchDepth));
  assign refill_want = prefetch_room && (stack_count_q != '0);
  assign free_ready = !(refill_want && refill_turn_q);
  assign free_accept = free_valid && free_ready;
  assign refill_read = refill_want && !free_accept;
  assign high_water_push = prefetch_room && !read_pending_q && (stack_count_q == '0) &&
      (high_water_q != count_t'(NumOrders));
  assign alloc_accept = alloc_valid && alloc_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_count_q  <= '0;
      high_water_q   <= '0;
      read_pending_q <= 1'b0;
      refill_turn_q  <= 1'b0;
      live_q         <= '0;
    end else begin
      stack_count_q  <= stack_count_q + count_t'(free_accept) - count_t'(refill_read);
      read_pending_q <= refill_read;
      refill_turn_q  <= free_accept;
      if (high_water_push) begin
        high_water_q <= high_water_q + 1'b1;
      end
      live_q <= live_q + count_t'(alloc_accept) - count_t'(free_accept);
    end
  end

  assign live_orders = live_q;

  // ---------------------------------------------------------------------------
  // LIST RAM
  // ---------------------------------------------------------------------------
  handle_t list_addr;

  assign list_addr = free_accept ? handle_t'(stack_count_q) : handle_t'(stack_count_q - 1'b1);

  amp_ram_sp #(
      .Depth(NumOrders),
      .Width(HandleWidth)
  ) u_list_ram (
      .clk(clk),
      .en(free_accept || refill_read),
      .we(free_accept),
      .addr(list_addr),
      .wdata(free_handle),
      .rdata(list_rdata)
  );

  // ---------------------------------------------------------------------------
  // PREFETCH QUEUE
  // ---------------------------------------------------------------------------
  assign prefetch_push = read_pending_q || high_water_push;
  assign prefetch_data = read_pending_q ? list_rdata : handle_t'(high_water_q);

  amp_fifo #(
      .Width(HandleWidth),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(prefetch_push),
      .in_ready(prefetch_ready),
      .in_data(prefetch_data),
      .out_valid(alloc_valid),
      .out_ready(alloc_take),
      .out_data(alloc_handle),
      .count(prefetch_count)
  );

endmodule
