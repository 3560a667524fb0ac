// Occupancy set and clear with the summary bits and the best bid and ask of every instrument.
module amp_ladder_occupancy
  import amp_pkg::*;
  import amp_ladder_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           occ_valid,
    output logic                           occ_ready,
    input  occ_req_t                       occ,
    output best_t                          best_bid        [NumInstruments],
    output best_t                          best_ask        [NumInstruments],
    output logic      [NumInstruments-1:0] best_busy,
    output logic      [NumInstruments-1:0] instr_empty,
    output logic      [      OccDepth-1:0] summary,
    output logic                           write_en,
    output occ_addr_t                      write_addr,
    output occ_word_t                      write_data,
    output logic                           last_write_valid,
    output occ_addr_t                      last_write_addr,
    output occ_word_t                      last_write_data
);

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic          [OccDepth-1:0] summary_q;  // word holds a set bit
  best_t                        best_bid_q                         [NumInstruments];
  best_t                        best_ask_q                         [NumInstruments];

  // set or clear, one cycle after acceptance, with the best level and the
  // summary bits of its side as they were at acceptance
  logic                         s1_valid_q;
  occ_req_t                     s1_q;
  best_t                        s1_best_q;
  side_summary_t                s1_summary_q;

  // compares made at acceptance against the writes of that cycle
  logic                         s1_best_match_q;
  logic                         s1_same_word_q;
  side_summary_t                s1_patch_q;

  // best price written in the previous cycle
  logic                         last_best_valid_q;
  best_t                        last_best_q;

  // best price write of this cycle
  logic                         best_we;
  instr_t                       best_instrument;
  logic                         best_side;
  best_t                        best_value;

  // best level emptied, search one cycle later
  logic                         s2_valid_q;
  instr_t                       s2_instrument_q;
  logic                         s2_side_q;
  word_index_t                  s2_word_q;
  occ_word_t                    s2_new_word_q;
  logic                         s2_other_found_q;
  word_index_t                  s2_other_word_q;

  logic                         last_write_valid_q;
  occ_addr_t                    last_write_addr_q;
  occ_word_t                    last_write_data_q;

  // ---------------------------------------------------------------------------
  // WORD COPY OF THE SET AND CLEAR PATH
  // ---------------------------------------------------------------------------
  logic                         accept;
  logic                         copy_rd_en;
  occ_addr_t                    copy_rd_addr;
  occ_word_t                    copy_rd_data;
  logic                         s1_hit;
  logic                         other_found;
  word_index_t                  other_word;

  assign accept = occ_valid && occ_ready;
  assign occ_ready = !s1_hit;

  // The clear of a best level reads the next best word in the same cycle,
  // so no new request may take the read port then.
  always_comb begin
    copy_rd_en   = accept;
    copy_rd_addr = occ_addr_of(occ.instrument, occ.side, word_of(occ.level));
    if (s1_hit) begin
      copy_rd_en   = other_found;
      copy_rd_addr = occ_addr_of(s1_q.instrument, s1_q.side, other_word);
    end
  end

  amp_ram_1r1w #(
      .Depth(OccDepth),
      .Width(WordBits)
  ) u_word_ram (
      .clk(clk),
      .rd_en(copy_rd_en),
      .rd_addr(copy_rd_addr),
      .rd_data(copy_rd_data),
      .wr_en(write_en),
      .wr_addr(write_addr),
      .wr_data(write_data)
  );

  // ---------------------------------------------------------------------------
  // STAGE 1: WORD UPDATE
  // ---------------------------------------------------------------------------
  // The best level and the summary bits were taken at acceptance, which keeps
  // the wide selection by instrument out of this stage. A best level or word
  // written in the cycle of the acceptance is patched in here. A word written
  // in the previous cycle is not yet in the RAM output, and a word whose
  // summary bit is clear reads as zero. The address compares against that
  // write were made at acceptance, which keeps them off the write data path.
  occ_addr_t     s1_addr;
  word_index_t   s1_word;
  occ_word_t     s1_old_word;
  occ_word_t     s1_mask;
  occ_word_t     s1_new_word;
  best_t         s1_best;
  logic          s1_better;
  side_summary_t s1_side_summary;
  side_summary_t s1_other_words;

  always_comb begin
    s1_word = word_of(s1_q.level);
    s1_addr = occ_addr_of(s1_q.instrument, s1_q.side, s1_word);

    s1_best = (last_best_valid_q && s1_best_match_q) ? last_best_q : s1_best_q;
    s1_side_summary = (s1_summary_q & ~s1_patch_q) | (s1_patch_q & {NumWords{|last_write_data_q}});

    if (s1_same_word_q) begin
      s1_old_word = last_write_data_q;
    end else begin
      s1_old_word = s1_summary_q[s1_word] ? copy_rd_data : '0;
    end
    s1_mask = occ_word_t'(1) << s1_q.level[BitIndexWidth-1:0];
    s1_new_word = (s1_q.op == OCC_SET) ? (s1_old_word | s1_mask) : (s1_old_word & ~s1_mask);

    if (!s1_best.valid) begin
      s1_better = 1'b1;
    end else if (s1_q.side) begin
      s1_better = s1_q.level < s1_best.level;
    end else begin
      s1_better = s1_q.level > s1_best.level;
    end
    s1_hit = s1_valid_q && (s1_q.op == OCC_CLEAR) && s1_best.valid && (s1_best.level == s1_q.level);
    s1_other_words = s1_side_summary & ~(side_summary_t'(1) << s1_word);
  end

  // next best word besides the one being cleared
  amp_ladder_encode #(
      .Width(NumWords)
  ) u_other_word (
      .bits(s1_other_words),
      .highest(!s1_q.side),
      .found(other_found),
      .index(other_word)
  );

  assign write_en   = s1_valid_q;
  assign write_addr = s1_addr;
  assign write_data = s1_new_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q         <= 1'b0;
      s2_valid_q         <= 1'b0;
      last_write_valid_q <= 1'b0;
      summary_q          <= '0;
    end else begin
      s1_valid_q         <= accept;
      s2_valid_q         <= s1_hit;
      last_write_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        summary_q[s1_addr] <= |s1_new_word;
      end
    end
  end

  // compares against the writes of the acceptance cycle
  logic          accept_same_side;
  logic          accept_best_match;
  side_summary_t accept_patch;

  assign accept_same_side = s1_valid_q &&
      (s1_addr[OccAddrWidth-1:WordIndexWidth] == {occ.instrument, occ.side});
  assign accept_best_match = (best_instrument == occ.instrument) && (best_side == occ.side);
  assign accept_patch = accept_same_side ? side_summary_t'(1) << s1_word : '0;

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_q            <= occ;
      s1_best_q       <= occ.side ? best_ask_q[occ.instrument] : best_bid_q[occ.instrument];
      s1_summary_q    <= summary_q[occ_addr_of(occ.instrument, occ.side, '0)+:NumWords];
      s1_best_match_q <= accept_best_match;
      s1_same_word_q  <= accept_same_side && (s1_word == word_of(occ.level));
      s1_patch_q      <= accept_patch;
    end
    if (s1_valid_q) begin
      last_write_addr_q <= s1_addr;
      last_write_data_q <= s1_new_word;
    end
    if (s1_hit) begin
      s2_instrument_q  <= s1_q.instrument;
      s2_side_q        <= s1_q.side;
      s2_word_q        <= s1_word;
      s2_new_word_q    <= s1_new_word;
      s2_other_found_q <= other_found;
      s2_other_word_q  <= other_word;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: BEST SEARCH
  // ---------------------------------------------------------------------------
  // The cleared word, just written, stays the best word while it holds a bit;
  // otherwise the word read in stage 1 is.
  best_t s2_best;

  amp_ladder_best u_best (
      .primary_word(s2_new_word_q),
      .primary_index(s2_word_q),
      .second_valid(s2_other_found_q),
      .second_word(copy_rd_data),
      .second_index(s2_other_word_q),
      .highest(!s2_side_q),
      .found(s2_best.valid),
      .level(s2_best.level)
  );

  // ---------------------------------------------------------------------------
  // BEST PRICES
  // ---------------------------------------------------------------------------
  // Stage 1 and stage 2 never hold work at once, because a best-level clear
  // in stage 1 blocks acceptance for that cycle.
  always_comb begin
    best_we         = s1_valid_q && (s1_q.op == OCC_SET) && s1_better;
    best_instrument = s1_q.instrument;
    best_side       = s1_q.side;
    best_value      = '{valid: 1'b1, level: s1_q.level};
    if (s2_valid_q) begin
      best_we         = 1'b1;
      best_instrument = s2_instrument_q;
      best_side       = s2_side_q;
      best_value      = s2_best;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned instrument = 0; instrument < NumInstruments; instrument++) begin
        best_bid_q[instrument] <= '0;
        best_ask_q[instrument] <= '0;
      end
      last_best_valid_q <= 1'b0;
    end else begin
      last_best_valid_q <= best_we;
      if (best_we && best_side) begin
        best_ask_q[best_instrument] <= best_value;
      end
      if (best_we && !best_side) begin
        best_bid_q[best_instrument] <= best_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (best_we) begin
      last_best_q <= best_value;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned instrument = 0; instrument < NumInstruments; instrument++) begin
      best_bid[instrument] = best_bid_q[instrument];
      best_ask[instrument] = best_ask_q[instrument];
      best_busy[instrument] = (s1_valid_q && (32'(s1_q.instrument) == instrument)) ||
          (s2_valid_q && (32'(s2_instrument_q) == instrument));
      instr_empty[instrument] = ~|summary_q[occ_addr_of(instr_t'(instrument), 1'b0, '0)+:NumWords]
          && ~|summary_q[occ_addr_of(instr_t'(instrument), 1'b1, '0)+:NumWords];
    end
  end

  assign summary          = summary_q;
  assign last_write_valid = last_write_valid_q;
  assign last_write_addr  = last_write_addr_q;
  assign last_write_data  = last_write_data_q;

endmodule
