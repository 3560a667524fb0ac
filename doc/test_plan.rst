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
     - ``seq_*`` (31)
     - the (timestamp, rank) merge on random traffic, tie rotation, DR-1,
       DR-10, DR-11, both timeouts, a lane timeout written in mid-silence as
       0, raised or lowered below the silence already counted
       (``seq_timeout_off``, ``seq_timeout_lower``), rejoin and late rejects,
       time events, admin and lane-down order, release rate and latency, the
       release at a time bus of 2^64 - 1 of a head within the hold window of
       the top, with no time event after it in the last bucket, and a time
       event stamped 2^64 - 1 (``seq_time_top``), and one test per
       counterexample of the Murphi models
   * - instrument control
     - ``instr_*`` (8)
     - every validation reason and boundary, the level index over random bands,
       commit and bucket-shift statuses, the whole instrument field of commits
       refused with BAD_INSTRUMENT (64, 128 and 255, ``instr_commit_refused``),
       admin events waiting for the book, a live table read in the cycle of a
       commit, and the call auction states with the uncross hand-off
   * - directory
     - ``dir_*`` (8)
     - random traffic against a map, keys built to collide in both banks, the
       per-lane overflow entry, 32,768 random keys, deletes by handle after
       moves, each move rule with keys built for chosen sets, and random traffic
       over six sets per bank with inserts landing behind the next lookup
   * - store and ladder
     - ``store_*``, ``ladder_*`` (12)
     - free list and session lists against queue models, occupancy and best
       prices against a model, level search, the clear flag of MRT reads
       against a model of the realigned bitmap, read-as-zero after reset, and
       scripted back-to-back sets and clears whose occupancy word, summary bit
       or best price is written in the cycle a later request or search is
       accepted, for the same word, another word, side or instrument, right
       after reset and in the cycle a best-level clear rewrites the best price
       (``ladder_hazards``)
   * - match core and book
     - ``book_*`` (86), ``core_*`` (5)
     - every order type, partial and multi-level fills, replace variants, MRT at
       and one nanosecond before the dwell and across the bucket-stamp wrap,
       DR-2, DR-3, DR-4, DR-7, hazards between back-to-back events, a crossing
       order at every gap behind a cancel or replace, crossing random traffic
       with backpressure at full and at proof size, throughput, latency and fill
       rate at the engine and at the match core input, the throughput mix over
       1, 2 and 4 instruments as well as 64 (``book_throughput_1``, ``_2``,
       ``_4``), self-trade prevention in
       every mode with each event's items also written out by hand, a book near
       32,768 orders turning over until 50 adds found both sets full, and
       directory moves by crossing adds; deferred cancels at and one nanosecond
       before the dwell, across the stamp wrap and a full wheel turn, the
       15-bucket alias, several buckets made due by one jump, drains made by time
       events, handle reuse, WHEEL_FULL at 4,096 and CANCEL_PENDING, and cancels
       and mass cancels whose entry plus dwell lies at the start of the last bucket
       of 64-bit time, one ns after it and past 2^64, at bucket shifts 20, 10 and
       6 with both walks of the mass cancel (``book_mrt_end``), and such a
       cancel rejected with MRT rather than WHEEL_FULL while the wheel is full
       (``book_mrt_end_full``); STP in every
       mode against eligible and MRT-protected orders within and across levels,
       in FOK and on crossing replaces, with the fill rate; mass cancels with
       both walk choices, mixed levels in reject and defer mode, DR-6, DR-12 and
       DR-14, session down, purge and lane down, a level walk past orders of
       another session of the lane and of the same session number on another
       lane, with late deferred cancels reporting the keys they were deferred
       under (``book_walk_keys``); the third-review cases
       (``book_review_*``, each also under backpressure); DR-5, every uncross
       price rule, the uncross time and uncrosses asked for right behind an
       event that moves a best price (``book_auction_*``). The ``core_*``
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
     - ``auction_*`` (12)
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
     - ``top_*`` (85)
     - lanes to reports against the reference model, corrupted ingress,
       backpressure, DR-4, DR-13, reset in mid-traffic, the first access after
       initialization, lane timeout and rejoin counts, lane timeout writes, the
       live instrument words and COMMIT_STATUS after commits, the four
       measured targets, the throughput mix over 1, 2 and 4 instruments
       (``top_perf_throughput_1``, ``_2``, ``_4``), deferred cancels (late,
       reused handle, dwell edge, wheel turn, jumps, time events, WHEEL_FULL,
       BUCKET_SHIFT refused), STP in every mode, mass cancels, lane down,
       session down and purge in mid-traffic, a call auction beside continuous
       trading, every state transition with and without purge, reset during an
       uncross, and random traffic with defer mode, STP, mass cancels and
       auctions, with the edges of minimum resting time and of 64-bit time in
       the sets below
   * - proofs
     - ``make formal``
     - sequencer release order and dead-lane exclusion at two lanes, the book
       invariants and the minimum resting time at one instrument, eight levels
       and sixteen orders, the timer wheel alone at sixteen slots and four
       entries, and the due bucket of a deferred cancel (see Proofs)
   * - mutants
     - ``make mutants``
     - 40 deliberate one-line faults, each caught by its named test
   * - gate level
     - ``make gls``
     - the netlists of the engine at proof size and of ``amp_top`` at layout
       size, with zero delay and every register and RAM word starting unknown,
       passing four tests against the reference model (see Gate-level
       simulation)

Minimum resting time at the top level
=====================================

