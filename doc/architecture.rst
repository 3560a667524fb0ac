=============================
Amphibolite-ME architecture
=============================

Amphibolite-ME is one synchronous design on a single 400 MHz clock. The
time-of-day bus and the AXI4-Lite port run on the same clock, so the block
has no clock crossing. The external reset is asynchronous and active low, and
is released through the reset synchronizer wrapper.

Messages flow one way. Eight lane checkers validate the ingress streams and
hand accepted messages to the fair sequencer. The sequencer releases one
ordered stream of events, each with a sequence number and a timestamp that
never decreases. Instrument control validates each event against its
instrument, and the match core executes it against the book held by the
order directory, the order store and the price ladder. The publisher turns
the results into reports and market data. The control and status block
holds the registers.

.. code-block:: text

   lanes 0..7 ──► amp_lane_checker ×8 ──► amp_sequencer ──► amp_instrument_ctrl
                        │ rejects              │ late             │ validated events
                        ▼                      ▼                  ▼
                  amp_publisher ◄──────────────┴──────────── amp_match_core
                    │       │                                  │   │   │   │
                 reports  market data          amp_order_directory │   │ amp_mrt
                                                  amp_order_store ─┘   │
                                                     amp_price_ladder ─┘
   AXI4-Lite ──► amp_csr (settings, shadow table, admin queue, counters)

Units
=====

====================== ====== ================================================ ==========================================
unit                   copies job                                              main state
====================== ====== ================================================ ==========================================
amp_lane_checker       8      framing, CRC-32, field and session checks,       1,024-entry session table, last timestamp,
                              timestamp checks, reject reasons                 reject queue
amp_sequencer          1      lane buffers, watermarks, liveness, hold         8 × 64-message buffers
                              window, rank, sequence numbers, admin and
                              time events
amp_instrument_ctrl    1      live and shadow tables, commit, validation,      64-entry tables, reciprocals
                              level index, directory hashes
amp_order_directory    1      (lane, session, client order ID) to handle,      2 banks × 8K sets × 4 ways, 8-entry CAM,
                              moves out of full sets                           32K-entry location table
amp_order_store        1      order records, level links, session lists,       handle-indexed RAMs
                              free list, engine session table
amp_price_ladder       1      level records, occupancy bitmaps, best prices    level RAMs, summary flops
amp_match_core         1      issue scoreboard, book stages, fill loop,        scoreboard, fill loop state,
                              order types, replace, uncross, reports           uncross passes, match ID counter
amp_mrt                1      eligibility and level bitmap realignment         none
amp_publisher          1      report and market-data formatting, numbering,    output FIFOs
                              reject merge
amp_csr                1      AXI4-Lite registers, counters, lane health,      registers
                              admin queue
amp_engine             1      wiring of the book units
amp_top                1      wiring, reset synchronizer, initialization
====================== ====== ================================================ ==========================================

RAMs sit behind ``amp_ram_sp`` (single port) and ``amp_ram_1r1w`` wrappers.
Arrays over 4,096 bits map to tiles of the ASAP7 fakeram macros, and smaller
ones are flops. Every RAM has a one-cycle read.

Reset and initialization
========================

Reset clears every control register and assumes nothing about RAM contents.
After reset the lane session tables, the directory ways and the engine
session table are swept clear, and every port stays closed until the sweep
ends. Structures that do not need the sweep skip it. An occupancy word reads
as zero while its summary bit is clear, the first order into an empty level
rewrites the whole level record, and handles come from a high-water counter
until the free list has entries.

Event pipeline
==============

Events pass through three parts in sequence order.

Validate
   Instrument control reads the live table and checks state, price band,
   tick, lot and maximum quantity. The level index is the price offset times
   a reciprocal of the tick, checked by multiplying back, which also checks
   the tick. The lot check works the same way. The commit computes both
   reciprocals with a shift-subtract sequencer. Both directory hashes are
   computed here too. Each event leaves with a copy of its instrument's
   settings, so the book stages never read the live table. An admin event
   waits here until the book stages are empty and then takes effect, so
   events behind it see the new table and events ahead of it never do.

Issue
   A scoreboard holds an event while an earlier event still in the book
   stages has the same instrument or the same directory set in either bank.
   Barrier events wait for empty book stages and hold everything behind them
   until they finish. These are crossing orders, mass cancels, admin events,
   lane-down events and time events. A state command that owes an uncross
   runs it at issue before it enters the stages. The issue stage also feeds cancels by
   handle into the stages, from the timer wheel or from a walk, at the normal
   rate of one per 4-cycle slot.

