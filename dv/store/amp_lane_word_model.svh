// Lane word read as the session unit gives it, from the session lists of the including module.
function automatic lane_word_rd_t model_lane_word(lane_word_addr_t address);
  lane_word_rd_t word = '0;
  int unsigned   lane = address / (2 ** SessionWordWidth);
  int unsigned   index = address % (2 ** SessionWordWidth);
  for (int unsigned w = 0; w < SessionWordsPerLane; w++) begin
    for (int unsigned b = 0; b < SessionWordBits; b++) begin
      if (session_list[lane*SessionsPerLane+w*SessionWordBits+b].size() != 0) begin
        word.word_summary[w] = 1'b1;
        if (w == index) word.order_flags[b] = 1'b1;
      end
    end
  end
  return word;
endfunction