These tests send messages with chosen timestamps, so that each cancel, replace
and crossing order lands at a known distance from its dwell and from a bucket
boundary. Reports and market data are compared with the reference model as in
every top-level test. The directed tests also fail on any lane reject, because
a rejected frame would silently drop its case. Most of them also read
``WHEEL_STATUS``, ``WHEEL_HIGH_WATER`` and the deferred, fired, late,
self-trade and mass cancel counters, which must match the model's reports. They
wait for the reports of every event first and read only while no deferred
cancel can fall due.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it shows
   * - ``top_mrt_bucket_edges``
     - dwells of one bucket, of two buckets and one ns either side, and of
       fifteen buckets, at bucket shifts 10, 12, 8, 6 and 9. Orders enter on a
       boundary, one ns after it, mid-bucket and one ns before the next. Cancels
       and replaces come one ns before the dwell, at it and one ns after, and
       unknown IDs probe the last ns before the due bucket and its first. The
       shift is refused with DWELL_TOO_LONG and WHEEL_NOT_EMPTY on the way.
   * - ``top_mrt_bucket_edges_wrap``
     - the same, with the time bus starting 200 µs below 2^32 ns
   * - ``top_mrt_idle_levels``
     - STP, cancels and replaces of orders whose level saw nothing for 1 to 48
       buckets, with and without an order added there one bucket before, at
       shifts 10, 6 and 8
   * - ``top_defer_commit``
     - commits of three and fifteen buckets, of MRT off and of reject mode
       while cancels deferred under twelve buckets wait. A cancel is deferred
       while halted, a cancel deferred later under a shorter dwell falls due
       first, and a mass cancel judges each order by the dwell live at its
       event.
   * - ``top_mrt_end``
     - the time bus starting 200 µs below the last bucket of 64-bit time, which
       starts at 2^64 - 1,024 ns. In defer mode a cancel and a mass cancel of
       orders whose entry plus dwell lies exactly at that start are deferred and
       take effect there, and those of orders one ns later and past 2^64 are
       rejected with MRT or stay. A reject-mode cancel, an eligible cancel and a
       cancel and mass cancel inside the last bucket stand beside them. The
       deferred and fired counters count only the two deferrals. The time bus
       stops at 2^64 - 1 in this testbench rather than wrap.
   * - ``top_defer_quiet``
     - drains by time events alone. Nothing falls due while every lane is
       silent, or while one silent lane holds the point back, also across an
       admin event. That lane's death with cancel-on-disconnect cancels its
       orders ahead of the time event, so its deferrals give DEFER_LATE. A
       purge and a session down meet waiting cancels.
   * - ``top_defer_jump_wrap``
     - with the lanes silent, one message jumps 16 buckets and then one ns
       either side of 17, or straight to 17, 18 and 40 buckets, past cancels due
       in the slot of the bucket they were deferred in
   * - ``top_defer_replace``
     - replaces that move, grow, stay the same or reduce in place, followed by
       cancels, crossing orders of the same account, a mass cancel and a session
       walk at and around the old and the new dwell
   * - ``top_defer_reset``
     - a reset while cancels wait in every slot of the wheel and some take
       effect behind stalled reports, then the same load again, with no cancel
       of the first load taking effect after the reset
   * - ``top_mass_wheel_edge``
     - 4,092 waiting cancels, then a mass cancel over eligible, young, pending
       and reject-mode orders that fills the wheel, WHEEL_FULL, and a later mass
       cancel with four places for five young orders
   * - ``top_mass_walk_choice``
     - the choice between the level walk and the session walk of a mass cancel
       on one instrument, for each side scope, with the instrument's count on the
       named sides one below, equal to and one above the session's count, seen
       in the order of the reports
   * - ``top_stp_replace_edge``
     - every STP mode, in reject and in defer mode, against an order of the same
       account one ns before, at and one ns after its dwell, met by a replace
       that re-enters, by a new limit order and by a FOK
   * - ``top_stp_uncross_edge``
     - STP in an uncross in modes cancel resting, cancel aggressor and cancel
       both, with the last message event (accepted or rejected) two, one or
       zero ns before the later order's dwell, followed by an admin event and
       time events before the STATE command
   * - ``top_random_defer_long`` (seeds 1 to 3), ``top_random_defer_long_wrap``,
       ``top_random_defer_long_pnr``
     - 8,000 frames with defer and reject mode at dwells at and one ns either
       side of one and two buckets of 512 or 1,024 ns, STP on five of six
       instruments, cancels aimed at the newest order, mass cancels, session
       downs, lane deaths with cancel-on-disconnect, purges, call auctions, 5%
       corrupted frames and backpressure on both streams. The wrap run starts
       100 µs below 2^32 ns. The layout-size run sends 12,000 frames over its
       four instruments, so handles are used again while cancels wait. Plusargs
       set the bucket shift, the hold window and long report stalls. With
       buckets of 400 ns or less the run leaves out the state and session
       commands.

Settings and the end of time at the top level
=============================================

