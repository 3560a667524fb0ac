// Priority encoder returning the highest or the lowest set bit.
module amp_ladder_encode #(
    parameter  int unsigned Width      = 32,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] bits,
    input  logic                  highest,
    output logic                  found,
    output logic [IndexWidth-1:0] index
);

  always_comb begin
    found = |bits;
    index = '0;
    if (highest) begin
      for (int unsigned position = 0; position < Width; position++) begin
        if (bits[position]) begin
          index = IndexWidth'(position);
        end
      end
    end else begin
      for (int position = Width - 1; position >= 0; position--) begin
        if (bits[position]) begin
          index = IndexWidth'(position);
        end
      end
    end
  end

endmodule
