Channel estimator interface specification
=========================================

The channel estimator turns the two pilot blocks of a slot, received on all 64
antennas, into the channel estimates of the eight users and sends them to the
detector in its channel-estimate format. Firmware queues one descriptor per
slot over APB, the pilot blocks arrive on the pilot stream, and for every slot
the block returns one channel packet and one status entry with the slot's
noise estimate. This document gives what is seen at the ports. The arithmetic
that produces the estimates, the noise estimate and the threshold is in the
channel estimator design specification (sections Noise estimate, Threshold
and Estimates).

Ports
-----

The block, ``bz_ce_top``, runs on one clock, ``clk`` (480 MHz), and one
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
s_pil_tvalid        in    1         pilot stream
s_pil_tready        out   1
s_pil_tdata         in    256
s_pil_tuser         in    8         {slot tag, block index}
s_pil_tlast         in    1         last beat of a pilot block
m_chn_tvalid        out   1         channel-estimate stream
m_chn_tready        in    1
m_chn_tdata         out   256
m_chn_tuser         out   4         slot tag
m_chn_tlast         out   1         last beat of a slot
=================== ===== ========= ============================================

Both streams follow AXI4-Stream. A beat moves at a rising edge where TVALID
and TREADY are both high. The block holds every ``m_chn_*`` output stable
while ``m_chn_tvalid`` is high and ``m_chn_tready`` is low, and it never drops
``m_chn_tvalid`` without a transfer. The pilot source must follow the same
rules on ``s_pil_*``.

Slots and descriptors
---------------------

A slot carries two pilot blocks, A (block index 0) and B (block index 1),
taken after the upstream FFT with the cyclic prefix removed. Every user sends
the same Zadoff-Chu sequence of odd root q. Users 0 to 3 send it with the same
sign in A and B, users 4 to 7 with opposite signs, and user ``u`` is shifted
cyclically by ``(u mod 4) N/4``, so each user's impulse response lands in a
window of its own. The descriptor tells the block how to cut these windows:

============ ===================================== ===========================
Field        Values                                Register
============ ===================================== ===========================
N            0: 64, 1: 128, 2: 256                 DESC_SIZE[1:0]
user mask    any, bit u for user u                 DESC_SIZE[23:16]
q            odd, below 2N                         DESC_ROOT[8:0]
L            kept taps per user, 1 to 3N/16        DESC_WIN[5:0]
m            noise taps Q = 2^m per window, 0 to 5 DESC_WIN[10:8]
T            threshold factor, UQ4.4, any value    DESC_WIN[23:16]
============ ===================================== ===========================

In addition ``L + 2^m`` must not exceed N/4. For example, at N = 64 the
largest L is 12, and L = 12 leaves room for m up to 2.

Firmware writes DESC_SIZE, DESC_ROOT and DESC_WIN and then any value to
DESC_PUSH. The staging registers reset to 0 and keep their value after a push,
so only the fields that change need writing. A push is refused when the queue
already holds four descriptors or a field is out of range (N code 3, L = 0,
L above 3N/16, ``L + 2^m`` above N/4, m above 5, q even, q of 2N or more). A
refused push returns PSLVERR, is not queued, adds one to ERR_DESC and sets
the DESC_ERR interrupt bit. The user mask and T take any value. A user whose
mask bit is 0 gets all-zero estimates.

Each accepted push is given the next 4-bit slot tag, 0 for the first push
after reset, counting modulo 16. A descriptor leaves the queue when the
ingress takes it, which is at the first beat of its slot's first pilot packet,
or when the ingress erases the slot as skipped. QUEUE shows the number of
queued descriptors not yet taken and the tag that the next accepted push will
get.

Pilot stream
------------

One beat carries eight antennas of group ``g`` at subcarrier ``k``. Lane ``a``
(0 to 7) holds antenna ``8g + a`` with I at bits ``32a+15 .. 32a`` and Q at
bits ``32a+31 .. 32a+16``, both 16-bit two's complement. Beats come in order
of ``k`` (0 to N-1) and within that of ``g``, so beat ``b = 8k + g`` and a
pilot block is ``8N`` beats with TLAST on the last. TUSER is ``{slot tag[3:0],
block index[3:0]}``. It is read on the first beat of a packet and ignored on
the others.