These tests write sequencer settings while lanes are silent, read
COMMIT_STATUS after commits of every kind, and release messages and time
events at the end of 64-bit time. Reports and market data are compared with
the reference model as in every top-level test. The end-of-time tests stop the
time bus at chosen values, moving it only forward, and stamp every frame
themselves. A message that is never released ends such a run at its cycle
watchdog (30,000 cycles).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it shows
   * - ``top_lane_timeout_off``
     - every lane silent from reset under the reset timeout of 4,000 cycles,
       and LANE_TIMEOUT written to 0 after 300 cycles. No lane dies and no
       timeout is counted in the next 12,000 cycles, and traffic on four lanes
       then matches the model. Rule: a timeout of 0 turns both counters off,
       from the cycle after the apply cycle.
   * - ``top_lane_timeout_cut``
     - every lane silent for 1,000 cycles under a timeout of 0xFFFFFFFF, then
       LANE_TIMEOUT written to 400. Every lane is dead 440 cycles later with
       one timeout counted. A message of one lane is released while the others
       are dead, and each lane rejoins once on its next arrival. Rule: a new
       timeout applies from the cycle after the apply cycle, also to a counter
       that has already passed it.
   * - ``top_commit_status_instrument``
     - COMMIT of instruments 64, 200, 255 and 128, refused with
       BAD_INSTRUMENT, between commits of instruments in range that succeed or
       fail. COMMIT_STATUS reads the command's whole 8-bit instrument beside
       the status (0x00004008 for instrument 64). Rule: COMMIT_STATUS holds the
       status and instrument of the last COMMIT.
   * - ``top_release_end``
     - the default hold window and skew bound, with the time bus standing at
       2^64 - 5,000. A new order of lane 0 stamped 2^64 - 31, with every other
       watermark above it, stays while the bus stands there and is released
       once the bus moves to 2^64 - 1. Messages of every lane stamped from
       2^64 - 26 to 2^64 - 1, with ties at 2^64 - 21, 2^64 - 6 and 2^64 - 1
       and one fill, then leave in (timestamp, rank) order. Rule: the sum of a
       candidate's timestamp and the hold window saturates at 2^64 - 1.
   * - ``top_defer_end_time``
     - a hold window of 16,384 ns and MRT defer mode with a dwell of 3,000 ns.
       A cancel deferred into the last bucket takes effect by a time event once
       every watermark and the time bus stand at 2^64 - 1. The event counter
       then stays still for 2,000 cycles, and a further heartbeat at 2^64 - 1
       is rejected with TS_REGRESSION. Rule: the releasable point follows the
       same saturating time test, and a time event goes out only into a later
       bucket.
   * - ``top_time_event_end``
     - the same with a hold window of 64 ns, where the releasable point
       reaches the last bucket under either form of the time test

Gate-level simulation
=====================

``make gls`` runs the slow-corner netlists of synthesis in the simulator in
place of the RTL. Delays are zero, because no SDF is read and the specify
blocks of the kit's cell models are off. Every flop and every RAM word starts
unknown, so a test passes only if reset and the design's own writes make known
every value that reaches a check.

.. list-table::
   :header-rows: 1
   :widths: 14 26 26 34

   * - netlist
     - build
     - RAMs
     - tests
   * - ``amp_engine``
     - proof size
     - flops
     - ``book_core_random_small``, ``book_checks_small``,
       ``book_checks_small_mrt``
   * - ``amp_top``
     - layout size (4 instruments, 2,048 orders)
     - 192 ASAP7 fakeram7 and fakeregfile macros, simulated by the models in
       ``dv/gls``
     - ``top_random_pnr``: 4,000 random frames with 8% corrupted, fills,
       lane rejects, backpressure on both streams and a read of the counters

The testbench lists lose their bound checkers, which name internal signals.
The macro models follow the Liberty views, where every input pin is sampled at
the rising clock edge and the outputs change only after it.

* A single-port macro reads the word at ``addr_in`` into ``rd_out`` when
  ``ce_in`` is high. With ``we_in`` also high, ``wd_in`` then replaces that
  word, so ``rd_out`` shows the old one. With ``ce_in`` low, ``rd_out`` holds.
* A register file reads ``raddr_in`` into ``rdata_out`` when ``ren_in`` is high
  and holds it otherwise. It writes ``wdata_in`` under ``wmask_in`` when
  ``wen_in`` is high. A read of the word being written returns the old word.
* An unknown enable makes unknown every bit that the access could change. An
  unknown read address makes the output unknown, and an unknown write address
  every word.

The port checker ``amp_top_port_check`` is bound to the ports of ``amp_top``,
so it runs in every top-level test, on the RTL and on the netlist. From the
first clock edge after the first reset at which ``rst_n`` is high, it asserts
at every edge with ``rst_n`` high that none of these is X or Z:

* ``s_tvalid`` and ``s_tready`` of every lane;
* ``rpt_tvalid``, ``rpt_tready``, ``md_tvalid`` and ``md_tready``;
* ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
  ``s_axil_arready`` and ``s_axil_rvalid``;
* ``init_done``.

It also asserts that ``rst_n`` stays known after the first reset. Verilator
runs two-state, so there the checker cannot fail. We ran the netlist once with
``s_axil_bvalid`` left undriven and once with macro models whose reads return
X, and the checker failed both runs.

Random seeds
============

Each random test runs one fixed seed in ``make test``. Before release 1.0 we
ran every random kind of the book, top, sequencer, lane, directory, ladder,
wheel and auction testbenches again on new seeds, 568 runs in all, at full size
and where a file list exists at layout size, and found no design fault. The
runs that reached most (fills, purges, disconnects, deferred cancels fired
across the 2^32 ns wrap, uncross fills at layout size, 4,096 ns buckets) are
registered as tests with their seeds in the name (``book_random120``,
``book_random_hot117``, ``book_random_walks111``,
``book_random_walks_fast104``, ``book_pnr_random_hot117``,
``book_core_random_mrt109``, ``top_random_defer_long_wrap_seed103``,
``top_random_defer_long_pnr_seed103``, ``top_auction_random_pnr_seed105``,
``top_random_defer_long_pnr_shift12``, ``seq_random_timeouts_seed113``,
``auction_exec_random_seed101``). No random kind reaches WHEEL_FULL,
STORE_FULL or DIRECTORY_FULL, and a lane death in ``random_defer_long`` rarely
meets a waiting deferred cancel, so directed tests cover those cases.

Proofs
======

