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

====== ============= ====== ========== ==========================================================
offset name          access reset      fields
====== ============= ====== ========== ==========================================================
0x0000 ID            RO     0x414D5048 fixed identification word
0x0004 VERSION       RO     0x00010000 major [31:16], minor [15:0]
0x0008 CONFIG        RO     size       lanes [7:0], instruments [15:8], log2 of the number of
                                       orders [20:16]
0x0010 STATUS        RO     0x00000A01 init done [0], bucket shift [12:8], overflow CAM entry in
                                       use per lane [23:16]
0x0014 LIVE_ORDERS   RO     0          resting orders [15:0]
0x0018 EGRESS_STATUS RO     0          report queue level [3:0], market-data queue level [11:8]
====== ============= ====== ========== ==========================================================

CONFIG reads 0x000F4008 at full size, 0x000B0408 at layout size and
0x00040102 at proof size. The bucket shift is the engine's live value, which
changes only through a sequenced BUCKET_SHIFT command. Since no read is served
before ``init_done``, the init done bit always reads as 1.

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

====================== ==================== ====== ===== ===================================
offset                 name                 access reset fields
====================== ==================== ====== ===== ===================================
0x0500                 COUNTER_CLEAR        WO     \-    clear every counter [0]
0x0510                 EVENT_COUNT_LOW      RO     0     events executed, bits 31:0
0x0514                 EVENT_COUNT_HIGH     RO     0     events executed, bits 63:32
0x0518                 FILL_COUNT_LOW       RO     0     fills, bits 31:0
0x051C                 FILL_COUNT_HIGH      RO     0     fills, bits 63:32
0x0800 + 4 × *r*       REJECT_COUNT[*r*]    RO     0     rejects with reason code *r*
====================== ==================== ====== ===== ===================================

There are 64 reject counters, one per reason code from 0 to 63. Counter *r*
counts every lane checker reject, late reject and engine reject with reason
*r*, and several in one cycle all count. Late rejects are counted when the
publisher takes them from the sequencer. Reject counters are 32 bits and stop
at 0xFFFFFFFF. The event counter counts every event that leaves the book
stages, admin and time events included, and the fill counter every fill. Both
are 64 bits. A read of a low word
latches the matching high word, so the high word read next belongs to the
same value.

A counter read returns every pulse that reached the block at least two cycles
before the cycle of the read's address handshake, and none later. A clear acts
in its apply cycle, on the reject, event, fill and accept counters together.
Pulses of the apply cycle and later are counted from zero, and earlier ones
are cleared.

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
a settings write while the sequencer runs           the new value applies from the cycle after
                                                    the apply cycle
=================================================== ===========================================