The ingress expects the blocks in queue order. Its expected position is
``(T, b)``, where T is the tag of the slot being framed (the queue head until
the ingress takes it) and b is 0 or 1. The
first beat of every packet carries ``(T', b')``, and tags are compared modulo
16: T' is ahead of T when ``(T' - T) mod 16`` is 1 to 7 and behind when it is
8 to 15. Each line of the table adds to ERR_PIL as stated.

=============================================== ====================================================
First beat                                      Action
=============================================== ====================================================
``(T, b)``, exactly 8N beats                    block accepted
``(T, b)``, TLAST before beat 8N, or no TLAST   slot T erased, the rest of the packet discarded
on beat 8N                                      through TLAST, ERR_PIL + 1. After a bad A the
                                                expected position moves to ``(T, 1)``, and that
                                                B packet is taken and dropped with no further
                                                error. After a bad B the slot ends.
``T' = T``, ``b' = 1`` while A is expected      slot T erased, packet discarded through TLAST,
                                                ERR_PIL + 1, slot ends
``T' = T``, ``b' = 0`` while B is expected      packet discarded through TLAST, ERR_PIL + 1,
                                                expected position unchanged
``T'`` ahead                                    slots T up to T' - 1 erased, ERR_PIL + 1 once for
                                                the skip, then the packet is handled as the first
                                                packet of slot T'
``T'`` behind                                   packet discarded through TLAST, ERR_PIL + 1,
                                                expected position unchanged
``b'`` of 2 or more                             packet discarded through TLAST, ERR_PIL + 1,
                                                expected position unchanged
=============================================== ====================================================

When TLAST is missing on beat 8N, the beats are discarded up to and including
the next TLAST. A packet that is ahead counts once for the skip and again for
what it is in its own slot, so an ahead packet with ``b' = 1`` adds 2 to
ERR_PIL and an ahead A of the wrong length also adds 2. A slot whose A and B
both arrive intact is complete and is estimated. Every other slot that the
ingress has taken is erased.

For example, with slots 3 and 4 queued and A of slot 3 expected, a packet
with TUSER 0x41 erases slot 3 (ERR_PIL + 1), then finds B of slot 4 without
its A, erases slot 4 as well (ERR_PIL + 1) and is discarded. The next
expected position is A of slot 5.

The ingress has an input buffer of four beats. ``s_pil_tready`` is high from
edge R of the reset on, whenever that buffer has room. Beats leave the
buffer for the framer when all of the following hold:

* a descriptor is queued for the slot of the packet (the expected slot, or T'
  for a packet that is ahead),
* the pilot RAMs are free, that is, no earlier slot still waits for or is in
  its IDFT,
* the ingress holds no slot that the IDFT has not yet taken.

TREADY therefore falls at most four beats after the ingress has to wait. A
packet for a slot whose descriptor is not yet queued waits in the buffer, and
then with TREADY low, until the push. When its tag is ahead by more than the
queue holds, the queued slots in front of it are erased first, which frees the
queue, and the packet then waits for the descriptor of its own tag. A packet that is being discarded
leaves the buffer at one beat per cycle whatever the pilot RAMs hold. The
framer looks at the first beat of a packet for one cycle before it takes it,
and the buffer hides that cycle, so pilots at line rate see TREADY high
throughout.

Channel-estimate stream
-----------------------

The output is exactly the detector's channel-estimate stream, and
``m_chn_*`` connects to the detector's ``s_chn_*`` directly. One beat carries
eight antennas of group ``g`` for user ``u`` at subcarrier ``k``. Lane ``a``
holds ``h[8g+a][u]`` with I at bits ``32a+11 .. 32a`` and Q at bits ``32a+27
.. 32a+16``, both 12-bit two's complement (Q11.0). Every other bit of TDATA is
0. Beats come in order of ``k``, then ``g``, then ``u``, so beat ``64k + 8g +
u`` of a packet of ``64N`` beats, with TLAST on the last. TUSER is the slot
tag on every beat of the packet.