The proofs run in SymbiYosys at the proof size of the specification, except
for the timer wheel's smaller pool, and ``make formal`` fails unless every task
passes.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - proof
     - what it shows
     - engine and bound
   * - ``seq_dead``
     - a lane silent for longer than its timeout is no longer live, so it
       leaves the watermark test, with a lane timeout that may change in any
       cycle
     - ``abc pdr``, unbounded
   * - ``seq_order``, task ``backpressure``
     - release order, nothing lost or duplicated, with outputs that stall at
       will and no lane timeout
     - ``abc bmc3``, depth 16
   * - ``seq_order``, task ``timeouts``
     - the same, with lane timeouts of 1 to 3 cycles and outputs that never
       stall
     - ``abc bmc3``, depth 17
   * - ``book``, task ``empty``
     - the book properties below, from an empty book
     - ``abc bmc3``, depth 25 in ``make formal`` and 43 in ``make formal-full``
       (task ``empty_full``)
   * - ``book``, task ``seeded``
     - the book properties below, from a book of six resting orders
     - ``abc bmc3``, depth 35
   * - ``book``, task ``deferred``
     - the book properties below, in defer mode with STP cancel both, from a
       book of six resting orders with four cancels waiting in the timer wheel
     - ``abc bmc3``, depth 40
   * - ``book``, task ``free``
     - the free list of the order store alone: no handle lost or held twice
       (see Free list proof)
     - ``smtbmc bitwuzla``, 1-induction, unbounded
   * - ``wheel``, tasks ``pool`` to ``due``
     - the timer wheel alone with a pool of 4 entries: every entry in exactly
       one place, slot lists linked in push order, the counts and the full
       flag, the advance compare, and a watched entry firing with its data
       and due bucket behind exactly the entries of its slot pushed before it
     - ``smtbmc yices``, k-induction, unbounded
   * - ``wheel``, task ``cover``
     - a full pool, a deferral refused while full, a drain of several slots
       in one advance and an entry in the slot of ``now_bucket`` are
       reachable (see Wheel proof)
     - ``smtbmc yices``, cover, depth 24
   * - ``mrt_due``, task ``due``
     - the due bucket that the book stages push for a deferred cancel (see
       Due bucket proof)
     - ``smtbmc yices``, k-induction, unbounded
   * - ``mrt_due``, task ``due_cover``
     - a pushed deferral whose entry time plus dwell carries into the high
       half, one due in the last bucket of 64-bit time, and a cancel and a
       mass cancel's order whose due bucket would lie past it are all
       reachable
     - ``smtbmc yices``, cover, depth 12

Sequencer proofs
----------------

The sequencer harness drives two lanes with strictly increasing 4-bit
timestamps, heartbeats among the messages, a hold window of 0 to 2 and free
admin commands. The registers hold still after reset, except the lane timeout
of ``seq_dead``. The stream checker is the one bound into every simulation of
the sequencer. The solver picks one message by lane and place, and the checker
follows it from acceptance to its release or late reject. The place counters
of the checker stop at their largest value, so that place is never picked.

The order tasks are bounded. Each further frame costs about twice the one
before, and the depths keep each task within about four minutes on one core.
The cover task first reaches a tie released in rank order at step 10, so the
bounds hold the first few releases after reset.

Two parts of dead-lane exclusion are not proved: the bound of the blocking
counter, and the release of a held-back message within the hold window after
its blocking lane dies. Simulation checks them. ``seq_slow_lane`` and
``seq_stall_timeout`` check the cycle of the death, and ``seq_latency`` the
release once the watermarks pass.

Book proofs
-----------

The book harness drives the engine with legal sequenced events. A script
commits instrument 0 with levels 0 to 7 at tick and lot 1, a largest quantity
of 6, MRT in reject mode with a dwell of 2 ns and STP off, makes it continuous
and opens session 0 of both lanes. The seeded task then rests bids at levels 1
and 2 and asks at levels 4 and 5, with two orders at levels 2 and 4. From there
the solver chooses every event: a new order of any type, a cancel, a replace
or a mass cancel, on either lane, in session 0 or the closed session 1, with a
client order ID of 0 to 3, a price of -16 to 15, a quantity of 0 to 7 and a
timestamp 0 to 3 ns after the previous one. Timestamps start 2 ns below 2^32,
so the age test borrows between the halves of its subtraction. An event is
offered as soon as instrument control has handed the previous one on, and the
egress never stalls. The script depends on no free choice, so it is simulated
and the solver starts from its end.

The deferred task commits MRT in defer mode with a dwell of 3 ns and STP
cancel both. It rests the seeded book with the bids 3 ns and the asks 2 ns
before the bucket that starts at 2^32, then defers a cancel of a bid of lane 0
and a mass cancel of lane 1. Two of the four waiting cancels are due in that
bucket and two a bucket later, so a due bucket rounded down would fire the
latter while their orders are young. The account of each free event is also
free, so STP can meet a resting order of either lane, and a free event may
instead be a time event.

The book is settled when no book event is in the stages, the fill loop and the
uncross are idle and no occupancy change is still on its way to the best prices. The book
properties are checked in every settled cycle in which something they read
may have changed, that is when the book has just settled or a book RAM or the
free list changed in the cycle before. The handle and the level under check
are free in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - property
     - meaning
   * - ``handle_on_one_list``
     - a handle is exactly once on the level list its record names, in the free
       queue, the stack, a stack read, the prefetch queue, or above the
       high-water counter
   * - ``level_list_linked``
     - an occupied level's list runs from its head over count next links to its
       tail with matching previous links, and every order on it names the level
   * - ``level_aggregate_sum``
     - an occupied level's aggregate is the sum of its orders' open quantities
   * - ``level_open_positive``
     - every order on a level list has open quantity
   * - ``book_uncrossed``
     - in continuous trading, when both best prices are valid, the best bid
       level is below the best ask level
   * - ``best_from_occupancy``
     - the best prices are the highest occupied bid and the lowest occupied ask
   * - ``removal_after_dwell``
     - no order leaves the book younger than its dwell, except by a fill, a
       disconnect or a purge
   * - ``cancel_names_removal``
     - every ACK_CANCEL, and every CANCELLED with a reason that only a resting
       order can have, names an order that left the book in its event
   * - ``removal_reported``
     - every order that leaves the book is named by a report of its event
   * - ``removal_queue_room``
     - the MRT check never loses a removal or a report for want of room

