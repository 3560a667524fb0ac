// Instrument control: live and shadow tables, admin commands and event validation.
module amp_instrument_ctrl
  import amp_pkg::*;
  import amp_instr_pkg::*;
#(
    parameter int unsigned OutputDepth = ValidateStages + 2
) (
    input logic clk,
    input logic rst_n,
    // events from the sequencer
    input logic ev_valid,
    output logic ev_ready,
    input event_t ev,
    // validated events to the match core
    output logic vev_valid,
    input logic vev_ready,
    output vevent_t vev,
    // book status
    input logic book_idle,
    input logic [NumInstruments-1:0] instr_empty,
    input logic wheel_empty,
    output logic admin_wait,  // drain the wheel up to admin_ts
    output ts_t admin_ts,
    // shadow table port
    input shadow_write_t shadow_wr,
    input logic shadow_rd_en,
    input instr_t shadow_rd_instrument,
    input logic [3:0] shadow_rd_field,
    output logic [31:0] shadow_rd_data,
    input logic live_rd_en,
    input instr_t live_rd_instrument,
    input logic [3:0] live_rd_field,
    output logic [31:0] live_rd_data,
    // status
    output commit_status_e last_commit_status,
    output instr_field_t last_commit_instrument,
    output bucket_shift_t bucket_shift,
    output trading_state_e instr_state[NumInstruments],
    // live settings for walks
    input logic cfg_rd_en,
    input instr_t cfg_rd_instrument,
    output event_cfg_t cfg_rd_data,
    // uncross of a state command into continuous
    output logic uncross_wait,
    input logic uncross_done,
    input commit_status_e uncross_status,
    input logic uncross_ref_valid,
    input price_t uncross_ref_price
);

  localparam int unsigned OccupancyWidth = $clog2(OutputDepth + 1);

  // ---------------------------------------------------------------------------
  // INPUT HANDSHAKE
  // ---------------------------------------------------------------------------
  // Credits cover the pipeline and the output queue together, so the pipeline
  // never stalls and vev_ready reaches no pipeline enable. Two slots beyond the
  // pipeline depth keep one event per cycle flowing while the book is ready.
  logic [OccupancyWidth-1:0] occupancy_q;
  logic                      accept;
  logic                      release_out;
  logic                      release_out_q;
  logic                      admin_hold;
  logic                      pipe_empty;

  assign ev_ready    = occupancy_q < OccupancyWidth'(OutputDepth) && !admin_hold;
  assign accept      = ev_valid && ev_ready;
  assign release_out = vev_valid && vev_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q   <= '0;
      release_out_q <= 1'b0;
    end else begin
      occupancy_q   <= occupancy_q + OccupancyWidth'(accept) - OccupancyWidth'(release_out);
      release_out_q <= release_out;
    end
  end

  // The book sees an event only from the cycle after its handshake, so the
  // quiet point waits one more cycle before trusting book_idle.
  assign pipe_empty = occupancy_q == '0 && !release_out_q;

  // ---------------------------------------------------------------------------
  // TABLES
  // ---------------------------------------------------------------------------
  logic                                admin_event;
  instr_t                              event_instrument;
  instr_live_t                         event_entry;
  instr_cfg_t                          admin_shadow;
  instr_t                              walk_instrument;
  dwell_t                              walk_dwell;
  logic                                commit_wr_en;
  instr_cfg_t                          commit_wr_cfg;
  instr_derived_t                      commit_wr_derived;
  logic                                state_wr_en;
  instr_t                              state_wr_instrument;
  trading_state_e                      state_wr_state;
  logic                                ref_wr_en;
  instr_t                              ref_wr_instrument;
  price_t                              ref_wr_price;
  logic                                clear_wr_en;
  instr_t                              clear_wr_instrument;
  logic           [ClearFromWidth-1:0] clear_wr_value;

  assign admin_event = ev.kind == EV_ADMIN;
  assign event_instrument = admin_event ? instr_t'(ev.admin.instrument)
      : instr_t'(ev.msg.instrument);

  amp_instr_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .event_rd_instrument(event_instrument),
      .event_rd_entry(event_entry),
      .admin_rd_shadow(admin_shadow),
      .walk_rd_instrument(walk_instrument),
      .walk_rd_dwell(walk_dwell),
      .commit_wr_en(commit_wr_en),
      .commit_wr_instrument(event_instrument),
      .commit_wr_cfg(commit_wr_cfg),
      .commit_wr_derived(commit_wr_derived),
      .state_wr_en(state_wr_en),
      .state_wr_instrument(state_wr_instrument),
      .state_wr_state(state_wr_state),
      .ref_wr_en(ref_wr_en),
      .ref_wr_instrument(ref_wr_instrument),
      .ref_wr_price(ref_wr_price),
      .clear_wr_en(clear_wr_en),
      .clear_wr_instrument(clear_wr_instrument),
      .clear_wr_value(clear_wr_value),
      .shadow_wr(shadow_wr),
      .shadow_rd_en(shadow_rd_en),
      .shadow_rd_instrument(shadow_rd_instrument),
      .shadow_rd_field(shadow_rd_field),
      .shadow_rd_data(shadow_rd_data),
      .live_rd_en(live_rd_en),
      .live_rd_instrument(live_rd_instrument),
      .live_rd_field(live_rd_field),
      .live_rd_data(live_rd_data),
      .cfg_rd_en(cfg_rd_en),
      .cfg_rd_instrument(cfg_rd_instrument),
      .cfg_rd_data(cfg_rd_data),
      .instr_state(instr_state)
  );

  // ---------------------------------------------------------------------------
  // ADMIN COMMANDS
  // ---------------------------------------------------------------------------
  commit_status_e admin_status;
  logic           admin_uncross;

  amp_instr_admin u_admin (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(ev_valid && admin_event),
      .cmd_op(ev.admin.op),
      .cmd_instrument(ev.admin.instrument),
      .cmd_state(ev.admin.state),
      .cmd_shift(ev.admin.shift),
      .cmd_taken(accept),
      .cmd_hold(admin_hold),
      .cmd_status(admin_status),
      .cmd_uncross(admin_uncross),
      .uncross_wait(uncross_wait),
      .uncross_done(uncross_done),
      .uncross_status(uncross_status),
      .uncross_ref_valid(uncross_ref_valid),
      .uncross_ref_price(uncross_ref_price),
      .pipe_empty(pipe_empty),
      .book_idle(book_idle),
      .instr_empty(instr_empty),
      .wheel_empty(wheel_empty),
      .live_entry(event_entry),
      .shadow_entry(admin_shadow),
      .walk_instrument(walk_instrument),
      .walk_dwell(walk_dwell),
      .commit_wr_en(commit_wr_en),
      .commit_wr_cfg(commit_wr_cfg),
      .commit_wr_derived(commit_wr_derived),
      .state_wr_en(state_wr_en),
      .state_wr_instrument(state_wr_instrument),
      .state_wr_state(state_wr_state),
      .ref_wr_en(ref_wr_en),
      .ref_wr_instrument(ref_wr_instrument),
      .ref_wr_price(ref_wr_price),
      .clear_wr_en(clear_wr_en),
      .clear_wr_instrument(clear_wr_instrument),
      .clear_wr_value(clear_wr_value),
      .bucket_shift(bucket_shift),
      .last_commit_status(last_commit_status),
      .last_commit_instrument(last_commit_instrument)
  );

  // A command that waits for the quiet point also waits for the deferred
  // cancels due by its own time, which take effect ahead of it. The wait is
  // shown from the cycle the last earlier event leaves, one cycle ahead of
  // pipe_empty, so book_idle already reflects it there.
  assign admin_wait = ev_valid && admin_event && admin_hold && occupancy_q == '0;
  assign admin_ts   = ev.ts;

  // ---------------------------------------------------------------------------
  // VALIDATION PIPELINE
  // ---------------------------------------------------------------------------
  logic                         result_valid;
  vevent_t                      result;
  logic    [ValidateStages-1:0] stage_valid;

  amp_instr_validate u_validate (
      .clk(clk),
      .rst_n(rst_n),
      .accept_s0(accept),
      .ev_s0(ev),
      .instrument_s0(event_instrument),
      .live_s0(event_entry),
      .admin_status_s0(admin_status),
      .uncross_s0(admin_uncross),
      .out_valid(result_valid),
      .out_vev(result),
      .stage_valid(stage_valid)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT QUEUE
  // ---------------------------------------------------------------------------
  logic                      result_ready;
  logic [OccupancyWidth-1:0] queue_count;

  amp_fifo #(
      .Width($bits(vevent_t)),
      .Depth(OutputDepth)
  ) u_output_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(result_valid),
      .in_ready(result_ready),
      .in_data(result),
      .out_valid(vev_valid),
      .out_ready(vev_ready),
      .out_data(vev),
      .count(queue_count)
  );

endmodule
