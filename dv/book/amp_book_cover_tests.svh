    // ---------------------------------------------------------------------------
    // COVER POINT CASES
    // ---------------------------------------------------------------------------
    localparam int CoverPlain = 8;
    localparam int CoverStates = 9;
    localparam int CoverTransitions = 10;
    localparam int CoverDefer = 11;
    localparam int CoverStpBase = 12;
    localparam int CoverDwell = 5000;

    longint unsigned cover_coid = 'h5000;

    function longint unsigned next_coid();
      cover_coid++;
      return cover_coid;
    endfunction

    // every message kind in every trading state
    task cover_message_states();
      trading_state_e states[3] = '{TS_HALTED, TS_AUCTION, TS_CONTINUOUS};
      commit(CoverStates, open_cfg(), CMT_OK);
      foreach (states[s]) begin
        longint unsigned resting = next_coid();
        set_state(CoverStates, states[s]);
        expect_status($sformatf("instrument %0d to %s", CoverStates, states[s].name()), CMT_OK);
        add(0, 1, CoverStates, Buy, ORD_LIMIT, resting, 100, 10);
        add(0, 1, CoverStates, Sell, ORD_IOC, next_coid(), 200, 10);
        add(0, 1, CoverStates, Sell, ORD_FOK, next_coid(), 200, 10);
        add(0, 1, CoverStates, Sell, ORD_MARKET, next_coid(), 0, 10);
        replace(0, 1, CoverStates, Buy, resting, 100, 5);
        cancel(0, 1, CoverStates, Buy, resting);
        mass_cancel(0, 1, CoverStates, SIDE_BOTH);
      end
      check_state("message kinds in every state");
    endtask

    // every state to every state, with and without the purge flag
    task cover_transitions();
      trading_state_e states[3] = '{TS_HALTED, TS_AUCTION, TS_CONTINUOUS};
      commit(CoverTransitions, open_cfg(), CMT_OK);
      foreach (states[from]) begin
        foreach (states[to]) begin
          for (int purge = 0; purge < 2; purge++) begin
            set_state(CoverTransitions, states[from]);
            add(0, 1, CoverTransitions, Buy, ORD_LIMIT, next_coid(), 100, 10);
            admin(ADM_STATE, CoverTransitions, states[to], 0, 0, 0, purge[0]);
            expect_true(last_rpt(0).rtype == RPT_ADMIN && last_rpt(0).aux[31:24] == CMT_OK,
                        $sformatf("%s to %s, purge %0d", states[from].name(), states[to].name(),
                                  purge));
            clear_instrument(CoverTransitions);
          end
        end
      end
      check_state("state transitions");
    endtask

    // no fill, one fill, several in a level, fills across levels, FOK kill and market remainder
    task cover_fill_outcomes();
      order_type_e types[4] = '{ORD_LIMIT, ORD_IOC, ORD_FOK, ORD_MARKET};
      start_instrument(CoverPlain, open_cfg());
      foreach (types[k]) begin
        add(0, 1, CoverPlain, Buy, types[k], next_coid(), 300, 10);
        clear_instrument(CoverPlain);

        add(1, 1, CoverPlain, Sell, ORD_LIMIT, next_coid(), 300, 10);
        add(0, 1, CoverPlain, Buy, types[k], next_coid(), 300, 10);
        clear_instrument(CoverPlain);

        add(1, 1, CoverPlain, Sell, ORD_LIMIT, next_coid(), 300, 5);
        add(1, 1, CoverPlain, Sell, ORD_LIMIT, next_coid(), 300, 5);
        add(0, 1, CoverPlain, Buy, types[k], next_coid(), 300, 10);
        clear_instrument(CoverPlain);

        add(1, 1, CoverPlain, Sell, ORD_LIMIT, next_coid(), 300, 5);
        add(1, 1, CoverPlain, Sell, ORD_LIMIT, next_coid(), 301, 5);
        add(0, 1, CoverPlain, Buy, types[k], next_coid(), 301, 10);
        clear_instrument(CoverPlain);

        add(1, 1, CoverPlain, Sell, ORD_LIMIT, next_coid(), 300, 5);
        add(1, 1, CoverPlain, Sell, ORD_LIMIT, next_coid(), 301, 5);
        add(0, 1, CoverPlain, Buy, types[k], next_coid(), 301, 20);
        clear_instrument(CoverPlain);
      end
      check_state("fill outcomes");
    endtask

    // replaces that keep the place, requeue, move, and cut the order to or below its fills
    task cover_replaces();
      longint unsigned order;
      int unsigned reduced[2] = '{10, 5};
      order = next_coid();
      add(0, 1, CoverPlain, Buy, ORD_LIMIT, order, 290, 20);
      replace(0, 1, CoverPlain, Buy, order, 290, 15);
      replace(0, 1, CoverPlain, Buy, order, 290, 20);
      replace(0, 1, CoverPlain, Buy, order, 289, 20);
      clear_instrument(CoverPlain);
      foreach (reduced[k]) begin
        order = next_coid();
        add(0, 1, CoverPlain, Buy, ORD_LIMIT, order, 290, 20);
        add(1, 1, CoverPlain, Sell, ORD_LIMIT, next_coid(), 290, 10);
        replace(0, 1, CoverPlain, Buy, order, 290, reduced[k]);
        expect_cancelled($sformatf("replace to %0d after 10 filled", reduced[k]), RSN_REPLACE_FILLED,
                         10);
      end
      check_state("replaces");
    endtask

    // Deferred cancels that meet a commit of MRT off or reject mode: a second cancel of the order
    // is CANCEL_PENDING, one deferral fires, and one finds its order filled or purged.
    task cover_deferred_commit(mrt_mode_e mode);
      instr_cfg_t deferring = defer_cfg(CoverDwell);
      instr_cfg_t changed = make_cfg(1, 1, 0, 512, 1000, CoverDwell, mode);
      longint unsigned pending = next_coid();
      longint unsigned filled = next_coid();
      longint unsigned partial = next_coid();
      longint unsigned t;
      string tag = $sformatf("deferred cancels, then %s", mode.name());

      set_state(CoverDefer, TS_HALTED);
      commit(CoverDefer, deferring, CMT_OK);
      set_state(CoverDefer, TS_CONTINUOUS);
      t = now_ts + 10;
      at(t);
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, pending, 310, 10);
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, filled, 300, 10);
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, partial, 301, 20);
      void'(defer(0, 1, CoverDefer, Sell, pending));
      void'(defer(0, 1, CoverDefer, Sell, filled));
      void'(defer(0, 1, CoverDefer, Sell, partial));

      set_state(CoverDefer, TS_HALTED);
      commit(CoverDefer, changed, CMT_OK);
      set_state(CoverDefer, TS_CONTINUOUS);
      cancel(0, 1, CoverDefer, Sell, pending);
      expect_reject({tag, ": cancel of an order with a cancel waiting"}, RSN_CANCEL_PENDING);
      add(1, 1, CoverDefer, Buy, ORD_LIMIT, next_coid(), 300, 10);
      add(1, 1, CoverDefer, Buy, ORD_IOC, next_coid(), 301, 10);
      time_event(due_ts(t, CoverDwell));
      expect_kinds({tag, ": two fire, one finds its order filled"}, "CZC/LL");
      clear_instrument(CoverDefer);

      // a deferral that finds its order purged
      set_state(CoverDefer, TS_HALTED);
      commit(CoverDefer, deferring, CMT_OK);
      set_state(CoverDefer, TS_CONTINUOUS);
      t = now_ts + 10;
      at(t);
      pending = next_coid();
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, pending, 300, 10);
      void'(defer(0, 1, CoverDefer, Sell, pending));
      halt_and_purge(CoverDefer);
      time_event(due_ts(t, CoverDwell));
      expect_kinds({tag, ": deferral after a purge"}, "Z/");
      check_state(tag);
    endtask

    // cancels one ns before the dwell and at it, in reject and in defer mode
    task cover_dwell_edges();
      instr_cfg_t modes[2] = '{make_cfg(1, 1, 0, 512, 1000, CoverDwell, MRT_REJECT),
                               defer_cfg(CoverDwell)};
      foreach (modes[m]) begin
        longint unsigned at_dwell = next_coid();
        longint unsigned before_dwell = next_coid();
        longint unsigned t;
        set_state(CoverDefer, TS_HALTED);
        commit(CoverDefer, modes[m], CMT_OK);
        set_state(CoverDefer, TS_CONTINUOUS);
        t = now_ts + 10;
        at(t);
        add(0, 1, CoverDefer, Sell, ORD_LIMIT, at_dwell, 300, 10);
        at(t + 1);
        add(0, 1, CoverDefer, Sell, ORD_LIMIT, before_dwell, 300, 10);
        at(t + CoverDwell);
        cancel(0, 1, CoverDefer, Sell, before_dwell);
        expect_kinds("cancel one ns before the dwell", (m == 0) ? "J/" : "D/");
        at(t + CoverDwell);
        cancel(0, 1, CoverDefer, Sell, at_dwell);
        expect_kinds("cancel at the dwell", "X/L");
        clear_instrument(CoverDefer);
      end
      check_state("dwell edges");
    endtask

    // Levels of one session met by a mass cancel: all eligible with the bitmap clear, all
    // eligible with it set, mixed and all young.
    task cover_mass_levels();
      longint unsigned t;
      set_state(CoverDefer, TS_HALTED);
      commit(CoverDefer, make_cfg(1, 1, 0, 512, 1000, CoverDwell, MRT_REJECT), CMT_OK);
      set_state(CoverDefer, TS_CONTINUOUS);
      t = bucket_ts(bucket_of(now_ts) + 2);
      at(t);
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, next_coid(), 300, 10);
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, next_coid(), 301, 10);
      at(t + CoverDwell);
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, next_coid(), 301, 10);
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, next_coid(), 302, 10);
      mass_cancel(0, 1, CoverDefer, SIDE_BOTH);
      clear_instrument(CoverDefer);

      t = now_ts + 10;
      at(t);
      add(0, 1, CoverDefer, Sell, ORD_LIMIT, next_coid(), 300, 10);
      at(t + CoverDwell + 17 * (longint'(1) << model.bucket_shift));
      mass_cancel(0, 1, CoverDefer, SIDE_BOTH);
      check_state("mass cancel levels");
    endtask

    // An aggressor of every kind meets a resting order of its own account, eligible or still
    // protected by MRT, in every STP mode.
    task cover_stp();
      order_type_e types[4] = '{ORD_LIMIT, ORD_IOC, ORD_FOK, ORD_MARKET};
      for (int mode = 0; mode < 4; mode++) begin
        int instrument = CoverStpBase + mode;
        start_instrument(instrument, with_stp(make_cfg(1, 1, 0, 512, 1000, CoverDwell, MRT_REJECT),
                                              stp_mode_e'(mode)));
        for (int age = CoverDwell - 1; age <= CoverDwell; age++) begin
          foreach (types[k]) begin
            longint unsigned t = now_ts + 10;
            at(t);
            add(2, 5, instrument, Sell, ORD_LIMIT, next_coid(), 300, 10);
            at(t + age);
            add(0, 1, instrument, Buy, types[k], next_coid(), 300, 10);
            clear_instrument(instrument);
          end
          begin
            longint unsigned order = next_coid();
            longint unsigned t;
            add(0, 1, instrument, Buy, ORD_LIMIT, order, 290, 10);
            t = now_ts + 10;
            at(t);
            add(2, 5, instrument, Sell, ORD_LIMIT, next_coid(), 300, 10);
            at(t + age);
            replace(0, 1, instrument, Buy, order, 300, 10);
            clear_instrument(instrument);
          end
        end
      end
      check_state("STP against eligible and protected orders");
    endtask

    task test_cover_points();
      start_instrument(CoverDefer, defer_cfg(CoverDwell));
      stp_sessions();
      cover_message_states();
      cover_transitions();
      cover_fill_outcomes();
      cover_replaces();
      cover_deferred_commit(MRT_OFF);
      cover_deferred_commit(MRT_REJECT);
      cover_dwell_edges();
      cover_mass_levels();
      cover_stp();
    endtask