Since ``level_list_linked`` makes every order on a list name that list, a
handle cannot be on any other list than the one its record names, and the
first two properties together give one place per handle.

The MRT check watches orders leave the book rather than the cancel paths. An
order leaves when the match core returns its handle, which the update stages
do for cancels, cancels by handle and replaces, the fill loop for filled and
STP-cancelled resting orders, and the uncross for its fills and STP cancels.
Its key and entry timestamp are taken from its record. Each removal is paired
with the report of its event that names it (a cancel, a CANCELLED of any
reason, or a FILL that leaves nothing open), in whichever order the two reach
the output queue. Both must meet before the queue moves on to another event.
A cancel report must come at least the dwell after the entry, with these
rules:

* DISCONNECT and PURGE cancels are exempt, and so is an STP cancel of an order
  that a replace moved in the same event, since the replace passed its own
  MRT check.
* A DEFERRED cancel is held to the dwell that was live when the cancel entered
  the timer wheel, not to a dwell committed later. Its report carries the
  start of its due bucket, so its age is taken instead at the time of the
  event that made it due, which is the event held at issue or an admin
  command waiting in instrument control for the quiet point.
* An uncross measures age at the last message event before its STATE command.
* Every other cancel, mass cancels and STP cancels included, is held to the
  instrument's live dwell at its event.

Simulating the harness shows what the bounds cover. From the empty book, the
first event of any kind is checked at depth 25. At depth 43 a second event is
checked too when it is a cancel, a replace, a new order that rests or is
rejected, or a limit, IOC or market order that takes the first order. On the seeded book, one event is checked unless it
takes three resting orders, is a FOK order that reaches the book or is a mass
cancel that cancels. On the deferred book, a first event before the bucket
boundary is checked when it is a cancel, a replace or a new order, with STP or
not, and a mass cancel up to its first deferral. A first event at or after the
boundary, a time event included, is checked up to the two due cancels firing
and the point where the two cancels not yet due would fire. The event itself
then lies beyond the bound. A planted fault that rounds the due bucket down
fails the deferred task at frame 27. Each further frame costs more than the
one before. ``make formal`` runs the empty book to depth 25 only, to keep
``make ci`` short, and ``make formal-full`` runs it to depth 43.

So for one free event after each script, no order younger than its dwell is
cancelled directly, by a replace, by STP, by a mass cancel or by a deferred
cancel that fires. The proofs do not cover the call auction, disconnects and
purges, since the harness sends no admin command after its script, nor a mass
cancel that cancels eligible orders. Longer sequences, egress backpressure
and several instruments are not covered either. All of these rest on
simulation with the bound checker.

We also tried to prove ``handle_on_one_list`` and ``level_aggregate_sum`` by
k-induction with ``smtbmc`` on the seeded harness, with both asserted for every
handle and every level in every settled cycle, together with
``level_list_linked``, ``level_open_positive``, ``book_uncrossed`` and
``best_from_occupancy``. The induction step starts from any state, and every
counterexample we saw was a state that the simulated start rules out:

* at k = 3, free events open while the script was at its fourth event, with
  the fill loop and the uncross busy at once (a removal with no report)
* at k = 1 without the MRT properties, free events open before the
  instrument sweep had finished
* at k = 1 with the invariants asserted only once the script and the sweep
  were done, the settled-cycle check of ``level_open_positive`` failing in
  a state where the script had not started

Each run took 10 to 15 minutes, most of it building the model of the whole
engine. The next run, which also asserts that the harness registers keep the
values the script leaves them with, had not finished building after 19
minutes on the loaded machine and was stopped. No counterexample had yet
reached the engine's own state, where the stage registers, the directory,
the session lists, the timer wheel and instrument control would each need
invariants tying them to the book RAMs. The two properties therefore stay
bounded at the depths above. Only the free list part of
``handle_on_one_list`` is proved unbounded (see Free list proof).

The same properties are checked in every simulation of the engine by the bound
checker ``amp_book_sva``, which the book and top-level file lists include. It
follows the book RAMs through their write ports, walks a level again at the
first settled cycle after anything that could change its list, and counts the
places of every handle that moved, so it works at every size. The tests
``book_checks_small``, ``book_checks_small_mrt`` and ``book_checks_mrt`` run
crossing random traffic through the book testbench at the proof size and at
full size, the last two with MRT in reject mode and a dwell of 3 ns.

Free list proof
---------------

The harness ``amp_book_free_formal`` drives ``amp_store_free_list`` alone, with
allocations and frees chosen by the solver. It frees only a handle that it
holds, that is one allocated and not freed since, which is what
``handle_on_one_list`` shows of the match core. The free handles are those in
the stack, in a stack read on its way to the prefetch queue and in the prefetch
queue. The properties below are immediate assertions and prove by 1-induction.
The task's own steps take under a minute in ``make formal``, the induction
step 33 s of it. A planted fault that lets a refill read start while the
prefetch queue has no room for it fails ``free_counts_in_range`` at step 8
of a bounded run and leaves the induction step open. The same fault fails
``book_checks_small`` through the bound checker.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - property
     - meaning
   * - ``free_distinct``
     - the free handles are distinct
   * - ``free_below_high_water``
     - every free and every held handle is below the high-water mark
   * - ``free_not_held``
     - no free handle is held
   * - ``free_complete``
     - the free and the held handles together number the high-water mark, so
       with the three properties above none is lost
   * - ``free_counts_in_range``
     - the stack count and the high-water mark are at most the number of
       orders, and the prefetch queue has room for a stack read in flight
   * - ``free_prefetch_pointers``
     - the prefetch queue's write pointer is its read pointer plus its count
   * - ``free_live_count``
     - the live order count equals the number of held handles

