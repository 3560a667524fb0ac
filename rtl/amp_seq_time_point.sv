// Releasable point of the sequencer and the test for a time event, as a pipelined minimum tree.
module amp_seq_time_point
  import amp_pkg::*;
#(
    parameter int unsigned Lanes  = NumLanes,
    parameter int unsigned TsBits = TsWidth
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          take,            // the lane state is settled
    input  logic                          drop,            // an event, late reject or rejoin
    input  logic [ Lanes-1:0]             head_valid,
    input  logic [ Lanes-1:0][TsBits-1:0] head_ts,
    input  logic [ Lanes-1:0][TsBits-1:0] watermark,
    input  logic [ Lanes-1:0]             live,
    input  logic                          time_limit_low,
    input  logic [TsBits-1:0]             time_limit,
    input  logic [  TsBits:0]             boundary,        // first timestamp of the next bucket
    output logic                          point_valid,
    output logic                          point_due,
    output logic [TsBits-1:0]             point
);

  localparam int unsigned Levels = $clog2(Lanes);

  // A candidate is a timestamp, one below zero, or nothing at all (a dead lane without a head).
  typedef struct packed {
    logic              none;
    logic              low;
    logic [TsBits-1:0] value;
  } bound_t;

  function automatic bound_t lower(bound_t a, bound_t b);
    if (a.none) begin
      return b;
    end else if (b.none) begin
      return a;
    end else if (a.low || b.low) begin
      return a.low ? a : b;
    end
    return (a.value <= b.value) ? a : b;
  endfunction

  // LANE BOUNDS
  bound_t [Lanes-1:0] bound_q;
  logic               bound_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q <= 1'b0;
    end else begin
      bound_valid_q <= take && !drop;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      bound_q[l].none  <= !head_valid[l] && !live[l];
      bound_q[l].low   <= head_valid[l] && head_ts[l] == '0;
      bound_q[l].value <= head_valid[l] ? head_ts[l] - 1'b1 : watermark[l];
    end
  end

  // MINIMUM TREE
  // A heap of nodes: node n takes the lower of nodes 2n+1 and 2n+2, and the lane bounds are the
  // leaves. Every inner node is a register, so each level of the tree is one pipeline stage.
  bound_t [Lanes-2:0]   inner_q;
  bound_t [2*Lanes-2:0] node;
  logic   [Levels-1:0]  inner_valid_q;
  logic   [Levels:0]    level_valid;

  assign node[Lanes-2:0]         = inner_q;
  assign node[2*Lanes-2:Lanes-1] = bound_q;

  always_ff @(posedge clk) begin
    for (int unsigned n = 0; n < Lanes - 1; n++) begin
      inner_q[n] <= lower(node[2*n+1], node[2*n+2]);
    end
  end

  assign level_valid[0] = bound_valid_q && !drop;
  for (genvar k = 1; k <= Levels; k++) begin : g_level
    assign level_valid[k] = inner_valid_q[k-1] && !drop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_valid_q <= '0;
    end else begin
      inner_valid_q <= level_valid[Levels-1:0];
    end
  end

  // TIME BUS AND BUCKET TEST
  bound_t root_q;
  logic root_valid_q;
  logic due_q;
  logic due_valid_q;
  logic [TsBits-1:0] point_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q <= 1'b0;
      due_valid_q  <= 1'b0;
    end else begin
      root_valid_q <= level_valid[Levels];
      due_valid_q  <= root_valid_q && !drop;
    end
  end

  always_ff @(posedge clk) begin
    root_q  <= lower(node[0], '{none: 1'b0, low: time_limit_low, value: time_limit});
    due_q   <= !root_q.low && {1'b0, root_q.value} >= boundary;
    point_q <= root_q.value;
  end

  logic unused_root;
  assign unused_root = root_q.none;  // the time bus bound is never empty

  assign point_valid = due_valid_q;
  assign point_due   = due_q;
  assign point       = point_q;

endmodule
