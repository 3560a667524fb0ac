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
  logic [ DivisorWidth-1:0] divisor_q;
  logic [DividendWidth-1:0] work_q;  // dividend bits still to enter, quotient bits behind them
  logic [ DivisorWidth-1:0] partial_q;

  // ---------------------------------------------------------------------------
  // ONE QUOTIENT BIT PER CYCLE
  // ---------------------------------------------------------------------------
  // The partial remainder stays below the divisor, so the borrow alone decides the bit.
  logic [   DivisorWidth:0] shifted;
  logic [   DivisorWidth:0] trial;
  logic                     fits;

  assign shifted = {partial_q, work_q[DividendWidth-1]};
  assign trial   = shifted - {1'b0, divisor_q};
  assign fits    = !trial[DivisorWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_left_q <= '0;
    end else if (start) begin
      steps_left_q <= CountWidth'(DividendWidth);
    end else if (busy) begin
      steps_left_q <= steps_left_q - 1'b1;
    end
  end

  assign busy = steps_left_q != '0;

  always_ff @(posedge clk) begin
    if (start) begin
      divisor_q <= divisor;
      work_q    <= dividend;
      partial_q <= '0;
    end else if (busy) begin
      work_q    <= {work_q[DividendWidth-2:0], fits};
      partial_q <= fits ? trial[DivisorWidth-1:0] : shifted[DivisorWidth-1:0];
    end
  end

  assign quotient  = work_q[QuotientWidth-1:0];
  assign remainder = partial_q;

endmodule
