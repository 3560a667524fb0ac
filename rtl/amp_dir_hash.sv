// Directory set index of one bank as a two-stage XOR network.
module amp_dir_hash
  import amp_pkg::*;
#(
    parameter logic [31:0] Poly = DirHashPoly0,
    parameter int unsigned Chunks = 4
) (
    input  logic     clk,
    input  logic     key_valid_s0,
    input  dir_key_t key_s0,
    input  logic     partial_valid_s1,
    output dir_set_t set_s2
);

  localparam int unsigned ChunkBits = (DirKeyWidth + Chunks - 1) / Chunks;

  typedef dir_set_t [DirKeyWidth-1:0] column_table_t;

  // The remainder is linear in the key because the CRC starts from zero, so
  // each key bit contributes the remainder of its own unit vector.
  function automatic column_table_t hash_columns();
    column_table_t columns;
    for (int unsigned bit_index = 0; bit_index < DirKeyWidth; bit_index++) begin
      columns[bit_index] = dir_hash(dir_key_t'(1) << bit_index, Poly);
    end
    return columns;
  endfunction

  localparam column_table_t Columns = hash_columns();

  // ---------------------------------------------------------------------------
  // CHUNK PARTIALS
  // ---------------------------------------------------------------------------
  dir_set_t partial_s0[Chunks];
  dir_set_t partial_s1[Chunks];

  always_comb begin
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      partial_s0[chunk] = '0;
      for (int unsigned offset = 0; offset < ChunkBits; offset++) begin
        if (chunk * ChunkBits + offset < DirKeyWidth) begin
          partial_s0[chunk] = partial_s0[chunk] ^
              ({DirSetWidth{key_s0[chunk*ChunkBits+offset]}} & Columns[chunk*ChunkBits+offset]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (key_valid_s0) begin
      partial_s1 <= partial_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // COMBINE
  // ---------------------------------------------------------------------------
  dir_set_t set_s1;

  always_comb begin
    set_s1 = '0;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      set_s1 = set_s1 ^ partial_s1[chunk];
    end
  end

  always_ff @(posedge clk) begin
    if (partial_valid_s1) begin
      set_s2 <= set_s1;
    end
  end

endmodule
