// Shift-subtract divider for the reciprocals and band span of a commit.
module amp_instr_recip #(
    parameter int unsigned DividendWidth = 43,
    parameter int unsigned DivisorWidth  = 32,
    parameter int unsigned QuotientWidth = DividendWidth
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic [DividendWidth-1:0] dividend,
    input  logic [ DivisorWidth-1:0] divisor,
    output logic                     busy,
    output logic [QuotientWidth-1:0] quotient,
    output logic [ DivisorWidth-1:0] remainder
);

  localparam int unsigned CountWidth = $clog2(DividendWidth + 1);

  logic [   CountWidth-1:0] steps_left_q;
  logic                     select_phase_q;  // second cycle of a step
  logic [ DivisorWidth-1:0] divisor_q;
  logic [DividendWidth-1:0] work_q;  // dividend bits still to enter, quotient bits behind them
  logic [ DivisorWidth-1:0] partial_q;
  logic [   DivisorWidth:0] trial_q;

  // ---------------------------------------------------------------------------
  // ONE QUOTIENT BIT PER TWO CYCLES
  // ---------------------------------------------------------------------------
  // The subtract and the select take a cycle each, because a 33-bit subtract
  // with the select behind it does not fit one cycle. The partial remainder
  // stays below the divisor, so the borrow alone decides the bit.
  logic [   DivisorWidth:0] shifted;
  logic                     fits;

  assign shifted = {partial_q, work_q[DividendWidth-1]};
  assign fits    = !trial_q[DivisorWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_left_q   <= '0;
      select_phase_q <= 1'b0;
    end else if (start) begin
      steps_left_q   <= CountWidth'(DividendWidth);
      select_phase_q <= 1'b0;
    end else if (busy) begin
      select_phase_q <= !select_phase_q;
      if (select_phase_q) begin
        steps_left_q <= steps_left_q - 1'b1;
      end
    end
  end

  assign busy = steps_left_q != '0;

  always_ff @(posedge clk) begin
    if (start) begin
      divisor_q <= divisor;
      work_q    <= dividend;
      partial_q <= '0;
    end else if (busy && !select_phase_q) begin
      trial_q <= shifted - {1'b0, divisor_q};
    end else if (busy) begin
      work_q    <= {work_q[DividendWidth-2:0], fits};
      partial_q <= fits ? trial_q[DivisorWidth-1:0] : shifted[DivisorWidth-1:0];
    end
  end

  assign quotient  = work_q[QuotientWidth-1:0];
  assign remainder = partial_q;

endmodule
