======================================
Amphibolite-ME interface specification
======================================

Amphibolite-ME is an exchange matching engine for up to 64 instruments. Eight
gateway lanes deliver fixed 64-byte order messages, each stamped with the
gateway's ingress time. The block checks every message, merges the lanes into
one ordered stream by timestamp, executes that stream against a price-time
order book and publishes execution reports and incremental market data.

The book changes only through the ordered stream. The same ordered stream
therefore always produces the same book, the same reports and the same market
data, whatever the arrival cycles, the egress backpressure or the health of
other lanes. This document says what is seen at the ports and registers. The
microarchitecture is described in the Amphibolite-ME architecture notes.

Sizes
=====

The design is one RTL source whose sizes are chosen by its file list.

============================== ========== ============ ===========
parameter                      full size  layout size  proof size
============================== ========== ============ ===========
lanes                          8          8            2
instruments                    64         4            1
price levels per side          512        512          8
orders (handles)               32,768     2,048        16
directory entries (2 banks)    65,536     4,096        16
sessions per lane              1,024      1,024        4
timer wheel entries            4,096      4,096        16
lane buffer (messages)         64         64           4
============================== ========== ============ ===========

Numbers in the text are those of the full size, and the other sizes use their
values from this table. At proof size, for example, FIELD refuses a session at
or above 4 and BAND_TOO_WIDE a span over 7 ticks.

Timestamps are 64-bit nanoseconds, sequence numbers 48 bits, prices 32-bit
two's complement in the instrument's price unit, quantities 32 bits unsigned
and level aggregates 48 bits. Client order IDs are 64 bits and accounts 16.

Ports
=====

All ports are synchronous to ``clk`` (400 MHz). The time-of-day bus is
synchronous to the same clock, so there is no clock crossing.

=================== ====== ========= =================================================
port                dir    width     meaning
=================== ====== ========= =================================================
clk                 in     1         clock
rst_n               in     1         asynchronous active-low reset, synchronized inside
tod                 in     64        time of day in ns, never decreasing
s_tvalid            in     8         ingress lane l valid
s_tready            out    8         ingress lane l ready
s_tdata             in     8 x 64    ingress lane l data
s_tlast             in     8         ingress lane l last beat of a message
rpt_tvalid          out    1         report stream valid
rpt_tready          in     1         report stream ready
rpt_tdata           out    256       report stream data
rpt_tlast           out    1         second beat of a report
md_tvalid           out    1         market-data stream valid
md_tready           in     1         market-data stream ready
md_tdata            out    128       market-data stream data
md_tlast            out    1         second beat of a market-data message
s_axil_*            \-     \-        AXI4-Lite slave, 16-bit address, 32-bit data
init_done           out    1         initialization finished, ports open
=================== ====== ========= =================================================

The streams follow the AXI4-Stream rules. Data bytes are little-endian: byte
``8k + j`` of an ingress message travels in ``tdata[8j+7:8j]`` of beat ``k``,
and the report and market-data streams place byte 0 of each beat in
``tdata[7:0]``. Multi-byte fields are little-endian. There is no ``tkeep``.
Every beat is full.

Reset and initialization
========================