A count of the places of each handle, as ``handle_on_one_list`` takes it, says
the same, but neither yices nor bitwuzla finished that induction step in ten
minutes.

The bound checker ``amp_book_sva`` checks these at every size in a form that
needs no search of the stack. It follows the held handles through the
allocation and free ports and checks that every freed handle was held and
below the high-water mark, that no allocated handle was held and that every
allocated one is below the mark. The counts, the prefetch pointers and the
live order count are checked in every cycle. Since the free list only moves
handles between its stack, a stack read and the prefetch queue, these give
the same guarantee along a simulation.

Wheel proof
-----------

The wheel harness ``amp_wheel_formal`` drives ``amp_mrt_wheel`` with its 16
slots and a pool of 4 entries, set by the wheel's ``Entries`` parameter (4,096
by default). A pool this small fills within a few pushes, so the cover task
reaches a full pool in 14 steps. Every input is free except for these rules of
the caller, which are assumed:

* a deferral is refused with WHEEL_FULL while ``full`` is high, so it reaches
  ``push_valid`` only with room in the pool;
* deferrals come at least four cycles apart, and never while an advance is
  offered or running;
* a pushed entry is due 1 to 16 buckets after ``now_bucket``, because the
  drain advances the wheel to the bucket of an event before the event runs;
* the bucket shift changes only while the wheel is empty and no deferral is
  offered.

Reset is free after the first cycle. The bound checker asserts each rule in
simulation.

A shadow in the harness gives every entry its list (a slot, the walked list
or none) and its place from the list head. One push chosen by the solver is
watched until it fires. The properties are split into eight groups, one task
each. A task asserts its group in the current cycle and assumes every group in
the cycle before, with k-induction of depth 1. All eight tasks pass, so the
groups together form one inductive invariant, and every property holds in
every cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - task
     - properties
   * - ``pool``
     - every entry in exactly one place (a list, the push in flight, the
       spare, a stack read, the stack or the never-used entries), the pool
       total, the spare
       refill, the in-use count, the full flag and the high-water register
   * - ``links``
     - every listed entry below its list length and linked to the next place
   * - ``places``
     - no two entries share a list and a place
   * - ``ends``
     - slot heads and tails at the ends of their lists, and reads from the
       head of the walked list
   * - ``phases``
     - fire queue entries from drained slots, the drain phases and room in the
       fire queue
   * - ``watch``
     - the place of the watched entry and the count of entries ahead of it
   * - ``fire``
     - the watched entry fires with its pushed data, after the entries ahead
       of it
   * - ``due``
     - the compare results match the distance from ``now_bucket`` to the
       target, the drain holds exactly the due slots with entries, and the
       watched entry stays due 1 to 16 buckets after ``now_bucket`` until it
       fires, leaves its slot only in an advance that reaches its bucket and
       fires with that bucket on ``fire_due_bucket``

The cover task shows that the proof reaches the cases that matter. Each cover
gives the first step from reset at which the solver reaches it in ``make
formal-wheel``.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - cover
     - case
     - step
   * - ``alias_fires_late``
     - the watched entry, pushed due 16 buckets ahead into the slot of
       ``now_bucket``, as a dwell of 15 buckets can give, stays through an
       advance that moves ``now_bucket`` and fires in a later one
     - 11
   * - ``pool_full``
     - all 4 entries in use
     - 14
   * - ``drain_several_slots``
     - one advance picks two slots
     - 15
   * - ``drain_far_jump``
     - one advance of 16 buckets or more picks two slots
     - 15
   * - ``full_refused``
     - a deferral offered while the pool is full
     - 17
   * - ``push_after_full``
     - a push into a pool that was full, with an entry returned by a drain
     - 22

The proof does not cover the following:

* Pools of 16 or 4,096 entries. At 16 entries the ``links`` and ``watch``
  tasks did not finish within five minutes each, so that size is not run. The
  RTL is the same for every pool size, and simulation with the bound checker
  covers the larger pools (``wheel_*``, ``top_*``).
* The caller rules above, which are assumed here. The due bucket proof shows
  that a pushed bucket lies 1 to 16 buckets after the event's own bucket, and
  the bound checker checks every rule against the wheel in simulation.
* The drain of the wheel ahead of a later bucket in the match core (see Due
  bucket proof).

Due bucket proof
----------------

The due bucket is computed across three book stages. Stage 5 adds the low half
of the entry time and the dwell and subtracts one, stage 6 adds the carry into
the high half, stage 7 shifts and stage 8 adds one and pushes. No module short
of the match core holds all of it, so the harness ``amp_mrt_due_formal``
instantiates ``amp_core_stage_lookup`` and ``amp_core_stage_update`` wired as
in the match core, with every other input free, a free directory hold and a
free fill loop. It keeps the entry time, dwell and event time that the
decision saw in a shadow that moves with the stage registers, and checks the
pushed value against them. The bucket shift is chosen once from 6 to 20,
because a shift change is refused while any order rests.