Packets leave in slot order, one per slot taken by the ingress. A slot that
the ingress erases as skipped counts as taken. An erased slot gives a one-beat packet instead: TDATA 0, TUSER the tag and TLAST high.
The detector sees this as a packet of the wrong length, erases every block of
that slot and counts it in its ERR_CHAN, which is the intended outcome. A masked user's beats are 0.

Registers
---------

APB4 with 32-bit data and byte addresses. Accesses complete with no wait state
from edge R of the reset on. PSTRB and PPROT are ignored. A read or write of
an address that is not listed returns PSLVERR with PRDATA 0 and changes
nothing. A write to a read-only register is ignored without error. A
read of a write-only register returns 0 without error.

=========== ============= ======= ==============================================
Offset      Name          Access  Contents
=========== ============= ======= ==============================================
0x000       ID            RO      0x43450100: [31:16] 0x4345, [15:8] major
                                  version 1, [7:0] minor version 0
0x010       DESC_SIZE     RW      [1:0] N code, [23:16] user mask
0x014       DESC_ROOT     RW      [8:0] q
0x018       DESC_WIN      RW      [5:0] L, [10:8] m, [23:16] T
0x020       DESC_PUSH     WO      any write queues the staged descriptor
0x024       QUEUE         RO      [2:0] level (0 to 4), [7:4] next slot tag,
                                  [16] full
0x030       STATUS        RO      head of the status FIFO: [15:0] noise_var,
                                  [19:16] slot tag, [20] erased, [26:24] level
                                  (0 to 4), [31] valid, all 0 when empty
0x034       STATUS_POP    WO      any write pops the head, ignored when empty
0x040       IRQ_STATUS    W1C     interrupt bits, below
0x044       IRQ_ENABLE    RW      same bits, reset value 0
0x050       ERR_DESC      RWC     refused pushes
0x054       ERR_PIL       RWC     pilot framing errors
0x058       SLOTS_DONE    RWC     slots whose channel packet has fully left
                                  ``m_chn``, erase packets included
0x060+4u    EST_SAT       RWC     saturated estimates of user u (u = 0 to 7)
=========== ============= ======= ==============================================

Bits that the table does not name read as 0. The registers that read back
(DESC_SIZE, DESC_ROOT, DESC_WIN, IRQ_ENABLE) return only their defined
fields. The C header ``sw/bz_ce_regs.h`` carries the same map.

Status FIFO
-----------

The status FIFO is 4 deep and holds one entry per slot taken by the ingress,
skipped slots included, in slot order: ``{noise_var, tag, erased}``. For a complete slot the entry is
pushed when its noise estimate is ready, and noise_var is in the detector's
``noise_var`` format (UQ14.2 LSB squared, 1 to 65535). For an erased slot the
entry carries noise_var 0 and erased 1. STATUS shows the head entry with the
number of entries held, and a write to STATUS_POP removes it. Firmware
normally reads STATUS, hands noise_var to the detector's descriptor of the
same slot and pops the entry.

The block never drops an entry. The IDFT of a slot, erased or not, starts only
while the FIFO has room, so a full FIFO stops the pipeline behind it. The
pilot stream then backs up (TREADY low) once the pilot RAMs are held, and the
channel stream stops after the slots already past the IDFT.

Counters
--------

The counters are 16 bits, read as zero-extended words and saturate at
0xFFFF. Any write clears a counter.

============= =============================================================
Counter       Counts
============= =============================================================
ERR_DESC      refused pushes
ERR_PIL       pilot framing errors, 0 to 2 per packet by the table above
SLOTS_DONE    channel packets (and erase packets) whose TLAST has transferred
EST_SAT[u]    estimates of user u where the I or the Q part saturated,
              counted once per complex estimate, up to 8 in one cycle
============= =============================================================

Masked users and erased slots never count in EST_SAT.

Interrupts
----------

