// Records shared by the uncross execution and its two side walkers.
package amp_auction_pkg;
  import amp_pkg::*;

  localparam int unsigned FillPhases = 6;  // cycles of one pairing step
  localparam int unsigned PhaseWidth = 3;
  localparam int unsigned ItemsPerStep = 5;  // two fills, a trade and a level update per side

  typedef logic [PhaseWidth-1:0] phase_t;

  // what the pairing step does to a side's current order
  typedef enum logic [2:0] {
    UNX_NONE    = 3'd0,
    UNX_FILL    = 3'd1,  // fills completely and leaves the book
    UNX_PARTIAL = 3'd2,  // fills in part and stays current
    UNX_CANCEL  = 3'd3,  // self-trade cancel
    UNX_KEEP    = 3'd4   // passed over, stays resting
  } unx_action_e;

  // an order as the pairing logic sees it
  typedef struct packed {
    handle_t    handle;
    order_rec_t rec;
    order_qty_t qty;
    qty_t       leaves;
    price_t     price;   // price of its level
  } unx_order_t;

  // a side's order after the step, for the reports
  typedef struct packed {
    unx_order_t order;
    qty_t       leaves;
    qty_t       filled;
  } unx_retire_t;

endpackage
