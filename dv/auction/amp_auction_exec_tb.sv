// Testbench of the uncross (scan, execution and repeat) against a queue model of both sides.
`timescale 1ns / 1ps
module amp_auction_exec_tb;
  import amp_pkg::*;

  localparam realtime ClockPeriod = 2.5ns;
  localparam int unsigned WatchdogCycles = 20_000_000;
  localparam int unsigned LevelDepth = 2 ** $bits(level_addr_t);
  localparam int unsigned LevelReadLatency = 2;
  localparam int unsigned SearchLatency = 3;
  localparam int unsigned OutDepth = 16;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned SettleCycles = 3;

  logic clk;

  `include "amp_front_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                  rst_n;
  logic                                  start;
  instr_t                                instrument;
  event_cfg_t                            cfg;
  price_t                                ref_price;
  seq_t                                  seq;
  ts_t                                   ts;
  logic               [MatchIdWidth-1:0] match_id_start;
  logic               [MatchIdWidth-1:0] match_id;
  logic                                  match_take;
  logic                                  busy;
  logic                                  done;
  commit_status_e                        status;
  logic                                  ref_valid;
  price_t                                ref_price_out;
  best_t                                 best_bid;
  best_t                                 best_ask;
  logic                                  book_settled;
  logic                                  level_rd_en;
  level_addr_t                           level_rd_addr;
  level_ptr_t                            ptr_rdata;
  agg_qty_t                              agg_rdata;
  logic                                  ptr_rd_occupied;
  logic                                  level_wr_en;
  level_addr_t                           level_wr_addr;
  level_ptr_t                            ptr_wdata;
  agg_qty_t                              agg_wdata;
  logic                                  search_valid;
  level_search_req_t                     search_req;
  logic                                  search_resp_valid;
  level_search_resp_t                    search_resp;
  logic                                  order_rd_en;
  handle_t                               order_rd_addr;
  order_rec_t                            rec_rdata;
  order_qty_t                            qty_rdata;
  logic                                  qty_wr_en;
  handle_t                               qty_wr_addr;
  order_qty_t                            qty_wdata;
  logic                                  lnext_rd_en;
  handle_t                               lnext_rd_addr;
  handle_ptr_t                           lnext_rdata;
  logic                                  lnext_wr_en;
  handle_t                               lnext_wr_addr;
  handle_ptr_t                           lnext_wdata;
  logic                                  lprev_wr_en;
  handle_t                               lprev_wr_addr;
  handle_ptr_t                           lprev_wdata;
  logic                                  dir_req_valid;
  dir_req_t                              dir_req;
  logic                                  sess_push;
  session_req_t                          sess_push_req;
  logic                                  free_push;
  handle_t                               free_push_handle;
  logic                                  occ_push;
  occ_req_t                              occ_push_req;
  logic               [             5:0] out_room;
  logic               [             3:0] sess_room;
  logic               [             3:0] free_room;
  logic               [             3:0] occ_room;
  logic                                  item_valid;
  book_out_t                             item;
  logic                                  count_fill;
  logic                                  count_stp;

  amp_auction_uncross #(
      .LevelReadLatency(LevelReadLatency)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .instrument       (instrument),
      .cfg              (cfg),
      .ref_price        (ref_price),
      .seq              (seq),
      .ts               (ts),
      .mrt_ts           (ts),
      .match_id         (match_id),
      .match_take       (match_take),
      .busy             (busy),
      .done             (done),
      .status           (status),
      .ref_valid        (ref_valid),
      .ref_price_out    (ref_price_out),
      .best_bid         (best_bid),
      .best_ask         (best_ask),
      .book_settled     (book_settled),
      .level_rd_en      (level_rd_en),
      .level_rd_addr    (level_rd_addr),
      .ptr_rdata        (ptr_rdata),
      .agg_rdata        (agg_rdata),
      .ptr_rd_occupied  (ptr_rd_occupied),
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

  // match ID counter of the match core
  always @(posedge clk) begin
    if (start) match_id <= match_id_start;
    else if (match_take) match_id <= match_id + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // BOOK RAMS
  // ---------------------------------------------------------------------------
  level_ptr_t         ram_ptr       [      LevelDepth];
  agg_qty_t           ram_agg       [      LevelDepth];
  bit                 ram_occupied  [      LevelDepth];
  order_rec_t         ram_rec       [       NumOrders];
  order_qty_t         ram_qty       [       NumOrders];
  handle_ptr_t        ram_next      [       NumOrders];
  handle_ptr_t        ram_prev      [       NumOrders];

  level_addr_t        level_writes  [               $];
  level_ptr_t         level_ptr_q   [LevelReadLatency];
  agg_qty_t           level_agg_q   [LevelReadLatency];
  bit                 level_occ_q   [LevelReadLatency];
  logic               search_valid_q[   SearchLatency];
  level_search_resp_t search_resp_q [   SearchLatency];

  function automatic level_search_resp_t search_model(input level_search_req_t request);
    level_search_resp_t response = '0;
    if (request.side) begin
      for (int level = int'(request.from_level) + 1; level < NumLevels; level++) begin
        if (ram_occupied[{request.instrument, 1'b1, level_t'(level)}]) begin
          return '{found: 1'b1, level: level_t'(level)};
        end
      end
    end else begin
      for (int level = int'(request.from_level) - 1; level >= 0; level--) begin
        if (ram_occupied[{request.instrument, 1'b0, level_t'(level)}]) begin
          return '{found: 1'b1, level: level_t'(level)};
        end
      end
    end
    return response;
  endfunction

  // The ports are single-ported RAMs, so a read and a write of one RAM never meet.
  always @(posedge clk) begin
    if (rst_n) begin
      if (level_rd_en && level_wr_en) fail("level read and write in one cycle");
      if (order_rd_en && qty_wr_en) fail("order read and quantity write in one cycle");
      if (lnext_rd_en && lnext_wr_en) fail("level-next read and write in one cycle");
      if (order_rd_en !== lnext_rd_en || (order_rd_en && order_rd_addr !== lnext_rd_addr)) begin
        fail("order and level-next reads differ");
      end
    end
    level_ptr_q[0] <= level_rd_en ? ram_ptr[level_rd_addr] : level_ptr_q[0];
    level_agg_q[0] <= level_rd_en ? ram_agg[level_rd_addr] : level_agg_q[0];
    level_occ_q[0] <= level_rd_en ? ram_occupied[level_rd_addr] : level_occ_q[0];
    for (int k = 1; k < LevelReadLatency; k++) begin
      level_ptr_q[k] <= level_ptr_q[k-1];
      level_agg_q[k] <= level_agg_q[k-1];
      level_occ_q[k] <= level_occ_q[k-1];
    end
    if (order_rd_en) begin
      rec_rdata <= ram_rec[order_rd_addr];
      qty_rdata <= ram_qty[order_rd_addr];
    end
    if (lnext_rd_en) lnext_rdata <= ram_next[lnext_rd_addr];
    search_valid_q[0] <= rst_n && search_valid;
    search_resp_q[0]  <= search_model(search_req);
    for (int k = 1; k < SearchLatency; k++) begin
      search_valid_q[k] <= search_valid_q[k-1];
      search_resp_q[k]  <= search_resp_q[k-1];
    end
    if (rst_n) begin
      if (level_wr_en) begin
        ram_ptr[level_wr_addr] <= ptr_wdata;
        ram_agg[level_wr_addr] <= agg_wdata;
        level_writes.push_back(level_wr_addr);
      end
      if (qty_wr_en) ram_qty[qty_wr_addr] <= qty_wdata;
      if (lnext_wr_en) ram_next[lnext_wr_addr] <= lnext_wdata;
      if (lprev_wr_en) ram_prev[lprev_wr_addr] <= lprev_wdata;
    end
  end

  assign ptr_rdata         = level_ptr_q[LevelReadLatency-1];
  assign agg_rdata         = level_agg_q[LevelReadLatency-1];
  assign ptr_rd_occupied   = level_occ_q[LevelReadLatency-1];
  assign search_resp_valid = search_valid_q[SearchLatency-1];
  assign search_resp       = search_resp_q[SearchLatency-1];

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  // Each queue drains at its own random rate; the DUT sees the free room.
  int unsigned     drain_percent;
  book_out_t       out_queue                                            [$];
  book_out_t       out_seen                                             [$];
  session_req_t    sess_queue                                           [$];
  handle_t         free_queue                                           [$];
  occ_req_t        occ_queue                                            [$];
  dir_req_t        dir_seen                                             [$];
  session_req_t    sess_seen                                            [$];
  handle_t         free_seen                                            [$];
  int unsigned     settle_count;  // cycles until the best prices settle
  longint unsigned first_fill_cycle;
  longint unsigned last_fill_cycle;
  int unsigned     fill_pulses;
  int unsigned     stp_pulses;

  bit              best_dirty;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_queue.delete();
      sess_queue.delete();
      free_queue.delete();
      occ_queue.delete();
      settle_count = 0;
    end else begin
      // best prices from the occupancy of the last edge, as the ladder gives them once settled
      if (best_dirty) begin
        best_bid <= '0;
        best_ask <= '0;
        for (int level = 0; level < NumLevels; level++) begin
          if (ram_occupied[{instrument, 1'b0, level_t'(level)}]) begin
            best_bid <= '{1'b1, level_t'(level)};
          end
        end
        for (int level = NumLevels - 1; level >= 0; level--) begin
          if (ram_occupied[{instrument, 1'b1, level_t'(level)}]) begin
            best_ask <= '{1'b1, level_t'(level)};
          end
        end
        best_dirty = 1'b0;
      end
      if (out_queue.size() != 0 && $urandom_range(99) < drain_percent) begin
        out_seen.push_back(out_queue.pop_front());
      end
      if (sess_queue.size() != 0 && $urandom_range(99) < drain_percent) begin
        sess_seen.push_back(sess_queue.pop_front());
      end
      if (free_queue.size() != 0 && $urandom_range(99) < drain_percent) begin
        free_seen.push_back(free_queue.pop_front());
      end
      if (occ_queue.size() != 0 && $urandom_range(99) < drain_percent) begin
        automatic occ_req_t request = occ_queue.pop_front();
        if (request.op != OCC_CLEAR) fail("occupancy request other than a clear");
        ram_occupied[{request.instrument, request.side, request.level}] <= 1'b0;
        best_dirty   = 1'b1;
        settle_count = SettleCycles;
      end else if (settle_count != 0) begin
        settle_count--;
      end
      if (item_valid) begin
        if (out_queue.size() >= OutDepth) fail("item pushed into a full output queue");
        out_queue.push_back(item);
      end
      if (sess_push) begin
        if (sess_queue.size() >= QueueDepth) fail("session queue overflow");
        sess_queue.push_back(sess_push_req);
      end
      if (free_push) begin
        if (free_queue.size() >= QueueDepth) fail("free queue overflow");
        free_queue.push_back(free_push_handle);
      end
      if (occ_push) begin
        if (occ_queue.size() >= QueueDepth) fail("occupancy queue overflow");
        occ_queue.push_back(occ_push_req);
        settle_count = SettleCycles;
      end
      if (dir_req_valid) dir_seen.push_back(dir_req);
      if (count_fill) begin
        if (fill_pulses == 0) first_fill_cycle = cycle;
        last_fill_cycle = cycle;
        fill_pulses++;
      end
      if (count_stp) stp_pulses++;
    end
    out_room     <= 6'(OutDepth - out_queue.size());
    sess_room    <= 4'(QueueDepth - sess_queue.size());
    free_room    <= 4'(QueueDepth - free_queue.size());
    occ_room     <= 4'(QueueDepth - occ_queue.size());
    book_settled <= occ_queue.size() == 0 && settle_count == 0 && !best_dirty;
  end

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  `include "amp_auction_model.svh"

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  function automatic string item_text(input book_out_t value);
    if (value.is_md) begin
      return $sformatf(
          "md type %0d side %0d price %0d qty %0d count %0d",
          value.md.mtype,
          value.md.side,
          value.md.price,
          value.md.qty,
          value.md.count
      );
    end
    return $sformatf(
        "report type %0d reason %0d side %0d coid %h price %0d qty %0d leaves %0d filled %0d match %0d",
        value.report.rtype,
        value.report.reason,
        value.report.side,
        value.report.coid,
        value.report.price,
        value.report.qty,
        value.report.leaves,
        value.report.filled,
        value.report.match_id
    );
  endfunction

  task automatic check_outcome(input model_result_t expected);
    int mismatches = 0;
    while (out_queue.size() != 0) out_seen.push_back(out_queue.pop_front());
    while (sess_queue.size() != 0) sess_seen.push_back(sess_queue.pop_front());
    while (free_queue.size() != 0) free_seen.push_back(free_queue.pop_front());
    if (out_seen.size() != expected.items.size()) begin
      fail($sformatf("%0d items, model %0d", out_seen.size(), expected.items.size()));
    end
    for (int k = 0; k < out_seen.size() && k < expected.items.size(); k++) begin
      if (out_seen[k] !== expected.items[k] && mismatches++ < 4) begin
        fail($sformatf(
             "item %0d: %s, model %s", k, item_text(out_seen[k]), item_text(expected.items[k])));
      end
    end
    if (status !== expected.status) begin
      fail($sformatf("status %s, model %s", status.name(), expected.status.name()));
    end
    if (ref_valid !== expected.ref_valid || (ref_valid && ref_price_out !== expected.ref_price)) begin
      fail($sformatf(
           "reference %b %0d, model %b %0d",
           ref_valid,
           ref_price_out,
           expected.ref_valid,
           expected.ref_price
           ));
    end
    if (match_id !== expected.match_id) begin
      fail($sformatf("match ID %0d, model %0d", match_id, expected.match_id));
    end
    if (fill_pulses != expected.fills || stp_pulses != expected.cancels) begin
      fail($sformatf(
           "%0d fill and %0d STP pulses, model %0d and %0d",
           fill_pulses,
           stp_pulses,
           expected.fills,
           expected.cancels
           ));
    end
    check_removals(expected);
    check_book();
  endtask

  // every removed order gave one directory delete, session unlink and free, and its quantity word
  task automatic check_removals(input model_result_t expected);
    bit freed[handle_t];
    if (free_seen.size() != expected.removed.size() || dir_seen.size() != expected.removed.size()
        || sess_seen.size() != expected.removed.size()) begin
      fail($sformatf(
           "%0d frees, %0d deletes, %0d unlinks; model %0d removals",
           free_seen.size(),
           dir_seen.size(),
           sess_seen.size(),
           expected.removed.size()
           ));
      return;
    end
    foreach (free_seen[k]) freed[free_seen[k]] = 1'b1;
    foreach (expected.removed[k]) begin
      model_order_t gone = expected.removed[k];
      bit found_delete = 1'b0;
      bit found_unlink = 1'b0;
      if (!freed.exists(gone.handle)) fail($sformatf("handle %0d not freed", gone.handle));
      foreach (dir_seen[j]) begin
        if (dir_seen[j].op == DIR_DELETE && dir_seen[j].handle == gone.handle &&
            dir_seen[j].key == dir_key(
                3'(gone.rec.lane), gone.rec.session, gone.rec.coid
            )) begin
          found_delete = 1'b1;
        end
      end
      foreach (sess_seen[j]) begin
        if (sess_seen[j].op == SESS_UNLINK && sess_seen[j].handle == gone.handle &&
            sess_seen[j].session == {gone.rec.lane, gone.rec.session[LaneSessionWidth-1:0]} &&
            sess_seen[j].instrument == gone.rec.instrument && sess_seen[j].side == gone.rec.side) begin
          found_unlink = 1'b1;
        end
      end
      if (!found_delete) fail($sformatf("no directory delete for handle %0d", gone.handle));
      if (!found_unlink) fail($sformatf("no session unlink for handle %0d", gone.handle));
      if (ram_qty[gone.handle] !== order_qty_t
'{qty: gone.qty, filled: gone.filled, cancel_pending: 1'b0}
          ) begin
        fail($sformatf("quantity word of removed handle %0d", gone.handle));
      end
    end
  endtask

  // the RAMs hold the model's book: occupancy, level records, links and quantity words
  task automatic check_book();
    for (int side = 0; side < 2; side++) begin
      for (int level = 0; level < NumLevels; level++) begin
        level_addr_t  address = {instrument, side[0], level_t'(level)};
        model_order_t orders                                           [$] = book[side][level];
        handle_t      walk;
        agg_qty_t     sum = '0;
        if (ram_occupied[address] !== (orders.size() != 0)) begin
          fail($sformatf(
               "side %0d level %0d occupied %b, model %0d orders",
               side,
               level,
               ram_occupied[address],
               orders.size()
               ));
          continue;
        end
        if (orders.size() == 0) continue;
        if (ram_ptr[address].head !== orders[0].handle ||
            ram_ptr[address].tail !== orders[$].handle ||
            ram_ptr[address].count !== count_t'(orders.size())) begin
          fail($sformatf(
               "side %0d level %0d record %0d %0d %0d, model %0d %0d %0d",
               side,
               level,
               ram_ptr[address].head,
               ram_ptr[address].tail,
               ram_ptr[address].count,
               orders[0].handle,
               orders[$].handle,
               orders.size()
               ));
        end
        foreach (orders[k]) begin
          sum += agg_qty_t'(orders[k].qty - orders[k].filled);
          if (ram_qty[orders[k].handle] !== order_qty_t
'{orders[k].qty, orders[k].filled, orders[k].pending}
              ) begin
            fail($sformatf("quantity word of resting handle %0d", orders[k].handle));
          end
          if (k != 0 && ram_prev[orders[k].handle] !== handle_ptr_t
'{1'b1, orders[k-1].handle}
              ) begin
            fail($sformatf("previous link of handle %0d", orders[k].handle));
          end
          if (k == 0 && ram_prev[orders[k].handle].valid !== 1'b0) begin
            fail($sformatf("head %0d has a previous link", orders[k].handle));
          end
          if (k + 1 < orders.size() && ram_next[orders[k].handle] !== handle_ptr_t
'{1'b1, orders[k+1].handle}
              ) begin
            fail($sformatf("next link of handle %0d", orders[k].handle));
          end
          if (k + 1 == orders.size() && ram_next[orders[k].handle].valid !== 1'b0) begin
            fail($sformatf("tail %0d has a next link", orders[k].handle));
          end
        end
        if (ram_agg[address] !== sum) begin
          fail($sformatf(
               "side %0d level %0d aggregate %0d, model %0d", side, level, ram_agg[address], sum));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RUN ONE UNCROSS
  // ---------------------------------------------------------------------------
  int unsigned     uncrosses;
  longint unsigned last_cycles;

  task automatic clear_records();
    out_seen.delete();
    dir_seen.delete();
    sess_seen.delete();
    free_seen.delete();
    level_writes.delete();
    fill_pulses = 0;
    stp_pulses  = 0;
  endtask

  task automatic pulse_start();
    longint unsigned started;
    start   = 1'b1;
    started = cycle;
    @(negedge clk);
    start = 1'b0;
    while (!done) @(negedge clk);
    last_cycles = cycle - started;
    // queued removals and items drain before the book is checked
    repeat (40) @(negedge clk);
  endtask

  task automatic run_uncross();
    model_result_t expected;
    expected = model_uncross();
    load_rams();
    clear_records();
    @(negedge clk);
    pulse_start();
    check_outcome(expected);
    uncrosses++;
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_random();
    for (int round = 0; round < 150; round++) begin
      random_cfg(round % 4 == 0 ? STP_OFF : stp_mode_e'($urandom_range(1, 3)));
      random_book($urandom_range(1, 60), $urandom_range(1, 12), $urandom_range(1, 6),
                  $urandom_range(0, 2));
      run_uncross();
    end
  endtask

  task automatic test_stp();
    for (int round = 0; round < 200; round++) begin
      random_cfg(stp_mode_e'(1 + round % 3));
      random_book($urandom_range(1, 30), $urandom_range(1, 6), 2, $urandom_range(0, 2));
      run_uncross();
    end
  endtask

  // One bid of account A at 101 for 10, asks of account A at 99 and of account X at 100.
  task automatic test_dr5();
    for (int round = 0; round < 96; round++) begin
      stp_mode_e mode = stp_mode_e'(round % 4);
      bit bid_first = round[2];
      bit bid_young = round[3];
      bit ask_young = round[4];
      random_cfg(mode);
      cfg.band_low = 90;
      cfg.tick = 1;
      cfg.mrt_mode = (bid_young || ask_young) ? MRT_REJECT : mrt_mode_e'($urandom_range(0, 1));
      cfg.dwell = 1000;
      ts = 50_000;
      ref_price = 100;
      clear_book();
      add_order(0, 11, 10, 16'hA, bid_first ? 10 : 30, bid_young ? ts - 10 : ts - 5000);
      add_order(1, 9, 10, 16'hA, bid_first ? 20 : 10, ask_young ? ts - 10 : ts - 5000);
      add_order(1, 10, $urandom_range(1) ? 10 : 4, 16'h58, 40, ts - 5000);
      run_uncross();
      if (mode == STP_OFF && status !== CMT_OK) fail("DR-5 book without STP");
    end
  endtask

  task automatic test_backpressure();
    drain_percent = 8;
    for (int round = 0; round < 40; round++) begin
      random_cfg(stp_mode_e'($urandom_range(3)));
      random_book($urandom_range(20, 60), $urandom_range(1, 8), $urandom_range(1, 6), 1);
      run_uncross();
    end
  endtask

  // reset in mid-uncross, then a start in the first cycle after reset
  task automatic test_reset();
    for (int round = 0; round < 30; round++) begin
      model_result_t expected;
      random_cfg(stp_mode_e'($urandom_range(3)));
      random_book(40, 6, 4, 1);
      void'(model_uncross());
      load_rams();
      @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      repeat ($urandom_range(1, 300)) @(negedge clk);
      #(ClockPeriod / 4);
      rst_n = 1'b0;
      #(ClockPeriod / 4);
      if (busy || done) fail("busy or done in reset");
      random_cfg(stp_mode_e'($urandom_range(3)));
      random_book($urandom_range(1, 40), 6, 4, 1);
      expected = model_uncross();
      load_rams();
      clear_records();
      @(negedge clk);
      rst_n = 1'b1;
      pulse_start();
      check_outcome(expected);
      uncrosses++;
    end
  endtask

  // cycles per further fill within a level and across single-order levels
  task automatic test_rate();
    longint unsigned span;
    drain_percent = 100;
    random_cfg(STP_OFF);
    clear_book();
    for (int k = 0; k < 200; k++) begin
      add_order(0, 300, 5, 16'(k), 2 * k + 1, 0);
      add_order(1, 200, 5, 16'(k + 1000), 2 * k + 2, 0);
    end
    run_uncross();
    span = last_fill_cycle - first_fill_cycle;
    $display("MEASURE auction_exec_cycles_per_fill_level %0.2f", real'(span) / (fill_pulses - 1));
    $display("MEASURE auction_exec_cycles_200_fills %0d", last_cycles);
    random_cfg(STP_OFF);
    clear_book();
    for (int k = 0; k < 200; k++) begin
      add_order(0, 300 - k, 5, 16'(k), 2 * k + 1, 0);
      add_order(1, 100 + k, 5, 16'(k + 1000), 2 * k + 2, 0);
    end
    run_uncross();
    span = last_fill_cycle - first_fill_cycle;
    $display("MEASURE auction_exec_cycles_per_fill_across %0.2f", real'(span) / (fill_pulses - 1));
    if (span > 6 * (fill_pulses - 1)) fail("more than six cycles per further fill");
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    rst_n = 1'b0;
    start = 1'b0;
    drain_percent = 70;
    instrument = '0;
    cfg = '0;
    clear_book();
    for (int handle = 0; handle < NumOrders; handle++) begin
      ram_rec[handle] = order_rec_t'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      ram_qty[handle] = order_qty_t'({$urandom(), $urandom(), $urandom()});
      ram_next[handle] = handle_ptr_t'($urandom());
      ram_prev[handle] = handle_ptr_t'($urandom());
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "random": test_random();
      "stp": test_stp();
      "dr5": test_dr5();
      "backpressure": test_backpressure();
      "reset": test_reset();
      "rate": test_rate();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%0d uncrosses checked", uncrosses);
    foreach (status_seen[value]) $display("  %s: %0d", value.name(), status_seen[value]);
    $display("  %0d fills, %0d self-trade cancels, %0d passed over, %0d passes", total_fills,
             total_cancels, total_keeps, total_passes);
    finish_test();
  end

endmodule
