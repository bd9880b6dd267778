Bronzite-IBDFE microarchitecture
================================

The central build is eight units around a pass pipeline. Antenna data and
channel estimates enter at the front, the solver, the transforms and the
demapper form a loop that every pass goes round once, and LLRs leave through a
FIFO. The distributed build swaps the front end for the combiner and keeps
everything from the G and z buffers onwards.

::

   s_ant --> [bz_mf] --z--> [bz_seq: z x4, xbar x2, sbar x3, contexts x4]
                ^ H^H             | z, xbar, L        ^ xbar     ^ sbar, rho
   s_chn --> [bz_chan] --G--> [bz_solver] --e--> [bz_xform IDFT] --> [bz_demap] --> m_llr
                                                 [bz_xform DFT ] <-- soft symbols
   APB <--> [bz_ctrl: registers, descriptor queue, counters, irq]

Every unit is clocked by ``clk`` and reset by the internal reset ``rst_n``
(active low), which ``bz_rst_sync`` asserts and releases just after a rising
edge of ``clk``. A unit that drives ``pready`` or a stream handshake at the
block's ports opens it from a flip-flop of its own (``ctrl_live_q``,
``mf_live_q``, ``chan_live_q``, ``lane_live_q``), which the internal reset
clears and the first edge after the release sets. No unit has a path from its
``rst_n`` to an output, and an APB access or a beat is never taken while the
logic behind it is in reset.

Signals are named after the unit that drives them: ``ctrl_``, ``chan_``,
``mf_``, ``seq_``, ``sol_``, ``xf_``, ``dm_``, ``comb_``. Widths and field positions are the localparams of
``rtl/include/bz_defs.vh``. A pulse is high for one cycle per event.

Common modules
--------------

=================== ===============================================================
Module              Use
=================== ===============================================================
bz_rst_sync         two-flop synchronizer of both edges of ``rst_n``
bz_ram_sp           one-port RAM, one access per cycle, read data one cycle later
bz_ram_dp           one write port and one read port (register file macros)
bz_fifo             flop FIFO with valid/ready on both sides
bz_recip            pipelined F18 reciprocal of the design specification
bz_mul              signed product in a stage of its own, behind operand registers
                    of its own
bz_cmul             the four partial products of a complex product, one bz_mul each
=================== ===============================================================