Book stages
   Directory lookup, order record read, checks, level read and write, link
   writes, directory insert or delete and report requests. A directory entry
   is written only for an order that rests and deleted only after the event
   has passed every check. The session lists, the engine session table and
   the per-lane session bitmap are touched only by the session unit of the
   order store, which finishes each update before the next begins.

Events of one instrument do not overlap in the book stages. An event reads
its level records (pointer, aggregate and MRT record) in stages 1 and 4 and
writes them in stages 6 and 7, and its occupancy changes and any new search
of the best prices follow after that. The issue stage judges a crossing order
and its start level from those best prices. A second event of the instrument
one slot behind would read a level record before the first had written it,
and would be judged against stale occupancy and best prices. The scoreboard
therefore holds an event while a book stage holds a new order, cancel,
replace or cancel by handle of its instrument, or while the instrument has
occupancy updates queued or a best search running. Overlap would need the
level records of stages 6 and 7 forwarded by level address to the reads in
stages 1 and 4, and occupancy and best prices forwarded to the issue stage.
Traffic on one instrument therefore runs at one event per book pass, and only
a mix of instruments fills every issue slot. Cancels by handle follow each
other more closely, as described under Deferred cancels and walks.

Book state
==========

The ASAP7 fakeram macros are single-port without a write mask, so the order
store is split by field into RAMs that are always written whole. These are
the order record, the quantities, the level links (next and previous) and the
session links (next and previous, with the order's instrument and side
beside the link). The free list has its own RAM rather than being threaded
through the level-next RAM, because the level-next port belongs to the fill
loop, the walker and the uncross.

The price ladder keeps a pointer record (head, tail, count), an aggregate
quantity and an MRT record per instrument, side and level, in separate RAMs.
Occupancy is two-level, with summaries in flops and 32-bit words in RAM.
Best bid and ask are held per instrument and searched again only when a
best level empties.

The directory is two-left hashed over two banks of four-way sets, with one
RAM per way so that a delete writes only its own way. The overflow CAM has
one entry per lane, so keys built to collide fill only their own lane's
share. Every request uses the way RAMs one cycle after it arrives, so a
delete can first read the entry's place from a location table indexed by
handle, and a lookup in the next cycle still sees the delete.

An add that finds both sets full raises a hold for 7 cycles. Issue and stages
0 to 5 stop, the adding order waiting in stage 3, while stages 6 to 9 drain,
since they push reports and queue entries in every cycle they hold an event.
The directory hashes the eight residents into their other bank, reads four
of those sets per bank in four cycles, and in the last cycle writes the first
resident that fits into its new way, clears its old way, updates the location
table and answers the lookup. Lookups come at most once per 4-cycle slot,
so no younger lookup is in flight during a hold. The one request that may
arrive between the lookup and the hold, the insert or delete of the event
ahead, touches only sets that are never targets. A crossing add is primed in
the fill loop by then, so the fill loop stops its phase and its go count
during the hold.

Minimum resting time
====================

Engine time is the timestamp of the event being executed. A bucket is
engine time shifted right by the bucket shift. Each level keeps a 16-bit
bitmap of the buckets its orders entered in, stamped with the bucket of its
last update. Bit ``k`` stands for bucket ``stamp - k``. Every access realigns
the record to the event's bucket by shifting it by the bucket distance, and a
distance of 16 or more clears it. An entering or requeued order sets bit 0.
The stamp keeps 16 bits of the bucket, so a distance can alias, but that only
leaves extra bits set.

The bitmap does not depend on the dwell, which is applied when the bitmap
is read. Bit ``k`` can hold an ineligible order only while
``(k - 1) * bucket + 1 < dwell``, because the youngest order of a bucket
entered at its last nanosecond. Commit and the bucket-shift command store the
first bit that fails this test for the instrument's live dwell and shift, and
a level is clear when no bit below it is set. A commit therefore never has to
touch the level records, whatever it does to the dwell or the mode.

A cancel by handle of a mass cancel is judged by its order's entry time in
stage 5, because the order's level record arrives only in stage 6. If that
record, realigned to the mass cancel's bucket and masked by the instrument's
live settings, is clear, stage 6 turns a deferral or a kept order into a
cancel. The ladder makes this check while the record enters its output
register, with the bucket and mask of the event then in stage 5, and stage 6
receives a single flag. The decision and the writes that follow it therefore
do not wait on the realignment.

