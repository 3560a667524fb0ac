// Price ladder: level records, two-level occupancy bitmap, best prices and level search.
module amp_price_ladder
  import amp_pkg::*;
  import amp_ladder_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    ptr_en,
    input  logic                                    ptr_we,
    input  level_addr_t                             ptr_addr,
    input  level_addr_t                             ptr_rd_addr,  // ptr_addr of reads
    input  level_ptr_t                              ptr_wdata,
    output level_ptr_t                              ptr_rdata,
    output logic                                    ptr_rd_occupied,
    input  logic                                    agg_en,
    input  logic                                    agg_we,
    input  level_addr_t                             agg_addr,
    input  agg_qty_t                                agg_wdata,
    output agg_qty_t                                agg_rdata,
    input  logic                                    mrt_en,
    input  logic                                    mrt_we,
    input  level_addr_t                             mrt_addr,
    input  level_mrt_t                              mrt_wdata,
    output level_mrt_t                              mrt_rdata,
    input  bucket_stamp_t                           mrt_rd_stamp,
    input  logic               [    MrtBuckets-1:0] mrt_rd_live_mask,
    output logic                                    mrt_rd_clear,
    input  logic                                    occ_valid,
    output logic                                    occ_ready,
    input  occ_req_t                                occ,
    output best_t                                   best_bid         [NumInstruments],
    output best_t                                   best_ask         [NumInstruments],
    output logic               [NumInstruments-1:0] best_busy,
    input  logic                                    search_valid,
    input  level_search_req_t                       search_req,
    output logic                                    search_resp_valid,
    output level_search_resp_t                      search_resp,
    output logic               [NumInstruments-1:0] instr_empty
);

  localparam int unsigned LevelDepth = 2 ** $bits(level_addr_t);

  // ---------------------------------------------------------------------------
  // LEVEL RECORDS
  // ---------------------------------------------------------------------------
  // Each RAM has an output register, which makes up the two-cycle read. The
  // bitmap is also checked against the live mask before its register, because
  // the stage-6 decision of a mass cancel cannot wait for the realignment.
  level_ptr_t ptr_ram_rdata;
  agg_qty_t   agg_ram_rdata;
  level_mrt_t mrt_ram_rdata;
  logic       ptr_read_q;
  logic       agg_read_q;
  logic       mrt_read_q;

  amp_ram_sp #(
      .Depth(LevelDepth),
      .Width($bits(level_ptr_t))
  ) u_pointer_ram (
      .clk(clk),
      .en(ptr_en),
      .we(ptr_we),
      .addr(ptr_addr),
      .wdata(ptr_wdata),
      .rdata(ptr_ram_rdata)
  );

  amp_ram_sp #(
      .Depth(LevelDepth),
      .Width($bits(agg_qty_t))
  ) u_aggregate_ram (
      .clk(clk),
      .en(agg_en),
      .we(agg_we),
      .addr(agg_addr),
      .wdata(agg_wdata),
      .rdata(agg_ram_rdata)
  );

  amp_ram_sp #(
      .Depth(LevelDepth),
      .Width($bits(level_mrt_t))
  ) u_mrt_ram (
      .clk(clk),
      .en(mrt_en),
      .we(mrt_we),
      .addr(mrt_addr),
      .wdata(mrt_wdata),
      .rdata(mrt_ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_read_q <= 1'b0;
      agg_read_q <= 1'b0;
      mrt_read_q <= 1'b0;
    end else begin
      ptr_read_q <= ptr_en && !ptr_we;
      agg_read_q <= agg_en && !agg_we;
      mrt_read_q <= mrt_en && !mrt_we;
    end
  end

  always_ff @(posedge clk) begin
    if (ptr_read_q) begin
      ptr_rdata <= ptr_ram_rdata;
    end
    if (agg_read_q) begin
      agg_rdata <= agg_ram_rdata;
    end
    if (mrt_read_q) begin
      mrt_rdata    <= mrt_ram_rdata;
      mrt_rd_clear <= (mrt_realign(mrt_ram_rdata, 1'b1, mrt_rd_stamp) & mrt_rd_live_mask) == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // OCCUPANCY AND BEST PRICES
  // ---------------------------------------------------------------------------
  logic      [OccDepth-1:0] summary;
  logic                     write_en;
  occ_addr_t                write_addr;
  occ_word_t                write_data;
  logic                     last_write_valid;
  occ_addr_t                last_write_addr;
  occ_word_t                last_write_data;

  amp_ladder_occupancy u_occupancy (
      .clk(clk),
      .rst_n(rst_n),
      .occ_valid(occ_valid),
      .occ_ready(occ_ready),
      .occ(occ),
      .best_bid(best_bid),
      .best_ask(best_ask),
      .best_busy(best_busy),
      .instr_empty(instr_empty),
      .summary(summary),
      .write_en(write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .last_write_valid(last_write_valid),
      .last_write_addr(last_write_addr),
      .last_write_data(last_write_data)
  );

  // ---------------------------------------------------------------------------
  // OCCUPIED FLAG OF POINTER READS
  // ---------------------------------------------------------------------------
  // A copy of the words of its own, because a pointer read may come in any
  // cycle. The word written in the cycle of the read is forwarded a cycle
  // later, so the flag covers every set or clear accepted before the read.
  // The copy reads at ptr_rd_addr, which leaves out the level writes, to keep
  // the stage-6 write decode off the path into the copy's live bits.
  occ_addr_t  flag_addr;
  occ_addr_t  flag_addr_q;
  level_t     flag_level;
  bit_index_t flag_bit_q;
  occ_word_t  flag_word_data;
  logic       flag_occupied;

  assign flag_level = level_t'(ptr_rd_addr);
  assign flag_addr = occ_addr_of(
      instr_t'(ptr_rd_addr >> (LevelWidth + 1)), ptr_rd_addr[LevelWidth], word_of(flag_level)
  );

  amp_ram_1r1w #(
      .Depth(OccDepth),
      .Width(WordBits)
  ) u_flag_word_ram (
      .clk(clk),
      .rd_en(ptr_en && !ptr_we),
      .rd_addr(flag_addr),
      .rd_data(flag_word_data),
      .wr_en(write_en),
      .wr_addr(write_addr),
      .wr_data(write_data)
  );

  always_ff @(posedge clk) begin
    if (ptr_en && !ptr_we) begin
      flag_addr_q <= flag_addr;
      flag_bit_q  <= flag_level[BitIndexWidth-1:0];
    end
  end

  always_comb begin
    if (last_write_valid && (last_write_addr == flag_addr_q)) begin
      flag_occupied = last_write_data[flag_bit_q];
    end else begin
      flag_occupied = summary[flag_addr_q] && flag_word_data[flag_bit_q];
    end
  end

  always_ff @(posedge clk) begin
    if (ptr_read_q) begin
      ptr_rd_occupied <= flag_occupied;
    end
  end

  // ---------------------------------------------------------------------------
  // LEVEL SEARCH
  // ---------------------------------------------------------------------------
  amp_ladder_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .search_valid(search_valid),
      .search_req(search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp(search_resp),
      .summary(summary),
      .write_en(write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .last_write_data(last_write_data)
  );

endmodule