We write ``E`` for entry time plus dwell, taken 66 bits wide, and ``L`` for
2^64 - 2^shift, the start of the last bucket of 64-bit time. Stage 3 forms the
low bits of the first entry time with ``E`` above ``L``, stage 4 compares the
order's entry time with them, and stage 5 decides from that flag. The harness
also records whether the decided event read its order in stage 4. It assumes
that a cancel by key comes from a message, as the issue stage makes it, so
that a cancel found in the directory always reads its order.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - property
     - meaning
   * - ``past_end_not_deferred``
     - a decision to defer never has ``E`` above ``L``
   * - ``past_end_rejected``
     - an ineligible cancel in defer mode with ``E`` above ``L``, which passed
       every check ahead of MRT, is rejected with MRT
   * - ``past_end_kept``
     - an ineligible order of a mass cancel in defer mode with ``E`` above
       ``L``, neither skipped nor passed over, is counted as kept (stage 6
       can still cancel it when its level record is clear)
   * - ``due_before_end``
     - every push has ``E`` at most ``L``, whatever the dwell
   * - ``due_start_fits``
     - the pushed bucket is at most ``L >> shift``, so its start
       ``due << shift`` is a 64-bit time
   * - ``due_formula``
     - the pushed bucket is ``(E + 2^shift - 1) >> shift``
   * - ``due_covers_dwell``
     - ``due << shift`` is at least ``E``
   * - ``due_first_boundary``
     - ``(due - 1) << shift`` is below ``E``
   * - ``due_after_event``, ``due_within_wheel``
     - when the cancel was ineligible (event time at or after the entry time
       and less than the dwell after it), the due bucket is 1 to 16 buckets
       after the event's own bucket, which is the range the timer wheel takes
   * - ``stage_cancel_message``, ``stage_4_end``, ``stage_5_found``,
       ``stage_5_past_end``, ``stage_deferral_before_end``
     - helper invariants of the flag in stages 3 to 5 and of deferrals in
       stages 6 to 8
   * - ``stage_6_low``, ``stage_6_high``, ``stage_7_sum``, ``stage_8_shifted``
     - helper invariants of the partial sums in stages 6 to 8

The properties of a push from ``due_start_fits`` down are checked when the
dwell is 1 to 15 buckets. A zero dwell never defers. The decision properties
hold for any dwell, because the flag is exact for every 32-bit dwell.

Faults planted in a copy of the RTL each make a property fail:

* a floor in place of the ceiling (no final increment), which fails
  ``due_formula`` and ``due_covers_dwell``;
* a missing subtraction of one in stage 5, which fails ``stage_6_low``;
* a dropped carry into the high half in stage 6, which fails ``stage_7_sum``;
* a single cancel deferred whatever the flag, which fails
  ``past_end_rejected``;
* an order of a mass cancel deferred whatever the flag, which fails
  ``past_end_kept`` and ``past_end_not_deferred``.

The first and the fourth fail the induction step of ``due`` only, because a
push or a decision lies deeper than the four steps of its base case. Run as a
bounded check to depth 12, they and the fifth give a trace from reset that
fails the properties named.

The drain of the wheel ahead of a later bucket (amp_core_hc with
amp_mrt_wheel) has no unit proof. Induction over it with the real wheel did
not return. The deferred task of the book proof covers one drain, bounded,
and simulation with the wheel's bound checker covers the rest.

Cover points
============

The cover points are covergroups in the testbenches, never in the RTL. The
book testbench samples the engine's cover points around every event it sends:
the reference model is asked before the event what it will meet (the order a
cancel names and its age, the directory sets of an add, the deferred cancels
that fall due, the resting orders of a mass cancel) and its reports are read
after it. The top-level testbench samples what crosses its ports (reports,
egress handshakes) and the lane states of the model. The uncross rule is seen
only in the scan unit testbench, whose model computes it. ``make coverage``
builds every testbench in Verilator with ``--coverage-user`` and
``dv/coverage_bins.py`` prints every bin of the merged data with its count. It
fails on a bin never hit that the table of excluded bins below does not name,
on a cover point of the table below that the data lacks, on a cover point in
the data that the table lacks and on a line of the data it cannot read. The
script reads both tables from this section.

Verilator ignores ``binsof``, so a cross holds every combination of its
points, and the impossible ones are excluded below. The simulator compiles
the same covergroups in ``make test`` but does not report them. The last
column names a set of tests that together hit every bin of the point, found
from each test's own coverage data.