The timer wheel has 16 slots, each a FIFO list in a pool of 4,096 entries
held in RAM with its own free list. Slot heads, tails and counts are flops.
An entry holds the handle, the order's entry sequence number (so a reused
handle is spotted), the cancel's sequence number and its key, and the
order's instrument and side. A deferred cancel is due at most 16 buckets
after the current one, so the slot index is the low four bits of the due
bucket. A cancel due exactly 16 buckets ahead lands in the slot of the
current bucket, which has already drained.

Deferred cancels and walks
==========================

A cancel by handle enters the book stages like a cancel, at one issue slot
every 4 cycles, but it skips the directory lookup. It reads the order record,
quantities and links by handle in stage 3 and the order's level in stage 4,
decides in stage 5 and writes links in stage 6 and the level in stage 7. The
directory entry is deleted by handle, through the directory's own location
table. The timer wheel and the walks are the two sources of these cancels.

We let cancels by handle follow each other without an interlock. The next one
reads its links and level one slot later than the older one writes them, even
for adjacent orders of one level. Two hazards remain:

* a replace links its order behind a new tail in stages 8 and 9, so a cancel by
  handle waits while a replace of its instrument is in the stages;
* a cancel by handle learns its directory place only in stage 4, so an event
  that uses the directory waits until every cancel by handle has passed the
  lookup stages.

Deferral
--------

An ineligible cancel in defer mode marks the order's quantity word in stage 6
and pushes its wheel entry in stage 8. The due bucket,
``((entry_ts + dwell - 1) >> shift) + 1``, is added in stages 5 and 6 and
shifted in stage 7. The wheel count is exact one cycle after a push, so a
later deferral sees every older push when it decides in stage 5. A marked
order leaves the book only by a fill, a self-trade cancel or a cancel by
handle, and each writes its quantity word with the mark clear (a full fill
also writes it filled). A firing therefore tells a resting order from a gone
one by the entry sequence number and the word.

An order that entered at or after ``2^64 - 2^shift - dwell + 1`` has no due
bucket, because entry time plus dwell would pass the start of the last bucket
of 64-bit time. The high bits of that bound are all ones, so stage 3 forms
only its low bits from the dwell and the shift, and stage 4 compares the
order's entry time with them beside the age test. Stage 5 decides from the
registered flag and rejects such a cancel with MRT, or keeps such an order of
a mass cancel, with no arithmetic on the record in the decision.

Drain
-----

The issue stage keeps the bucket of its held event, and the drain keeps its
own copy of the wheel's bucket. When the held event lies in a later bucket,
the drain waits until no older event can still push or start a walk, then
advances the wheel and holds the event back. Each firing reads its
instrument's live settings and enters the stages as a cancel by handle. An
admin command that waits for the quiet point in instrument control is drained
for in the same way, before it takes effect. Both bucket compares are
registered. An empty wheel is advanced without holding the event.

Walks
-----

A mass cancel, a lane-down event, SESSION_DOWN with the cancel flag and a
purge hand a command to the walker when they leave stage 9. The walking event
holds the engine until the walker has offered its last order and the last
cancel has left the stages. A closing event then carries the counts to the
summary report. Only cancels by handle are in the stages during a walk, so
the walker reads the level port in phases 1 and 2 and the level-next port in
phases 0 and 1, which the cancels leave free.

Three walks find the orders:

* A session walk follows the session list from the session table's head along
  the session-next RAM, whose word also holds the order's instrument and side.
  An order outside a mass cancel's scope costs one link read and is not
  issued.
* A lane walk finds the sessions of a lane that hold orders through the
  per-lane session bitmap, with a summary of its non-zero words in flops.
* A level walk takes the best level of a side and then the next occupied
  level through the ladder's level search, and each level's queue along the
  level-next RAM.

A mass cancel of one instrument walks that instrument's levels when the
instrument holds fewer orders on the named sides than the session holds, and
the session list otherwise. The match core keeps the resting-order count of
every instrument side for this choice. Unlinking an order writes its
neighbours' links and never its own, so the walker reads an order's next link
before that order's cancel is issued and never after.

Self-trade prevention
=====================

