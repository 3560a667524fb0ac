// Stage view for the issue scoreboard, quiet flags, event counters and resting-order counts.
module amp_core_status
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // stage views of the lookup and update stages
    input  logic   [        LookupStages-1:0] lookup_stage_valid,
    input  logic   [        LookupStages-1:0] lookup_stage_book,
    input  instr_t                            lookup_stage_instrument[LookupStages],
    input  logic   [        LookupStages-1:0] lookup_stage_replace,
    input  logic   [        UpdateStages-1:0] update_stage_valid,
    input  logic   [        UpdateStages-1:0] update_stage_book,
    input  instr_t                            update_stage_instrument[UpdateStages],
    input  logic   [        UpdateStages-1:0] update_stage_replace,
    output logic   [          BookStages-1:0] stage_book,
    output instr_t                            stage_instrument       [  BookStages],
    output logic   [          BookStages-1:0] stage_replace,
    output logic   [$clog2(BookStages+1)-1:0] stage_count,

    // quiet points
    input  logic fill_active,
    input  logic free_empty,
    input  logic queues_empty,
    input  logic sess_empty,
    input  logic sess_idle,
    output logic cross_quiet,
    output logic issue_quiet,
    output logic book_quiet,

    // event counters
    input  logic        count_event_done,
    input  logic        count_reject,
    input  reason_e     count_reason,
    input  logic        count_deferred,
    input  logic        count_fired,
    input  logic        count_fire_late,
    input  logic        count_mass_cancel,
    input  logic        count_fill,
    input  logic        count_stp_cancel,
    input  logic        uncross_count_fill,
    input  logic        uncross_count_stp,
    input  logic        uncross_done,
    output book_count_t count,

    // resting orders, counted from the session requests
    input  logic                                            update_sess_push,
    input  session_req_t                                    update_sess_req,
    input  logic                                            loop_sess_push,
    input  session_req_t                                    loop_sess_req,
    output count_t       [NumInstruments-1:0][NumSides-1:0] side_count
);

  // ---------------------------------------------------------------------------
  // STAGE VIEW
  // ---------------------------------------------------------------------------
  always_comb begin
    stage_count = '0;
    for (int k = 0; k < LookupStages; k++) begin
      stage_book[k]       = lookup_stage_book[k];
      stage_instrument[k] = lookup_stage_instrument[k];
      stage_replace[k]    = lookup_stage_replace[k];
      stage_count         = stage_count + 4'(lookup_stage_valid[k]);
    end
    for (int k = 0; k < UpdateStages; k++) begin
      stage_book[LookupStages+k]       = update_stage_book[k];
      stage_instrument[LookupStages+k] = update_stage_instrument[k];
      stage_replace[LookupStages+k]    = update_stage_replace[k];
      stage_count                      = stage_count + 4'(update_stage_valid[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  // A crossing order may issue while older events finish stages 7 to 9,
  // which use no port that its first stages use on the same cycle. Its own
  // instrument is settled by the scoreboard, other instruments do not matter.
  assign cross_quiet = lookup_stage_valid == '0 && !update_stage_valid[0] && !fill_active &&
                       free_empty;
  assign issue_quiet = stage_count == '0 && !fill_active && queues_empty;
  assign book_quiet = issue_quiet && sess_empty && sess_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count.event_done  <= count_event_done;
      count.fill        <= count_fill || uncross_count_fill;
      count.reject      <= count_reject;
      count.reason      <= count_reject ? count_reason : RSN_NONE;
      count.mass_cancel <= count_mass_cancel;
      count.deferred    <= count_deferred;
      count.fired       <= count_fired;
      count.fire_late   <= count_fire_late;
      count.stp_cancel  <= count_stp_cancel || uncross_count_stp;
      count.uncross     <= uncross_done;
    end
  end

  // ---------------------------------------------------------------------------
  // RESTING ORDERS PER INSTRUMENT AND SIDE
  // ---------------------------------------------------------------------------
  // Every order that rests links into its session list and every order that
  // leaves the book unlinks, so the session requests carry the count.
  logic   side_push_q;
  logic   side_add_q;
  instr_t side_instrument_q;
  logic   side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_push_q <= 1'b0;
    end else begin
      side_push_q <= (update_sess_push && update_sess_req.op inside {SESS_LINK, SESS_UNLINK}) ||
                     loop_sess_push;
    end
  end

  always_ff @(posedge clk) begin
    side_add_q        <= update_sess_push && update_sess_req.op == SESS_LINK;
    side_instrument_q <= update_sess_push ? update_sess_req.instrument : loop_sess_req.instrument;
    side_q            <= update_sess_push ? update_sess_req.side : loop_sess_req.side;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumInstruments; i++) begin
        for (int side = 0; side < NumSides; side++) begin
          side_count[i][side] <= '0;
        end
      end
    end else if (side_push_q) begin
      if (side_add_q) begin
        side_count[side_instrument_q][side_q] <= side_count[side_instrument_q][side_q] + 1'b1;
      end else begin
        side_count[side_instrument_q][side_q] <= side_count[side_instrument_q][side_q] - 1'b1;
      end
    end
  end

  logic unused_fields;

  assign unused_fields = ^{update_sess_req, loop_sess_req};

endmodule