``bz_recip`` has ports ``clk``, ``rst_n``, ``rcp_in_valid``, ``rcp_in_m[16:0]``,
``rcp_in_e[7:0]``, ``rcp_out_valid``, ``rcp_out_m[16:0]``, ``rcp_out_e[7:0]``,
takes one operand per cycle and has a fixed latency ``BZ_RECIP_LAT`` (in
``bz_recip``'s own header ``rtl/common/bz_recip.vh``). The solver and the
sequencer both use it. Its parameter ``COPIES`` (1 by default) widens
``rcp_out_m`` to that many copies of the mantissa, each from a register of its
own, for a result that feeds many multipliers. The LDL column gives each of its
scaling products a copy.

``bz_mul`` takes its operands into registers of its own and registers their
product in the next cycle, two cycles from input to output. An operand that
several products share is therefore held once per product. The keep on these registers stops synthesis from joining them back
into one register of wide fan-out.

``bz_cmul`` takes two complex operands ``{Im, Re}`` and returns the products
``Re Re``, ``Im Im``, ``Re Im`` and ``Im Re`` of four ``bz_mul``, with the same
two cycles of latency. The solver's front end, trailing updates and back
substitution use it for every complex product, and each adds the four terms
with the signs it needs, because the updates form ``a conj(b)`` as well as
``a b`` on the same multiplier.

Descriptor queue and cursors
----------------------------

``bz_ctrl`` holds four descriptor entries in a ring with a tail and three
cursors: loader, ingress and retire (retire <= ingress <= loader <= tail). The
loader cursor's entry goes to the channel unit, the ingress cursor's entry to
the matched filter. When the loader finishes an entry it reports whether the
slot was erased and which H^H plane and G buffer it took, and the control unit
stores these in the entry for the ingress.

The APB response leaves from flops. The read data, the address check and the
push refusal are taken at the end of the setup phase, and the flops are
cleared in every other cycle, so ``prdata`` and ``pslverr`` are zero outside
the access. A push is refused when the queue is full in the setup cycle and
no slot retires in that cycle, because only a push adds an entry and only a
retire frees one. For example, with four slots queued and ``seq_rt_done``
high in the setup cycle, the push is accepted.

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
ctrl_ld_valid                 1      the loader cursor points at a queued entry
ctrl_ld_desc                  62     its descriptor, with its slot tag
chan_ld_done                  1      pulse: the loader is done with the entry
chan_ld_erased                1      with chan_ld_done: the slot is erased
chan_ld_plane                 1      with chan_ld_done: H^H plane used
chan_ld_gbuf                  2      with chan_ld_done: G buffer used
ctrl_in_valid                 1      the ingress entry exists and is loaded
ctrl_in_desc                  62     its descriptor
ctrl_in_erased                1
ctrl_in_plane                 1
ctrl_in_gbuf                  2
mf_in_done                    1      pulse: the slot's last block has left the
                                     matched filter (the ingress cursor advances)
seq_rt_done                   1      pulse: the oldest slot retires
ctrl_tail_tag                 4      tag of the next slot to be pushed
                                     (distributed build)
ctrl_queue_nblk               4x4    block count of each entry, entry i at
                                     [4i+3:4i] (distributed build)
============================= ====== ==============================================

Status and events into ``bz_ctrl``:

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
seq_st_valid                  1      pulse: a non-erased block finished
seq_st_tag, seq_st_blk        4, 4   its tags
seq_st_gamma                  8x18   Gm per user, user u at [18u+17:18u]
seq_st_rho                    8x16   rho per user
chan_ev_chan_err              1      pulse: ERR_CHAN + 1
mf_ev_ant_err                 1      pulse: ERR_ANT + 1
sol_ev_pivot                  8      pulse per user: PIVOT + 1
dm_ev_sat                     8x4    per user, 0 to 8 saturated LLRs this cycle
comb_ev_late, comb_ev_frame   4, 4   per radio unit (distributed build)
ctrl_late_timeout             16     LATE_TIMEOUT register
============================= ====== ==============================================

Channel unit and matched filter
-------------------------------

``bz_chan`` holds two H^H planes of eight one-port banks (2,048 x 192) and
three G buffers (256 words of ``BZ_G_W`` bits) with separate exponent arrays.
The release pulses below free a plane or a G buffer for the loader.

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
mf_h_rd_en, mf_h_rd_plane     1, 1   H^H read of all eight banks
mf_h_rd_addr                  11     word k*8+g
chan_h_rd_data                1536   three cycles after the read, bank u at
                                     [192u+191:192u], antenna a at [24a+23:24a]
                                     as {Q12, I12}
mf_gexp_rd_en                 1      exponent read
mf_gexp_rd_buf                2      exponent buffer
mf_gexp_rd_addr               8      exponent address
chan_gexp_rd_data             4      next cycle
mf_plane_release              1      pulse: last block of a slot left the MF
mf_plane_release_idx          1
seq_g_rd_en                   1      G read for the solver
seq_g_rd_buf, seq_g_rd_addr   2, 8
chan_g_rd_data                1156   next cycle, straight into the solver
seq_gbuf_release              1      pulse: last pass of a slot left the solver
seq_gbuf_release_idx          2
============================= ====== ==============================================

The H^H read is registered where it enters ``bz_chan`` and again where the
words leave it, because the 80 bank macros span the whole unit and neither the
request nor the plane select of the words fits in one cycle with the wire
between the units. Each beat in ``bz_mf`` waits two cycles after its read, so
it meets its words in the same stage as with a one-cycle read, and its
exponent read leaves after that wait.

A channel beat is registered where it enters ``bz_chan``. The loader takes it
from that register in the next cycle, or from the two FIFO entries behind it
while the loader waits, and ``s_chn_tready`` is low while the FIFO is full.

The G word holds ``gd[u]`` at ``[18u+17:18u]``, off-diagonal ``o`` at
``144 + 36o + 35 .. 144 + 36o`` as ``{Im, Re}``, and ``s`` at the top four bits.
The normalize-and-write path (``bz_chan_norm``) takes 36 exact entries of one
subcarrier and the user mask, and is shared by the distributed build.

``bz_mf`` claims a z buffer from the sequencer for each block that is not
erased, writes ``zm`` per subcarrier and hands the block's context over when
the last subcarrier is written. The sequencer holds an offered buffer until it
is taken, so ``bz_mf`` decides the claim on a registered copy of the offer and
raises ``mf_zb_take`` one cycle later. It also registers ``seq_blk_ready``,
which can only fall at a handover.

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
seq_zb_free, seq_zb_idx       1, 2   a z buffer is free, and which
mf_zb_take                    1      pulse: the MF takes seq_zb_idx
mf_z_wr_en, mf_z_wr_buf       1, 2   z write
mf_z_wr_addr                  8      natural k
mf_z_wr_data                  288    user u at [36u+35:36u] as {Im18, Re18}
seq_blk_ready                 1      the sequencer can take a block context
mf_blk_valid                  1      pulse: a block is complete (or erased)
mf_blk_ctx                    71     block context (BZ_C_* fields)
mf_blk_zbuf                   2      its z buffer (don't care when erased)
============================= ====== ==============================================

Radio-unit combiner
-------------------

In the distributed build ``bz_comb`` takes the place of the channel unit's
front end and of the matched filter. Each radio unit has a lane
(``bz_comb_lane``) with a 32-beat skew FIFO and a head register behind it. The
lane compares the header at its head with two cursors, the loader's slot for G
frames and the ingress slot and block for z frames, and reports whether it
shows the awaited frame (hit), a later one (past), or one to discard by
itself. A z header is checked against the block count of the queued slot that
its tag names, which the lane picks from the queue's four entries by the low
tag bits. A tag is taken as queued when it is one to four slots behind the
queue's tail, and older tags are already stale. The combiner registers the
tail and the block counts, so a push reaches the lanes one cycle later, which
is still before the loader can open the slot. A frame is awaited from the
first cycle in which a lane shows it or a later one, or in which exactly one
unit is not marked absent. The alignment then waits, popping all four lanes
in lockstep once they all show the frame, or erasing it when the timer
reaches LATE_TIMEOUT or when every lane shows it, a later frame or is absent.
A unit's absent mark is set when a frame is erased while its lane shows no
header, and a header at the lane's head clears it. While all four marks are
set, a header at any lane clears all of them at once. The timer starts under
the rules of the interface specification. Its hold during a discard looks at
each lane's discard flag, and a 13-bit age counter ends the hold after
``18N + 1`` cycles. The lateness and payload-gap counters are compared on
their next values, so the expiry decision starts from flops.

The datapath (``bz_comb_dp``) takes one lockstep beat per cycle through seven
stages:

===== ============================================================================
Stage Work
===== ============================================================================
1     the beat of the four units and each unit's previous beat
2     the up to four fields that end in this beat, cut from the two beats, and
      at the first beat of a subcarrier ``E(k)`` and the four shifts
      ``E(k) - e_r(k)``
3     each value doubled and shifted right, z reads its subcarrier's G exponent
4     round half up
5     sum of the four units, 20 bits
6     G: sum times ``2^E(k)``, saturated to 33 bits. z: shifted by
      ``s + 1 - E(k)``, saturated when shifted left
7     every value is stored at its place in the subcarrier, z rounded and
      saturated to 18 bits
===== ============================================================================

A field spans at most two beats, so the G diagonals (17 bits), the G
off-diagonal parts and the z parts (18 bits) are cut from the current and
previous beat by a multiplexer on the beat index. A subcarrier's 64 G values
leave stage 7 together with its index, and ``bz_chan_norm`` takes them at 33
bits (``NORM_ACC_W``). Its 16 z values are written as one z buffer word. The
saturation loses nothing, because at ``s = 15`` any entry of 2^32 or more
already gives a saturated mantissa. G sums leave seven cycles after the
subcarrier's last beat, and the loader reports the slot once the last
subcarrier has been written.

A z frame of a block that is not erased claims a z buffer as it starts, and
``comb_zb_take`` follows from a flop one cycle later. The sequencer holds its
offer until the take arrives, so the take names the buffer that was offered
at the claim. The handover of a block context uses ``seq_blk_ready`` of the
cycle before. This is safe because only a handover clears the sequencer's
ready, and the handover register stays empty for a cycle after each one. No
output of the combiner then depends on an input in the same cycle.

Pass pipeline
-------------

Every sample of a pass carries the pass tag ``pt`` (BZ_PT_*: handle, N code,
final, pass 1, erase). The handle names one of four block contexts in the
sequencer.

Solver input, one subcarrier at most every 4 cycles. ``seq_g_rd_en`` is
asserted one cycle before ``seq_sol_valid`` so that ``chan_g_rd_data`` is
valid with it.

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
seq_sol_valid                 1      one subcarrier
seq_sol_z                     288    zm
seq_sol_xb                    288    xbar, Q3.14, ignored in pass 1
seq_sol_lu                    8x24   Lu per user
seq_sol_mask                  8      user mask
seq_sol_pt                    7      pass tag
seq_sol_first, seq_sol_last   1, 1   first and last subcarrier of the pass
============================= ====== ==============================================

Solver output to the transform engine, in the same order, after a fixed
latency of at most 160 cycles:

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
sol_e_valid                   1      corrections of one subcarrier
sol_e_data                    288    e per user, Q3.14 {Im, Re}
sol_e_pt                      7
sol_e_first, sol_e_last       1, 1
sol_t_valid                   1      pulse with the pass's last e
sol_t_pt                      7
sol_t_sum                     8x26   T per user
============================= ====== ==============================================

The IDFT input buffer holds ``BZ_IDFT_FIFO_DEPTH`` (64) subcarriers.
``xf_idft_pop`` pulses for each subcarrier that leaves it. The sequencer never
has more than 64 subcarriers issued and not popped, so the solver never stalls.

IDFT output to the demapper, two samples per cycle. Cycle ``4n + c`` of a
frame carries time ``n`` of users ``2c`` (lane 0) and ``2c + 1`` (lane 1). The
IDFT advances only while ``dm_i_ready`` is high.

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
xf_i_valid                    1
dm_i_ready                    1
xf_i_data                     2x36   lane l at [36l+35:36l]
xf_i_n, xf_i_c                8, 2   time index and user pair
xf_i_pt                       7
xf_i_first, xf_i_last         1, 1   first and last cycle of the frame
============================= ====== ==============================================

Demapper output to the DFT, same layout, non-final passes only. The DFT never
refuses a sample. Every sample reaches the DFT a fixed number of demapper
pipeline cycles after the IDFT handed it over, and a first sample that waits
for its scalars (see Demapper and sequencer) counts from the end of its wait.
The IDFT stops whenever that pipeline stops, so two samples reach the DFT at
least as many cycles apart as the IDFT's enabled cycles between them.

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
dm_d_valid                    1
dm_d_data                     2x36   dft_in of users 2c and 2c+1
dm_d_n, dm_d_c                8, 2
dm_d_pt                       7
dm_d_first, dm_d_last         1, 1
============================= ====== ==============================================

DFT output into the block's xbar buffer, one subcarrier per write, at most one
write every 4 cycles, in bit-reversed order of ``k``:

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
xf_xb_wr_en                   1
xf_xb_hdl                     2
xf_xb_addr                    8      natural k
xf_xb_wr_data                 288    xbar per user, Q3.14
xf_xb_last                    1      last subcarrier of the frame
============================= ====== ==============================================

A frame's outputs drain at full rate after its last input whether or not
another frame follows. The next frame of the same N may start at any time.
The IDFT output and the DFT write-back take the frame length from each
sample's pass tag.

Each butterfly stage and each scale and twiddle stage keeps its own N code,
and takes the code of the stage before it in any cycle in which it holds no
sample. A change of N therefore follows the last frame of the old N down the
pipe, one stage at a time, and no stage ever holds two frames of different N.
The first DFT stage takes the code of a frame's first sample as the sample
enters the DFT input register. At the IDFT input the new code is set as soon
as the previous frame is in, and the first sample of the new frame enters 16
cycles later, once the code has reached the stages that the new N bypasses.

A frame of a larger N never catches up with the frame ahead of it, but a
frame of a smaller N does, because its stages are shorter. It may enter the
IDFT only once the previous frame is far enough ahead. The DFT cannot hold
back its input, so the IDFT input also spaces a non-final frame from the last
non-final frame before it, by the DFT's own spacing plus the difference of
the two IDFT latencies. This is skipped when no non-final frame is in flight.
Spacings are counted in enabled cycles from the last input of the earlier
frame to the first input of the later one:

============== ============ ==========================
Change of N    IDFT         DFT, seen at the IDFT input
============== ============ ==========================
256 to 64      909          1,556
256 to 128     774          1,031
128 to 64      395          529
to a larger N  17           none
============== ============ ==========================

For example, a final pass at N = 256 followed by pass 1 at N = 64 enters 909
cycles after the last input of the final pass. Waiting for both directions to
drain instead took about one round trip. The figures follow from the stage
latencies. With any of them one cycle shorter, the back-to-back runs of
``make test-xform`` fail a stage assertion. The spacing relies on every
non-final pass sending exactly one frame into the DFT. An erased block's
single pass is its final pass.

Demapper and sequencer
----------------------

The sequencer keeps the per-user scalars of each context and exports them on
flat buses indexed by handle ``h`` and user ``u``:

============================= ========= ==========================================
Signal                        Width     Meaning
============================= ========= ==========================================
seq_ctx_rdy                   4         scalars of handle h valid for its pass
seq_ctx_ig                    4x8x25    IG, F18 {e[7:0], m[16:0]}, index 8h+u
seq_ctx_b                     4x8x25    B, F18
seq_ctx_mod                   4x16      modulation codes
seq_ctx_mask                  4x8       user mask
seq_ctx_tag, seq_ctx_blk      4x4, 4x4  slot tag and block index
============================= ========= ==========================================

The demapper drives ``dm_i_ready`` from registers, so it takes the first
sample of a frame before it can see whether the scalars of the frame's handle
are ready. If ``seq_ctx_rdy`` of the handle is low in the cycle the first
sample is taken, ``dm_i_ready`` is low from the next cycle on and rises in the
cycle after ``seq_ctx_rdy`` is high, while the sample waits in the demapper's
first stage. For example, a first sample taken in cycle 10 whose scalars
become ready in cycle 14 leaves the first stage after cycle 15, and the second
sample can be taken in cycle 15. The frame thus reaches the DFT in the same
cycles as if the first sample had been taken in cycle 14.

sbar buffers have two banks of four-sample words. Bank ``b`` word ``n`` holds
users ``b, b+2, b+4, b+6`` at time ``n``. The demapper reads bank 0 in the
cycle after it takes the sample with ``c = 0`` (for a first sample that waits,
the cycle after ``seq_ctx_rdy`` of its handle is high) and bank 1 in the cycle
after that. It writes a bank back only in a cycle in which that bank is not
read. A read and a write in the same cycle therefore always go to different
banks, whatever their handles. The sequencer relies on this when two blocks
share a physical bank (below).

============================= ====== ==============================================
Signal                        Width  Meaning
============================= ====== ==============================================
dm_sb_rd_en, dm_sb_rd_hdl     1, 2   read of the handle's sbar buffer
dm_sb_rd_bank, dm_sb_rd_addr  1, 8
seq_sb_rd_data                144    next cycle, four samples, user b+2i at
                                     [36i+35:36i]
dm_sb_wr_en, dm_sb_wr_hdl     1, 2   write-back of soft symbols
dm_sb_wr_bank, dm_sb_wr_addr  1, 8
dm_sb_wr_data                 144
dm_rho_valid, dm_rho_hdl      1, 2   pulse at the end of a non-final pass
dm_rho                        8x16   rho per user
dm_pass_done, dm_pass_hdl     1, 2   pulse: the pass has left the demapper and,
                                     if final, all its LLRs are in the FIFO
dm_pass_final                 1
============================= ====== ==============================================

Sequencer
---------

The sequencer gives each new block a context from a ring of four and issues
passes. Pass 1 of a block needs a free iteration slot (an xbar buffer part)
and a free sbar buffer part at the block's N. A later pass issues when the
block's scalars are computed and the DFT has written at least one subcarrier
more than the solver has read for that block, and it stays behind the DFT's
write count. A final pass issues only after every older block's final pass.
The solver-side state (z buffer, iteration slot) is freed when the final pass
leaves the solver. The context and sbar buffer part are freed at
``dm_pass_done`` of the final pass, and a slot retires when its last block is
freed.

The two xbar and three sbar buffers are 256 words deep. At N = 256 each holds
one block. At a smaller N we split a physical buffer into 256/N parts by its
upper address bits, so a part is addressed as ``{part, k}`` at N = 64 and
``{part[0], k}`` at N = 128. A physical buffer remembers the N it was split at
while any part of it is taken, and a block of another N cannot take a part of
it until all its parts are free. A new block takes a part of a buffer already
split at its N before it takes a whole buffer, which keeps whole buffers free
for a change of N. The ring of four contexts bounds the blocks in flight,
typically three iterating and one whose final pass is in the transforms and
the demapper.

============ ============== ============= ==================================
N            Iteration      sbar buffer   Blocks that can iterate at once
             slots          parts
============ ============== ============= ==================================
64           8              12            four (bounded by the contexts)
128          4              6             four (bounded by the contexts)
256          2              3             two
============ ============== ============= ==================================

Two blocks can own parts of one physical buffer while their frames follow
each other through the transforms. The xbar buffers use the two-port wrapper
``bz_ram_dp``, so the DFT's write for one block and the solver's read for
another never compete for a port. The sbar banks are one-port RAMs, and a
read and a write of one bank never meet because of the demapper's bank rule
above. The sequencer checker asserts both the bank rule and that no one-port
bank sees two accesses in a cycle.

Every change of N costs time in the transforms (see Pass pipeline), and
oldest-first issue would alternate N on every pass while blocks of both sizes
iterate. After a switch to a smaller N we therefore issue no pass of a block
while an older block of a larger N has yet to issue the pass before its final
one. The new blocks then fill the solver's wait for those final passes, which
costs two changes of N, and start in one run after them. Waiting for the final
passes themselves would save one change but leave the solver idle for a whole
round trip at the larger N. With the transforms changing N stage by stage, a
line-rate switch from two N = 256 slots to N = 128 slots (four passes,
256-QAM) gave a worst latency of 11,510 cycles with this rule, against 12,747
cycles and 1,103 cycles of LLR FIFO stalls when the new blocks waited for the
final passes, because three N = 128 final passes then ran back to back. The
figures are from ``make measure-perf`` on the RTL. A switch to a larger N
needs no such rule,
because a block of the larger N takes longer to arrive than the smaller blocks
ahead of it take to finish.

The rule still holds back the antenna stream after a switch to a smaller N,
because the new blocks fill the four z buffers and block contexts, sized for
N = 256, while they wait. ``make measure-switch`` follows the stream until it
is back on its line-rate schedule. From N = 256 to 64 it falls up to 7,308
cycles behind, with up to 3,327 beats due and not taken, and catches up
after 70 blocks of N = 64 (RTL, every user 256-QAM, four passes).

The scalars follow the design specification's per-pass scalars: ``Lu`` for the
next pass from ``dm_rho``, ``IG`` and ``B`` of the current pass from
``sol_t_sum`` and the pass's own ``rho``.

The scalar unit ``bz_seq_scal`` has one lane per user (``bz_seq_scal_lane``),
each with its own ``bz_recip``, and the eight lanes run in step. We form
``Q = 2^16 - rnd(rho^2, 16)`` when ``dm_rho`` arrives and keep it per context,
so nothing of ``B`` waits for ``rho`` once the solver's sums are in. In the
cycle of ``sol_t_valid`` each lane rounds ``T`` into ``Gm`` and ``Gc``. The
next cycle multiplies ``Q`` by ``Gc`` and normalizes ``Gm``, and the reciprocal
then takes ``norm(Gm)`` and ``norm(Q Gc)`` in two consecutive cycles. Each
result gets one product behind it, by ``sqrt 2`` for ``IG`` and by ``Gm`` for
``B``. The product of ``B`` with ``BCONST`` shares its stage with the
normalization and the clamp and writes the context register directly. Every
product of 17 by 17 bits is the only multiplier in its stage.

The done pulse comes with the write of ``B``, so the context reads ready 10
cycles after ``sol_t_valid``. ``Lu`` uses
the same reciprocals in any cycle that ``IG`` and ``B`` leave free. It waits at
most two cycles, and the next pass's loading is in place 14 to 16 cycles after
``dm_rho_valid``. A lane keeps a job's operands in registers between its stages
because sums, and likewise rho values, arrive at least a pass apart. The bound
checker asserts that spacing and the fixed turnaround.

Latencies and buffers
---------------------

The fixed latencies below are beyond each unit's data dependence. The round
trip of a pass stays within the 2,452 cycles that full load allows.

============================== ========== ==========
Path                           Budget     As built
============================== ========== ==========
Solver, input to last e        160        143
IDFT beyond its last input     35         35
Demapper                       20         20
DFT beyond its last input      35         34
Scalars after the solver sum   10         10
============================== ========== ==========

The scalars of a pass are ready well before the IDFT's first output of the
pass, which needs the pass's last correction, so a frame does not wait for
them at the demapper input.

A block needs about ``8 N + 260`` cycles between the starts of two of its
passes, so its four passes span ``3 (8 N + 260) + 4 N`` cycles. Dividing that
by the block period at line rate gives the blocks that must iterate at once.
The iteration slots cover it at every N, with a block to spare at N = 64 and
128.

====== ============== ========= ============ ============== ===============
N      Block period   Pass      Round trip   Four passes    Blocks needed
       (CP = N/8)                            span           at once
====== ============== ========= ============ ============== ===============
64     1,125          256       772          2,572          3
128    2,250          512       1,284        4,364          2
256    4,500          1,024     2,308        7,948          2
====== ============== ========= ============ ============== ===============

============================== ===================================================
Buffer                         Size
============================== ===================================================
z buffers                      4 x 256 words, one-port, one per block from the MF
                               to its final pass
xbar buffers                   2 x 256 words, two-port, split into 256/N parts
sbar buffers                   3 x 2 banks x 256 words, one-port, split into
                               256/N parts
Block contexts                 4
LLR FIFO                       1,280 beats, in 320 words of four beats. A final
                               pass at N = 256 and 256-QAM reserves up to 1,042.
IDFT input buffer              64 subcarriers
Antenna input buffer           16 beats
Channel input buffer           3 beats, an edge register and two FIFO entries
Radio-unit skew FIFOs          32 beats and a head register each, enough for
                               the combiner's slot turnaround at line rate
============================== ===================================================

Top level
---------

``bz_central_top`` contains ``bz_rst_sync``, ``bz_ctrl``, ``bz_chan``,
``bz_mf``, ``bz_seq``, ``bz_solver``, ``bz_xform`` and ``bz_demap``, connected
by name through the signals above. ``bz_distributed_top`` replaces ``bz_chan``
and ``bz_mf`` by ``bz_comb``, ``bz_chan_norm`` with the G buffers and the z
scaling path.
