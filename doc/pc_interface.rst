Downlink precoder interface specification
=========================================

The precoder takes one slot's channel estimates, forms a regularized
zero-forcing precoder for every subcarrier with one common scale that keeps
each antenna within its power limit, and then maps the slot's blocks of user
symbols onto 64 antennas. Firmware queues one descriptor per slot over APB,
the channel arrives once per slot on the channel stream, the blocks on the
symbol stream, and every block leaves as one packet on the antenna stream.
This document gives what is seen at the ports. The arithmetic is in the
precoder design specification.

Ports
-----

The block, ``bz_pc_top``, runs on one clock, ``clk`` (480 MHz), and one
asynchronous active-low reset, ``rst_n``. All inputs are sampled and all
outputs change at the rising edge of ``clk``.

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
s_chn_tvalid        in    1         channel-estimate stream
s_chn_tready        out   1
s_chn_tdata         in    256
s_chn_tuser         in    4         slot tag
s_chn_tlast         in    1         last beat of a slot's channel
s_sym_tvalid        in    1         symbol stream
s_sym_tready        out   1
s_sym_tdata         in    256
s_sym_tuser         in    8         {slot tag, block index}
s_sym_tlast         in    1         last beat of a block
m_ant_tvalid        out   1         antenna stream
m_ant_tready        in    1
m_ant_tdata         out   256
m_ant_tuser         out   9         {erased, slot tag, block index}
m_ant_tlast         out   1         last beat of a block
=================== ===== ========= ============================================

The streams follow AXI4-Stream. A beat moves at a rising edge where TVALID and
TREADY are both high. The block holds every ``m_ant_*`` output stable while
``m_ant_tvalid`` is high and ``m_ant_tready`` is low, and it never drops
``m_ant_tvalid`` without a transfer. Sources must follow the same rules.

Slots and descriptors
---------------------

A slot is one channel packet and then up to 14 blocks of symbols, all at one
N and one user mask. The descriptor gives:

============ ===================================== ===========================
Field        Values                                Register
============ ===================================== ===========================
N            0: 64, 1: 128, 2: 256                 DESC_SIZE[1:0]
block count  1 to 14                               DESC_SIZE[11:8]
user mask    any, bit u for user u                 DESC_SIZE[23:16]
alpha        UQ22.2, any value                     DESC_ALPHA[23:0]
============ ===================================== ===========================

Firmware writes DESC_SIZE and DESC_ALPHA and then any value to DESC_PUSH. The
staging registers reset to 0 and keep their value after a push. A push is
refused when the queue already holds four descriptors, the N code is 3 or the
block count is 0 or above 14. A refused push returns PSLVERR, is not queued,
adds one to ERR_DESC and sets the DESC_ERR interrupt bit.

Each accepted push is given the next 4-bit slot tag, 0 for the first push
after reset, counting modulo 16. A descriptor leaves the queue when the
loader takes it, which is at the first beat of its slot's channel packet, or
when the loader erases the slot as skipped. The slot then lives on in the
block until its last block has left: QUEUE counts only the descriptors not
yet taken.

Power limits
------------

Each antenna ``a`` has a 16-bit limit in units of ``2^14`` output LSB squared.
Firmware writes LIMIT[a] (the pending table) and then any value to
LIMIT_COMMIT, which copies all 64 pending entries into the committed table
that beta steps read. A commit applies from the first beta step that starts
after it. A commit written while a beta step runs, or in the cycle one
starts, is held and copied at that step's end, and LIMIT_STATE[0] reads 1
until then. A second commit while one is held simply refreshes the copy
with the pending table at the time of the copy. A write to LIMIT[a] whose
bits 15:0 are 0 is refused with PSLVERR, leaves the entry unchanged and adds one to ERR_DESC.
Both tables reset to 0xFFFF.

Channel stream
--------------

The channel stream has exactly the detector's channel-estimate format, so the
channel estimator's ``m_chn`` connects to ``s_chn`` directly. One beat carries
eight antennas of group ``g`` for user ``u`` at subcarrier ``k``. Lane ``a``
holds ``h[8g+a][u]`` with I at bits ``32a+11 .. 32a`` and Q at bits
``32a+27 .. 32a+16``, both 12-bit two's complement. The other bits are
ignored. Beats come in order of ``k``, then ``g``, then ``u``, so beat
``64k + 8g + u`` of a packet of ``64N`` beats, with TLAST on the last. TUSER is
the slot tag, read on the first beat of a packet.

