Bronzite-IBDFE interface specification
======================================

This document gives everything that is seen at the ports of the two builds:
the signals, the four stream layouts, the APB register map, the error rules and
reset. Number formats and the arithmetic behind the LLRs are in the design
specification.

Builds and ports
----------------

Both builds run on one clock, ``clk`` (480 MHz), and one asynchronous
active-low reset, ``rst_n``. All inputs are sampled and all outputs change at
the rising edge of ``clk``.

Central build, ``bz_central_top``:

=================== ===== ========= ============================================
Port                Dir   Width     Meaning
=================== ===== ========= ============================================
clk                 in    1         clock
rst_n               in    1         asynchronous reset, active low
psel                in    1         APB select
penable             in    1         APB enable
pwrite              in    1         APB write
paddr               in    12        APB byte address
pwdata              in    32        APB write data
pstrb               in    4         APB strobes (ignored, writes are whole words)
pprot               in    3         APB protection (ignored)
prdata              out   32        APB read data
pready              out   1         APB ready
pslverr             out   1         APB error
irq                 out   1         interrupt, active high, level
s_ant_tvalid        in    1         antenna stream
s_ant_tready        out   1
s_ant_tdata         in    256
s_ant_tuser         in    8         {slot tag, block index}
s_ant_tlast         in    1
s_chn_tvalid        in    1         channel-estimate stream
s_chn_tready        out   1
s_chn_tdata         in    256
s_chn_tuser         in    4         slot tag
s_chn_tlast         in    1
m_llr_tvalid        out   1         LLR stream
m_llr_tready        in    1
m_llr_tdata         out   64
m_llr_tid           out   3         user
m_llr_tuser         out   9         {erase, slot tag, block index}
m_llr_tlast         out   1         last beat of a user-block
=================== ===== ========= ============================================

Distributed build, ``bz_distributed_top``, has the same clock, reset, APB,
``irq`` and LLR ports. In place of the antenna and channel streams it has four
radio-unit streams:

=================== ===== ========= ============================================
Port                Dir   Width     Meaning
=================== ===== ========= ============================================
s_ru_tvalid         in    4         one bit per radio unit r
s_ru_tready         out   4
s_ru_tdata          in    256       unit r at bits 64r+63 .. 64r
s_ru_tlast          in    4
=================== ===== ========= ============================================

Every stream follows AXI4-Stream: a beat moves at a rising edge where TVALID
and TREADY are both high, and the block holds ``m_llr_*`` stable while
``m_llr_tvalid`` is high and ``m_llr_tready`` is low.

Slot descriptors
----------------

Firmware drives the block one slot at a time. A slot is one descriptor, then
one channel packet (central) or one partial-G frame per radio unit
(distributed), then 1 to 14 data blocks. The descriptor carries:

============ ================================= ============================
Field        Values                            Register
============ ================================= ============================
N            0: 64, 1: 128, 2: 256             DESC_SIZE[1:0]
CP           0 to N/2 symbols                  DESC_SIZE[16:8]
passes       1 to 4                            DESC_ITER[2:0]
blocks       1 to 14                           DESC_ITER[11:8]
user mask    any, bit u for user u             DESC_ITER[23:16]
modulation   per user, 0 QPSK, 1 16-QAM,       DESC_MOD[2u+1:2u]
             2 64-QAM, 3 256-QAM
noise_var    1 to 65535, UQ14.2 LSB squared    DESC_NOISE[15:0]
============ ================================= ============================

Each accepted push is given the next 4-bit slot tag, starting from 0 after
reset and counting modulo 16. The streams carry this tag so that the block can
check which slot a packet belongs to. Four descriptors can be queued. A slot
leaves the queue when the last pass of its last block has finished in the
demapper and all its LLRs are in the output FIFO. This holds also for a slot
with no active users, which gives no LLRs.

CP is recorded and checked but changes nothing in the detection: the antenna
data arrives with the prefix removed.

Antenna stream
--------------

One beat carries eight antennas of one group ``g`` for one subcarrier ``k``.
Lane ``a`` (0 to 7) holds antenna ``8g + a`` with I at bits ``32a+15 ..
32a`` and Q at bits ``32a+31 .. 32a+16``, both two's complement. Beats come in
order of ``k`` (natural, 0 to N-1) and within that of ``g``, so a block is
``8N`` beats with TLAST on the last. TUSER is ``{slot tag[3:0], block
index[3:0]}`` and is read on the first beat of a packet only.