================ ==== =====================================================
Name             Bit  Meaning
================ ==== =====================================================
STATUS           0    reads 1 while the status FIFO is not empty
DESC_ERR         1    a refused push
PIL_ERR          2    an increment of ERR_PIL
EST_SAT          3    an increment of any EST_SAT
SLOT_DONE        4    an increment of SLOTS_DONE
CNT_SAT          5    any counter stepping up to 0xFFFF
================ ==== =====================================================

Bits 1 to 5 are sticky. They are set by the event and cleared by writing 1 to
them in IRQ_STATUS. Bit 0 follows the FIFO and is not sticky. Writing 1 to it
has no effect, and it falls when the last entry is popped.
``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered, so it follows a
change of either register one cycle later.

Where requests meet
-------------------

APB carries one access at a time, so two software requests never meet. The
outcomes where a software request meets a hardware event in the same cycle
are:

====================================== ==========================================
Requests in one cycle                  Outcome
====================================== ==========================================
descriptor push and the ingress        both take effect, the level is unchanged
taking the queue head                  and the pushed slot gets the next tag. A
                                       push on a full queue is refused even when
                                       the ingress takes a descriptor in the same
                                       cycle.
status pop and a status push           both take effect, the level is unchanged
status pop on an empty FIFO            ignored, no error
status push on a full FIFO             never happens, because the IDFT waits for
                                       room (see Status FIFO)
pilot packet for a slot not yet        the packet waits in the input buffer,
queued                                 then with TREADY low, until the push,
                                       and is then taken as usual
counter clear and a counter event      the event counts after the clear, so the
                                       counter reads the event's amount
IRQ_STATUS clear and the same bit's    the bit stays set
event
register read and an update            the read returns the value before the
                                       update
====================================== ==========================================

Reset
-----

``rst_n`` resets the estimator alone, whatever the detector is doing. It is
asynchronous and is synchronized at both edges by two flip-flops, so the
internal reset asserts at the second rising edge of ``clk`` at which ``rst_n``
is sampled low (call that edge A) and releases at the second rising edge at
which it is sampled high. The ports open one edge later, at the third rising
edge at which ``rst_n`` is sampled high (call that edge R). ``clk`` must run
while ``rst_n`` is low, and ``rst_n`` must be held low for at least two rising
edges of ``clk``.

The estimator enters reset just after edge A. Every port output changes only
just after a rising edge of ``clk``, so a neighbour that keeps running, such
as the detector on ``m_chn``, never sees a handshake change between its edges.
A transfer completed at A or earlier is taken and then discarded with
everything else in flight: queued descriptors, pilot blocks, taps, estimates,
the status FIFO, all counters and registers, which take their reset values.
The next slot tag is 0.

============================== ==================================================
Port                           From just after A until R
============================== ==================================================
pready                         low
prdata, pslverr                not defined (pready is low)
irq                            low
s_pil_tready                   low
m_chn_tvalid                   low, so a packet in flight is cut short
m_chn_tdata, tuser, tlast      not defined (TVALID is low)
inputs                         ignored
============================== ==================================================

From edge R on, ``pready`` is high. An APB access whose access phase starts
before R is extended and completes at the first edge after R at which it is
sampled with ``penable`` high. For example, a setup phase in the first cycle
after ``rst_n`` rises puts the access phase in the cycle ending at the edge
before R. ``pready`` is low at that edge and at R, so the access completes at
the edge after R. The streams accept under their own rules from R on, so the
earliest pilot beat moves at the edge after R, into the input buffer.

Note that a reset in the middle of a channel packet leaves the detector with a
packet that has no TLAST, and that the tags start again from 0. Firmware
should therefore reset the detector together with the estimator.

Performance
-----------

With an idle estimator and an always-ready sink, a slot's noise estimate is in
the status FIFO within 5,000 cycles of its last pilot beat, and its last
channel beat leaves within 40,000 cycles at N = 256, 20,500 at N = 128 and
10,500 at N = 64. A pilot stream at line rate, with one slot of two pilot
blocks every 8 data blocks, sees no backpressure.