The loader expects the slots in queue order. Tags are compared modulo 16: a
tag ``T'`` is ahead of the expected ``T`` when ``(T' - T) mod 16`` is 1 to 7
and behind when it is 8 to 15. Each line adds to ERR_CHN as stated.

================================================ ==================================================
First beat                                       Action
================================================ ==================================================
``T``, exactly ``64N`` beats                     slot loaded
``T``, TLAST before beat ``64N`` or no TLAST on  slot T erased, the rest of the packet discarded
beat ``64N``                                     through TLAST, ERR_CHN + 1
``T'`` ahead                                     slots T up to T' - 1 erased, ERR_CHN + 1 once,
                                                 then the packet is handled as the packet of T'
``T'`` behind                                    packet discarded through TLAST, ERR_CHN + 1
================================================ ==================================================

The estimator's erase packet (one beat, TLAST high) is a packet of the wrong
length and erases its slot, which is the intended outcome. A packet that is
ahead first has the queued slots in front of it erased, which frees the queue,
and then waits until the descriptor of its own tag is queued.

``s_chn_tready`` is high from edge R of the reset on, whenever a descriptor
is queued for the packet's slot, a plane pair is free and the inverse can
take the next subcarrier. The last condition only bites while the power unit
runs a slot's beta step, which takes no new subcarriers for up to about 300
cycles, so a channel packet that follows the slot before it directly can see
``s_chn_tready`` low for that long. A pair is free
when no slot owns it. A slot owns its pair from its first channel beat until
its last block has left ``m_ant`` (or it is ended early or erased) and no
unit holds work of the slot. A packet being discarded moves at one beat per
cycle whatever the pairs hold.

Symbol stream
-------------

One beat carries subcarrier ``k`` of a block for the eight users. Lane ``u``
holds ``s[u]`` with I at bits ``32u+15 .. 32u`` and Q at bits
``32u+31 .. 32u+16``, 16-bit two's complement. A block is ``N`` beats, ``k =
0 .. N-1``, with TLAST on the last. TUSER is ``{slot tag[3:0], block
index[3:0]}``, read on the first beat.

The symbols unit expects block ``b`` of slot ``T``, starting with ``b = 0``
of the oldest slot not yet ended. Each line adds to ERR_SYM as stated, and
blocks that are not sent add to BLK_SKIP.

================================================ ==================================================
First beat                                       Action
================================================ ==================================================
``(T, b)``                                       block precoded and sent
``(T, b')``, ``b'`` ahead of ``b`` and below the blocks ``b .. b'-1`` are not sent (BLK_SKIP +
slot's block count                               ``b' - b``), ERR_SYM + 1, then block ``b'`` is
                                                 precoded
