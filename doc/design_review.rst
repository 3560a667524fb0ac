=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked only from the requirements and the plan. A second review later
worked further cases through the plan. Each finding below gives the failing
case, its severity, the fix now in the design or the reason for none, and the
test or run that covers it. A test named here as not yet written is listed in
the README's known issues.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - The report consumer stalls longer than the lane timeout, every lane buffer
       fills, ingress stops, and every healthy lane times out and loses its orders.
     - serious
     - A lane's timeout counts only while its buffer is empty and the block is not
       holding its ``tready`` low.
     - ``seq_dr1``, ``top_dr1``
   * - DR-2
     - With one hash into 16K four-way sets the overflow CAM overflows at about
       10,000 random orders, and a member can fill it with built collisions.
     - serious
     - Two-left hashing over two banks with fixed CRCs, one overflow entry per lane.
     - ``dir_capacity``, ``book_capacity``, ``dir_collide``, ``book_dirfull``
   * - DR-3
     - Deleting one way of a shared RAM word clobbered the other ways, and an
       MRT-rejected cancel lost its directory entry.
     - serious
     - One RAM per way; entries written only for resting orders and deleted only
       after every check passes.
     - ``dir_delete``, ``book_deletes``, ``book_core_dr3``
   * - DR-4
     - A commit checked while an earlier order was still in the book stages gave an
       outcome that depended on backpressure.
     - serious
     - Admin events wait for empty book stages; each event carries its
       instrument's settings.
     - ``instr_ordering``, ``book_admin``, ``top_dr4``, ``top_dr4_backpressure``
   * - DR-5
     - STP cancels during an uncross leave the book crossed when it enters
       continuous trading.
     - serious
     - The uncross repeats while the book crosses and the last pass changed
       something; a book that stays crossed only by pairs that no rule may
       cancel ends with BOOK_CROSSED and stays in call auction.
     - ``auction_exec_dr5``, ``auction_exec_stp``, ``book_auction_dr5``,
       ``top_auction_states``
   * - DR-6
     - A bitmap cleared under a short dwell lets a mass cancel skip the check after
       a commit raises the dwell; a bucket shift written mid-stream mis-slots
       deferred cancels.
     - serious
     - The level bitmap records only the buckets in which orders entered, and the
       live dwell masks it when it is read, so a raised dwell needs no sweep; the
       bucket shift changes only by sequenced admin command with the book and
       wheel empty.
     - ``instr_commit``, ``book_dwell``, ``book_walks``, ``book_defer``,
       ``top_shift_wheel``
   * - DR-7
     - Back-to-back cancels of adjacent orders of one session read stale session
       links and leave the list pointing at freed handles.
     - serious
     - Every session-list access happens in one session unit that finishes each
       update before the next.
     - ``store_sessions``, ``book_core_dr7``, ``book_sessions``
   * - DR-8
     - STP cancel-resting cancels an order younger than its dwell.
     - serious
     - Where the resting order is ineligible, STP cancels the aggressor instead.
     - ``core_stp``, ``book_stp``, ``top_stp_mrt``, the STP assertions of the match core
   * - DR-9
     - With rank ``(lane - seq) mod 8`` two lanes that always tie always release in
       the same order.
     - serious
     - The rank base stays fixed within a tie group and then moves past the first
       lane of the previous group.
     - ``seq_ties2``, ``seq_ties8``, ``top_ties``
   * - DR-10
     - A stale candidate in the selection tree overtakes a message that arrived on
       an idle lane during selection.
     - serious
     - Candidate, head flags and watermarks travel down the tree as one snapshot.
     - ``seq_dr10``, ``seq_rejoin_snapshot``, the Murphi pipeline model, the ``seq_order`` bounded proof
   * - DR-11
     - Heartbeats at line rate take release slots from other lanes.
     - serious
     - Heartbeats only move watermarks; time events are sent only when idle at a
       bucket crossing.
     - ``seq_dr11``
   * - DR-12
     - A mass cancel walks a 32K-order session list for one order on another
       instrument.
     - serious
     - Walk the shorter of the session list and the instrument's queues; the bound
       is stated.
     - ``book_dr12``, ``walk_choice``, ``walk_rate``
   * - DR-13
     - Lane rejects merged at timing-dependent places shift every later report
       number.
     - minor
     - Lane and late rejects have their own sequence series.
     - ``pub_backpressure``, ``top_dr13``
   * - DR-14
     - A mass cancel defers an order that already has a deferred cancel.
     - minor
     - Such orders are skipped and counted in the summary.
     - ``book_walks``, ``top_mass_pending``
   * - DR-15
     - With 1,024 ns buckets and a 1,536 ns dwell, a bit was cleared one bucket early
       and an order was cancelled at 1,025 ns old.
     - minor
     - Bit k counts as possibly young only while ``(k - 1) * bucket + 1 < dwell``.
     - ``book_core_mrt``, ``book_dwell``, and the bitmap assertion of the match core
   * - DR-16
     - The RAM budget was understated.
     - minor
     - Budget corrected to about 25 Mbit.
     - ``make synth`` macro count
   * - DR-17
     - The uncross scanned all 1,024 levels.
     - minor
     - Scan only from the best ask to the best bid.
     - ``auction_scan_narrow``, ``auction_scan_wide``, ``book_auction_time``
   * - DR-18
     - A price-moving replace needed five occupancy RAM accesses.
     - minor
     - The just-written occupancy word feeds the best-price search directly.
     - ``ladder_random``, ``top_perf_throughput``
   * - DR-19
     - Latency margin to the 48-cycle target is thin.
     - minor
     - None needed; every stage on the path is counted.
     - ``top_perf_latency``, ``book_core_latency``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - A lane whose clock crawls sends a heartbeat every microsecond, each 1 ns later
       than the last. It never times out and holds every other lane's orders back.
     - serious
     - A lane is also declared dead when its watermark alone has held back an
       otherwise releasable candidate for the timeout.
     - ``seq_slow_lane``
   * - SR-2
     - A full reject queue drops a healthy lane's ``tready`` during an egress stall;
       its timeout runs out and its orders are cancelled.
     - serious
     - The timeout does not count while the block holds the lane's ``tready`` low.
     - ``seq_stall_timeout``
   * - SR-3
     - A smaller bucket size makes an accepted dwell longer than 15 buckets, so a
       deferred cancel fires one wheel turn early.
     - serious
     - A bucket-shift command is refused when any live dwell would exceed 15
       buckets of the new size.
     - ``instr_commit``
   * - SR-4
     - A time event moves engine time past the last released message, and a later
       message or admin command is then stamped earlier than it.
     - serious
     - Time events update the last released timestamp, which stamps admin events
       and decides lateness. They take no sequence number, so the numbering of
       reports stays a function of the ordered stream.
     - ``seq_time_events``, ``top_event_numbers``
   * - SR-5
     - A nearly full book that turns over fills both candidate sets about once in a
       thousand adds, and the eight overflow entries cannot hold the excess.
     - serious
     - An add that finds both sets full moves one of their entries into its set in
       the other bank when that set has a free way, and takes the freed way. Deletes
       find entries through a table by handle, so moved entries need no other
       update. The overflow entry and DIRECTORY_FULL remain for keys whose entries
       cannot move.
     - ``book_turnover``, ``book_relocate``, ``book_dirfull``, ``dir_relocate``,
       ``dir_churn``
   * - SR-6
     - A mass cancel of all instruments carried only one instrument's MRT settings.
     - serious
     - Walks read each order's live instrument settings.
     - ``book_walks``, ``core_walk``

