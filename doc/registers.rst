The register block is an AXI4-Lite slave on ``clk`` with 16-bit byte
addresses and 32-bit data. It serves one access at a time. A write is taken
when both its address and its data wait, and the block then raises
``AWREADY`` and ``WREADY`` together in the next cycle. A read raises
``ARREADY`` in the cycle after ``ARVALID``. When a write and a read are offered
in the same cycle to an idle block, the write goes first. Every ready signal
stays low while ``init_done`` is low, and a reset drops the access in progress
without a response.

A write takes effect in the cycle after its address and data handshake, which
we call the apply cycle, and its response follows. The block refuses a write
with SLVERR, and changes nothing, when any of these holds:

* the address is not in the map or not a multiple of 4;
* the register is read-only;
* ``WSTRB`` is not all ones;
* the value sets a reserved bit or puts a field outside its range;
* the write rings the admin doorbell while the admin queue is full.

A read of an address outside the map, or not a multiple of 4, returns zero
with SLVERR. Reserved bits read as zero. The access column uses RW
(read-write), RO (read-only) and WO (a doorbell, which reads as zero). Writing
1 to bit 0 of a doorbell acts, and writing 0 does nothing. The C register
header gives every offset, field and code below.

Identification and status
--------------------------

====== ================ ====== ========== =======================================================
offset name             access reset      fields
====== ================ ====== ========== =======================================================
0x0000 ID               RO     0x414D5048 fixed identification word
0x0004 VERSION          RO     0x00010000 major [31:16], minor [15:0]
0x0008 CONFIG           RO     size       lanes [7:0], instruments [15:8], log2 of the number
                                          of orders [20:16]
0x0010 STATUS           RO     0x00000A01 init done [0], bucket shift [12:8], overflow CAM entry
                                          in use per lane [23:16]
0x0014 LIVE_ORDERS      RO     0          resting orders [15:0]
0x0018 EGRESS_STATUS    RO     0          report queue level [3:0], market-data queue level
                                          [11:8]
0x001C WHEEL_STATUS     RO     0          deferred cancels waiting in the timer wheel [15:0]
0x0020 WHEEL_HIGH_WATER RO     0          most deferred cancels waiting at once since reset
                                          [15:0]
====== ================ ====== ========== =======================================================

CONFIG reads 0x000F4008 at full size, 0x000B0408 at layout size and
0x00040102 at proof size. The bucket shift is the engine's live value, which
changes only through a sequenced BUCKET_SHIFT command. Since no read is served
before ``init_done``, the init done bit always reads as 1.

The two wheel words show the engine's own counts. WHEEL_HIGH_WATER is cleared
by reset alone, and COUNTER_CLEAR leaves it as it is.

Sequencer settings
------------------

====== ==================== ====== ========= ============================================
offset name                 access reset     fields
====== ==================== ====== ========= ============================================
0x0100 HOLD_WINDOW          RW     64        hold window in ns [14:0], 64 to 16,384
0x0104 SKEW_BOUND           RW     1,000,000 future skew bound of the lane checks in ns
0x0108 LANE_TIMEOUT         RW     4,000     lane timeout in cycles
0x010C CANCEL_ON_DISCONNECT RW     0         one bit per lane [7:0]
0x0110 LANE_ENABLE          RW     all ones  one bit per lane [7:0]
====== ==================== ====== ========= ============================================

The lane checkers and the
sequencer use a new setting from the cycle after the apply cycle. Lane bits
above the number of lanes are reserved.

Shadow instrument table
-----------------------

====== ============= ====== ===== ===============================================================
offset name          access reset fields
====== ============= ====== ===== ===============================================================
0x0200 INSTR_SELECT  RW     0     instrument addressed by the words below [7:0], below the
                                  number of instruments
0x0204 COMMIT_STATUS RO     0     status code [7:0] and instrument [15:8] of the last COMMIT
                                  command executed by the engine
0x0220 TICK          RW     0     shadow word 0
0x0224 LOT           RW     0     shadow word 1
0x0228 BAND_LOW      RW     0     shadow word 2, signed
0x022C BAND_HIGH     RW     0     shadow word 3, signed
0x0230 MAX_QTY       RW     0     shadow word 4
0x0234 REF_PRICE     RW     0     shadow word 5, signed
0x0238 DWELL         RW     0     shadow word 6, in ns
0x023C MODES         RW     0     shadow word 7, MRT mode [1:0] (0 to 2), STP mode [5:4]
0x0240 STATE         RO     0     shadow word 8, live trading state [1:0]
====== ============= ====== ===== ===============================================================

Shadow words 0 to 7 are the shadow entry of the instrument in INSTR_SELECT.
A write reaches the shadow table one cycle after the apply cycle, and a read
comes back from the table itself, so software reads what a commit would copy.
Reset clears the shadow table. The values are checked only by the COMMIT
command, which refuses a bad entry with its status code. An MRT mode of 3 is
refused at the register. STATE gives the live trading state of the selected
instrument, which only a STATE command changes.