``(T, b')``, ``b'`` behind ``b`` or at least the packet discarded through TLAST, ERR_SYM + 1
slot's block count
``T'`` ahead                                     the slots from T up to T' - 1 end, their blocks
                                                 not yet sent are counted in BLK_SKIP, ERR_SYM + 1,
                                                 then the packet is handled as the first packet
                                                 of slot T'
``T'`` behind                                    packet discarded through TLAST, ERR_SYM + 1
================================================ ==================================================

A block that is precoded but has the wrong length is still sent as ``8N``
beats. With TLAST before beat ``N``, the subcarriers that did not arrive are
precoded from zero symbols. Without TLAST on beat ``N``, the beats after
beat ``N`` are discarded through the next TLAST. Either way ERR_SYM grows by
1 and the last beat of the output packet carries the erased flag.

A slot ends after its block count of blocks, or early as in the table. A
block of a slot whose beta step has not finished waits, with
``s_sym_tready`` low after at most its first beat, until it has. The first
beat of a packet is taken into an input register before the framer decides
on it, so a packet whose tag is ahead can have its first beat accepted while
the slot it ends is still open. A packet for a slot whose descriptor has
not been taken by the loader waits too. ``s_sym_tready`` is low in reset and
whenever the antenna stream backs up into the symbols unit. A packet being
discarded moves at one beat per cycle.

Blocks of an erased slot are taken by the same rules and each leaves as
``8N`` all-zero beats with the erased flag on every beat.

Antenna stream
--------------

One beat carries eight antennas of group ``g`` at subcarrier ``k``. Lane
``a`` holds ``x[8g+a]`` with I at bits ``32a+15 .. 32a`` and Q at bits
``32a+31 .. 32a+16``, 16-bit two's complement. Beats come in order of ``k``,
then ``g``, so beat ``8k + g`` of a packet of ``8N`` beats, with TLAST on the
last. TUSER is ``{erased, slot tag[3:0], block index[3:0]}`` on every beat.
Packets leave in the order their blocks were accepted, one per accepted
block.

Registers
---------

APB4 with 32-bit data and byte addresses. Accesses complete with no wait state
from edge R of the reset on. PSTRB and PPROT are ignored. A read or
write of an address that is not listed returns PSLVERR with PRDATA 0 and
changes nothing. A write to a read-only register is ignored without error. A
read of a write-only register returns 0 without error.

=========== ============= ======= ==============================================
Offset      Name          Access  Contents
=========== ============= ======= ==============================================
0x000       ID            RO      0x50430100: [31:16] 0x5043, [15:8] major
                                  version 1, [7:0] minor version 0
0x010       DESC_SIZE     RW      [1:0] N code, [11:8] block count,
                                  [23:16] user mask
0x014       DESC_ALPHA    RW      [23:0] alpha
0x020       DESC_PUSH     WO      any write queues the staged descriptor
0x024       QUEUE         RO      [2:0] level (0 to 4), [7:4] next slot tag,
                                  [16] full
0x030       STATUS        RO      head of the status FIFO: [5:0] limiting
                                  antenna, [11:8] slot tag, [12] erased,
                                  [18:16] level (0 to 4), [31] valid, all 0
                                  when empty
0x034       STATUS_BETA   RO      head entry's beta: [15:0] mantissa ``bm``,
                                  [23:16] exponent ``be`` (two's complement),
                                  0 when empty or erased
0x038       STATUS_POP    WO      any write pops the head, ignored when empty
0x040       IRQ_STATUS    W1C     interrupt bits, below
0x044       IRQ_ENABLE    RW      same bits, reset value 0
0x050       ERR_DESC      RWC     refused pushes and refused limit writes
0x054       ERR_CHN       RWC     channel framing errors
0x058       ERR_SYM       RWC     symbol framing errors
0x05C       BLK_SKIP      RWC     blocks not sent
0x060       STATUS_OVF    RWC     status entries dropped on a full FIFO
0x064       CLAMP         RWC     pivot clamps
0x068       OUT_SAT       RWC     saturated output parts
0x06C       BLOCKS_DONE   RWC     blocks whose packet has fully left ``m_ant``
0x070       LIMIT_COMMIT  WO      any write commits the pending limit table
0x074       LIMIT_STATE   RO      [0] a commit is held for a running beta step
0x100+4a    LIMIT[a]      RW      [15:0] pending limit of antenna a, a = 0..63
0x200+4a    LIMIT_CUR[a]  RO      [15:0] committed limit of antenna a
=========== ============= ======= ==============================================

Bits that the table does not name read as 0. The registers that read back
return only their defined fields. The C header ``sw/bz_pc_regs.h`` carries
the same map.

Status FIFO
-----------

The status FIFO is 4 deep and holds one entry per slot taken by the loader,
in slot order: ``{limiting antenna, tag, erased, bm, be}``. The entry of a
loaded slot is pushed at the end of its beta step. An erased slot's entry has
erased 1, the slot's tag, and zero in the other fields. Entries are pushed in slot order, so
an erased slot's entry follows the entry of the slot before it, and is
pushed as soon as that one has been. A full FIFO never stalls the block: the entry is dropped and
STATUS_OVF grows by 1. STATUS and STATUS_BETA show the head entry, and a
write to STATUS_POP removes it.

Counters
--------

The counters are 16 bits, read as zero-extended words and saturate at
0xFFFF. Any write clears a counter.

============= =============================================================
Counter       Counts
============= =============================================================
ERR_DESC      refused pushes and refused limit writes
ERR_CHN       channel framing errors by the table above
ERR_SYM       symbol framing errors by the table above, and blocks of the
              wrong length
BLK_SKIP      blocks not sent, skipped by a block index or a tag ahead
STATUS_OVF    status entries dropped
CLAMP         pivot clamps of active users, one per subcarrier and user
OUT_SAT       output parts (I or Q) that saturated, up to 16 in one cycle
BLOCKS_DONE   output packets whose TLAST has transferred
============= =============================================================

CLAMP never counts for an erased slot. OUT_SAT never counts in an erased
block's zeros.

Interrupts
----------

================ ==== =====================================================
Name             Bit  Meaning
================ ==== =====================================================
STATUS           0    reads 1 while the status FIFO is not empty
DESC_ERR         1    an increment of ERR_DESC
CHN_ERR          2    an increment of ERR_CHN
SYM_ERR          3    an increment of ERR_SYM or BLK_SKIP
STATUS_OVF       4    an increment of STATUS_OVF
CLAMP            5    an increment of CLAMP
OUT_SAT          6    an increment of OUT_SAT
CNT_SAT          7    any counter stepping up to 0xFFFF
================ ==== =====================================================

Bits 1 to 7 are sticky, set by the event and cleared by writing 1 to them in
IRQ_STATUS. Bit 0 follows the FIFO. ``irq`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``, registered, so it follows a change one cycle
later.

Where requests meet
-------------------

====================================== ==========================================
Requests in one cycle                  Outcome
====================================== ==========================================
descriptor push and the loader taking  both take effect, the pushed slot gets the
the queue head                         next tag. A push on a full queue is
                                       refused even when the loader takes a
                                       descriptor in the same cycle.
status pop and a status push           both take effect, the level is unchanged.
                                       On a full FIFO the push is then kept.
status pop on an empty FIFO            ignored, no error
status push on a full FIFO             entry dropped, STATUS_OVF + 1
limit commit and the start of a beta   the step uses the old table, the commit
step                                   is held and copied at the step's end
LIMIT[a] write and a held commit's     the copy takes the table with the write
copy                                   
counter clear and a counter event      the event counts after the clear
IRQ_STATUS clear and the same bit's    the bit stays set
event
register read and an update            the read returns the value before the
                                       update
====================================== ==========================================

Reset
-----

``rst_n`` resets the precoder alone, whatever the other blocks are doing. It
is asynchronous and is synchronized at both edges by two flip-flops, so the
internal reset asserts at the second rising edge of ``clk`` at which ``rst_n``
is sampled low (call that edge A) and releases at the second rising edge at
which it is sampled high. The ports open one edge later, at the third rising
edge at which ``rst_n`` is sampled high (call that edge R). ``clk`` must run
while ``rst_n`` is low, and ``rst_n`` must be held low for at least two rising
edges of ``clk``.

The precoder enters reset just after edge A. Every port output changes only
just after a rising edge of ``clk``, so the estimator and the antenna side,
which keep running, never see a handshake change between their edges. A
transfer completed at A or earlier is taken and then discarded with
everything else in flight: queued descriptors, slots, blocks, the status
FIFO, all counters and registers, which take their reset values, and both
limit tables, which return to 0xFFFF. The next slot tag is 0.

============================== ==================================================
Port                           From just after A until R
============================== ==================================================
pready                         low
prdata, pslverr                not defined (pready is low)
irq                            low
s_chn_tready, s_sym_tready     low
m_ant_tvalid                   low, so a packet in flight is cut short
m_ant_tdata, tuser, tlast      not defined (TVALID is low)
inputs                         ignored
============================== ==================================================

From edge R on, ``pready`` is high. An APB access whose access phase starts
before R is extended and completes at the first edge after R at which it is
sampled with ``penable`` high. The streams accept under their own rules from
R on, so the earliest beat is transferred at the edge after R. A channel beat
offered in the first cycle after R waits for a descriptor, because the queue
is empty after reset.

Performance
-----------

With symbols at line rate, one block every ``(N + N/8) x 15.625`` cycles with
its N beats spread evenly over that period, a ready sink and a channel source
that is always valid:

* beta is ready within 1,500 cycles of the slot's last channel beat,
* a block's last antenna beat leaves within 150 cycles of its last symbol
  beat,
* back-to-back slots of six or more blocks at one N see no symbol
  backpressure.

When N grows between slots, the next slot's channel can only load once the
slot before the current one has freed its pair, and its preparation takes
about ``64 N_next`` cycles for the channel plus up to 1,500 for beta. The
current slot must last at least ``64 N_next + 1,500`` cycles to hide this
(for example four blocks at N = 256 before N = 256, or 15 blocks at N = 64
before N = 256, which a slot cannot have). Otherwise the first block of the
next slot waits, with ``s_sym_tready`` low, for at most
``64 N_next + 1,500`` cycles minus the current slot's duration. Nothing is
lost.
