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
     - ``book_*`` (69), ``core_*`` (5)
     - every order type, partial and multi-level fills, replace variants, MRT at
       and one nanosecond before the dwell and across the bucket-stamp wrap,
       DR-2, DR-3, DR-4, DR-7, hazards between back-to-back events, a crossing
       order at every gap behind a cancel or replace, crossing random traffic
       with backpressure at full and at proof size, throughput, latency and fill
       rate at the engine and at the match core input, self-trade prevention in
       every mode with each event's items also written out by hand, a book near
       32,768 orders turning over until 50 adds found both sets full, and
       directory moves by crossing adds; deferred cancels at and one nanosecond
       before the dwell, across the stamp wrap and a full wheel turn, the
       15-bucket alias, several buckets made due by one jump, drains made by time
       events, handle reuse, WHEEL_FULL at 4,096 and CANCEL_PENDING; STP in every
       mode against eligible and MRT-protected orders within and across levels,
       in FOK and on crossing replaces, with the fill rate; mass cancels with
       both walk choices, mixed levels in reject and defer mode, DR-6, DR-12 and
       DR-14, session down, purge and lane down; the third-review cases
       (``book_review_*``, each also under backpressure); DR-5, every uncross
       price rule and the uncross time (``book_auction_*``). The ``core_*``
       tests drive deferred cancels, walks, the cancel stream and 256 dwell
       commits with expected values written by hand.
   * - timer wheel and walker
     - ``wheel_*`` (9), ``walk_*`` (12)
     - the wheel against a queue model: random pushes and jumps of 1 to 20
       buckets, the alias slot, fill and drain of 4,096 entries, backpressure,
       reset in a drain; the walker's exact order streams for every walk kind
       and scope against port models, the shorter-walk choice, empty walks,
       backpressure, reset mid-walk, and its cycle costs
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
     - ``top_*`` (53)
     - lanes to reports against the reference model, corrupted ingress,
       backpressure, DR-4, DR-13, reset in mid-traffic, the first access after
       initialization, lane timeout and rejoin counts, the live instrument
       words after commits, the four measured targets, deferred cancels (late,
       reused handle, dwell edge, wheel turn, jumps, time events, WHEEL_FULL,
       BUCKET_SHIFT refused), STP in every mode, mass cancels, lane down,
       session down and purge in mid-traffic, a call auction beside continuous
       trading, every state transition with and without purge, reset during an
       uncross, and random traffic with defer mode, STP, mass cancels and
       auctions
   * - proofs
     - ``make formal``
     - sequencer release order and dead-lane exclusion at two lanes
   * - mutants
     - ``make mutants``
     - 41 deliberate one-line faults, each caught by its named test

Planned
=======

No case of the requirements or of the review tables waits for a feature. The
proofs' bounds are listed in the README's known issues.
