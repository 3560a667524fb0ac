// Uncross of one instrument: scan and execution passes until the book no longer crosses or stalls.
module amp_auction_uncross
  import amp_pkg::*;
  import amp_core_pkg::*;
#(
    parameter int unsigned LevelReadLatency = 2
) (
    input logic clk,
    input logic rst_n,

    // command
    input logic start,
    input instr_t instrument,
    input event_cfg_t cfg,
    input price_t ref_price,
    input seq_t seq,
    input ts_t ts,
    input logic [MatchIdWidth-1:0] match_id_start,
    output logic busy,
    output logic done,
    output commit_status_e status,
    output logic ref_valid,  // a pass traded, ref_price_out is new
    output price_t ref_price_out,
    output logic [MatchIdWidth-1:0] match_id,

    // best prices of the instrument, settled once no occupancy change is under way
    input best_t best_bid,
    input best_t best_ask,
    input logic  book_settled,

    // price ladder
    output logic               level_rd_en,
    output level_addr_t        level_rd_addr,
    input  level_ptr_t         ptr_rdata,
    input  agg_qty_t           agg_rdata,
    input  logic               ptr_rd_occupied,
    output logic               level_wr_en,
    output level_addr_t        level_wr_addr,
    output level_ptr_t         ptr_wdata,
    output agg_qty_t           agg_wdata,
    output logic               search_valid,
    output level_search_req_t  search_req,
    input  logic               search_resp_valid,
    input  level_search_resp_t search_resp,

    // order store
    output logic        order_rd_en,
    output handle_t     order_rd_addr,
    input  order_rec_t  rec_rdata,
    input  order_qty_t  qty_rdata,
    output logic        qty_wr_en,
    output handle_t     qty_wr_addr,
    output order_qty_t  qty_wdata,
    output logic        lnext_rd_en,
    output handle_t     lnext_rd_addr,
    input  handle_ptr_t lnext_rdata,
    output logic        lnext_wr_en,
    output handle_t     lnext_wr_addr,
    output handle_ptr_t lnext_wdata,
    output logic        lprev_wr_en,
    output handle_t     lprev_wr_addr,
    output handle_ptr_t lprev_wdata,

    // removal of orders
    output logic         dir_req_valid,
    output dir_req_t     dir_req,
    output logic         sess_push,
    output session_req_t sess_push_req,
    output logic         free_push,
    output handle_t      free_push_handle,
    output logic         occ_push,
    output occ_req_t     occ_push_req,

    input logic [5:0] out_room,
    input logic [3:0] sess_room,
    input logic [3:0] free_room,
    input logic [3:0] occ_room,

    output logic      item_valid,
    output book_out_t item,
    output logic      count_fill,
    output logic      count_stp
);

  typedef enum logic [2:0] {
    UNCROSS_IDLE,
    UNCROSS_SCAN,
    UNCROSS_EXEC,
    UNCROSS_SETTLE,
    UNCROSS_CHECK
  } uncross_state_e;

  uncross_state_e                    state_q;
  instr_t                            instrument_q;
  event_cfg_t                        cfg_q;
  price_t                            ref_q;
  seq_t                              seq_q;
  ts_t                               ts_q;
  level_t                            bid_level_q;
  level_t                            ask_level_q;
  logic                              scan_start;
  logic                              scan_busy;
  logic                              scan_done;
  logic                              scan_crossed;
  level_t                            scan_level;
  price_t                            scan_price;
  agg_qty_t                          scan_volume;
  logic                              exec_start;
  logic                              exec_busy;
  logic                              exec_done;
  logic                              exec_filled;
  logic                              exec_changed;
  logic           [MatchIdWidth-1:0] exec_match_id;
  logic           [MatchIdWidth-1:0] match_id_q;
  logic                              book_crosses;

  assign book_crosses = best_bid.valid && best_ask.valid && best_bid.level >= best_ask.level;

  // ---------------------------------------------------------------------------
  // PASSES
  // ---------------------------------------------------------------------------
  // A pass scans, executes and waits for the best prices to settle. Another
  // pass follows while the book crosses and the last one removed an order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= UNCROSS_IDLE;
      done      <= 1'b0;
      status    <= CMT_OK;
      ref_valid <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state_q)
        UNCROSS_IDLE: begin
          if (start) begin
            state_q   <= UNCROSS_CHECK;
            ref_valid <= 1'b0;
          end
        end
        UNCROSS_CHECK: begin
          if (book_settled) begin
            if (book_crosses) begin
              state_q <= UNCROSS_SCAN;
            end else begin
              state_q <= UNCROSS_IDLE;
              status  <= CMT_OK;
              done    <= 1'b1;
            end
          end
        end
        UNCROSS_SCAN: begin
          if (scan_done) begin
            state_q <= UNCROSS_EXEC;
          end
        end
        UNCROSS_EXEC: begin
          if (exec_done) begin
            state_q <= UNCROSS_SETTLE;
            if (exec_filled) begin
              ref_valid <= 1'b1;
            end
          end
        end
        UNCROSS_SETTLE: begin
          if (book_settled) begin
            if (book_crosses && exec_changed) begin
              state_q <= UNCROSS_SCAN;
            end else begin
              state_q <= UNCROSS_IDLE;
              status  <= book_crosses ? CMT_BOOK_CROSSED : CMT_OK;
              done    <= 1'b1;
            end
          end
        end
        default: state_q <= UNCROSS_IDLE;
      endcase
    end
  end

  assign busy = state_q != UNCROSS_IDLE;
  assign scan_start = (state_q == UNCROSS_CHECK && book_settled && book_crosses) ||
                      (state_q == UNCROSS_SETTLE && book_settled && book_crosses && exec_changed);
  assign exec_start = state_q == UNCROSS_SCAN && scan_done;

  always_ff @(posedge clk) begin
    if (state_q == UNCROSS_IDLE && start) begin
      instrument_q <= instrument;
      cfg_q        <= cfg;
      ref_q        <= ref_price;
      seq_q        <= seq;
      ts_q         <= ts;
      match_id_q   <= match_id_start;
    end
    if (scan_start) begin
      bid_level_q <= best_bid.level;
      ask_level_q <= best_ask.level;
    end
    if (state_q == UNCROSS_EXEC && exec_done) begin
      match_id_q <= exec_match_id;
      if (exec_filled) begin
        ref_price_out <= scan_price;
      end
    end
  end

  assign match_id = match_id_q;

  // ---------------------------------------------------------------------------
  // SCAN
  // ---------------------------------------------------------------------------
  logic        scan_rd_en;
  level_addr_t scan_rd_addr;

  amp_auction #(
      .ReadLatency(LevelReadLatency)
  ) u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (scan_start),
      .instrument     (instrument_q),
      .best_bid       (best_bid),
      .best_ask       (best_ask),
      .band_low       (cfg_q.band_low),
      .tick           (cfg_q.tick),
      .ref_price      (ref_q),
      .busy           (scan_busy),
      .done           (scan_done),
      .crossed        (scan_crossed),
      .uncross_level  (scan_level),
      .uncross_price  (scan_price),
      .volume         (scan_volume),
      .agg_rd_en      (scan_rd_en),
      .agg_rd_addr    (scan_rd_addr),
      .agg_rdata      (agg_rdata),
      .agg_rd_occupied(ptr_rd_occupied)
  );

  // ---------------------------------------------------------------------------
  // EXECUTION
  // ---------------------------------------------------------------------------
  logic        exec_rd_en;
  level_addr_t exec_rd_addr;

  amp_auction_exec #(
      .LevelReadLatency(LevelReadLatency)
  ) u_exec (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (exec_start),
      .instrument       (instrument_q),
      .uncross_level    (scan_level),
      .uncross_price    (scan_price),
      .volume           (scan_volume),
      .best_bid         (bid_level_q),
      .best_ask         (ask_level_q),
      .cfg              (cfg_q),
      .seq              (seq_q),
      .ts               (ts_q),
      .match_id_start   (match_id_q),
      .busy             (exec_busy),
      .done             (exec_done),
      .filled_any       (exec_filled),
      .changed_any      (exec_changed),
      .match_id         (exec_match_id),
      .level_rd_en      (exec_rd_en),
      .level_rd_addr    (exec_rd_addr),
      .ptr_rdata        (ptr_rdata),
      .agg_rdata        (agg_rdata),
      .level_wr_en      (level_wr_en),
      .level_wr_addr    (level_wr_addr),
      .ptr_wdata        (ptr_wdata),
      .agg_wdata        (agg_wdata),
      .search_valid     (search_valid),
      .search_req       (search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp      (search_resp),
      .order_rd_en      (order_rd_en),
      .order_rd_addr    (order_rd_addr),
      .rec_rdata        (rec_rdata),
      .qty_rdata        (qty_rdata),
      .qty_wr_en        (qty_wr_en),
      .qty_wr_addr      (qty_wr_addr),
      .qty_wdata        (qty_wdata),
      .lnext_rd_en      (lnext_rd_en),
      .lnext_rd_addr    (lnext_rd_addr),
      .lnext_rdata      (lnext_rdata),
      .lnext_wr_en      (lnext_wr_en),
      .lnext_wr_addr    (lnext_wr_addr),
      .lnext_wdata      (lnext_wdata),
      .lprev_wr_en      (lprev_wr_en),
      .lprev_wr_addr    (lprev_wr_addr),
      .lprev_wdata      (lprev_wdata),
      .dir_req_valid    (dir_req_valid),
      .dir_req          (dir_req),
      .sess_push        (sess_push),
      .sess_push_req    (sess_push_req),
      .free_push        (free_push),
      .free_push_handle (free_push_handle),
      .occ_push         (occ_push),
      .occ_push_req     (occ_push_req),
      .out_room         (out_room),
      .sess_room        (sess_room),
      .free_room        (free_room),
      .occ_room         (occ_room),
      .item_valid       (item_valid),
      .item             (item),
      .count_fill       (count_fill),
      .count_stp        (count_stp)
  );

  // the scan and the execution take turns on the level read port
  assign level_rd_en   = scan_rd_en || exec_rd_en;
  assign level_rd_addr = scan_rd_en ? scan_rd_addr : exec_rd_addr;

  logic unused_busy;

  assign unused_busy = ^{scan_busy, exec_busy, scan_crossed};

endmodule