Live instrument table
---------------------

====== ============== ====== ===== =========================================================
offset name           access reset fields
====== ============== ====== ===== =========================================================
0x0260 LIVE_TICK      RO     0     live word 0
0x0264 LIVE_LOT       RO     0     live word 1
0x0268 LIVE_BAND_LOW  RO     0     live word 2, signed
0x026C LIVE_BAND_HIGH RO     0     live word 3, signed
0x0270 LIVE_MAX_QTY   RO     0     live word 4
0x0274 LIVE_REF_PRICE RO     0     live word 5, signed
0x0278 LIVE_DWELL     RO     0     live word 6, in ns
0x027C LIVE_MODES     RO     0     live word 7, MRT mode [1:0], STP mode [5:4]
====== ============== ====== ===== =========================================================

Live words 0 to 7 are the live entry of the instrument in INSTR_SELECT, the
values the engine trades with. They are packed like the shadow words, and the
live trading state is STATE above. Reset clears the live table. A COMMIT
command that succeeds copies the shadow entry into the live entry, and an
uncross that filled writes its last uncross price into the live reference
price. Nothing else changes a live entry.

Like every other register, a live word is sampled in the cycle after the
read's address handshake. A commit whose table write falls in that cycle is
not seen, so the read returns the entry as it was before the commit. The
engine changes COMMIT_STATUS at the same clock edge as the live entry, so a
live word read never shows a commit that a COMMIT_STATUS read taken at the
same time would not show.

Admin command queue
-------------------

====== ================ ====== ===== ============================================================
offset name             access reset fields
====== ================ ====== ===== ============================================================
0x0300 ADMIN_COMMAND    RW     0     command code [3:0] (0 to 5), tag [31:16]
0x0304 ADMIN_TARGET     RW     0     instrument [7:0], lane [10:8], session [25:16]
0x0308 ADMIN_ARGUMENT   RW     0     state [1:0], purge [4], cancel [8], bucket shift [20:16]
0x030C ADMIN_DOORBELL   WO     \-    push the command [0]
0x0310 ADMIN_QUEUE      RO     0     commands waiting [7:0], queue full [8]
====== ================ ====== ===== ============================================================

The three field registers hold the next command. A doorbell pushes a copy of
them, as every earlier write left them, into a queue of four commands toward
the sequencer. The sequencer places each command in the ordered stream at its
next release slot, and the engine answers it with an admin report that echoes
the tag. A doorbell rung while commands wait queues behind them. A doorbell
rung while the queue holds four commands is refused with SLVERR and queues
nothing, even when the sequencer takes a command in the apply cycle.

The lane must be below the number of lanes and the session below the sessions
per lane. The instrument, state and bucket shift are not checked here, because
the engine refuses an out-of-range value with its own status (BAD_INSTRUMENT,
BAD_STATE or BAD_SHIFT).

========= ============== ==============================================
code      command        fields used
========= ============== ==============================================
0         NOP            none
1         STATE          instrument, state, purge
2         COMMIT         instrument
3         SESSION_UP     lane, session
4         SESSION_DOWN   lane, session, cancel
5         BUCKET_SHIFT   bucket shift
========= ============== ==============================================

Lane session writes
-------------------

====== ================ ====== ===== ===========================================
offset name             access reset fields
====== ================ ====== ===== ===========================================
0x0400 SESSION_LANE     RW     0     lane [2:0], below the number of lanes
0x0404 SESSION_INDEX    RW     0     session [9:0], below the sessions per lane
0x0408 SESSION_DATA     RW     0     account [15:0], enable [16]
0x040C SESSION_DOORBELL WO     \-    write the entry [0]
====== ================ ====== ===== ===========================================

The doorbell writes the enable bit and account of SESSION_DATA into entry
SESSION_INDEX of the table of lane SESSION_LANE. The write reaches the lane
checker one cycle after the apply cycle and is never held, so a second
doorbell never finds one pending.

Counters
--------

