// Reject, 64-bit event and per-lane counters of the register block.
module amp_csr_counters
  import amp_pkg::*;
#(
    parameter int unsigned CounterWidth = 32,
    parameter int unsigned WideCounters = 7,
    parameter int unsigned LaneCounters = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    // pulses
    input  logic    [    NumLanes-1:0] lane_reject_pulse,
    input  reason_e                    lane_reject_reason[         NumLanes],
    input  logic                       late_reject_pulse,
    input  reason_e                    late_reject_reason,
    input  logic                       book_reject_pulse,
    input  reason_e                    book_reject_reason,
    input  logic    [WideCounters-1:0] wide_pulse,
    input  logic    [    NumLanes-1:0] lane_pulse        [     LaneCounters],
    // counter values
    output logic    [CounterWidth-1:0] reject_count      [NumReasonCounters],
    output logic    [            63:0] wide_count        [     WideCounters],
    output logic    [            31:0] lane_count        [     LaneCounters][NumLanes]
);

  localparam int unsigned NumSources = NumLanes + 2;  // lanes, late queue, engine
  localparam int unsigned IncrementWidth = $clog2(NumSources + 1);

  typedef logic [IncrementWidth-1:0] increment_t;

  // ---------------------------------------------------------------------------
  // STAGE 1: REGISTER THE PULSES
  // ---------------------------------------------------------------------------
  logic    [  NumSources-1:0] source_valid_s1;
  reason_e                    source_reason_s1[  NumSources];
  logic                       clear_s1;
  logic    [WideCounters-1:0] wide_s1;
  logic    [    NumLanes-1:0] lane_s1         [LaneCounters];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_valid_s1 <= '0;
      clear_s1        <= 1'b0;
      wide_s1         <= '0;
      for (int counter = 0; counter < LaneCounters; counter++) lane_s1[counter] <= '0;
    end else begin
      source_valid_s1 <= {book_reject_pulse, late_reject_pulse, lane_reject_pulse};
      clear_s1        <= clear;
      wide_s1         <= wide_pulse;
      for (int counter = 0; counter < LaneCounters; counter++) begin
        lane_s1[counter] <= lane_pulse[counter];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      source_reason_s1[lane] <= lane_reject_reason[lane];
    end
    source_reason_s1[NumLanes]   <= late_reject_reason;
    source_reason_s1[NumLanes+1] <= book_reject_reason;
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: INCREMENT PER REASON
  // ---------------------------------------------------------------------------
  // Up to one reject per source arrives each cycle, and several may share a reason.
  increment_t                    increment_s2[NumReasonCounters];
  logic                          clear_s2;
  logic       [WideCounters-1:0] wide_s2;
  logic       [    NumLanes-1:0] lane_s2     [     LaneCounters];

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
      clear_s2 <= 1'b0;
      wide_s2  <= '0;
      for (int counter = 0; counter < LaneCounters; counter++) lane_s2[counter] <= '0;
    end else begin
      clear_s2 <= clear_s1;
      wide_s2  <= wide_s1;
      for (int counter = 0; counter < LaneCounters; counter++) begin
        lane_s2[counter] <= lane_s1[counter];
      end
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

  for (genvar counter = 0; counter < WideCounters; counter++) begin : g_wide
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wide_count[counter] <= '0;
      end else if (clear_s2) begin
        wide_count[counter] <= 64'(wide_s2[counter]);
      end else if (wide_s2[counter]) begin
        wide_count[counter] <= wide_count[counter] + 1'b1;
      end
    end
  end

  for (genvar counter = 0; counter < LaneCounters; counter++) begin : g_lane_counter
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_count[counter][lane] <= '0;
        end else if (clear_s2) begin
          lane_count[counter][lane] <= 32'(lane_s2[counter][lane]);
        end else if (lane_s2[counter][lane]) begin
          lane_count[counter][lane] <= lane_count[counter][lane] + 1'b1;
        end
      end
    end
  end

endmodule
