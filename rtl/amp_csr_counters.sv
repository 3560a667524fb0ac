// Reject, event, fill and accepted-message counters of the register block.
module amp_csr_counters
  import amp_pkg::*;
#(
    parameter int unsigned CounterWidth = 32
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    // pulses
    input  logic        [    NumLanes-1:0] lane_accept_pulse,
    input  logic        [    NumLanes-1:0] lane_reject_pulse,
    input  reason_e                        lane_reject_reason[         NumLanes],
    input  logic                           late_reject_pulse,
    input  reason_e                        late_reject_reason,
    input  book_count_t                    book_count,
    // counter values
    output logic        [CounterWidth-1:0] reject_count      [NumReasonCounters],
    output logic        [            63:0] event_count,
    output logic        [            63:0] fill_count,
    output logic        [            31:0] accept_count      [         NumLanes]
);

  localparam int unsigned NumSources = NumLanes + 2;  // lanes, late queue, engine
  localparam int unsigned IncrementWidth = $clog2(NumSources + 1);

  typedef logic [IncrementWidth-1:0] increment_t;

  // ---------------------------------------------------------------------------
  // STAGE 1: REGISTER THE PULSES
  // ---------------------------------------------------------------------------
  logic    [NumSources-1:0] source_valid_s1;
  reason_e                  source_reason_s1[NumSources];
  logic                     clear_s1;
  logic                     event_s1;
  logic                     fill_s1;
  logic    [  NumLanes-1:0] accept_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_valid_s1 <= '0;
      clear_s1        <= 1'b0;
      event_s1        <= 1'b0;
      fill_s1         <= 1'b0;
      accept_s1       <= '0;
    end else begin
      source_valid_s1 <= {book_count.reject, late_reject_pulse, lane_reject_pulse};
      clear_s1        <= clear;
      event_s1        <= book_count.event_done;
      fill_s1         <= book_count.fill;
      accept_s1       <= lane_accept_pulse;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      source_reason_s1[lane] <= lane_reject_reason[lane];
    end
    source_reason_s1[NumLanes]   <= late_reject_reason;
    source_reason_s1[NumLanes+1] <= book_count.reason;
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: INCREMENT PER REASON
  // ---------------------------------------------------------------------------
  // Up to one reject per source arrives each cycle, and several may share a reason.
  increment_t                increment_s2[NumReasonCounters];
  logic                      clear_s2;
  logic                      event_s2;
  logic                      fill_s2;
  logic       [NumLanes-1:0] accept_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int reason = 0; reason < NumReasonCounters; reason++) increment_s2[reason] <= '0;
    end else begin
      for (int reason = 0; reason < NumReasonCounters; reason++) begin
        increment_t hits;
        hits = '0;
        for (int source = 0; source < NumSources; source++) begin
          if (source_valid_s1[source] && source_reason_s1[source] == reason_e'(reason)) begin
            hits = hits + 1'b1;
          end
        end
        increment_s2[reason] <= hits;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_s2  <= 1'b0;
      event_s2  <= 1'b0;
      fill_s2   <= 1'b0;
      accept_s2 <= '0;
    end else begin
      clear_s2  <= clear_s1;
      event_s2  <= event_s1;
      fill_s2   <= fill_s1;
      accept_s2 <= accept_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: COUNTERS
  // ---------------------------------------------------------------------------
  // A clear starts each counter from the increment of its own cycle, so nothing
  // that arrives together with the clear is lost.
  for (genvar reason = 0; reason < NumReasonCounters; reason++) begin : g_reject
    logic [CounterWidth:0] sum;

    assign sum = {1'b0, reject_count[reason]} + (CounterWidth + 1)'(increment_s2[reason]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reject_count[reason] <= '0;
      end else if (clear_s2) begin
        reject_count[reason] <= CounterWidth'(increment_s2[reason]);
      end else if (increment_s2[reason] != '0) begin
        reject_count[reason] <= sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count <= '0;
      fill_count  <= '0;
    end else if (clear_s2) begin
      event_count <= 64'(event_s2);
      fill_count  <= 64'(fill_s2);
    end else begin
      if (event_s2) event_count <= event_count + 1'b1;
      if (fill_s2) fill_count <= fill_count + 1'b1;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_accept
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        accept_count[lane] <= '0;
      end else if (clear_s2) begin
        accept_count[lane] <= 32'(accept_s2[lane]);
      end else if (accept_s2[lane]) begin
        accept_count[lane] <= accept_count[lane] + 1'b1;
      end
    end
  end

endmodule