The ingress expects the blocks of the queued slots in order: slot tag ``T``,
block ``b``. A packet whose first beat carries ``(T', b')`` is handled by
comparing tags modulo 16. ``T'`` is ahead of ``T`` when ``(T' - T) mod 16`` is
1 to 7 and behind when it is 8 to 15.

================================================= ==================================================
First beat                                        Action
================================================= ==================================================
``(T, b)``, packet of exactly 8N beats            block accepted
``(T, b)``, TLAST early or missing at beat 8N     block erased, rest of the packet discarded
                                                  through TLAST, ERR_ANT + 1
``T' = T`` and ``b' > b``, or ``T'`` ahead        blocks from ``(T, b)`` up to ``(T', b')`` emitted
                                                  as erased, ERR_ANT + 1, packet taken as
                                                  ``(T', b')``
``T' = T`` and ``b' < b``, or ``T'`` behind       packet discarded through TLAST, ERR_ANT + 1,
                                                  expected tag unchanged
``b'`` not below the slot's block count           packet discarded through TLAST, ERR_ANT + 1
================================================= ==================================================

When ``T'`` is ahead, the skipped blocks are the rest of slot ``T`` and every
block of the slots between. A packet that is ahead and then also has the wrong
length counts once for each, so ERR_ANT grows by 2. The same holds for the
channel stream and ERR_CHAN. A packet for a slot whose descriptor is not yet
queued waits (TREADY low) until it is. When its tag is ahead by more than the
queue holds, the queue can be full, so the queued slots in front of it are
erased first, which frees the queue, and the packet then waits for the
descriptor of its own tag.

The block-count row is checked first. A packet with ``T' = T`` and ``b' > b``
whose ``b'`` is not below the slot's block count is discarded through TLAST,
ERR_ANT grows by 1 and the expected position is unchanged.

The ingress has an input buffer of 16 beats. From edge R of the reset on,
``s_ant_tready`` is high within a packet while that buffer has room. The first beat of a
packet is taken only while the slot at the ingress cursor has its channel
loaded, or is erased, and a z buffer is free. The cursor stays on a slot until
the slot's last block has left the buffer, so the first block of the next slot
can start while that slot's channel still loads. Its beats then wait in the
buffer, at most 16 of them, until the channel has loaded. TREADY is also low while
the ingress waits for the descriptor of the next slot, so after reset no beat
is taken before the first descriptor is pushed and its channel has loaded.
Note that the first cycle of such a wait can still accept one beat of a packet
that has already started. A discarded packet is accepted at one beat per cycle.

Channel-estimate stream
-----------------------

One beat carries eight antennas of one group ``g`` for one user ``u`` at
subcarrier ``k``. Lane ``a`` holds ``h[8g+a][u]`` with I at bits ``32a+11 ..
32a`` and Q at bits ``32a+27 .. 32a+16``, two's complement; the other bits are
ignored. Beats come in order of ``k``, then ``g``, then ``u``, so a slot is
``64N`` beats with TLAST on the last. TUSER is the slot tag, read on the first
beat.

The loader expects the slots in queue order. A packet with the expected tag
and exactly ``64N`` beats loads the slot. A packet of the wrong length erases
its slot: every block of the slot is then emitted as erased, the rest of the
packet is discarded through TLAST and ERR_CHAN grows by 1. A packet whose tag
is ahead erases the slots it skipped (ERR_CHAN + 1) and loads the slot of its
tag. A packet whose tag is behind is discarded through TLAST (ERR_CHAN + 1).
A packet whose slot is not yet queued waits as on the antenna stream, and one
whose tag is ahead by more than the queue holds first erases the queued slots
in front of it.

``s_chn_tready`` is high from edge R of the reset on, whenever a queued
descriptor is waiting for its channel, the H^H plane it will write has been
released by the matched filter (the last block of the slot two before has
passed it) and the G buffer it will write has been released by the solver (the
last pass of the slot three before has left it).

Channel estimates of inactive users are stored but never used, and they never
set the block exponent.

Radio-unit streams (distributed build)
--------------------------------------

Each radio unit sends frames. A frame is a header beat followed by a payload,
with TLAST on the payload's last beat. The header holds:

============ ========= =====================================================
Bits         Field     Meaning
============ ========= =====================================================
1:0          kind      0: partial G of a slot, 1: partial z of a block
7:4          slot tag
11:8         block     block index (z frames, zero in G frames)
20:16        exponent  zero, not used
63:21        zero
============ ========= =====================================================

Both kinds carry block floating point with one exponent per subcarrier, the
format that G has everywhere else in the design. A G frame holds the partial
Gram matrix of every subcarrier, 18 beats per subcarrier and ``18N`` beats in
all. A z frame holds the partial ``z[u]`` of every subcarrier, 5 beats per
subcarrier and ``5N`` beats in all. We read the beats of one subcarrier ``k``
as one word ``W`` (1,152 bits for G, 320 bits for z), beat ``j`` being bits
``64j+63 .. 64j``. The G word is:

================== ============ ==============================================
Bits of W          Field        Meaning
================== ============ ==============================================
4:0                exponent     ``e_r(k)``, 0 to 31
7:5                zero
17u+24 .. 17u+8    diagonal u   ``G[u][u]`` mantissa, unsigned 17 bits,
                                u = 0 .. 7
36o+161 .. 36o+144 real o       off-diagonal ``o`` in the G buffer's row
                                order, signed 18 bits, o = 0 .. 27
36o+179 .. 36o+162 imaginary o  the same, imaginary part
================== ============ ==============================================

The z word is:

================== ============ ==============================================
Bits of W          Field        Meaning
================== ============ ==============================================
4:0                exponent     ``e_r(k)``, 0 to 31
7:5                zero
36u+25 .. 36u+8    real u       ``z[u]`` mantissa, signed 18 bits, u = 0 .. 7
36u+43 .. 36u+26   imaginary u  the same, imaginary part
319:296            zero
================== ============ ==============================================

A value is ``mantissa * 2^e_r(k)``. The exponent comes in the subcarrier's
first beat, so the combiner knows all four units' exponents before their
entries arrive. A radio unit picks ``e_r(k)`` as it likes. The reference
model takes the smallest exponent at which every rounded G diagonal fits 17
unsigned bits and every other rounded part fits 18 signed bits.

A unit sends slot S's G frame after its last z frame of slot S-1 and before
its first z frame of slot S. At N = 256 the G frame is 4,609 beats long, a z
frame 1,281 beats, and the gap between two z frames paced at the block period
of 4,500 cycles is 3,219 beats, so the slot's first z frame starts up to 1,390
cycles late. The latency target allows for this.

The combiner pops the four units in lockstep when their next frames have the
same kind, slot and block. For every subcarrier it shifts each mantissa right
to the largest of the four exponents with ``rnd``, sums them and hands the
result on to the block exponent and z scaling of the central build (the
partial values of the four units together form G and z of all 64 antennas).
With ``E(k) = max over r of e_r(k)`` the combined entry is
``(sum over r of rnd(m_r, E(k) - e_r(k))) * 2^E(k)``.

A unit is late when its frame for the slot and block that the others have
reached has not started within LATE_TIMEOUT cycles of the first of the others,
or when its payload stops for LATE_TIMEOUT cycles before its TLAST. A late z
frame erases its block. A late G frame erases every block of its slot. The
other units' frames for that block or slot are discarded, and so is the late
unit's when it arrives, told by its tags. RU_LATE[r] grows by one for every
frame that unit r missed, the z frames of a slot already erased by its late G
frame included. A unit that has missed a frame is taken as absent and is not
waited for. Units send their frames in order, so a unit that shows a header of
a later frame has skipped the awaited one. The awaited frame is therefore
erased without waiting for the timeout as soon as every unit that is not absent
shows it or a later frame, unless all four show it. A unit that never sends erases
every block until it appears, and the other three keep flowing at line rate.

The combiner awaits one frame at a time, the next in queue order. The frame's
timer starts in the first cycle in which one of these holds:

* some unit shows a header of that frame at the head of its skew FIFO,
* some unit shows a header of a later frame, or exactly one unit is not
  marked absent, and no unit is discarding a frame,
* ``18N + 1`` cycles have passed since a header of a later frame first showed
  or since exactly one unit was not absent, which is the longest a discard
  lasts at line rate.

