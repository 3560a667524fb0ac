// Next occupied level behind a given level, for the fill loop's look-ahead.
module amp_ladder_search
  import amp_pkg::*;
  import amp_ladder_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              search_valid,
    input  level_search_req_t                 search_req,
    output logic                              search_resp_valid,
    output level_search_resp_t                search_resp,
    input  logic               [OccDepth-1:0] summary,
    input  logic                              write_en,
    input  occ_addr_t                         write_addr,
    input  occ_word_t                         write_data,
    input  occ_word_t                         last_write_data
);

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  // The words are read one cycle after the request, when every occupancy
  // change accepted before the request is in the RAMs. The summary bits of the
  // side are taken with the request and the word written meanwhile is patched
  // in, which keeps the selection by instrument out of the next stage. The
  // patched bit and the mask of the words behind the level are found with the
  // request too, so the next stage only combines them.
  logic              s1_valid_q;
  level_search_req_t s1_q;
  side_summary_t     s1_summary_q;
  side_summary_t     s1_patch_q;
  side_summary_t     s1_behind_mask_q;

  word_index_t       request_word;
  side_summary_t     request_own_mask;
  side_summary_t     request_behind_mask;
  side_summary_t     request_patch;

  always_comb begin
    request_word = word_of(search_req.from_level);
    request_own_mask = side_summary_t'(1) << request_word;
    if (search_req.side) begin
      request_behind_mask = ~(request_own_mask - 1'b1) & ~request_own_mask;
    end else begin
      request_behind_mask = request_own_mask - 1'b1;
    end
    request_patch = '0;
    if (write_en &&
        (write_addr[OccAddrWidth-1:WordIndexWidth] == {search_req.instrument, search_req.side})) begin
      request_patch = side_summary_t'(1) << write_addr[WordIndexWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= search_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid) begin
      s1_q <= search_req;
      s1_summary_q <= summary[occ_addr_of(search_req.instrument, search_req.side, '0)+:NumWords];
      s1_patch_q <= request_patch;
      s1_behind_mask_q <= request_behind_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 1: SUMMARY AND WORD READS
  // ---------------------------------------------------------------------------
  word_index_t   s1_word;
  occ_addr_t     s1_own_addr;
  occ_addr_t     s1_next_addr;
  side_summary_t s1_side_summary;
  side_summary_t s1_behind_words;
  logic          s1_next_found;
  word_index_t   s1_next_word;
  occ_word_t     own_word_data;
  occ_word_t     next_word_data;

  always_comb begin
    s1_word = word_of(s1_q.from_level);
    s1_own_addr = occ_addr_of(s1_q.instrument, s1_q.side, s1_word);
    s1_next_addr = occ_addr_of(s1_q.instrument, s1_q.side, s1_next_word);
    s1_side_summary = (s1_summary_q & ~s1_patch_q) | (s1_patch_q & {NumWords{|last_write_data}});
    s1_behind_words = s1_side_summary & s1_behind_mask_q;
  end

  amp_ladder_encode #(
      .Width(NumWords)
  ) u_next_word (
      .bits(s1_behind_words),
      .highest(!s1_q.side),
      .found(s1_next_found),
      .index(s1_next_word)
  );

  // Two copies of the occupancy words, because both words are read at once.
  amp_ram_1r1w #(
      .Depth(OccDepth),
      .Width(WordBits)
  ) u_own_word_ram (
      .clk(clk),
      .rd_en(s1_valid_q),
      .rd_addr(s1_own_addr),
      .rd_data(own_word_data),
      .wr_en(write_en),
      .wr_addr(write_addr),
      .wr_data(write_data)
  );

  amp_ram_1r1w #(
      .Depth(OccDepth),
      .Width(WordBits)
  ) u_next_word_ram (
      .clk(clk),
      .rd_en(s1_valid_q && s1_next_found),
      .rd_addr(s1_next_addr),
      .rd_data(next_word_data),
      .wr_en(write_en),
      .wr_addr(write_addr),
      .wr_data(write_data)
  );

  logic        s2_valid_q;
  logic        s2_side_q;
  word_index_t s2_word_q;
  bit_index_t  s2_bit_q;
  logic        s2_own_live_q;
  logic        s2_next_found_q;
  word_index_t s2_next_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_side_q       <= s1_q.side;
      s2_word_q       <= s1_word;
      s2_bit_q        <= s1_q.from_level[BitIndexWidth-1:0];
      s2_own_live_q   <= s1_side_summary[s1_word];
      s2_next_found_q <= s1_next_found;
      s2_next_word_q  <= s1_next_word;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: WORD SEARCH
  // ---------------------------------------------------------------------------
  occ_word_t          s2_own_mask;
  occ_word_t          s2_own_behind;
  level_search_resp_t s2_resp;

  always_comb begin
    s2_own_mask = occ_word_t'(1) << s2_bit_q;
    if (!s2_own_live_q) begin
      s2_own_behind = '0;
    end else if (s2_side_q) begin
      s2_own_behind = own_word_data & ~(s2_own_mask - 1'b1) & ~s2_own_mask;
    end else begin
      s2_own_behind = own_word_data & (s2_own_mask - 1'b1);
    end
  end

  amp_ladder_best u_best (
      .primary_word(s2_own_behind),
      .primary_index(s2_word_q),
      .second_valid(s2_next_found_q),
      .second_word(next_word_data),
      .second_index(s2_next_word_q),
      .highest(!s2_side_q),
      .found(s2_resp.found),
      .level(s2_resp.level)
  );

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_resp_valid <= 1'b0;
    end else begin
      search_resp_valid <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      search_resp <= s2_resp;
    end
  end

endmodule
