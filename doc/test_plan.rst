=========
Test plan
=========

We check the block at three levels. Unit testbenches drive one unit through
its ports and compare it with a model written from the specification. The
book testbench drives the engine (instrument control, match core, directory,
store and ladder) with sequenced events, and the top-level testbench drives
the eight lanes, the time bus and the registers of ``amp_top``. Both compare
every report and market-data message with the untimed reference model in
``dv/model``. Proofs and mutants complete the picture. Every test runs on a
fixed seed in the simulator (``make test``) and again in Verilator from a
random start state (``make coverage``).

Areas
=====

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - area
     - tests
     - what they show
   * - lane checker
     - ``lane_*`` (18)
     - every reason code, single-bit flips at all 512 bit positions, truncation
       at every beat, overlong frames, reserved and field limits, timestamp
       regression and the future bound at and past its limit, line rate,
       backpressure isolation, reset in mid-frame, CRC vectors sealed by zlib
   * - sequencer
     - ``seq_*`` (26)
     - the (timestamp, rank) merge on random traffic, tie rotation, DR-1,
       DR-10, DR-11, both timeouts, rejoin and late rejects, time events,
       admin and lane-down order, release rate and latency, and one test per
       counterexample of the Murphi models
   * - instrument control
     - ``instr_*`` (7)
     - every validation reason and boundary, the level index over random bands,
       commit and bucket-shift statuses, admin events waiting for the book, a
       live table read in the cycle of a commit, and the call auction states
       with the uncross hand-off
   * - directory
     - ``dir_*`` (8)
     - random traffic against a map, keys built to collide in both banks, the
       per-lane overflow entry, 32,768 random keys, deletes by handle after
       moves, each move rule with keys built for chosen sets, and random traffic
       over six sets per bank with inserts landing behind the next lookup
   * - store and ladder
     - ``store_*``, ``ladder_*`` (11)
     - free list and session lists against queue models, occupancy and best
       prices against a model, level search, read-as-zero after reset
   * - match core and book
     - ``book_*`` (54), ``core_*`` (4)
     - every order type, partial and multi-level fills, replace variants, MRT at
       and one nanosecond before the dwell and across the bucket-stamp wrap,
       DR-2, DR-3, DR-4, DR-7, hazards between back-to-back events, a crossing
       order at every gap behind a cancel or replace, crossing random traffic
       with backpressure at full and at proof size, throughput, latency and fill
       rate at the engine and at the match core input, self-trade prevention in
       every mode with each event's items also written out by hand, a book near
       32,768 orders turning over until 50 adds found both sets full, and
       directory moves by crossing adds. The ``core_*`` tests drive deferred
       cancels and the timer wheel with expected values written by hand.
   * - call auction
     - ``auction_*`` (11)
     - the uncross level against a brute-force scan over narrow and full-width
       crosses, every tie rule, the execution, STP in every mode with MRT and
       DR-5 against a queue model of both sides, backpressure, reset in
       mid-uncross, and the fill rate
   * - publisher and registers
     - ``pub_*``, ``csr_*`` (8)
     - byte layouts of both streams, the reject merge between events, numbering,
       every register's reset value and access, SLVERR cases, doorbells and
       counters, with a clear that meets a pulse on every counter
   * - top level
     - ``top_*`` (28)
     - lanes to reports against the reference model, corrupted ingress,
       backpressure, DR-4, DR-13, reset in mid-traffic, the first access after
       initialization, lane timeout and rejoin counts, the live instrument
       words after commits, and the four measured targets
   * - proofs
     - ``make formal``
     - sequencer release order and dead-lane exclusion at two lanes
   * - mutants
     - ``make mutants``
     - 30 deliberate one-line faults, each caught by its named test

Planned
=======

These cases wait for features that are not built yet, or for a fix.

* A mass cancel of all instruments where one instrument has MRT off and
  another reject mode with a long dwell, expecting the young order on the second
  to stay (second review, case 6).
* A mass cancel at a level mixing eligible and ineligible orders, and one after
  a commit that raised the dwell (DR-6).
* A deferred cancel whose order fills first, deferred cancels across a wheel
  turn, and a mass cancel over an order with a pending deferred cancel (DR-14).
* STP in each mode against an MRT-ineligible resting order, in the fill loop
  and in the FOK check (DR-8).
* A session with 32,767 orders on one instrument and one on another sending a
  mass cancel for the second, against the stated walk bound (DR-12).
* Proofs at one instrument, eight levels and sixteen orders that every handle is
  on exactly one list, that a level's aggregate equals the sum of its orders and
  that the book never stays crossed.
