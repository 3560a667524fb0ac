// Session, free-list and occupancy request queues of the match core.
module amp_core_queues
  import amp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests of the update stages and the fill loop, never in one cycle
    input logic         update_sess_push,
    input session_req_t update_sess_req,
    input logic         fill_sess_push,
    input session_req_t fill_sess_req,
    input logic         update_free_push,
    input handle_t      update_free,
    input logic         fill_free_push,
    input handle_t      fill_free,
    input logic         update_occ_push,
    input occ_req_t     update_occ_req,
    input logic         fill_occ_push,
    input occ_req_t     fill_occ_req,

    // order store and price ladder
    output logic         sess_valid,
    input  logic         sess_ready,
    output session_req_t sess_req,
    output logic         free_valid,
    input  logic         free_ready,
    output handle_t      free_handle,
    output logic         occ_valid,
    input  logic         occ_ready,
    output occ_req_t     occ,

    output logic sess_in_ready,
    output logic free_in_ready,
    output logic occ_in_ready,
    output logic [3:0] sess_room,
    output logic [3:0] free_room,
    output logic [3:0] occ_room,
    output logic sess_empty,
    output logic free_empty,
    output logic issue_empty,  // free and occupancy queues drained and settled
    output logic [NumInstruments-1:0] occ_pending  // occupancy updates not yet in the best prices
);

  localparam int unsigned SessDepth = 8;
  localparam int unsigned FreeDepth = 8;
  localparam int unsigned OccDepth = 8;
  localparam int unsigned OccSettle = 3;  // cycles from acceptance until best_busy covers a search

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  logic     [$clog2(SessDepth+1)-1:0] sess_count;
  logic     [$clog2(FreeDepth+1)-1:0] free_count;
  logic     [ $clog2(OccDepth+1)-1:0] occ_count;
  occ_req_t                           occ_in;
  logic                               occ_push;

  amp_fifo #(
      .Width($bits(session_req_t)),
      .Depth(SessDepth)
  ) u_sess_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (update_sess_push || fill_sess_push),
      .in_ready (sess_in_ready),
      .in_data  (update_sess_push ? update_sess_req : fill_sess_req),
      .out_valid(sess_valid),
      .out_ready(sess_ready),
      .out_data (sess_req),
      .count    (sess_count)
  );

  amp_fifo #(
      .Width($bits(handle_t)),
      .Depth(FreeDepth)
  ) u_free_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (update_free_push || fill_free_push),
      .in_ready (free_in_ready),
      .in_data  (update_free_push ? update_free : fill_free),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_handle),
      .count    (free_count)
  );

  assign occ_push = update_occ_push || fill_occ_push;
  assign occ_in   = update_occ_push ? update_occ_req : fill_occ_req;

  amp_fifo #(
      .Width($bits(occ_req_t)),
      .Depth(OccDepth)
  ) u_occ_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (occ_push),
      .in_ready (occ_in_ready),
      .in_data  (occ_in),
      .out_valid(occ_valid),
      .out_ready(occ_ready),
      .out_data (occ),
      .count    (occ_count)
  );

  assign sess_room  = 4'(SessDepth) - 4'(sess_count);
  assign free_room  = 4'(FreeDepth) - 4'(free_count);
  assign occ_room   = 4'(OccDepth) - 4'(occ_count);
  assign sess_empty = sess_count == '0;
  assign free_empty = free_count == '0;

  // ---------------------------------------------------------------------------
  // OCCUPANCY IN FLIGHT
  // ---------------------------------------------------------------------------
  // An instrument stays busy from its occupancy request until the ladder
  // shows the search in best_busy, so its best prices are final at issue.
  logic   [3:0] pending_count_q    [NumInstruments];
  logic         settle_valid_q     [     OccSettle];
  instr_t       settle_instrument_q[     OccSettle];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < OccSettle; k++) begin
        settle_valid_q[k] <= 1'b0;
      end
    end else begin
      settle_valid_q[0] <= occ_valid && occ_ready;
      for (int k = 1; k < OccSettle; k++) begin
        settle_valid_q[k] <= settle_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    settle_instrument_q[0] <= occ.instrument;
    for (int k = 1; k < OccSettle; k++) begin
      settle_instrument_q[k] <= settle_instrument_q[k-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumInstruments; i++) begin
        pending_count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumInstruments; i++) begin
        pending_count_q[i] <= pending_count_q[i] +
                              4'(occ_push && occ_in.instrument == instr_t'(i)) -
                              4'(settle_valid_q[OccSettle-1] &&
                                 settle_instrument_q[OccSettle-1] == instr_t'(i));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumInstruments; i++) begin
      occ_pending[i] = pending_count_q[i] != '0;
    end
  end

  assign issue_empty = free_count == '0 && occ_count == '0 && occ_pending == '0;

endmodule
