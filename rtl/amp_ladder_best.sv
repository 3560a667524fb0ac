// First set bit of a primary occupancy word, else of a second word, as a level.
module amp_ladder_best
  import amp_pkg::*;
  import amp_ladder_pkg::*;
(
    input  occ_word_t   primary_word,
    input  word_index_t primary_index,
    input  logic        second_valid,
    input  occ_word_t   second_word,
    input  word_index_t second_index,
    input  logic        highest,
    output logic        found,
    output level_t      level
);

  logic       primary_found;
  bit_index_t primary_bit;
  logic       second_found;
  bit_index_t second_bit;

  amp_ladder_encode #(
      .Width(WordBits)
  ) u_primary (
      .bits(primary_word),
      .highest(highest),
      .found(primary_found),
      .index(primary_bit)
  );

  amp_ladder_encode #(
      .Width(WordBits)
  ) u_second (
      .bits(second_word),
      .highest(highest),
      .found(second_found),
      .index(second_bit)
  );

  always_comb begin
    found = 1'b0;
    level = '0;
    if (primary_found) begin
      found = 1'b1;
      level = level_of(primary_index, primary_bit);
    end else if (second_valid && second_found) begin
      found = 1'b1;
      level = level_of(second_index, second_bit);
    end
  end

endmodule