Once started, the timer runs until the frame starts or is erased. The hold
during a discard keeps units that are still draining a frame of a skipped
slot from being counted late when another unit comes back early, or when the
others are absent. A unit is marked absent when a frame is erased while no
header is at the head of its skew FIFO, and the mark clears as soon as one
is. When all four units are absent, the first header that any unit shows, of
whatever frame, clears all four marks. The awaited frame then waits for a
header of it or of a later frame, and from there the rules above hold for all
four units. Units that come back with ordinary skew after a common outage are
therefore combined, and a unit that stays away is late after LATE_TIMEOUT and
is marked absent again.

The next frame in queue order is awaited within 8 cycles of the end or
erasure of the frame before it, once its slot is queued. The combiner starts
or erases the awaited frame within ``18N + 1 + LATE_TIMEOUT + 3`` cycles of
the first cycle in which it is awaited and a unit shows a header of it or of a
later frame, or exactly one unit is not absent, whatever the units send. When
the first or second condition starts the timer, the frame starts or is erased
within LATE_TIMEOUT + 2 cycles of that cycle. Cycles in which the sequencer
holds back a z buffer or a block context are not counted. After the frame has
started, each beat follows the previous one within LATE_TIMEOUT + 1 cycles, or
the frame is erased. Units must send their frames in the same order.

A header of an unknown kind, or of a z frame whose block index is not below
the block count of the slot that its tag names (the awaited slot or a later
queued one), counts as a framing error of that unit (RU_FRAME[r] + 1). The
frame is discarded through TLAST before it can count as a later frame, so it
erases no block and makes no unit late. A frame whose tag is behind the
awaited slot is discarded as stale and is not counted.

A frame whose length does not match its kind and N is a framing error:
RU_FRAME[r] + 1, the stream resynchronizes at TLAST, and the frame's block is
erased, or for a G frame every block of its slot.

LLR stream
----------

For every active user of every block the final pass gives one user-block of
``N * 2 mb / 8`` beats, ``mb`` being bits per dimension. Each beat carries eight
saturated 8-bit LLRs, LLR ``j`` at bits ``8j+7 .. 8j``, in the order symbol 0
bit 0, symbol 0 bit 1, and so on. TID is the user. TUSER is ``{erase, slot tag,
block index}``. TLAST marks the last beat of the user-block. Beats of different
users of one block may interleave. Each user-block is in symbol order. Every
user-block of a block leaves before any beat of a later block. An erased block
gives all-zero LLRs with the erase bit set, for every active user.

Register map
------------

APB4 with 32-bit data and byte addresses. Accesses complete with no wait state
from edge R of the reset on. PSTRB and PPROT are ignored. A read or
write of an address not listed returns PSLVERR with PRDATA 0 and changes
nothing. A write to a read-only register is ignored without error. A read of
a write-only register returns 0 without error. Bits that the table does not
name read as 0.

=========== ============= ======= ==============================================
Offset      Name          Access  Contents
=========== ============= ======= ==============================================
0x000       ID            RO      0x425A0100: [31:16] 0x425A, [15:8] major
                                  version 1, [7:0] minor version 0
0x004       BUILD         RO      bit 0: 0 central, 1 distributed
0x010       DESC_SIZE     RW      [1:0] N code, [16:8] CP
0x014       DESC_ITER     RW      [2:0] passes, [11:8] blocks, [23:16] user mask
0x018       DESC_MOD      RW      [2u+1:2u] modulation of user u
0x01C       DESC_NOISE    RW      [15:0] noise_var
0x020       DESC_PUSH     WO      any write queues the staged descriptor
0x024       QUEUE         RO      [2:0] level, [7:4] next slot tag,
                                  [11:8] tag of the oldest queued slot (the next
                                  slot tag when empty), [16] full
0x028       LATE_TIMEOUT  RW      [15:0] cycles, reset value 4096
0x030       IRQ_STATUS    W1C     one bit per event class, below
0x034       IRQ_ENABLE    RW      same bits, reset value 0
0x040       ERR_DESC      RWC     rejected pushes
0x044       ERR_ANT       RWC     antenna framing errors
0x048       ERR_CHAN      RWC     channel framing errors
0x04C       SLOTS_DONE    RWC     retired slots
0x050+4r    RU_LATE       RWC     late frames of radio unit r (r = 0 to 3)
0x060+4r    RU_FRAME      RWC     framing errors of radio unit r
0x080+4u    LLR_SAT       RWC     saturated LLRs of user u
0x0A0+4u    PIVOT         RWC     pivot clamps of user u
0x0C0+4u    GAMMA         RO      [17:0] gamma of user u, UQ1.17
0x0E0+4u    RHO           RO      [15:0] rho of user u, UQ0.16
0x100       STATUS_TAG    RO      [3:0] block, [7:4] slot tag, [8] valid,
                                  [31:16] update count