``rst_n`` clears every control register of the block. RAM contents are
unknown after reset and nothing depends on them. An initialization sweep then
clears the valid state that lives in RAM (the lane session tables, the order
directory and the engine session table). Until it ends, every ``s_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` is low and both
egress ``tvalid`` outputs are low. ``init_done`` rises when the sweep ends,
and the ports accept transfers from the next cycle.

The block has one clock domain and one reset. A reset in mid-traffic drops
every buffered message, order and report; the testbench models drop theirs
too. No port accepts a transfer while ``rst_n`` is low or while
``init_done`` is low.

After initialization every instrument is halted with an all-zero live
table, every engine session is closed, every lane session is disabled, the
bucket shift is 10 (1,024 ns buckets) and every sequence number restarts at 1.

Ingress messages
================

A message is 64 bytes in eight beats, with ``tlast`` on the eighth.

====== ===== ======================== ===================================================
offset bytes field                    values
====== ===== ======================== ===================================================
0      1     type                     1 new, 2 cancel, 3 replace, 4 mass cancel, 5 heartbeat
1      1     order type               0 limit, 1 IOC, 2 FOK, 3 market
2      1     side                     0 buy, 1 sell, 2 both (mass cancel only)
3      1     instrument               0 to N-1, or 255 for all (mass cancel only)
4      2     session                  0 to 1,023, within the lane
6      2     reserved
8      8     timestamp                gateway ingress time in ns
16     8     client order ID          any value
24     4     price                    two's complement
28     4     quantity                 new total quantity for a replace
32     28    reserved
60     4     CRC-32                   over bytes 0 to 59
====== ===== ======================== ===================================================

The CRC is the CRC-32 of IEEE 802.3 (polynomial 0x04C11DB7, reflected, initial
value and final XOR all ones), the value that zlib's ``crc32`` gives for bytes
0 to 59. It is stored little-endian.

Each type uses only some fields. Every field that a type does not use is
reserved for it and must be zero, as are bytes 6, 7 and 32 to 59 in every type.

=========== ===========================================================================
type        fields used
=========== ===========================================================================
new         order type, side, instrument, session, timestamp, client order ID, price, quantity
cancel      side, instrument, session, timestamp, client order ID
replace     side, instrument, session, timestamp, client order ID, price, quantity
mass cancel side, instrument, session, timestamp
heartbeat   timestamp
=========== ===========================================================================

The price of a market order is a used field but is neither checked nor used.

Lane checks
===========

Each lane has its own checker, which takes one beat per cycle and never waits
on another lane. Checks run in the order of the table, and the first one that
fails gives the message's only reason code.

==== ================= =======================================================================
code name              a message is rejected when
==== ================= =======================================================================
1    TRUNCATED         ``tlast`` arrives before the eighth beat
2    OVERLONG          the eighth beat has no ``tlast`` (the frame is consumed up to its ``tlast``)
3    CRC               the CRC does not match
4    TYPE              the type is not 1 to 5
5    RESERVED          a reserved bit is set
6    FIELD             order type over 3, side over 1 (over 2 for a mass cancel), instrument at or
                       above N (other than 255 for a mass cancel), or session at or above 1,024
7    SESSION           the lane session table entry is not enabled (not checked for heartbeats)
8    TS_REGRESSION     the timestamp is at or below the lane's last accepted timestamp
9    TS_FUTURE         the timestamp is more than the skew bound ahead of ``tod``
==== ================= =======================================================================

``tod`` and the skew bound are sampled on the handshake cycle of the eighth
beat. Only an accepted message or heartbeat updates the lane's last accepted
timestamp, which is zero after reset. A rejected message changes nothing but
counters, and produces one lane reject report. Rejected frames cost only their
own lane's cycles.

Each lane holds its reject records in a small queue toward the report stream.
While that queue is full, only that lane's ``s_tready`` is low.

Lane session table
==================

Each lane has a table of 1,024 sessions with an enable bit and a 16-bit
account, written through the registers. The account of the sending session
travels with every accepted message and is the only account the engine uses.
A message sees a session write whose apply cycle is at least two cycles before
the handshake of its eighth beat, and no later one.

Sequencing
==========

The sequencer merges the accepted messages of all lanes into one ordered
stream and gives each event a 48-bit sequence number, starting at 1 after
reset.

Watermarks and release
----------------------

Each lane buffers up to 64 messages, its head included, and has a watermark,
the timestamp of its last accepted message or heartbeat. A heartbeat only moves
the watermark. It is never buffered and never released.

The candidate is the buffered head with the smallest (timestamp, rank). It is
released when both of these hold:

* every live lane without a buffered head has a watermark at or above the
  candidate's timestamp;
* ``tod`` has reached the candidate's timestamp plus the hold window, a sum
  that saturates at 2^64 - 1.

The hold window is a register, 64 ns to 16,384 ns. While the engine takes
events, a candidate is released at most 16 cycles after both conditions first
hold, so at most the hold window plus 16 cycles after the watermarks pass it.
Because
timestamps of a lane strictly increase, no message of a live lane can later
sort ahead of a released one.

Rank
----

Rank orders messages with equal timestamps. The rank of lane ``l`` is
``(l - base) mod 8``, lowest first. A tie group is a maximal run of two or more
consecutive message releases with one timestamp. Admin and lane-down events do
not interrupt a tie group, and a time event ends it. At the first message
release after a tie group, ``base`` becomes one more than the lane of the
group's first message, modulo 8. ``base`` is 0 after reset. Lanes that tie
repeatedly therefore take turns, and the rank depends only on the released
stream.

In each decision the sequencer releases at most one item, in this priority:
a lane-down event (lowest lane first), an admin command, a late reject, a
message, a time event.

Without lane timeouts and admin commands, the ordered stream is the
(timestamp, rank) merge of the accepted messages, whatever the cycles on which
they arrived.

Lane timeout and late messages
------------------------------

After reset every enabled lane is live with watermark 0. A live lane is
declared dead when either of two counters passes the lane-timeout register
(in cycles). A timeout of 0 turns both counters off.

* The silence counter runs while the lane's buffer is empty, nothing arrives
  and the block is not holding the lane's ``s_tready`` low. Anything else
  restarts it from zero.
* The blocking counter counts decisions in which the lane's watermark alone
  holds back a candidate of another lane that has passed the time test, is not
  late, and has room to leave. It pauses while the lane's ``s_tready`` is held
  low or no decision is taken, and clears when the lane stops blocking.

The first counter catches a silent lane. The second catches a lane whose clock
crawls while it still sends heartbeats, whatever the lane sends. Neither counts
while the block is holding the lane back, so egress backpressure can never
kill a lane.

A dead lane leaves the watermark test and shows as dead in lane health. When
its buffered head becomes the candidate with a timestamp at or below the last
released timestamp, it is rejected late (reason 10, LATE, a lane reject report
that takes no sequence number). Otherwise the lane rejoins. A dead lane without
a head rejoins only on an arrival after its death, whose watermark is above the
last released timestamp and would not hold back a due candidate. A late
heartbeat is dropped without a reject report.

A lane that is disabled in the lane-enable register is not live, never times
out and never rejoins. Messages it had buffered above the last released
timestamp are still released.

Time, admin and lane-down events
--------------------------------

Engine time is the timestamp of the event being executed. The last released
timestamp is that of the newest released event of any kind.

When nothing is releasable, the sequencer computes the releasable point: the
lowest of the watermarks of live lanes without a head, one less than the
smallest head timestamp, and the latest timestamp that passes the time test.
When the releasable point falls in a later bucket than the last released
timestamp, one time event stamped with the releasable point is released.
Buckets are the timestamp shifted right by the bucket shift. Time events
produce no report and no market data, and take no sequence number (their
sequence field is zero). They only let deferred cancels take effect on time.
Because they depend on the time bus, event sequence numbers are left a function
of the ordered stream alone.

The releasable point is recomputed from a settled snapshot, so a stale value
can only be too low, and no time event goes out in a decision that revives a
lane. The next bucket begins at
``(last released timestamp | (2^shift - 1)) + 1``, taken without wrap.

Admin commands from the registers and lane-down events (a lane declared dead
with cancel-on-disconnect set) wait in a queue. A lane's lane-down event always
goes out before the lane's later messages. If the lane dies again before its
event leaves, both deaths share that event. Each goes out at the next
release slot, ahead of any message, stamped with the last released timestamp,
and takes its own sequence number. Since time events also move the last
released timestamp, the stamp of an admin event lies between the timestamp of
the last released message and the time bus, and is not a function of the
messages alone.

Engine
======

The engine executes the ordered stream. An event takes effect only after every
earlier event has taken effect, and reports leave in sequence order.

Instrument table
----------------

Each instrument has a live entry, used by the engine, and a shadow entry,
written by software. A commit copies the shadow entry to the live entry.

=========== ======= ==================================================================
field       width   meaning
=========== ======= ==================================================================
tick        32      price units per tick, 1 to 2^31 - 1
lot         32      quantity units per lot, at least 1
band_low    32      lowest accepted price, signed
band_high   32      highest accepted price, signed
max_qty     32      largest accepted quantity
ref_price   32      reference price of the auction
dwell       32      minimum resting time in ns
mrt_mode    2       0 off, 1 reject, 2 defer
stp_mode    2       0 off, 1 cancel resting, 2 cancel aggressor, 3 cancel both
state       2       0 halted, 1 continuous, 2 call auction (changed only by admin command)
=========== ======= ==================================================================

The band spans ``(band_high - band_low) / tick + 1`` levels, at most 512.
Level ``i`` has price ``band_low + i * tick``, so a higher level has a higher
price.

Engine sessions
---------------

Each (lane, session) has an engine session, closed after reset. The
SESSION_UP admin command opens it and SESSION_DOWN closes it. An order message
(new, cancel, replace, mass cancel) of a closed session is rejected with
SESSION_CLOSED.

Trading states
--------------

============ ==============================================================================
state        behaviour
============ ==============================================================================
halted       new orders and replaces are rejected with STATE, cancels are accepted
continuous   every order type is accepted and matched
call auction limit orders rest without matching, IOC, FOK and market orders are rejected
             with STATE, and every transition into continuous runs the uncross first
============ ==============================================================================

Validation
----------

Checks run in the order listed, and the first failure rejects the event with
one engine reject report.

* New order: SESSION_CLOSED, STATE, QTY_ZERO, QTY_MAX (quantity above
  max_qty), PRICE_BAND (below band_low or above band_high), TICK (price minus
  band_low not a multiple of tick), LOT (quantity not a multiple of lot),
  DUPLICATE_ID (a resting order of the same lane, session and client order ID),
  STORE_FULL, DIRECTORY_FULL. A market order skips PRICE_BAND and TICK. The
  store and directory checks apply to every new order, including IOC, FOK and
  market orders that could never rest, so the outcome does not depend on the
  state of the book.
* Replace: SESSION_CLOSED, STATE, QTY_ZERO, QTY_MAX, PRICE_BAND, TICK, LOT,
  UNKNOWN_ID, MISMATCH (instrument or side differs from the order's),
  CANCEL_PENDING, MRT.
* Cancel: SESSION_CLOSED, UNKNOWN_ID, MISMATCH, CANCEL_PENDING, MRT.

==== =================
code name
==== =================
16   SESSION_CLOSED
17   STATE
18   QTY_ZERO
19   QTY_MAX
20   PRICE_BAND
21   TICK
22   LOT
23   DUPLICATE_ID
24   UNKNOWN_ID
25   MISMATCH
26   CANCEL_PENDING
27   MRT
28   WHEEL_FULL
29   STORE_FULL
30   DIRECTORY_FULL
==== =================

Order directory
---------------

The directory maps the key (lane, session, client order ID) of every resting
order to its order. It holds an entry exactly for each resting order, so an
order that fills completely on entry leaves none, and its ID may be used again.

The key is the 80-bit value ``{3'b000, lane[2:0], session[9:0], coid[63:0]}``.
Each of the two banks hashes it with a CRC computed most significant bit first,
initial value zero, without reflection or final XOR, and takes the low bits of
the remainder as its set index (13 bits at full size, 9 at layout size).

==== ============
bank polynomial
==== ============
0    0x04C11DB7
1    0x1EDC6F41
==== ============

Each set has four ways. An order goes into the set with fewer valid ways (bank
0 on a tie) and there into the lowest free way. The place is chosen when the
event looks up its key, before its own fills remove any entries. Every new,
cancel and replace looks up its key unless it fails one of the checks STATE,
QTY_ZERO, QTY_MAX, PRICE_BAND, TICK and LOT, also when it is refused with
SESSION_CLOSED or the book then rejects it.

When an add of a key that is not in the directory finds both sets full, one of
the eight entries in those sets is moved to its own set in the other bank. The
entries are tried in the order bank 0 ways 0 to 3, then bank 1 ways 0 to 3. The
first whose other set has a free way moves into the lowest free way there, and
the way it leaves becomes the add's place. Neither set that the lookup just
before this one looked up is ever a target, because that event's insert or
delete may still be on its way. The move stands even when the add is rejected later
or does not rest, and the way it left then stays free.

Only when no entry can move does the add take its lane's overflow entry, one
per lane, if that is free. Otherwise it is rejected with DIRECTORY_FULL.

An add that finds both sets full holds the book stages for 7 cycles while the
other sets are read, whether or not an entry moves. Other events are not
slowed.

Matching
--------

Matching is by price, then time. A buy crosses while its limit is at or above
the best ask, a sell while its limit is at or below the best bid. Each fill is
at the resting order's price. Levels are taken from the best inward, and each
level's orders in arrival order.

=========== ==============================================================================
order type  behaviour
=========== ==============================================================================
limit       matches while it crosses, then rests the remainder at the tail of its level
IOC         matches while it crosses, then the remainder is cancelled (IOC_REMAINDER)
FOK         fills completely if the crossing volume allows, or is killed unfilled (FOK_KILL)
market      a limit at band_high (buy) or band_low (sell); the remainder is cancelled
            (MARKET_REMAIN) and never rests
=========== ==============================================================================

A replace carries the new price and the new total quantity of the order it
names. If the new quantity is at or below the filled quantity, the order is
cancelled (REPLACE_FILLED). If the price is unchanged and the quantity is
lower, the order keeps its place and entry time. Otherwise the order leaves its
level and enters again at the tail of the new level, with the replace's
timestamp and sequence number as its entry time. A replace at the same price
with the same or a larger quantity therefore goes to the tail of its own level
and gives one level message. It then matches as a limit
order would. The filled quantity is kept, and the open quantity becomes the
new quantity minus the filled quantity.

Minimum resting time
--------------------

An order is eligible for cancel or replace when the instrument's MRT mode is
off, or when the event's timestamp minus the order's entry timestamp is at
least the instrument's dwell. A cancel at exactly
the dwell is eligible. In reject mode an ineligible cancel or replace is
rejected with MRT. In defer mode an ineligible cancel is deferred and an
ineligible replace is rejected with MRT. MRT never blocks a fill, and
cancel-on-disconnect and halt purges ignore it.

Commit refuses a dwell longer than 15 buckets. The bucket shift changes only by
admin command, refused while any order rests or any deferred cancel waits, and
refused when some instrument's live dwell would be longer than 15 buckets of
the new size.

Deferred cancels
----------------

A bucket is a timestamp shifted right by the bucket shift. A deferred cancel
is due in bucket ``((entry_ts + dwell) + 2^shift - 1) >> shift``, the first
bucket boundary at or after the moment the order becomes eligible under the
dwell in force when the cancel was deferred. A later commit of another dwell
does not move it. The last bucket of 64-bit time starts at ``2^64 - 2^shift``.
When ``entry_ts + dwell``, taken without wrap, is later than that start, the
due bucket does not exist, and the cancel is not deferred. It is then handled
as in reject mode: a cancel is rejected with MRT, and a mass cancel leaves the
order resting. The
deferral gives one DEFERRED report and marks the order, so that a later
cancel or replace of it is rejected with CANCEL_PENDING. The timer wheel holds
4,096 deferred cancels. A cancel that would need a 4,097th place is rejected
with WHEEL_FULL and the order stays.

Before the engine executes any event whose bucket is later than the bucket of
the event before it (a message, rejected or not, an admin or lane-down event,
or a time event), every deferred cancel due in a bucket up to the new one takes
effect. They are taken oldest due bucket first, and within one due bucket in
the order the cancels were deferred. Each takes one issue slot of the book
stages (4 cycles). A deferred cancel cancels its order only when the order
still rests and is the one the cancel named (it was not filled, cancelled or
purged, and its handle was not reused by a later order). It then gives a
CANCELLED report with reason DEFERRED and a level message. Otherwise it gives
one DEFER_LATE report. Both carry the sequence number of the deferred cancel
message and, as timestamp, the start of the due bucket (``due << shift``), so
they depend on the ordered stream alone. A time event carries no other effect.

Self-trade prevention
---------------------

Before each fill the account of the aggressor is compared with the account
stored with the resting order. The aggressor's account is the one its message
carries from the lane session table, and for a replace that re-enters and
crosses it is the account stored with the order. When the two are equal, the
instrument's STP mode decides.

============== ===========================================================================
mode           action on an equal account
============== ===========================================================================
off            the orders fill as usual
cancel resting the resting order is cancelled and matching goes on
cancel aggr.   the aggressor's remainder is cancelled and matching stops
cancel both    the resting order is cancelled, then the aggressor's remainder, and matching
               stops
============== ===========================================================================

A resting order that is not yet eligible under MRT is never cancelled by STP,
so in modes cancel resting and cancel both such a match cancels the
aggressor's remainder instead, and the resting order stays. STP applies to
every crossing order, including a replace that re-enters and crosses. A FOK
order first checks its fill with the same rule: a resting order that STP would
cancel adds no volume, and a match that would cancel the aggressor ends the
check there. A FOK that cannot fill completely in that check is killed with
reason FOK_KILL and changes nothing. An STP cancel of a resting order costs at most as much as a
fill.

Mass cancel, disconnect and purge
---------------------------------

A mass cancel covers the sending session's resting orders on one instrument or
all, on one side or both. Eligible orders are cancelled, and ineligible ones
stay (reject mode) or are deferred (defer mode), as a cancel of each would be.
An ineligible order in defer mode that finds the wheel full, or whose due
bucket would lie past the end of 64-bit time, stays. Orders that
already have a deferred cancel are skipped. Each order is judged by its own
instrument's live settings.

SESSION_DOWN with the cancel flag cancels every resting order of the session.
A lane-down event cancels every resting order of every session of the lane,
and leaves the lane's engine sessions open. An accepted STATE command to
halted with the purge flag cancels every resting order of the instrument, also
when the instrument was already halted. The purge flag of a STATE command to
another state does nothing. These cancels ignore MRT. An order with a deferred cancel is
cancelled too, and the deferred cancel later gives DEFER_LATE.

Each of these operations walks a list of orders and holds the engine until it
ends. The walk order decides the order of the reports.

================ ==========================================================================
operation        orders, in walk order
================ ==========================================================================
SESSION_DOWN     the session's orders in the order of the new-order messages that
                 entered them (a replace keeps an order's place in this order)
lane-down        every session of the lane that holds orders, in ascending session
                 number, each as for SESSION_DOWN
purge            the buy side from the best bid level down, then the sell side from the
                 best ask level up, each level from its oldest order to its newest
mass cancel      for instrument 255, the session's orders as for SESSION_DOWN. For one
                 instrument, the instrument's levels as for a purge (only the named side,
                 or both) when the instrument holds fewer resting orders on the named side
                 or sides than the session holds in all, and otherwise the session's
                 orders; orders outside the scope are passed over
================ ==========================================================================

A walk issues one order into the book stages every 4 cycles. An order that a
session walk passes over costs 2 cycles, and moving to the next level or the
next session of a lane costs 5 to 7 cycles. A walk starts 6 to 8 cycles after
its event and ends about 14 cycles after its last order. A mass cancel walks
at most the smaller of the session's order count and the instrument's count on
the named sides, so with 32,768 orders it holds the engine for at most about
16,384 orders, about 70,000 cycles (175 us) with the level steps. A purge or
lane-down walk of all 32,768 orders takes about 131,000 cycles. Events behind a
walk wait, and egress backpressure during a walk stalls it without loss.

Call auction
------------

In call auction the book collects orders without matching. Limit orders and
replaces are accepted and rest at their levels even where they cross the other
side. IOC, FOK and market orders are rejected with STATE, and cancels work as
in continuous trading. A book left crossed by the auction stays crossed while
the instrument is halted.

Every STATE command into continuous, from call auction or from halted, first
uncrosses the book. The command holds the engine until the uncross ends, and
its admin report carries the outcome.

Uncross price
^^^^^^^^^^^^^

We choose the price among the levels from the best ask up to the best bid.
Every level of that range is a candidate, whether it holds orders or not. At
level ``p`` the cumulative bid is the open quantity of all bids at ``p`` and
above, and the cumulative ask that of all asks at ``p`` and below. The
executable volume is the smaller of the two and the imbalance is their
difference. Outside the range one of the sums is zero, so no level there can
win. The rules below are applied in order, each only among the levels that tie
on the rules before it.

==== ===========================================
rule the uncross level has
==== ===========================================
1    the largest executable volume
2    the smallest imbalance
3    the price nearest the reference price
4    the lower price
==== ===========================================

Every pass applies rule 3 with the reference price in force before the STATE
command.

Execution
^^^^^^^^^

Bids at the uncross level and above are taken in price-time order, the best
level first and each level from its oldest order. Asks at the uncross level
and below are taken the same way. The first bid and the first ask form a pair,
which fills at the uncross price for the smaller of the two open quantities.
An order filled completely leaves the book, and the next order of its side
joins the next pair. Execution ends when the executable volume has filled or
when either side has no order left in range.

When the two orders of a pair have the same account and STP is not off, the
later-entered order (the larger entry sequence number) counts as the aggressor
and the pair does not fill.

============== ==============================================
mode           cancelled with reason STP
============== ==============================================
cancel resting the earlier-entered order
cancel aggr.   the later-entered order
cancel both    both, the earlier-entered order first
============== ==============================================

An order that is not yet eligible under MRT is never cancelled by STP. In
modes cancel resting and cancel aggressor the other order of the pair is
cancelled in its place when that one is eligible, and in mode cancel both only
the eligible order is cancelled. When neither order of the pair can be
cancelled, the later-entered order is passed over for the rest of the pass and
keeps its place in its level, and the earlier-entered order meets the next
order of the other side. MRT never blocks a fill.

Eligibility in an uncross is judged at the timestamp of the last message event
the engine executed before the STATE command, accepted or rejected, and not at
the command's own stamp. The stamp of an admin event moves with time events,
which follow the time bus, so it would make the outcome depend on timing. Time,
admin and lane-down events and deferred cancels do not move this timestamp,
and it is 0 after reset.

Passes
^^^^^^

A pass is one choice of price and one execution. Self-trade cancels and
passed-over orders can leave the book crossed after a pass, so another pass
with a new price follows while the book crosses and the last pass filled or
cancelled at least one order. The uncross ends in one of two ways:

* the book no longer crosses, the state becomes continuous and the status is
  OK;
* the book still crosses after a pass that changed nothing, the state does not
  change and the status is BOOK_CROSSED. Fills and cancels of the earlier
  passes stand.

The reference price becomes the uncross price of the last pass that filled,
also when the status is BOOK_CROSSED. An uncross without fills leaves it
unchanged. A commit copies the shadow's reference price over it. The reports
and market data of an uncross are given under Reports and Market data.

Admin commands
==============

Admin commands are written through the registers and take effect in sequence
order, when every earlier event has finished. Each produces one admin report
with its status.

============= ========================================================================
command       effect and checks, in order
============= ========================================================================
STATE         BAD_INSTRUMENT, BAD_STATE (state 3), BAD_TICK (the live tick is 0 and
              the new state is not halted); then the state changes and a state
              message goes out on market data, after the uncross for a change into
              continuous (BOOK_CROSSED when the book stays crossed)
COMMIT        BAD_INSTRUMENT, NOT_HALTED, BAD_TICK (tick 0, or 2^31 or more), BAD_LOT
              (lot 0), BAD_BAND (band_low above band_high, or the span not a multiple
              of tick), BAND_TOO_WIDE (span over 511 ticks), DWELL_TOO_LONG (over 15
              buckets), BOOK_NOT_EMPTY (tick or band changed while orders rest)
BUCKET_SHIFT  BAD_SHIFT (outside 6 to 20), BOOK_NOT_EMPTY, WHEEL_NOT_EMPTY,
              DWELL_TOO_LONG (a live dwell over 15 buckets of the new size)
SESSION_UP    opens the engine session
SESSION_DOWN  closes the engine session, and with the cancel flag cancels its orders
============= ========================================================================

==== ================
code status
==== ================
0    OK
1    NOT_HALTED
2    BOOK_NOT_EMPTY
3    BAD_TICK
4    BAD_LOT
5    BAD_BAND
6    BAND_TOO_WIDE
7    DWELL_TOO_LONG
8    BAD_INSTRUMENT
9    WHEEL_NOT_EMPTY
10   BAD_SHIFT
11   BAD_STATE
12   BOOK_CROSSED
==== ================

A refused command changes nothing. The fills and cancels of an uncross that ends with
BOOK_CROSSED stand.

Reports
=======

A report is 64 bytes in two beats of the 256-bit stream, ``tlast`` on the
second.

====== ===== ================== =========================================================
offset bytes field              meaning
====== ===== ================== =========================================================
0      1     type               see below
1      1     reason             reject or cancel reason, 0 otherwise
2      1     side               0 buy, 1 sell, 2 both
3      1     order type         for a lane reject, the received message type
4      1     instrument
5      1     lane
6      2     session
8      8     stream sequence    48 bits used
16     8     event sequence     48 bits used, 0 for lane rejects
24     8     timestamp          event timestamp, or the received one for a lane reject
32     8     client order ID
40     4     price              order price, fill price for a fill
44     4     quantity           see the type
48     4     leaves             open quantity after the report
52     4     filled             filled quantity after the report
56     4     match ID           for fills
60     4     aux                see the type
====== ===== ================== =========================================================

==== ============== ========================================================================
type name           meaning
==== ============== ========================================================================
1    ACK_NEW        a new order was accepted, quantity is the order quantity
2    ACK_CANCEL     a cancel took effect, quantity is the cancelled quantity
3    ACK_REPLACE    a replace took effect, price and quantity are the new ones
4    FILL           one side of a fill, quantity is the fill quantity
5    CANCELLED      the engine cancelled open quantity (reason says why)
6    REJECT         an event was rejected by the engine
7    DEFERRED       a cancel was deferred by MRT
8    DEFER_LATE     a deferred cancel found its order gone
9    MASS_SUMMARY   aux holds the cancelled count, quantity the deferred count, leaves the
                    kept count, filled the skipped count
10   ADMIN          aux is {status[7:0], 4'b0, command[3:0], tag[15:0]}
11   LANE_REJECT    a lane checker or the sequencer rejected a message
==== ============== ========================================================================

==== ================
code cancel reason
==== ================
48   IOC_REMAINDER
49   FOK_KILL
50   MARKET_REMAIN
51   STP
52   PURGE
53   DISCONNECT
54   DEFERRED
55   REPLACE_FILLED
56   MASS_CANCEL
==== ================

Reports of one event are contiguous and in this order:

* a rejected event gives one REJECT that echoes the message's fields;
* a new order gives ACK_NEW, then for each resting order it meets either a
  FILL of the aggressor and a FILL of the resting order, or a CANCELLED of the
  resting order with reason STP, then a CANCELLED for a remainder that does
  not rest (IOC, market, a FOK kill, which has no fill, or reason STP when
  self-trade prevention stopped it);
* a cancel gives ACK_CANCEL, or DEFERRED when MRT defers it;
* a replace gives ACK_REPLACE and then fills as a new order does, or one
  CANCELLED with REPLACE_FILLED;
* an admin command gives one ADMIN;
* a mass cancel or a lane-down event gives, for each order of its walk that it
  cancels or defers, a CANCELLED (reason MASS_CANCEL or DISCONNECT) or a
  DEFERRED (reason MASS_CANCEL), and then one MASS_SUMMARY (reason MASS_CANCEL
  or DISCONNECT);
* SESSION_DOWN with the cancel flag, and STATE with the purge flag, give their
  ADMIN report and then a CANCELLED (reason DISCONNECT or PURGE) for each
  order they cancel;
* a STATE command with an uncross gives the reports of its passes in the
  order of the pairs, and then its ADMIN report with the uncross status. A pair
  that fills gives a FILL of the later-entered order and then a FILL of the
  other, both at the uncross price. A pair that STP stops gives a CANCELLED
  with reason STP for each order it cancels, the earlier-entered order first;
* a deferred cancel that takes effect gives, ahead of the event that made it
  due, one CANCELLED with reason DEFERRED or one DEFER_LATE.

Fields that a report type does not use are zero. A REJECT echoes the message's
side, order type, instrument, lane, session, client order ID, price and
quantity. ACK_NEW, and the CANCELLED of a market order, carry the price of the
message. ACK_CANCEL and a REPLACE_FILLED cancel carry the order's price, its
open quantity as the quantity, and its filled quantity. DEFERRED carries the
same fields as ACK_CANCEL, with leaves 0, reason 0 for a cancel message and
reason MASS_CANCEL for a mass cancel. A CANCELLED of a resting order (STP, a
walk or a deferred cancel) carries that order's side, order type, instrument,
lane, session, client order ID, price and filled quantity, its open quantity as
the quantity, and leaves 0. A CANCELLED of an aggressor that STP stopped, a new
order or a replace, carries the message's price, its open quantity as the
quantity and its filled quantity. DEFER_LATE carries the lane, session and
client order ID of the cancel message, or of the order when a mass cancel
deferred it, and the instrument and side of the order it named. A MASS_SUMMARY
of a lane-down event carries its reason, the lane, its counts, its event
sequence number and its stamp, and zero elsewhere. An ADMIN report carries the
instrument, lane and session of ADMIN_TARGET, whatever the command. A
LANE_REJECT carries the received type, reason, lane, session, instrument,
timestamp and client order ID, and zero elsewhere. Fields that a truncated
frame did not reach are zero. The state byte of market data is zero except in
state messages.

Match IDs count fills from 1 after reset, the fills of crossing orders and of
uncrosses in one series. Each fill's two reports and its trade message carry
the same match ID. Every report and message of an uncross carries the
sequence number and timestamp of its STATE command. Its FILL reports carry the
fields of the filled order as a FILL of a resting order does, and its STP
cancels those of a CANCELLED of a resting order.

Market data
===========

A market-data message is 32 bytes in two beats of the 128-bit stream, ``tlast``
on the second.

====== ===== =============== =========================================================
offset bytes field           meaning
====== ===== =============== =========================================================
0      1     type            1 level, 2 trade, 3 state
1      1     side            side of the level, or the aggressor's side of a trade
2      1     instrument
3      1     state           new trading state of a state message
4      6     stream sequence
10     6     event sequence
16     4     price           level price or trade price
20     8     quantity        open quantity at the level (48 bits used), or trade quantity
28     4     count           orders at the level, or the trade's match ID
====== ===== =============== =========================================================

For each level the fill loop takes from, in order, an event produces a trade
message per fill and then one level message when the loop leaves that level or
ends. It then produces one level message for the level where its order rests or
from which a cancel or replace removed an order (old level first, for a replace
that moves). A walk, and a deferred cancel that takes effect, give one level
message after each order they cancel.

An uncross gives a trade message per fill, with the side of the later-entered
order, and one level message for each level where orders were filled or
cancelled, when the execution leaves that level or ends in it. Within one pair,
and at the end of a pass, the bid level comes before the ask level. The state
message follows the ADMIN report.

Every accepted STATE command produces one state message, also when the
instrument was already in that state, except a command whose uncross ends with
BOOK_CROSSED. For STATE to halted with the purge flag, the state message comes
before the level messages of the purge.

Sequence numbers and merge
==========================

Engine reports are numbered 1, 2, 3 and so on after reset in the stream
sequence field. Lane and late rejects are numbered in a series of their own,
and market-data messages in a third. Engine reports leave in event order, with
the reports of one event together, except that the reports of each order a
walk cancels or defers, and of each deferred cancel that takes effect, form a
group of their own. Lane and late rejects are merged only between groups. When
both a group and a reject wait at a group boundary, they take turns, one group
and then one reject, picked by round robin over lanes 0 to 7 and then the late
queue. The position of a reject in the stream
therefore depends on timing, but no engine report's number does.

Backpressure on either egress stream fills the block's queues and then stops
the engine. Nothing is dropped.

Where requests meet
===================

================================================ ====================================================
case                                             outcome
================================================ ====================================================
two lanes with one timestamp                     rank order, base rotating per tie group
cancel and fill of one order                     sequence order decides; a cancel after the last
                                                 fill is rejected with UNKNOWN_ID
deferred cancel and a purge or disconnect        whichever is earlier in sequence; a deferred
                                                 cancel that finds its order gone gives DEFER_LATE
deferred cancel and a fill of its order          the fill goes ahead while the cancel waits; a
                                                 cancel due after the last fill gives DEFER_LATE
deferred cancel and a reused handle              the cancel gives DEFER_LATE and the new order
                                                 stays
several buckets made due by one event            oldest due bucket first, each in deferral order,
                                                 all before that event
mass cancel and an order with a deferred cancel  the order is skipped and counted
session table write and a message of that entry  the message sees the write only when its apply
                                                 cycle is at least two cycles before the handshake
                                                 of the message's eighth beat
shadow write and a commit                        the commit copies the shadow as it stands when the
                                                 commit takes effect in the engine
register writes, admin pushes and counters       see the Registers section
admin command and lane-down event in one cycle   the lane-down event goes first
================================================ ====================================================

Registers
=========

.. include:: registers.rst