Third review
============

The deferred cancels, walks, self-trade prevention and directory relocation
were reviewed before their integration by a reviewer who had no part in them
and worked from the requirements and the plan only.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TR-1
     - A deferral still in the book stages when the next event opens its due
       bucket is pushed after the drain and fires a wheel turn late.
     - serious
     - The drain waits until no older event can still push or start a walk.
     - ``book_review_bucket``, ``book_review_bucket_full`` (each also under
       backpressure)
   * - TR-2
     - A firing deletes its directory entry only in stage 6, so a new order with
       the same client order ID right behind it is rejected as a duplicate.
     - serious
     - An event that uses the directory waits until every cancel by handle has
       passed the lookup stages.
     - ``book_review_reuse``
   * - TR-3
     - A relocation probe reads sets whose insert or delete is still pending.
     - serious
     - The probe runs in stage 3, after the insert or delete of the event ahead;
       cancels by handle are fenced as in TR-2; a set that the previous lookup
       used is never a target.
     - ``dir_relocate``, ``book_turnover``
   * - TR-4
     - A resident moved for an add that does not rest stays in its old way too.
     - serious
     - The move writes the new way and clears the old one during the probe.
     - ``book_relocate``, ``dir_churn``
   * - TR-5
     - An admin command takes effect while an earlier walk passes over orders.
     - serious
     - The walking event holds the engine, and instrument control sees the book
       busy, until the walk's last cancel has left the stages.
     - ``book_review_admin_walk``
   * - TR-6
     - An uncross judged MRT at the admin command's timestamp, which time events
       move, so its STP outcome depended on timing.
     - serious
     - An uncross judges MRT at the timestamp of the last message event before
       the command.
     - ``book_auction_dr5``, ``model_selftest``
   * - TR-7
     - After 256 commits that raise the dwell, the MRT epoch wraps to a level's
       stored epoch and a clear bitmap lets a mass cancel skip a young order.
     - serious
     - The epoch is gone: the bitmap records entry buckets only, the live dwell
       masks it at each read, and a mass cancel skips the per-order check only
       where the masked bitmap is clear.
     - ``core_dwell_cycle``, ``book_walks``, the bitmap assertion of the match
       core
   * - TR-8
     - Cancels by handle on one instrument cannot run at one per issue slot.
     - minor
     - None needed: the next cancel reads links and its level one cycle after the
       older one writes them, so consecutive cancels need no interlock.
     - ``core_hc_stream``, ``book_review_level``
   * - TR-9
     - A commit that raises the dwell while a cancel waits leaves the firing time
       undefined.
     - minor
     - The dwell in force at deferral governs, as the specification now says.
     - ``book_review_dwell``
   * - TR-10
     - Eligibility with MRT off and a non-zero dwell was undefined, so STP could
       cancel either order.
     - minor
     - Every order is eligible with MRT off.
     - ``core_stp``, ``top_stp_modes``
   * - TR-11
     - A FOK stopped by STP had two possible reasons.
     - minor
     - FOK_KILL.
     - ``core_stp``
   * - TR-12
     - The release bound counted the hold window twice.
     - minor
     - The specification's bound is 16 cycles after both release conditions hold,
       while the engine takes events.
     - ``seq_latency``


Release review
==============

The code review before release 1.0 and the diagnosis of the layout found the
faults below. Each is fixed in the design or its settings.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-1
     - A cancel deferred within 15 buckets of the end of 64-bit time wraps to
       one of the first buckets and takes effect before its dwell.
     - serious
     - The cancel is not deferred when entry time plus dwell lies past the
       start of the last bucket. A cancel is rejected with MRT and a mass
       cancel leaves the order.
     - ``book_mrt_end``, ``book_mrt_end_full``, ``top_mrt_end``, the
       ``mrt_due`` proof
   * - RR-2
     - Three array reads (the slots of FIFOs of depth 9 and 3, and a one-row
       tile array) can pass the end of the array, where synthesis may give any
       value.
     - minor
     - The reads go through views padded with zeros to a power of two.
     - ``make elab`` and synthesis with no such warning
   * - RR-3
     - The layout of the reduced build leaves 4,712 router violations, 4,602 of
       them on the pins of the 128x64 register file, whose supply rails on the
       pin layer sit 24 nm from its pin column.
     - serious
     - The RAM wrappers no longer choose that shape, and the macros keep the
       platform's 10 µm halo.
     - ``make pnr``