The fill loop compares the aggressor's account with the resting order's
stored account before each fill. A resting order that STP cancels is taken
off its level exactly as a completely filled one, in the same number of
cycles. The FOK dry pass applies the same decision and writes nothing.

Call auction
============

In call auction the issue stage never classifies an order as crossing, so
limit orders and replaces rest through the ordinary book stages. The uncross
belongs to the STATE command into continuous. Instrument control sends that
command with the uncross flag and the state unchanged, and holds every later
event until the match core reports the outcome. Only then does it write the
state and, after a pass that filled, the new reference price.

The command waits in the issue register until the stages, the fill loop and
the free and occupancy queues are empty and no drain or walk holds the
engine. The issue stage then starts the uncross unit and keeps the command
back while it runs. When it ends, the command takes the uncross status in
place of its own and issues as an ordinary barrier, so its ADMIN report and
state message follow every report of the uncross. The uncross has three parts:

* The scan reads the ask aggregates from the best ask up to the best bid and
  then the bid aggregates back down, one level per cycle, and keeps the best
  candidate by the four rules of the specification.
* The executor runs a bid side and an ask side, each of which looks ahead
  along its levels and orders while the other takes its turn. Pairing takes
  one 6-cycle step, in which each side owns its own cycles of every port, so
  a pair of fills costs 6 cycles.
* Repeat control waits after each pass until the instrument's best prices
  have settled and starts another scan while the book crosses and the pass
  changed something.

The uncross runs only while the stages are empty, so it uses the book ports
of the fill loop (the level port, the search, the order record and quantity
ports, the level links, the directory and the session, free and occupancy
queues) without meeting any other requester. A busy flop selects it on each
port, so the address paths gain no compare. The executor also writes the
level-next port, which only the stages write otherwise, to relink orders that
STP passed over. The fill loop and the uncross share one match ID counter in
the match core. The match core keeps the timestamp of the last message event
it accepted, and the uncross judges MRT at that time. A reset clears the
uncross and the hand-off in instrument control, and the command is lost with
every other event in flight.

Layout
======

We place and route the layout build (4 instruments, 2,048 orders) on ASAP7
with ``make pnr``, which runs the stock flow on the netlist of synthesis with
the settings of ``syn/config.mk``. Its RAMs take 262 macros. Every macro has
its signal pins on M4 along one long edge. The figures below come from
``make pnr``.

================== ======= ================ ====================
macro              count   size (µm)        signal pins
================== ======= ================ ====================
fakeram7_2048x39   40      20.33 × 166.60   92
fakeram7_256x32    48      8.36 × 42.00     75
fakeram7_128x64    2       16.72 × 21.60    138
fakeregfile_64x64  172     8.36 × 28.00     208
================== ======= ================ ====================

* The core is square at 30 % utilization, so that the macros keep wide
  channels, and cells are placed at a density of 0.55.
* The flow's macro placer keeps the platform's 10 µm halo. It sets macros
  back to back and turns them so that every pin edge faces a channel of at
  least 10 µm or the open core. With a 2 µm halo, 134 pin edges faced the
  back of another macro 2 µm away, the placer warned that about 24 wires too
  many had to pass between macros, and global routing ended with 839 tracks
  of overflow, most of it among the register files.
* The power grid is the platform's own. M1 and M2 rails follow the rows, M5
  and M6 straps at a 5.4 µm pitch cross the whole core, and V4 vias join the
  M5 straps to the M4 supply rails inside every macro. Rows stop 2 µm short
  of a macro.
* The RAM wrappers never choose the 128x64 register file. Its M4 supply
  rails start 24 nm from its pin column, where wide metal needs 72 nm, so 131
  of its 210 pins cannot be reached without a spacing fault. In the last run
  that used it, 4,602 of the 4,712 violations left by the router lay at these
  pins, and the 498 shorts from their pins to the supply rails stopped the
  extraction. The 64x64 register file keeps its rails 72 nm clear.
* The RAM wrappers compare tile shapes with a 2 µm margin rather than the
  10 µm halo. With 10 µm the order record would be tiled in eight 256x256
  macros with 525 pins each, in place of six 2048x39 macros.

The layout closes at both corners. ``make pnr`` prints its figures through
``syn/pnr_report.py``, which reads the flow's reports and fails if one of them
or one of its sections is missing, and the README gives them. Slacks are taken
at 2.5 ns on the extracted parasitics of the routed design, with each corner
timed on its own.
