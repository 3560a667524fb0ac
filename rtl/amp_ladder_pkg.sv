// Occupancy word layout of the price ladder.
package amp_ladder_pkg;
  import amp_pkg::*;

  localparam int unsigned WordBits = (NumLevels < 32) ? NumLevels : 32;  // levels per word
  localparam int unsigned NumWords = NumLevels / WordBits;  // words per instrument and side
  localparam int unsigned BitIndexWidth = $clog2(WordBits);
  localparam int unsigned WordIndexWidth = (NumWords > 1) ? $clog2(NumWords) : 1;
  localparam int unsigned OccAddrWidth = InstrWidth + 1 + WordIndexWidth;
  localparam int unsigned OccDepth = 2 ** OccAddrWidth;

  typedef logic [OccAddrWidth-1:0] occ_addr_t;  // {instrument, side, word}
  typedef logic [WordBits-1:0] occ_word_t;
  typedef logic [NumWords-1:0] side_summary_t;
  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [BitIndexWidth-1:0] bit_index_t;

  // The level is widened before the shift, which covers a single word per side.
  function automatic word_index_t word_of(input level_t level);
    return WordIndexWidth'((LevelWidth + 1)'(level) >> BitIndexWidth);
  endfunction

  function automatic level_t level_of(input word_index_t word, input bit_index_t position);
    return LevelWidth'({word, position});
  endfunction

  function automatic occ_addr_t occ_addr_of(input instr_t instrument, input logic side,
                                            input word_index_t word);
    return {instrument, side, word};
  endfunction

endpackage