====================== ====================== ====== ===== =====================================
offset                 name                   access reset fields
====================== ====================== ====== ===== =====================================
0x0500                 COUNTER_CLEAR          WO     \-    clear every counter [0]
0x0510                 EVENT_COUNT_LOW        RO     0     events executed, bits 31:0
0x0514                 EVENT_COUNT_HIGH       RO     0     events executed, bits 63:32
0x0518                 FILL_COUNT_LOW         RO     0     fills, bits 31:0
0x051C                 FILL_COUNT_HIGH        RO     0     fills, bits 63:32
0x0520                 MASS_CANCEL_COUNT_LOW  RO     0     mass cancels finished, bits 31:0
0x0524                 MASS_CANCEL_COUNT_HIGH RO     0     mass cancels finished, bits 63:32
0x0528                 DEFERRED_COUNT_LOW     RO     0     cancels deferred, bits 31:0
0x052C                 DEFERRED_COUNT_HIGH    RO     0     cancels deferred, bits 63:32
0x0530                 FIRED_COUNT_LOW        RO     0     deferred cancels fired, bits 31:0
0x0534                 FIRED_COUNT_HIGH       RO     0     deferred cancels fired, bits 63:32
0x0538                 FIRE_LATE_COUNT_LOW    RO     0     deferred cancels late, bits 31:0
0x053C                 FIRE_LATE_COUNT_HIGH   RO     0     deferred cancels late, bits 63:32
0x0540                 STP_CANCEL_COUNT_LOW   RO     0     self-trade cancels, bits 31:0
0x0544                 STP_CANCEL_COUNT_HIGH  RO     0     self-trade cancels, bits 63:32
0x0548                 UNCROSS_COUNT_LOW      RO     0     uncrosses finished, bits 31:0
0x054C                 UNCROSS_COUNT_HIGH     RO     0     uncrosses finished, bits 63:32
0x0550                 RELOCATION_COUNT_LOW   RO     0     directory entries moved, bits 31:0
0x0554                 RELOCATION_COUNT_HIGH  RO     0     directory entries moved, bits 63:32
0x0800 + 4 × *r*       REJECT_COUNT[*r*]      RO     0     rejects with reason code *r*
====================== ====================== ====== ===== =====================================

There are 64 reject counters, one per reason code from 0 to 63. Counter *r*
counts every lane checker reject, late reject and engine reject with reason
*r*, and several in one cycle all count. Late rejects are counted when the
publisher takes them from the sequencer. Reject counters are 32 bits and stop
at 0xFFFFFFFF.

The event counter counts every sequenced event and every time event. Deferred
cancels and the cancels of a walk are not counted. The fill counter counts
every fill. Five more count the engine's cancels:

* the mass cancel counter counts mass cancel messages whose walk over the book
  has finished, and not the walks of lane-down events;
* the deferred counter counts cancels placed in the timer wheel;
* the fired counter counts deferred cancels that took effect when their bucket
  came due;
* the late counter counts deferred cancels that came due after their order had
  already left the book;
* the self-trade counter counts cancels by self-trade prevention, in the fill
  loop and in an uncross, both of resting orders and of aggressors'
  remainders.

The uncross counter counts STATE commands that ran an uncross, whatever its
status, and the relocation counter counts directory entries moved to their
other set to make room for an add.

These nine counters are 64 bits. A read of a low word latches the matching
high word, so the high word read next belongs to the same value.

A counter read returns every pulse that reached the block at least two cycles
before the cycle of the read's address handshake, and none later. A clear acts
in its apply cycle, on every counter of this section and every lane counter
together. Pulses of the apply cycle and later are counted from zero, and
earlier ones are cleared.

Lane health
-----------

Each lane *l* has four words at 0x0600 + 16 × *l*.

====== =============== ====== ===== ====================================================
offset name            access reset fields
====== =============== ====== ===== ====================================================
0x0    LANE_STATUS     RO     \-    live [0], messages in the lane buffer [14:8]
0x4    WATERMARK_LOW   RO     \-    watermark of the lane, bits 31:0
0x8    WATERMARK_HIGH  RO     0     watermark bits 63:32, latched by the low-word read
0xC    ACCEPT_COUNT    RO     0     messages and heartbeats accepted by the lane checker
====== =============== ====== ===== ====================================================

LANE_STATUS and WATERMARK_LOW show the sequencer's current values. The accept
counter is 32 bits and wraps, and follows the counter rules above.

Each lane *l* also has two event counters at 0x0700 + 8 × *l*.

====== ================== ====== ===== ==============================================
offset name               access reset fields
====== ================== ====== ===== ==============================================
0x0    LANE_TIMEOUT_COUNT RO     0     times the sequencer declared the lane dead
0x4    LANE_REJOIN_COUNT  RO     0     times the lane became live again
====== ================== ====== ===== ==============================================

The timeout count grows by one for every death through either timeout counter
of the sequencer. Clearing the lane's LANE_ENABLE bit takes the lane down
without a timeout count. The rejoin count grows by one every time a lane that
is not live rejoins, which includes the first rejoin after its LANE_ENABLE bit
is set again. Both counters are 32 bits, wrap, and follow the counter rules
above.

Requests that meet
------------------

=================================================== ===========================================
case                                                outcome
=================================================== ===========================================
a write and a read offered in one cycle             the write goes first and the read returns
                                                    the written value
a field write in the cycle the sequencer takes a    the queued command keeps the fields it was
queued admin command                                pushed with
an admin doorbell while commands wait               the command queues behind them
an admin doorbell applied to a full queue in the    refused with SLVERR
cycle the sequencer takes a command
a second session doorbell                           never pending, each write leaves at once
a counter clear and a pulse in one cycle            the pulse counts after the clear, so the
                                                    counter reads 1
a counter read and a pulse in one cycle             the read returns the value before the pulse
a live word read sampled in the cycle a commit      the read returns the entry before the
writes the live entry                               commit
a settings write while the sequencer runs           the new value applies from the cycle after
                                                    the apply cycle
=================================================== ===========================================
