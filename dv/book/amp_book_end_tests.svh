    // ---------------------------------------------------------------------------
    // MINIMUM RESTING TIME AT THE END OF 64-BIT TIME
    // ---------------------------------------------------------------------------
    // Instrument 0 defers and instrument 1 rejects. Lane 0 session 1 sends single cancels and
    // lane 1 session 1 a mass cancel. Every event is pinned, because the default step would
    // run past 2^64.
    task end_setup(int shift, int unsigned dwell, bit first);
      instr_cfg_t reject_cfg = make_cfg(1, 1, 0, 512, 1000, dwell, MRT_REJECT);
      if (!first) begin
        halt_and_purge(0);
        halt_and_purge(1);
      end
      commit(0, defer_cfg(1), CMT_OK);
      commit(1, make_cfg(1, 1, 0, 512, 1000, 1, MRT_REJECT), CMT_OK);
      admin(ADM_BUCKET_SHIFT, 0, TS_HALTED, 0, 0, shift);
      expect_status($sformatf("bucket shift %0d", shift), CMT_OK);
      start_instrument(0, defer_cfg(dwell));
      start_instrument(1, reject_cfg);
    endtask

    // The last bucket starts at last. Orders A1 and D1 enter exactly the dwell before it, A2
    // and D2 one ns later, and A3 and D3 so late that entry plus dwell passes 2^64. E1 and D4
    // are old by the time of the cancels. The A orders sell and the D orders buy. With D5 on
    // instrument 1 the session holds more orders than instrument 0 has bids, so the mass
    // cancel walks the levels instead of the session.
    task end_round(int shift, int unsigned dwell, bit first, bit fire_by_time_event,
                   bit level_walk);
      longint unsigned last = 64'hFFFF_FFFF_FFFF_FFFF - ((longint'(1) << shift) - 1);
      longint unsigned cancel_a1;
      longint unsigned mass_seq;
      string tag = $sformatf("shift %0d dwell %0d", shift, dwell);
      expect_true(now_ts < last - dwell - 100, {tag, ": time left for the round"});
      end_setup(shift, dwell, first);

      at(last - dwell - 100);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hE1, 300, 10);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD4, 105, 10);
      if (level_walk) add(1, 1, 1, Buy, ORD_LIMIT, 'hD5, 105, 10);
      at(last - dwell);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hA1, 310, 10);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD1, 115, 10);
      add(0, 1, 1, Buy, ORD_LIMIT, 'hB1, 110, 10);
      at(last - dwell + 1);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hA2, 320, 10);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD2, 125, 10);
      at(last - 30);
      add(0, 1, 0, Sell, ORD_LIMIT, 'hA3, 330, 10);
      add(1, 1, 0, Buy, ORD_LIMIT, 'hD3, 135, 10);

      // single cancels
      at(last - 20);
      cancel_a1 = defer(0, 1, 0, Sell, 'hA1);
      expect_true(due_ts(last - dwell, dwell) == last, {tag, ": A1 due in the last bucket"});
      cancel(0, 1, 0, Sell, 'hA2);
      expect_reject({tag, ": cancel one ns past the last bucket's start"}, RSN_MRT);
      cancel(0, 1, 0, Sell, 'hA3);
      expect_reject({tag, ": cancel past 2^64"}, RSN_MRT);
      cancel(0, 1, 0, Sell, 'hE1);
      expect_kinds({tag, ": eligible cancel"}, "X/L");
      cancel(0, 1, 1, Buy, 'hB1);
      expect_reject({tag, ": reject mode"}, RSN_MRT);

      // mass cancel of the bids: D4 old, D1 deferred, D2 and D3 stay
      mass_cancel(1, 1, 0, Buy);
      mass_seq = last_seq;
      if (level_walk) begin
        expect_kinds({tag, ": mass cancel over the levels"}, "DCS/L");
        expect_walk({tag, ": mass cancel over the levels"}, '{'hD1, 'hD4});
      end else begin
        expect_kinds({tag, ": mass cancel over the session"}, "CDS/L");
        expect_walk({tag, ": mass cancel over the session"}, '{'hD4, 'hD1});
      end
      expect_summary({tag, ": mass cancel"}, RSN_MASS_CANCEL, 1, 1, 2, 0);
      expect_true(wheel_pending == 2, {tag, ": two cancels wait"});
      check_state({tag, ": cancels"});

      // both fall due at the last bucket's start
      if (fire_by_time_event) begin
        time_event(last + 1);
        expect_kinds({tag, ": time event"}, "CC/LL");
      end else begin
        at(last);
        cancel(1, 1, 0, Buy, 'hD2);
        expect_kinds({tag, ": cancel at the last bucket's start"}, "CCJ/LL");
        expect_true(last_rpt(2).reason == RSN_MRT, {tag, ": D2 still young"});
      end
      expect_fire({tag, ": A1"}, 0, 'hA1, 0, last, cancel_a1);
      expect_fire({tag, ": D1"}, 1, 'hD1, 0, last, mass_seq);
      expect_true(wheel_pending == 0, {tag, ": wheel empty"});

      // D2 comes of age, while nothing entered in the last bucket can be deferred
      at(last + 1);
      cancel(1, 1, 0, Buy, 'hD2);
      expect_kinds({tag, ": D2 at its dwell"}, "X/L");
      at(last + 2);
      add(0, 1, 0, Buy, ORD_LIMIT, 'hF1, 140, 10);
      at(last + 3);
      cancel(0, 1, 0, Buy, 'hF1);
      expect_reject({tag, ": cancel in the last bucket"}, RSN_MRT);
      mass_cancel(1, 1, 0, SIDE_BOTH);
      expect_kinds({tag, ": mass cancel in the last bucket"}, "S/");
      expect_summary({tag, ": mass cancel in the last bucket"}, RSN_MASS_CANCEL, 0, 0, 1, 0);
      replace(1, 1, 0, Buy, 'hD3, 135, 5);
      expect_reject({tag, ": replace in the last bucket"}, RSN_MRT);
      check_state({tag, ": end"});
    endtask

    // Rounds go from the widest bucket to the narrowest, because time never goes back.
    task test_mrt_end();
      ts_step = 0;
      open_session(0, 1);
      open_session(1, 1);
      end_round(20, 3_000_000, 1'b1, 1'b1, 1'b0);
      end_round(10, 3000, 1'b0, 1'b0, 1'b1);
      end_round(6, 200, 1'b0, 1'b1, 1'b1);
      halt_and_purge(0);
      halt_and_purge(1);
      check_state("mrt end");
    endtask

    // With the wheel full, a cancel whose due bucket would lie past the end of time needs no
    // place in it, so it is rejected with MRT, while a young order of the other instrument is
    // refused with WHEEL_FULL. Instrument 0 defers with one bucket and instrument 1 with
    // fifteen, so the 4,096 waiting cancels fall due before the end.
    task test_mrt_end_full();
      longint unsigned last = 64'hFFFF_FFFF_FFFF_FC00;
      ready_percent = 100;
      gap_percent = 0;
      ts_step = 0;
      start_instrument(0, defer_cfg(1024));
      start_instrument(1, defer_cfg(15 * 1024));
      for (int l = 0; l < NumLanes; l++) open_session(l, 2);

      at(last - 3000);
      for (int n = 0; n < WheelEntries; n++) begin
        int side = n % 2;
        add(n % NumLanes, 2, 0, side, ORD_LIMIT, 'h1000 + n, (side == Buy) ? n % 200 : 300 + n % 200,
            1);
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
      at(last - 2500);
      add(0, 2, 0, Buy, ORD_LIMIT, 'hE0, 100, 10);
      add(0, 2, 1, Buy, ORD_LIMIT, 'hF0, 100, 10);
      for (int n = 0; n < WheelEntries; n++) begin
        void'(defer(n % NumLanes, 2, 0, n % 2, 'h1000 + n));
        if (ev_queue.size() > 200) while (ev_queue.size() >= 50) @(posedge vif.clk);
      end
      expect_true(wheel_pending == WheelEntries, "wheel full in the model");

      at(last - 2400);
      cancel(0, 2, 0, Buy, 'hE0);
      expect_reject("young order with the wheel full", RSN_WHEEL_FULL);
      cancel(0, 2, 1, Buy, 'hF0);
      expect_reject("due past the end with the wheel full", RSN_MRT);
      mass_cancel(0, 2, 1, SIDE_BOTH);
      expect_kinds("mass cancel past the end with the wheel full", "S/");
      expect_summary("mass cancel past the end with the wheel full", RSN_MASS_CANCEL, 0, 0, 1, 0);
      check_state("wheel full at the end");

      time_event(last - 1024);
      expect_true(last_reports == WheelEntries, "every deferred cancel fires");
      halt_and_purge(0);
      halt_and_purge(1);
      check_state("wheel drained at the end");
    endtask
