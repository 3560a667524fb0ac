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
       prices against a model, level search, the clear flag of MRT reads
       against a model of the realigned bitmap, read-as-zero after reset
   * - match core and book
     - ``book_*`` (72), ``core_*`` (5)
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
     - sequencer release order and dead-lane exclusion at two lanes, the book
       invariants and the minimum resting time at one instrument, eight levels
       and sixteen orders (see Proofs)
   * - mutants
     - ``make mutants``
     - 40 deliberate one-line faults, each caught by its named test
   * - gate level
     - ``make gls``
     - the engine synthesized at proof size for the slow corner, with zero
       delay and every register starting unknown, passing the book tests
       registered at proof size (``book_core_random_small``,
       ``book_checks_small``, ``book_checks_small_mrt``) against the reference
       model, without the bound checkers

Proofs
======

The proofs run in SymbiYosys at the proof size of the specification, and
``make formal`` fails unless every task passes.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - proof
     - what it shows
     - engine and bound
   * - ``seq_dead``
     - a dead lane never holds back a release
     - ``abc pdr``, unbounded
   * - ``seq_order``
     - release order, nothing lost or duplicated, with and without lane
       timeouts
     - ``abc bmc3``, depth 15
   * - ``book``, task ``empty``
     - the book properties below, from an empty book
     - ``abc bmc3``, depth 43
   * - ``book``, task ``seeded``
     - the book properties below, from a book of six resting orders
     - ``abc bmc3``, depth 35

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
  the timer wheel, not to a dwell committed later, and its report time is the
  start of its due bucket.
* An uncross measures age at the last message event before its STATE command.
* Every other cancel, mass cancels and STP cancels included, is held to the
  instrument's live dwell at its event.

Simulating the harness shows what the bounds cover. From the empty book, the
first event of any kind is checked, and a second event when it is a cancel, a
replace, a new order that rests or is rejected, or a limit, IOC or market order
that takes the first order. On the seeded book, one event is checked unless it
takes three resting orders, is a FOK order that reaches the book or is a mass
cancel that cancels. Each further frame costs more than the one before, and the
bounds keep both tasks within about ten minutes on two cores.

The proofs do not cover defer mode, STP, the call auction, disconnects and
purges, since the harness runs MRT in reject mode with STP off and sends no
admin command after its script. Longer sequences, egress backpressure and
several instruments are not covered either. All of these rest on simulation
with the bound checker.

The same properties are checked in every simulation of the engine by the bound
checker ``amp_book_sva``, which the book and top-level file lists include. It
follows the book RAMs through their write ports, walks a level again at the
first settled cycle after anything that could change its list, and counts the
places of every handle that moved, so it works at every size. The tests
``book_checks_small``, ``book_checks_small_mrt`` and ``book_checks_mrt`` run
crossing random traffic through the book testbench at the proof size and at
full size, the last two with MRT in reject mode and a dwell of 3 ns.

Planned
=======

No case of the requirements or of the review tables waits for a feature. The
proofs' bounds are listed in the README's known issues.
