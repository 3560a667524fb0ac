// Match-core cases of the engine testbench, checked against the reference model.
package amp_book_core_pkg;
  import amp_pkg::*;
  import amp_ref_model_pkg::*;
  import amp_book_pkg::*;

  class amp_book_core_env extends amp_book_env;

    // every instrument: band 1000 up to BandHigh, tick 1, lot 1
    localparam int BandHigh = 1000 + NumLevels - 1;
    localparam int Mid = 1000 + NumLevels / 2;

    // ---------------------------------------------------------------------------
    // MEASUREMENT PROBES
    // ---------------------------------------------------------------------------
    longint unsigned fill_cycles                        [$];
    longint unsigned resting_cycles                     [$];
    longint unsigned rate_seq;
    int              stp_pulses;

    // by event sequence number
    longint unsigned core_cycle[longint unsigned];
    longint unsigned first_fill_cycle[longint unsigned];

    virtual function void sample_cycle();
      book_out_t item = vif.book_out;
      if (!vif.rst_n || !vif.sweep_done) return;
      if (vif.core_take) core_cycle[vif.core_seq] = cycle;
      if (vif.count.stp_cancel) stp_pulses++;
      if (!vif.out_valid || !vif.out_ready || item.is_md) return;
      if (item.report.rtype == RPT_FILL) begin
        if (!first_fill_cycle.exists(item.report.event_seq))
          first_fill_cycle[item.report.event_seq] = cycle;
        fill_cycles.push_back(cycle);
      end
      if (item.report.event_seq == rate_seq && item.report.side == 2'(Sell))
        resting_cycles.push_back(cycle);
    endfunction

    // ---------------------------------------------------------------------------
    // STIMULUS AT GIVEN TIMES
    // ---------------------------------------------------------------------------
    function void add_at(int lane, int session, int instrument, int side, order_type_e order_type,
                         longint unsigned coid, int price, int unsigned qty, longint unsigned ts);
      at(ts);
      add(lane, session, instrument, side, order_type, coid, price, qty);
    endfunction

    function void cancel_at(int lane, int session, int instrument, int side, longint unsigned coid,
                            longint unsigned ts);
      at(ts);
      cancel(lane, session, instrument, side, coid);
    endfunction

    function void replace_at(int lane, int session, int instrument, int side, longint unsigned coid,
                             int price, int unsigned qty, longint unsigned ts);
      at(ts);
      replace(lane, session, instrument, side, coid, price, qty);
    endfunction

    task setup_books(int instruments, int unsigned dwell = 0, mrt_mode_e mode = MRT_OFF);
      for (int i = 0; i < instruments && i < NumInstruments; i++)
        start_instrument(i, make_cfg(1, 1, 1000, NumLevels, 1_000_000, dwell, mode));
      for (int lane = 0; lane < 2; lane++)
        for (int session = 0; session < 2; session++) open_session(lane, session);
    endtask

    // ===========================================================================
    // DIRECTED BOOKS
    // ===========================================================================
    task test_basic();
      longint unsigned t;
      setup_books(2);
      t = now_ts;
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h11, 1100, 10, t + 10);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h12, 1100, 20, t + 20);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h13, 1200, 5, t + 30);
      add_at(0, 1, 1, Buy, ORD_LIMIT, 'h14, 1050, 7, t + 40);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h11, 1101, 10, t + 50);
      expect_reject("duplicate", RSN_DUPLICATE_ID);
      cancel_at(0, 0, 0, Buy, 'h12, t + 60);
      cancel_at(0, 0, 0, Buy, 'h12, t + 70);
      expect_reject("cancelled already", RSN_UNKNOWN_ID);
      cancel_at(0, 0, 0, Sell, 'h11, t + 80);
      expect_reject("side mismatch", RSN_MISMATCH);
      replace_at(0, 0, 0, Buy, 'h11, 1100, 4, t + 90);  // keeps its place
      replace_at(0, 1, 1, Buy, 'h14, 1060, 7, t + 100);  // moves
      add_at(3, 0, 0, Buy, ORD_LIMIT, 'h15, 1100, 10, t + 110);
      expect_reject("closed session", RSN_SESSION_CLOSED);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h16, 999, 10, t + 120);
      expect_reject("below the band", RSN_PRICE_BAND);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h17, 1100, 0, t + 130);
      expect_reject("zero quantity", RSN_QTY_ZERO);
      cancel_at(0, 0, 0, Buy, 'h11, t + 140);
      cancel_at(1, 0, 0, Sell, 'h13, t + 150);
      cancel_at(0, 1, 1, Buy, 'h14, t + 160);
      close_session(1, 1);
      add_at(1, 1, 0, Buy, ORD_LIMIT, 'h18, 1100, 10, t + 170);
      expect_reject("session closed by admin", RSN_SESSION_CLOSED);
    endtask

    task test_fills();
      longint unsigned t;
      setup_books(1);
      t = now_ts;
      // asks at 1200 (3 orders) and 1201, 1203
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h21, 1200, 10, t + 1);
      add_at(1, 1, 0, Sell, ORD_LIMIT, 'h22, 1200, 20, t + 2);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h23, 1200, 30, t + 3);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h24, 1201, 5, t + 4);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h25, 1203, 50, t + 5);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h31, 1200, 4, t + 6);
      expect_kinds("partial fill of the first order", "AFF/TL");
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h32, 1201, 60, t + 7);
      expect_kinds("rest of 1200 and part of 1201", "AFFFFFFFF/TTTLTL");
      add_at(0, 1, 0, Buy, ORD_LIMIT, 'h33, 1205, 100, t + 8);
      expect_kinds("sweep of 1201 and 1203, rest at 1205", "AFFFF/TLTLL");
      add_at(1, 1, 0, Sell, ORD_LIMIT, 'h34, 1100, 30, t + 9);
      cancel_at(0, 1, 0, Buy, 'h33, t + 10);
    endtask

    task test_types();
      longint unsigned t;
      setup_books(1);
      t = now_ts;
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h41, 1200, 10, t + 1);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h42, 1202, 10, t + 2);
      add_at(0, 0, 0, Buy, ORD_IOC, 'h51, 1201, 15, t + 3);
      expect_cancelled("IOC fills 10", RSN_IOC_REMAINDER, 5);
      add_at(0, 0, 0, Buy, ORD_IOC, 'h52, 1100, 15, t + 4);
      expect_cancelled("IOC that does not cross", RSN_IOC_REMAINDER, 15);
      add_at(0, 0, 0, Buy, ORD_FOK, 'h53, 1202, 15, t + 5);
      expect_cancelled("FOK with 10 in reach", RSN_FOK_KILL, 15);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h43, 1203, 10, t + 6);
      add_at(0, 0, 0, Buy, ORD_FOK, 'h54, 1203, 15, t + 7);
      expect_kinds("FOK over two levels", "AFFFF/TLTL");
      add_at(0, 0, 0, Buy, ORD_MARKET, 'h55, 0, 20, t + 8);
      expect_cancelled("market order with 5 in the book", RSN_MARKET_REMAIN, 15);
      add_at(0, 0, 0, Buy, ORD_MARKET, 'h56, 0, 20, t + 9);
      expect_cancelled("market order into an empty side", RSN_MARKET_REMAIN, 20);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h57, 1150, 20, t + 10);
      add_at(1, 1, 0, Sell, ORD_MARKET, 'h44, 0, 5, t + 11);
      add_at(1, 1, 0, Sell, ORD_FOK, 'h45, 1150, 15, t + 12);
      add_at(1, 1, 0, Sell, ORD_FOK, 'h46, 1140, 16, t + 13);
      expect_cancelled("FOK one short", RSN_FOK_KILL, 16);
    endtask

    task test_replace();
      longint unsigned t;
      setup_books(1);
      t = now_ts;
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h61, 1100, 10, t + 1);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h62, 1100, 10, t + 2);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h63, 1100, 10, t + 3);
      replace_at(0, 0, 0, Buy, 'h61, 1100, 20, t + 4);  // larger, to the tail
      replace_at(0, 0, 0, Buy, 'h63, 1100, 30, t + 5);  // already the tail
      replace_at(0, 0, 0, Buy, 'h62, 1101, 10, t + 6);  // moves up
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h71, 1100, 25, t + 7);  // takes 1101 then part of 1100
      replace_at(0, 0, 0, Buy, 'h63, 1100, 5, t + 8);  // below what has filled
      replace_at(0, 0, 0, Buy, 'h61, 1100, 12, t + 9);  // lower, keeps its place
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h72, 1150, 30, t + 10);
      replace_at(0, 0, 0, Buy, 'h61, 1160, 12, t + 11);  // crosses, fills fully
      add_at(0, 1, 0, Buy, ORD_LIMIT, 'h64, 1100, 40, t + 12);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h73, 1100, 15, t + 13);
      replace_at(0, 1, 0, Buy, 'h64, 1155, 60, t + 14);  // crosses, part fills, rests
      replace_at(1, 0, 0, Sell, 'h72, 1140, 40, t + 15);
      expect_reject("replace of a filled order", RSN_UNKNOWN_ID);
      cancel_at(0, 1, 0, Buy, 'h64, t + 16);
    endtask

    // a cancel at exactly the dwell and one nanosecond before
    task test_mrt();
      longint unsigned t;
      setup_books(1, 1536, MRT_REJECT);
      t = 64'd1_000_000;
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h81, 1100, 10, t);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h82, 1100, 10, t + 100);
      cancel_at(0, 0, 0, Buy, 'h81, t + 1535);
      expect_reject("cancel one nanosecond before the dwell", RSN_MRT);
      cancel_at(0, 0, 0, Buy, 'h81, t + 1536);
      expect_kinds("cancel at the dwell", "X/L");
      replace_at(0, 0, 0, Buy, 'h82, 1101, 10, t + 1635);
      expect_reject("replace one nanosecond before the dwell", RSN_MRT);
      replace_at(0, 0, 0, Buy, 'h82, 1101, 10, t + 1636);
      expect_kinds("replace at the dwell", "R/LL");
      // Entry in the last nanosecond of a bucket. An older order cancelled two buckets later
      // must leave the young order's bit set.
      add_at(0, 1, 0, Buy, ORD_LIMIT, 'h80, 1120, 10, t + 1700);
      t = 64'd1024 * 2000 + 1023;
      add_at(0, 1, 0, Buy, ORD_LIMIT, 'h83, 1120, 10, t);
      cancel_at(0, 1, 0, Buy, 'h80, t + 1025);
      cancel_at(0, 1, 0, Buy, 'h83, t + 1025);
      expect_reject("young order beside a cancelled old one", RSN_MRT);
      cancel_at(0, 1, 0, Buy, 'h83, t + 1535);
      add_at(0, 1, 0, Buy, ORD_LIMIT, 'h84, 1120, 10, t + 1535);
      cancel_at(0, 1, 0, Buy, 'h83, t + 1536);
      // fills ignore the dwell
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h85, 1130, 10, t + 2700);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h91, 1130, 4, t + 2701);
      expect_kinds("fill of a young order", "AFF/TL");
      cancel_at(0, 0, 0, Buy, 'h85, t + 2702);
      cancel_at(0, 0, 0, Buy, 'h85, t + 2700 + 1536);
      cancel_at(0, 0, 0, Buy, 'h82, t + 5000);
      cancel_at(0, 1, 0, Buy, 'h84, t + 5000);
    endtask

    // the level stamp crosses the 16-bit wrap between entry and cancel
    task test_wrap();
      longint unsigned t;
      setup_books(1, 1500, MRT_REJECT);
      t = (64'd65536 << 10) - 700;
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'ha1, 1100, 10, t);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'ha2, 1100, 10, t + 600);
      cancel_at(0, 0, 0, Buy, 'ha1, t + 1499);
      expect_reject("cancel before the dwell across the wrap", RSN_MRT);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'ha3, 1100, 10, t + 1499);
      cancel_at(0, 0, 0, Buy, 'ha1, t + 1500);
      cancel_at(0, 0, 0, Buy, 'ha2, t + 2099);
      cancel_at(0, 0, 0, Buy, 'ha2, t + 2100);
      // a second wrap much later, far beyond the bitmap span
      t = (64'd131072 << 10) + 5;
      cancel_at(0, 0, 0, Buy, 'ha3, t);
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'ha4, 1100, 10, t + 1);
      cancel_at(0, 0, 0, Buy, 'ha4, t + 1501);
    endtask

    // an MRT-rejected cancel keeps the directory entry for a later one
    task test_dr3();
      longint unsigned t;
      setup_books(1, 4000, MRT_REJECT);
      t = now_ts + 100;
      for (int n = 0; n < 6; n++) add_at(0, 0, 0, Buy, ORD_LIMIT, 'hb0 + n, 1100 + n, 10, t + n);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'hc1, 1101, 10, t + 10);  // fill deletes one entry
      for (int n = 0; n < 6; n++) cancel_at(0, 0, 0, Buy, 'hb0 + n, t + 20 + n);
      for (int n = 0; n < 6; n++) cancel_at(0, 0, 0, Buy, 'hb0 + n, t + 4100 + n);
      expect_true(model.orders.num() == 0, "every order cancelled after its dwell");
    endtask

    // adjacent orders of one session taken back to back on different instruments
    task test_dr7();
      longint unsigned t;
      setup_books(4);
      t = now_ts + 100;
      // session list O, X, Q, R of lane 0 session 0
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'hd0, 1100, 10, t + 1);
      add_at(0, 0, 1, Buy, ORD_LIMIT, 'hd1, 1100, 10, t + 2);
      add_at(0, 0, 2, Buy, ORD_LIMIT, 'hd2, 1100, 10, t + 3);
      add_at(0, 0, 3, Buy, ORD_LIMIT, 'hd3, 1100, 10, t + 4);
      cancel_at(0, 0, 1, Buy, 'hd1, t + 5);
      cancel_at(0, 0, 2, Buy, 'hd2, t + 6);
      add_at(0, 0, 1, Buy, ORD_LIMIT, 'hd4, 1100, 10, t + 7);
      cancel_at(0, 0, 3, Buy, 'hd3, t + 8);
      cancel_at(0, 0, 1, Buy, 'hd4, t + 9);
      // fill sweep over adjacent orders of one session
      for (int n = 0; n < 6; n++)
        add_at(1, 1, 0, Sell, ORD_LIMIT, 'he0 + n, 1200 + n / 2, 5, t + 10 + n);
      add_at(0, 1, 0, Buy, ORD_LIMIT, 'hf0, 1210, 100, t + 20);
      add_at(1, 1, 1, Sell, ORD_LIMIT, 'he8, 1200, 5, t + 21);
      cancel_at(0, 0, 0, Buy, 'hd0, t + 22);
      cancel_at(1, 1, 1, Sell, 'he8, t + 23);
      cancel_at(0, 1, 0, Buy, 'hf0, t + 24);
      expect_true(model.orders.num() == 0, "every order cancelled or filled");
    endtask

    // back-to-back events whose keys share a bank 0 set, on different instruments
    task test_sets();
      longint unsigned t;
      longint unsigned same[$];
      dir_set_t target;
      setup_books(4);
      t = now_ts + 100;
      target = dir_hash(dir_key(3'd0, '0, 64'h5e70), DirHashPoly0);
      for (coid_t coid = 64'h5e70; same.size() < 8; coid++)
        if (dir_hash(dir_key(3'd0, '0, coid), DirHashPoly0) == target) same.push_back(coid);
      foreach (same[n]) add_at(0, 0, n % 4, Buy, ORD_LIMIT, same[n], 1100 + n, 10, t + n);
      foreach (same[n]) replace_at(0, 0, n % 4, Buy, same[n], 1100 + n, 5, t + 10 + n);
      foreach (same[n]) if (n % 2 == 0) cancel_at(0, 0, n % 4, Buy, same[n], t + 20 + n);
      foreach (same[n])
        if (n % 2 == 0) add_at(0, 0, n % 4, Buy, ORD_LIMIT, same[n], 1200 + n, 3, t + 30);
      foreach (same[n]) add_at(1, 0, n % 4, Sell, ORD_LIMIT, 'h7000 + n, 1000, 10, t + 40);
    endtask

    // A crossing order right behind a cancel or replace on its instrument, at every gap up to the
    // length of the book stages. It rests at the level that the cancel or replace left or changed,
    // so it reads that level's record while the older event may still be writing it.
    task test_cross_after();
      longint unsigned t;
      int instruments = NumInstruments < 4 ? NumInstruments : 4;
      int n = 0;
      gap_percent = 0;
      setup_books(instruments);
      t = now_ts + 100;
      for (int kind = 0; kind < 5; kind++) begin
        for (int gap = 0; gap < 12; gap++) begin
          int instrument = n % instruments;
          int side = (kind + gap) % 2;
          int step = side ? 1 : -1;
          longint unsigned best = 'h1000 + 4 * n;
          longint unsigned behind = best + 1;
          amp_order left[$];
          left.delete();
          n++;

          // one resting order at the best level and one a level behind it
          add_at(0, 0, instrument, side, ORD_LIMIT, best, Mid + step, 10, t + 1);
          add_at(0, 0, instrument, side, ORD_LIMIT, behind, Mid + 2 * step, 10, t + 2);
          drain();

          case (kind)
            0: cancel_at(0, 0, instrument, side, best, t + 3);
            1: cancel_at(0, 0, instrument, side, behind, t + 3);
            2: replace_at(0, 0, instrument, side, behind, Mid + step, 10, t + 3);
            3: replace_at(0, 0, instrument, side, best, Mid + 3 * step, 10, t + 3);
            default: replace_at(0, 0, instrument, side, behind, Mid + 2 * step, 3, t + 3);
          endcase
          repeat (gap) @(posedge vif.clk);
          add_at(1, 0, instrument, 1 - side, ORD_LIMIT, best + 2, Mid + 2 * step, 40, t + 4);
          drain();

          // leave the instrument empty for its next turn
          foreach (model.orders[handle]) begin
            if (model.orders[handle].instrument == instrument) left.push_back(model.orders[handle]);
          end
          foreach (left[k]) begin
            cancel_at(left[k].lane, left[k].session, instrument, left[k].side, left[k].coid, t + 5);
          end
          drain();
          t += 10;
        end
      end
      expect_true(model.orders.num() == 0, "every instrument empty at the end");
    endtask

    // ===========================================================================
    // CROSSING TRAFFIC
    // ===========================================================================
    // Market orders for the whole of each side take every order in priority order. Every new
    // order needs a handle and a directory place, so a few cancels go first, and at the smallest
    // size every order is cancelled.
    task sweep_books(int instruments, longint unsigned t);
      amp_order resting[$];
      int cancels;
      foreach (model.orders[handle]) resting.push_back(model.orders[handle]);
      resting.shuffle();
      cancels = NumOrders <= 64 ? resting.size() : 2 * instruments;
      for (int n = 0; n < resting.size() && n < cancels; n++)
        cancel_at(resting[n].lane, resting[n].session, resting[n].instrument, resting[n].side,
                  resting[n].coid, t);
      for (int i = 0; i < instruments && i < NumInstruments; i++)
        for (int side = 0; side < 2; side++)
          add_at(1, 1, i, side, ORD_MARKET, 'hffff_0000 + 2 * i + side, 0, 1_000_000, t);
      expect_true(model.orders.num() == 0, "every order gone after the sweep");
    endtask

    // random orders, cancels and replaces that often cross, on a few instruments
    task crossing_traffic(int events, int instruments);
      longint unsigned t = now_ts + 100;
      int spread = NumLevels < 32 ? NumLevels / 2 : 30;
      for (int n = 0; n < events; n++) begin
        int kind = $urandom_range(99);
        int lane = $urandom_range(1);
        int session = $urandom_range(1);
        int instrument = $urandom_range(instruments - 1);
        int side = $urandom_range(1);
        int price = Mid - spread / 2 + $urandom_range(spread) + (side ? 2 : -2);
        t += $urandom_range(3);
        if (price < 1000) price = 1000;
        if (price > BandHigh) price = BandHigh;
        if (kind < 50 || model.orders.num() == 0) begin
          int pick = $urandom_range(99);
          order_type_e order_type = pick < 80 ? ORD_LIMIT : pick < 88 ? ORD_IOC : pick < 95 ? ORD_FOK : ORD_MARKET;
          coid_t coid = {
            16'(lane), 16'(session), 8'(instrument), 1'(side), 23'($urandom_range(events))
          };
          add_at(lane, session, instrument, side, order_type, coid, price, 1 + $urandom_range(30),
                 t);
        end else begin
          // a resting order, or now and then one that is gone
          amp_order live = pick_live();
          longint unsigned coid = live.coid;
          if ($urandom_range(19) == 0) coid ^= 1;
          if (kind < 80) cancel_at(live.lane, live.session, live.instrument, live.side, coid, t);
          else
            replace_at(live.lane, live.session, live.instrument, live.side, coid, price,
                       1 + $urandom_range(40), t);
        end
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
    endtask

    task test_crossing_random();
      int instruments = NumInstruments < 3 ? NumInstruments : 3;
      int unsigned dwell;
      if (!$value$plusargs("dwell=%d", dwell)) dwell = 0;
      setup_books(instruments, dwell, dwell == 0 ? MRT_OFF : MRT_REJECT);
      crossing_traffic(random_events, instruments);
      sweep_books(instruments, now_ts + 10);
      check_state("crossing traffic");
      $display("random: %0d events, %0d fills", random_events, model.fills_done);
    endtask

    // Reset while events are in flight, then start again from the first cycle it allows. The queue
    // runs dry first, so that the reset meets events inside the engine.
    task test_crossing_reset();
      setup_books(2);
      crossing_traffic(400, 2);
      while (ev_queue.size() != 0) @(posedge vif.clk);
      repeat (6) @(posedge vif.clk);
      $display("reset with %0d events owing items", owed.size());
      reset_engine();
      setup_books(2);
      crossing_traffic(600, 2);
      sweep_books(2, now_ts + 10);
    endtask

    // ===========================================================================
    // RATES AT THE CORE INPUT
    // ===========================================================================
    // bids from 1000 to 1200, asks from 1300 to 1500
    function int quiet_price(int side);
      return side ? 1300 + $urandom_range(200) : 1000 + $urandom_range(200);
    endfunction

    // Mix of 60% add, 30% cancel and 10% replace on every instrument, none crossing except the
    // given share of IOC orders. An event is queued no sooner than pace cycles after the last.
    task mix(int events, int crossing_percent, int pace, output longint unsigned first_seq,
             output longint unsigned last_mix_seq, ref longint unsigned crossing[$]);
      longint unsigned t = now_ts + 100;
      longint unsigned live[$];
      longint unsigned due = cycle;
      first_seq = seq_next;
      for (int n = 0; n < events; n++) begin
        int kind;
        int lane;
        int session;
        int instrument;
        int side;
        longint unsigned coid;
        t++;
        while (cycle < due) @(posedge vif.clk);
        due = cycle + pace;
        kind = $urandom_range(99);
        lane = $urandom_range(1);
        session = $urandom_range(1);
        instrument = $urandom_range(NumInstruments - 1);
        side = $urandom_range(1);
        coid = {16'(lane), 16'(session), 8'(instrument), 1'(side), 23'(n)};
        if ($urandom_range(99) < crossing_percent && live.size() > 0) begin
          crossing.push_back(seq_next);
          add_at(lane, session, instrument, side, ORD_IOC, coid, side ? 1000 : BandHigh, 1, t);
        end else if (kind < 60 || live.size() < 64) begin
          int unsigned qty = 1 + $urandom_range(50);
          add_at(lane, session, instrument, side, ORD_LIMIT, coid, quiet_price(side), qty, t);
          live.push_back(coid);
        end else begin
          int pick = $urandom_range(live.size() - 1);
          int unsigned qty = 1 + $urandom_range(50);
          coid = live[pick];
          lane = int'(coid[63:48]);
          session = int'(coid[47:32]);
          instrument = int'(coid[31:24]);
          side = int'(coid[23]);
          if (kind < 90) begin
            cancel_at(lane, session, instrument, side, coid, t);
            live.delete(pick);
          end else begin
            replace_at(lane, session, instrument, side, coid, quiet_price(side), qty, t);
          end
        end
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
      last_mix_seq = last_seq;
      drain();
    endtask

    task test_core_throughput();
      longint unsigned first_seq;
      longint unsigned last_mix_seq;
      longint unsigned crossing[$];
      real per_event;
      ready_percent = 100;
      gap_percent   = 0;
      setup_books(NumInstruments);
      mix(random_events, 0, 0, first_seq, last_mix_seq, crossing);
      per_event = real'(core_cycle[last_mix_seq] - core_cycle[first_seq]) / real'(last_mix_seq - first_seq);
      $display("throughput: %0d events, %.2f cycles per event at the core input", random_events,
               per_event);
      check_state("core throughput");
      if (per_event > 8.0)
        abort($sformatf("throughput %.2f cycles per event, target 8", per_event));
    endtask

    // one crossing order against an idle book, a sweep, then crossing orders under the mix
    task test_core_latency();
      longint unsigned t;
      longint unsigned seq;
      longint unsigned first_seq;
      longint unsigned last_mix_seq;
      longint unsigned crossing[$];
      longint unsigned worst;
      longint unsigned worst_core;
      longint unsigned worst_gap;
      int fill_index;
      ready_percent = 100;
      gap_percent   = 0;
      setup_books(NumInstruments);
      t = now_ts + 100;
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h1, 1200, 10, t + 1);
      drain();
      add_at(0, 0, 0, Buy, ORD_LIMIT, 'h2, 1200, 10, t + 2);
      seq = last_seq;
      drain();
      $display(
          "latency idle: engine input to first report %0d, to first fill %0d, core input to first fill %0d cycles",
          first_cycle[seq] - accept_cycle[seq], first_fill_cycle[seq] - accept_cycle[seq],
          first_fill_cycle[seq] - core_cycle[seq]);

      // 8 orders at one level, then 8 levels of one order
      for (int n = 0; n < 8; n++) add_at(1, 0, 1, Sell, ORD_LIMIT, 'h100 + n, 1200, 10, t + 10 + n);
      for (int n = 0; n < 8; n++)
        add_at(1, 0, 1, Sell, ORD_LIMIT, 'h200 + n, 1210 + 3 * n, 10, t + 20 + n);
      drain();
      fill_index = fill_cycles.size();
      add_at(0, 0, 1, Buy, ORD_LIMIT, 'h3, 1300, 160, t + 30);
      seq = last_seq;
      drain();
      worst_gap = 0;
      for (int n = fill_index + 2; n < fill_cycles.size(); n += 2)
        if (fill_cycles[n] - fill_cycles[n-2] > worst_gap)
          worst_gap = fill_cycles[n] - fill_cycles[n-2];
      $display(
          "fills: 16 fills, first fill %0d cycles after the core input, %.2f cycles per further fill on average, %0d at most",
          first_fill_cycle[seq] - core_cycle[seq],
          real'(fill_cycles[fill_cycles.size()-2] - fill_cycles[fill_index]) / 15.0, worst_gap);
      if (worst_gap > 6) abort($sformatf("%0d cycles between fills, target 6", worst_gap));

      // crossing orders inside the mix, at full rate and at one event in 8 cycles
      for (int pace = 0; pace <= 8; pace += 8) begin
        crossing.delete();
        mix(3000, 5, pace, first_seq, last_mix_seq, crossing);
        worst = 0;
        worst_core = 0;
        foreach (crossing[n]) begin
          if (first_fill_cycle.exists(crossing[n])) begin
            if (first_fill_cycle[crossing[n]] - accept_cycle[crossing[n]] > worst)
              worst = first_fill_cycle[crossing[n]] - accept_cycle[crossing[n]];
            if (first_fill_cycle[crossing[n]] - core_cycle[crossing[n]] > worst_core)
              worst_core = first_fill_cycle[crossing[n]] - core_cycle[crossing[n]];
          end
        end
        $display(
            "latency under the mix, one event in %0d cycles or faster: %0d crossing orders, worst engine input to first fill %0d, core input to first fill %0d cycles",
            pace, crossing.size(), worst, worst_core);
      end
      check_state("core latency");
    endtask

    // ===========================================================================
    // SELF-TRADE PREVENTION, WRITTEN OUT
    // ===========================================================================
    // Each event below has its reports and market data written out by hand. The model must give
    // the same items before the engine is compared with it.
    rpt_rec_t script_rpt[$];
    md_rec_t  script_md [$];

    function void want_report(report_type_e rtype, reason_e reason, int side,
                              order_type_e order_type, int instrument, int lane,
                              longint unsigned coid, int price, int unsigned qty,
                              int unsigned leaves, int unsigned filled, int match_id = 0);
      rpt_rec_t r = '{default: 0};
      r.rtype = rtype;
      r.reason = reason;
      r.side = byte'(side);
      r.order_type = byte'(order_type);
      r.instrument = byte'(instrument);
      r.lane = byte'(lane);
      r.coid = coid;
      r.price = price;
      r.qty = qty;
      r.leaves = leaves;
      r.filled = filled;
      r.match_id = match_id;
      script_rpt.push_back(r);
    endfunction

    function void want_level(int side, int instrument, int price, int qty, int orders);
      md_rec_t m = '{default: 0};
      m.mtype = MD_LEVEL;
      m.side = byte'(side);
      m.instrument = byte'(instrument);
      m.price = price;
      m.qty = qty;
      m.count = orders;
      script_md.push_back(m);
    endfunction

    function void want_trade(int instrument, int price, int qty, int match_id);
      md_rec_t m = '{default: 0};
      m.mtype = MD_TRADE;
      m.instrument = byte'(instrument);
      m.price = price;
      m.qty = qty;
      m.count = match_id;
      script_md.push_back(m);
    endfunction

    // Every scripted event comes from session 0 of its lane and meets an idle engine.
    task send_scripted(msg_type_e kind, int lane, longint unsigned coid, int instrument, int side,
                       order_type_e order_type, int price, int unsigned qty, longint unsigned ts);
      string label;
      drain();
      at(ts);
      send(message(kind, lane, 0, instrument, side, order_type, coid, price, qty));
      label = ev_text[last_seq];
      expect_true(last_reports == script_rpt.size() && last_md == script_md.size(), $sformatf(
                  "%s: model gives %s, written out %0d reports and %0d md",
                  label,
                  last_kinds(),
                  script_rpt.size(),
                  script_md.size()
                  ));
      foreach (script_rpt[n]) begin
        rpt_rec_t given = last_rpt(n);
        script_rpt[n].event_seq = last_seq;
        script_rpt[n].ts = ts;
        script_rpt[n].stream_seq = given.stream_seq;
        expect_true(rpt_diff(script_rpt[n], given, 1'b0, 0) == "", $sformatf(
                    "%s: report %0d differs in%s\n  written out %s\n  model       %s",
                    label,
                    n,
                    rpt_diff(
                        script_rpt[n], given, 1'b0, 0
                    ),
                    rpt_string(
                        script_rpt[n]
                    ),
                    rpt_string(
                        given
                    )
                    ));
      end
      foreach (script_md[n]) begin
        md_rec_t given = last_md_item(n);
        script_md[n].event_seq  = last_seq;
        script_md[n].stream_seq = given.stream_seq;
        expect_true(md_diff(script_md[n], given) == "", $sformatf(
                    "%s: market data %0d differs in%s\n  written out %s\n  model       %s",
                    label,
                    n,
                    md_diff(
                        script_md[n], given
                    ),
                    md_string(
                        script_md[n]
                    ),
                    md_string(
                        given
                    )
                    ));
      end
      script_rpt.delete();
      script_md.delete();
    endtask

    // Lane 0 and lane 1 trade on eight instruments, one mode or case each. Lane 0 is always the
    // aggressor.
    task test_stp_script();
      longint unsigned t;
      longint unsigned t3;
      stp_mode_e stp[8] = '{
          STP_RESTING,
          STP_AGGRESSOR,
          STP_BOTH,
          STP_RESTING,
          STP_RESTING,
          STP_BOTH,
          STP_RESTING,
          STP_AGGRESSOR
      };
      for (int i = 0; i < 8; i++) begin
        instr_cfg_t cfg = make_cfg(1, 1, 1000, NumLevels, 1_000_000, 0, MRT_OFF);
        if (i == 3) cfg = make_cfg(1, 1, 1000, NumLevels, 1_000_000, 1000, MRT_REJECT);
        start_instrument(i, with_stp(cfg, stp[i]));
      end
      open_session(0, 0);
      open_session(1, 0);
      t = now_ts + 100;
      add_at(0, 0, 0, Sell, ORD_LIMIT, 'h1001, 1200, 10, t + 1);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h2001, 1200, 5, t + 2);
      add_at(0, 0, 0, Sell, ORD_LIMIT, 'h1002, 1201, 7, t + 3);
      add_at(1, 0, 0, Sell, ORD_LIMIT, 'h2002, 1202, 8, t + 4);
      add_at(1, 0, 1, Sell, ORD_LIMIT, 'h2101, 1300, 5, t + 5);
      add_at(0, 0, 1, Sell, ORD_LIMIT, 'h1101, 1300, 6, t + 6);
      add_at(1, 0, 1, Sell, ORD_LIMIT, 'h2102, 1300, 4, t + 7);
      add_at(0, 0, 2, Sell, ORD_LIMIT, 'h1201, 1400, 4, t + 8);
      add_at(1, 0, 2, Sell, ORD_LIMIT, 'h2201, 1400, 6, t + 9);
      add_at(0, 0, 4, Sell, ORD_LIMIT, 'h1401, 1100, 5, t + 10);
      add_at(1, 0, 4, Sell, ORD_LIMIT, 'h2401, 1101, 5, t + 11);
      add_at(1, 0, 5, Sell, ORD_LIMIT, 'h2501, 1450, 6, t + 12);
      add_at(0, 0, 5, Sell, ORD_LIMIT, 'h1501, 1450, 4, t + 13);
      add_at(0, 0, 6, Buy, ORD_LIMIT, 'h1601, 1100, 5, t + 14);
      add_at(0, 0, 6, Sell, ORD_LIMIT, 'h1602, 1200, 5, t + 15);
      add_at(1, 0, 6, Sell, ORD_LIMIT, 'h2601, 1200, 3, t + 16);
      add_at(0, 0, 7, Buy, ORD_LIMIT, 'h1701, 1100, 5, t + 17);
      add_at(0, 0, 7, Sell, ORD_LIMIT, 'h1702, 1200, 4, t + 18);
      t3 = t + 50;
      add_at(0, 0, 3, Sell, ORD_LIMIT, 'h1301, 1500, 5, t3);
      drain();
      stp_pulses = 0;

      // resting order too young: the aggressor goes
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_LIMIT, 3, 0, 'h1302, 1500, 5, 5, 0);
      want_report(RPT_CANCELLED, RSN_STP, Buy, ORD_LIMIT, 3, 0, 'h1302, 1500, 5, 0, 0);
      send_scripted(MSG_NEW, 0, 'h1302, 3, Buy, ORD_LIMIT, 1500, 5, t3 + 10);

      // cancel resting, fill, cancel resting across levels, fill, rest
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_LIMIT, 0, 0, 'h1003, 1202, 20, 20, 0);
      want_report(RPT_CANCELLED, RSN_STP, Sell, ORD_LIMIT, 0, 0, 'h1001, 1200, 10, 0, 0);
      want_report(RPT_FILL, RSN_NONE, Buy, ORD_LIMIT, 0, 0, 'h1003, 1200, 5, 15, 5, 1);
      want_report(RPT_FILL, RSN_NONE, Sell, ORD_LIMIT, 0, 1, 'h2001, 1200, 5, 0, 5, 1);
      want_report(RPT_CANCELLED, RSN_STP, Sell, ORD_LIMIT, 0, 0, 'h1002, 1201, 7, 0, 0);
      want_report(RPT_FILL, RSN_NONE, Buy, ORD_LIMIT, 0, 0, 'h1003, 1202, 8, 7, 13, 2);
      want_report(RPT_FILL, RSN_NONE, Sell, ORD_LIMIT, 0, 1, 'h2002, 1202, 8, 0, 8, 2);
      want_trade(0, 1200, 5, 1);
      want_level(Sell, 0, 1200, 0, 0);
      want_level(Sell, 0, 1201, 0, 0);
      want_trade(0, 1202, 8, 2);
      want_level(Sell, 0, 1202, 0, 0);
      want_level(Buy, 0, 1202, 7, 1);
      send_scripted(MSG_NEW, 0, 'h1003, 0, Buy, ORD_LIMIT, 1202, 20, t3 + 20);

      // IOC fills one order and stops at its own, which stays
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_IOC, 1, 0, 'h1103, 1300, 20, 20, 0);
      want_report(RPT_FILL, RSN_NONE, Buy, ORD_IOC, 1, 0, 'h1103, 1300, 5, 15, 5, 3);
      want_report(RPT_FILL, RSN_NONE, Sell, ORD_LIMIT, 1, 1, 'h2101, 1300, 5, 0, 5, 3);
      want_report(RPT_CANCELLED, RSN_STP, Buy, ORD_IOC, 1, 0, 'h1103, 1300, 15, 0, 5);
      want_trade(1, 1300, 5, 3);
      want_level(Sell, 1, 1300, 10, 2);
      send_scripted(MSG_NEW, 0, 'h1103, 1, Buy, ORD_IOC, 1300, 20, t3 + 30);

      // limit stopped at the first order, nothing rests and the level is not touched
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_LIMIT, 1, 0, 'h1104, 1305, 3, 3, 0);
      want_report(RPT_CANCELLED, RSN_STP, Buy, ORD_LIMIT, 1, 0, 'h1104, 1305, 3, 0, 0);
      send_scripted(MSG_NEW, 0, 'h1104, 1, Buy, ORD_LIMIT, 1305, 3, t3 + 40);

      // FOK whose dry pass meets its own order first is killed
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_FOK, 1, 0, 'h1105, 1300, 4, 4, 0);
      want_report(RPT_CANCELLED, RSN_FOK_KILL, Buy, ORD_FOK, 1, 0, 'h1105, 1300, 4, 0, 0);
      send_scripted(MSG_NEW, 0, 'h1105, 1, Buy, ORD_FOK, 1300, 4, t3 + 45);

      // both orders behind the stop are still there
      want_report(RPT_ACK_CANCEL, RSN_NONE, Sell, ORD_LIMIT, 1, 1, 'h2102, 1300, 4, 0, 0);
      want_level(Sell, 1, 1300, 6, 1);
      send_scripted(MSG_CANCEL, 1, 'h2102, 1, Sell, ORD_LIMIT, 0, 0, t3 + 46);
      want_report(RPT_ACK_CANCEL, RSN_NONE, Sell, ORD_LIMIT, 1, 0, 'h1101, 1300, 6, 0, 0);
      want_level(Sell, 1, 1300, 0, 0);
      send_scripted(MSG_CANCEL, 0, 'h1101, 1, Sell, ORD_LIMIT, 0, 0, t3 + 47);

      // both: the resting order and then the aggressor
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_LIMIT, 2, 0, 'h1203, 1400, 10, 10, 0);
      want_report(RPT_CANCELLED, RSN_STP, Sell, ORD_LIMIT, 2, 0, 'h1201, 1400, 4, 0, 0);
      want_report(RPT_CANCELLED, RSN_STP, Buy, ORD_LIMIT, 2, 0, 'h1203, 1400, 10, 0, 0);
      want_level(Sell, 2, 1400, 6, 1);
      send_scripted(MSG_NEW, 0, 'h1203, 2, Buy, ORD_LIMIT, 1400, 10, t3 + 50);
      want_report(RPT_ACK_CANCEL, RSN_NONE, Sell, ORD_LIMIT, 2, 1, 'h2201, 1400, 6, 0, 0);
      want_level(Sell, 2, 1400, 0, 0);
      send_scripted(MSG_CANCEL, 1, 'h2201, 2, Sell, ORD_LIMIT, 0, 0, t3 + 60);

      // FOK: its own order adds no volume, the next level fills it
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_FOK, 4, 0, 'h1402, 1101, 5, 5, 0);
      want_report(RPT_CANCELLED, RSN_STP, Sell, ORD_LIMIT, 4, 0, 'h1401, 1100, 5, 0, 0);
      want_report(RPT_FILL, RSN_NONE, Buy, ORD_FOK, 4, 0, 'h1402, 1101, 5, 0, 5, 4);
      want_report(RPT_FILL, RSN_NONE, Sell, ORD_LIMIT, 4, 1, 'h2401, 1101, 5, 0, 5, 4);
      want_level(Sell, 4, 1100, 0, 0);
      want_trade(4, 1101, 5, 4);
      want_level(Sell, 4, 1101, 0, 0);
      send_scripted(MSG_NEW, 0, 'h1402, 4, Buy, ORD_FOK, 1101, 5, t3 + 70);

      // FOK filled before it reaches its own order
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_FOK, 5, 0, 'h1502, 1450, 6, 6, 0);
      want_report(RPT_FILL, RSN_NONE, Buy, ORD_FOK, 5, 0, 'h1502, 1450, 6, 0, 6, 5);
      want_report(RPT_FILL, RSN_NONE, Sell, ORD_LIMIT, 5, 1, 'h2501, 1450, 6, 0, 6, 5);
      want_trade(5, 1450, 6, 5);
      want_level(Sell, 5, 1450, 4, 1);
      send_scripted(MSG_NEW, 0, 'h1502, 5, Buy, ORD_FOK, 1450, 6, t3 + 80);

      // crossing replace takes its stored account
      want_report(RPT_ACK_REPLACE, RSN_NONE, Buy, ORD_LIMIT, 6, 0, 'h1601, 1200, 10, 10, 0);
      want_report(RPT_CANCELLED, RSN_STP, Sell, ORD_LIMIT, 6, 0, 'h1602, 1200, 5, 0, 0);
      want_report(RPT_FILL, RSN_NONE, Buy, ORD_LIMIT, 6, 0, 'h1601, 1200, 3, 7, 3, 6);
      want_report(RPT_FILL, RSN_NONE, Sell, ORD_LIMIT, 6, 1, 'h2601, 1200, 3, 0, 3, 6);
      want_trade(6, 1200, 3, 6);
      want_level(Sell, 6, 1200, 0, 0);
      want_level(Buy, 6, 1100, 0, 0);
      want_level(Buy, 6, 1200, 7, 1);
      send_scripted(MSG_REPLACE, 0, 'h1601, 6, Buy, ORD_LIMIT, 1200, 10, t3 + 90);

      // crossing replace stopped: the order leaves the book
      want_report(RPT_ACK_REPLACE, RSN_NONE, Buy, ORD_LIMIT, 7, 0, 'h1701, 1200, 8, 8, 0);
      want_report(RPT_CANCELLED, RSN_STP, Buy, ORD_LIMIT, 7, 0, 'h1701, 1200, 8, 0, 0);
      want_level(Buy, 7, 1100, 0, 0);
      send_scripted(MSG_REPLACE, 0, 'h1701, 7, Buy, ORD_LIMIT, 1200, 8, t3 + 100);
      want_report(RPT_REJECT, RSN_UNKNOWN_ID, Buy, ORD_LIMIT, 7, 0, 'h1701, 0, 0, 0, 0);
      send_scripted(MSG_CANCEL, 0, 'h1701, 7, Buy, ORD_LIMIT, 0, 0, t3 + 110);
      want_report(RPT_ACK_CANCEL, RSN_NONE, Sell, ORD_LIMIT, 7, 0, 'h1702, 1200, 4, 0, 0);
      want_level(Sell, 7, 1200, 0, 0);
      send_scripted(MSG_CANCEL, 0, 'h1702, 7, Sell, ORD_LIMIT, 0, 0, t3 + 120);

      // cancelled resting orders are gone from the directory, the aggressor rests
      want_report(RPT_REJECT, RSN_UNKNOWN_ID, Sell, ORD_LIMIT, 0, 0, 'h1001, 0, 0, 0, 0);
      send_scripted(MSG_CANCEL, 0, 'h1001, 0, Sell, ORD_LIMIT, 0, 0, t3 + 130);
      want_report(RPT_ACK_CANCEL, RSN_NONE, Buy, ORD_LIMIT, 0, 0, 'h1003, 1202, 7, 0, 13);
      want_level(Buy, 0, 1202, 0, 0);
      send_scripted(MSG_CANCEL, 0, 'h1003, 0, Buy, ORD_LIMIT, 0, 0, t3 + 140);

      // one nanosecond short of the dwell, then at exactly the dwell
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_LIMIT, 3, 0, 'h1303, 1500, 5, 5, 0);
      want_report(RPT_CANCELLED, RSN_STP, Buy, ORD_LIMIT, 3, 0, 'h1303, 1500, 5, 0, 0);
      send_scripted(MSG_NEW, 0, 'h1303, 3, Buy, ORD_LIMIT, 1500, 5, t3 + 999);
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_LIMIT, 3, 0, 'h1304, 1500, 5, 5, 0);
      want_report(RPT_CANCELLED, RSN_STP, Sell, ORD_LIMIT, 3, 0, 'h1301, 1500, 5, 0, 0);
      want_level(Sell, 3, 1500, 0, 0);
      want_level(Buy, 3, 1500, 5, 1);
      send_scripted(MSG_NEW, 0, 'h1304, 3, Buy, ORD_LIMIT, 1500, 5, t3 + 1000);
      want_report(RPT_ACK_CANCEL, RSN_NONE, Buy, ORD_LIMIT, 3, 0, 'h1304, 1500, 5, 0, 0);
      want_level(Buy, 3, 1500, 0, 0);
      send_scripted(MSG_CANCEL, 0, 'h1304, 3, Buy, ORD_LIMIT, 0, 0, t3 + 2000);

      drain();
      if (stp_pulses != 12) abort($sformatf("%0d self-trade cancel pulses, want 12", stp_pulses));
    endtask

    // 16 resting orders, 8 at one level and then one on each of 8 levels, every other one the
    // aggressor's own: cycles per further fill or cancel
    task test_stp_script_rate();
      longint unsigned t;
      longint unsigned worst_gap = 0;
      int filled = 0;
      int match_id = 0;
      ready_percent = 100;
      gap_percent   = 0;
      start_instrument(0, with_stp(
                       make_cfg(1, 1, 1000, NumLevels, 1_000_000, 0, MRT_OFF), STP_RESTING));
      open_session(0, 0);
      open_session(1, 0);
      t = now_ts + 100;
      for (int n = 0; n < 16; n++)
        add_at(n % 2, 0, 0, Sell, ORD_LIMIT, 'h100 + n, n < 8 ? 1200 : 1210 + 3 * (n - 8), 10,
               t + n);
      want_report(RPT_ACK_NEW, RSN_NONE, Buy, ORD_LIMIT, 0, 0, 'h3, 1300, 80, 80, 0);
      for (int n = 0; n < 16; n++) begin
        int price = n < 8 ? 1200 : 1210 + 3 * (n - 8);
        if (n >= 8) want_level(Sell, 0, n == 8 ? 1200 : price - 3, 0, 0);
        if (n % 2 == 0) begin
          want_report(RPT_CANCELLED, RSN_STP, Sell, ORD_LIMIT, 0, 0, 'h100 + n, price, 10, 0, 0);
        end else begin
          filled += 10;
          match_id++;
          want_report(RPT_FILL, RSN_NONE, Buy, ORD_LIMIT, 0, 0, 'h3, price, 10, 80 - filled, filled,
                      match_id);
          want_report(RPT_FILL, RSN_NONE, Sell, ORD_LIMIT, 0, 1, 'h100 + n, price, 10, 0, 10,
                      match_id);
          want_trade(0, price, 10, match_id);
        end
      end
      want_level(Sell, 0, 1231, 0, 0);
      rate_seq = seq_next;
      resting_cycles.delete();
      send_scripted(MSG_NEW, 0, 'h3, 0, Buy, ORD_LIMIT, 1300, 80, t + 100);
      drain();
      for (int n = 1; n < resting_cycles.size(); n++)
        if (resting_cycles[n] - resting_cycles[n-1] > worst_gap)
          worst_gap = resting_cycles[n] - resting_cycles[n-1];
      if (resting_cycles.size() != 16)
        abort($sformatf("%0d resting-order reports, want 16", resting_cycles.size()));
      $display(
          "self-trade mix: 8 fills and 8 cancels, %.2f cycles per further fill or cancel on average, %0d at most",
          real'(resting_cycles[15] - resting_cycles[0]) / 15.0, worst_gap);
      if (worst_gap > 6)
        abort($sformatf("%0d cycles between fills or cancels, target 6", worst_gap));
    endtask

    virtual task run_extra(string name, output bit found);
      found = 1'b1;
      case (name)
        "core_basic": test_basic();
        "core_fills": test_fills();
        "core_types": test_types();
        "core_replace": test_replace();
        "core_mrt": test_mrt();
        "core_wrap": test_wrap();
        "core_dr3": test_dr3();
        "core_dr7": test_dr7();
        "core_sets": test_sets();
        "core_cross_after": test_cross_after();
        "core_random": test_crossing_random();
        "core_reset": test_crossing_reset();
        "core_throughput": test_core_throughput();
        "core_latency": test_core_latency();
        "core_stp": test_stp_script();
        "core_stp_rate": test_stp_script_rate();
        default: found = 1'b0;
      endcase
    endtask

    function new(virtual amp_book_if vif);
      super.new(vif);
    endfunction

  endclass

endpackage