=========== ============= ======= ==============================================

The staging registers reset to 0 and keep their value after a push, so
firmware writes only the fields that change.

A write to DESC_PUSH queues the staged descriptor unless the queue is full or
a field is out of range (N code 3, CP above N/2, passes 0 or above 4, blocks 0
or above 14, noise_var 0). A rejected push returns PSLVERR, is not queued,
adds one to ERR_DESC and sets the DESC_ERR interrupt bit.

Counters (RWC) are 16 bits, read as zero-extended words and saturate at
0xFFFF. Any write clears a counter. When a clear and an event meet in one
cycle, the event is counted after the clear, so the counter reads 1 (or the
event's amount). LLR_SAT can grow by up to 8 in one cycle.

GAMMA, RHO and STATUS_TAG are written together in one cycle when a block that
is not erased finishes its final pass. Users that are inactive in that block
read 0. A read in the cycle of an update returns the old value. Software reads
STATUS_TAG before and after the per-user registers and takes the set as
consistent when the update counts match.

Interrupts
----------

================ ==== =====================================================
Name             Bit  Set by
================ ==== =====================================================
SLOT_DONE        0    a slot retires
DESC_ERR         1    a rejected push
ANT_ERR          2    an increment of ERR_ANT
CHAN_ERR         3    an increment of ERR_CHAN
RU_LATE          4    an increment of any RU_LATE
RU_FRAME         5    an increment of any RU_FRAME
LLR_SAT          6    an increment of any LLR_SAT
PIVOT            7    an increment of any PIVOT
CNT_SAT          8    any counter stepping up to 0xFFFF
================ ==== =====================================================

Writing 1 to a bit of IRQ_STATUS clears it. When hardware sets a bit in the
cycle in which software clears it, the bit stays set. ``irq`` is the OR of
``IRQ_STATUS & IRQ_ENABLE`` and follows a change of either register one cycle
later.

Where requests meet
-------------------

APB carries one access at a time, so two software requests never meet. A push
is decided by the queue level in its setup cycle, because only a push adds an
entry and only a retiring slot frees one.

====================================== ==========================================
Requests                               Outcome
====================================== ==========================================
push on a full queue, a slot retires   the push is accepted and the pushed slot
in the push's setup cycle              gets the next tag
push on a full queue, a slot retires   the push is refused with PSLVERR
in the push's access cycle or later    (ERR_DESC + 1, DESC_ERR)
====================================== ==========================================

A retirement is counted in SLOTS_DONE and sets the SLOT_DONE bit of
IRQ_STATUS at the end of its cycle, so a read whose setup phase is in a later
cycle shows it. A push whose setup cycle follows that read is therefore never
refused for a full queue on account of that slot.

Reset
-----

``rst_n`` resets the whole block. It is asynchronous and is synchronized at
both edges by two flip-flops, so the internal reset asserts at the second
rising edge of ``clk`` at which ``rst_n`` is sampled low (call that edge A)
and releases at the second rising edge at which it is sampled high. The ports
open one edge later, at the third rising edge at which ``rst_n`` is sampled
high (call that edge R). ``clk`` must run while ``rst_n`` is low, and
``rst_n`` must be held low for at least two rising edges of ``clk``.

The block enters reset just after edge A. Every port output changes only just
after a rising edge of ``clk``, so a reset of this block never changes a
handshake between the edges of a neighbour that keeps running. A transfer
completed at A or earlier is taken and then discarded with everything else in
flight: queued descriptors, loaded channels, blocks in every buffer, LLRs in
the FIFO and all counters and registers, which take their reset values. The
next slot tag is 0.

From just after A until R, ``pready``, ``s_ant_tready``, ``s_chn_tready``,
every ``s_ru_tready``, ``m_llr_tvalid`` and ``irq`` are low.

From edge R on, ``pready`` is high. An APB access whose access phase starts
before R is extended and completes at the first edge after R at which it is
sampled with ``penable`` high. For example, a setup phase in the first cycle
after ``rst_n`` rises puts the access phase in the cycle ending at the edge
before R. ``pready`` is low at that edge and at R, so the access completes at
the edge after R. The stream ports accept under their own rules from edge R
on, so the earliest beat is transferred at the edge after R.
