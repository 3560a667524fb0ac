// One parallel CRC-32 step over a 64-bit ingress beat or its low half.
module amp_lane_crc
  import amp_pkg::*;
(
    input  logic [                31:0] crc_in,
    input  logic [IngressDataWidth-1:0] data,
    input  logic                        half,
    output logic [                31:0] crc_out
);

  localparam int unsigned CrcWidth = 32;
  localparam int unsigned TermWidth = CrcWidth + IngressDataWidth;

  // STEP MATRICES
  // Each next-state bit is the parity of a fixed set of state and data bits.
  // The sets are found at elaboration by running the bit-serial reflected CRC
  // on unit vectors, so synthesis sees only balanced XOR trees.
  function automatic logic [CrcWidth-1:0][TermWidth-1:0] step_masks(input int unsigned bits);
    logic [CrcWidth-1:0][TermWidth-1:0] masks;
    logic [CrcWidth-1:0] poly_reflected;
    logic [CrcWidth-1:0] state;
    logic [IngressDataWidth-1:0] word;
    logic feedback;
    for (int i = 0; i < CrcWidth; i++) begin
      poly_reflected[i] = CrcPoly[CrcWidth-1-i];
    end
    masks = '0;
    for (int term = 0; term < TermWidth; term++) begin
      {word, state} = TermWidth'(1) << term;
      for (int i = 0; i < bits; i++) begin
        feedback = state[0] ^ word[i];
        state = (state >> 1) ^ (feedback ? poly_reflected : '0);
      end
      for (int k = 0; k < CrcWidth; k++) begin
        masks[k][term] = state[k];
      end
    end
    return masks;
  endfunction

  localparam logic [CrcWidth-1:0][TermWidth-1:0] FullMasks = step_masks(IngressDataWidth);
  localparam logic [CrcWidth-1:0][TermWidth-1:0] HalfMasks = step_masks(IngressDataWidth / 2);

  // PARITY TREES
  logic [TermWidth-1:0] terms;
  logic [ CrcWidth-1:0] crc_full;
  logic [ CrcWidth-1:0] crc_half;

  assign terms = {data, crc_in};

  always_comb begin
    for (int k = 0; k < CrcWidth; k++) begin
      crc_full[k] = ^(FullMasks[k] & terms);
      crc_half[k] = ^(HalfMasks[k] & terms);
    end
  end

  assign crc_out = half ? crc_half : crc_full;

endmodule