.. list-table::
   :header-rows: 1
   :widths: 20 40 12 28

   * - cover point
     - bins
     - sampled in
     - tests that hit every bin
   * - ``report_reason_cg``
     - every lane reject reason (1 to 10), engine reject reason (16 to 30)
       and cancel reason (48 to 56), seen at the report port
     - top
     - ``top_purge_mid``, ``top_mass_mixed``, ``top_lane_down``,
       ``top_stp_modes``, ``top_cancel_pending``, ``top_directory_full``,
       and ``top_wheel_full`` and ``top_store_full``, whose own checks
       require WHEEL_FULL and STORE_FULL
   * - ``egress_stall_cg``
     - the report stream and the market-data stream each stalled (``tvalid``
       high, ``tready`` low)
     - top
     - ``top_lane_down``
   * - ``lane_cg``
     - every lane × timeout, rejoin, TS_FUTURE and TS_REGRESSION reject. A
       timeout is the model's lane death after lane health read dead, and a
       rejoin its return to live on a later arrival.
     - top
     - ``top_cover_lanes``
   * - ``message_state_cg``
     - message (new limit, IOC, FOK and market, cancel, replace, mass cancel)
       × trading state of its instrument
     - book
     - ``book_cover_points``
   * - ``fill_outcome_cg``
     - order type × outcome of a new order in continuous trading: no fill, one
       fill, several fills in one level, fills across levels, FOK killed,
       market remainder cancelled
     - book
     - ``book_cover_points``
   * - ``cancel_outcome_cg``
     - MRT mode of the instrument × outcome of a cancel: taken, rejected with
       MRT, deferred, CANCEL_PENDING, WHEEL_FULL, and for a deferred cancel,
       fired or too late (DEFER_LATE)
     - book
     - ``book_cover_points``, ``book_wheel_full``, ``book_defer``
   * - ``cancel_age_cg``
     - MRT mode × a cancel one ns before the dwell and at it, and a cancel of a
       young and of an eligible order whose entry bucket lies before the last
       wrap of the 16-bit level stamp
     - book
     - ``book_cover_points``, ``book_wrap``
   * - ``deferral_cg``
     - a deferred cancel that fires, fires after a partial fill, finds its
       order filled, or finds it cancelled, purged or disconnected
     - book
     - ``book_cover_points``
   * - ``wheel_cg``
     - wheel occupancy before an event (empty, one entry, several, all 4,096)
       and the due buckets that one event fires (one, several)
     - book
     - ``book_defer``, ``book_wheel_full``
   * - ``replace_cg``
     - a replace that reduces in place, goes to the tail at the same price,
       moves, or sets the quantity at or below the filled quantity
     - book
     - ``book_replace``
   * - ``mass_level_cg``
     - a level of the session's orders that a mass cancel meets, all eligible,
       mixed or all young × level bitmap clear or set, under MRT
     - book
     - ``book_walks``
   * - ``directory_cg``
     - an add that finds both sets full and moves an entry, takes its lane's
       overflow entry, or is rejected with DIRECTORY_FULL because that entry is
       in use
     - book
     - ``book_dirfull``, ``book_relocate``
   * - ``stp_cg``
     - STP mode × aggressor (limit, IOC, FOK, market, crossing replace) ×
       first resting order of its own account that it meets, eligible or
       protected by MRT, in continuous trading
     - book
     - ``book_cover_points``
   * - ``state_change_cg``
     - every accepted STATE command, from state × to state × purge flag
     - book
     - ``book_cover_points``
   * - ``uncross_status_cg``
     - a STATE command into continuous that ends OK or BOOK_CROSSED
     - book
     - ``book_auction_dr5``
   * - ``uncross_rule_cg``
     - the rule that decided a crossed scan: volume, imbalance, reference
       price, lower price
     - scan unit
     - ``auction_scan_rules``

The level bitmap is not an output, so the monitor keeps its own view of it
from the model: the entry time of the newest order that entered or was
requeued on each level, and the first bucket distance that cannot hold an
ineligible order under the live dwell, ``1 + ceil((dwell - 1) / 2^shift)``. It
does not model the alias of the 16-bit stamp, which only sets bits in the
design. The STP point walks the opposite side of the model's book in
price-time order, taking the aggressor's quantity from orders of other
accounts, and samples the first order of its own account that it reaches.

One bin is not hit yet. A cancel in defer mode is rejected with MRT only
when its due bucket would lie past the end of 64-bit time, and the reference
model does not give that outcome yet, so no test sends such a cancel and
``cancel_outcome_cg.mode_x_outcome.defer_x_mrt_reject`` fails the bin report.

``book_cover_points`` and ``top_cover_lanes`` were written for bins that no
other test hit: every message kind in every state, every state transition with
and without purge, each fill outcome of each order type, the replace kinds,
deferred cancels that meet a commit of MRT off and reject mode, dwell edges,
mass cancel levels and STP of every aggressor kind against eligible and
protected orders, and timeouts, rejoins and timestamp rejects on every lane.

Excluded bins
-------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - bin
     - reason
   * - ``report_reason_cg.lane_reject.late``
     - the reference model does not model a late message of a dead lane, so
       no top-level test sends one. The sequencer tests check LATE at unit
       level (``seq_*``, see Areas).
   * - ``fill_outcome_cg.type_x_outcome.limit_x_fok_killed``
     - only a FOK order is killed
   * - ``fill_outcome_cg.type_x_outcome.ioc_x_fok_killed``
     - only a FOK order is killed
   * - ``fill_outcome_cg.type_x_outcome.market_x_fok_killed``
     - only a FOK order is killed
   * - ``fill_outcome_cg.type_x_outcome.limit_x_market_remainder``
     - only a market order has its remainder cancelled with MARKET_REMAIN
   * - ``fill_outcome_cg.type_x_outcome.ioc_x_market_remainder``
     - only a market order has its remainder cancelled with MARKET_REMAIN
   * - ``fill_outcome_cg.type_x_outcome.fok_x_market_remainder``
     - only a market order has its remainder cancelled with MARKET_REMAIN
   * - ``fill_outcome_cg.type_x_outcome.fok_x_no_fill``
     - a FOK that takes nothing is killed, which is its own bin
   * - ``cancel_outcome_cg.mode_x_outcome.off_x_mrt_reject``
     - with MRT off every order is eligible
   * - ``cancel_outcome_cg.mode_x_outcome.off_x_deferred``
     - with MRT off every order is eligible
   * - ``cancel_outcome_cg.mode_x_outcome.off_x_wheel_full``
     - with MRT off no cancel asks for a wheel entry
   * - ``cancel_outcome_cg.mode_x_outcome.reject_x_deferred``
     - reject mode never defers
   * - ``cancel_outcome_cg.mode_x_outcome.reject_x_wheel_full``
     - reject mode never asks for a wheel entry
   * - ``mass_level_cg.mix_x_bitmap.mixed_x_clear``
     - a young order sets a bit below the first clear distance when it
       enters, and the bitmap keeps every entry, so a level with a young
       order never reads clear
   * - ``mass_level_cg.mix_x_bitmap.all_young_x_clear``
     - a young order sets a bit below the first clear distance when it
       enters, so a level of young orders never reads clear

Planned
=======

No case of the requirements or of the review tables waits for a feature. The
proofs' bounds are listed in the README's known issues.
