Bronzite-IBDFE formal proofs
============================

We prove the control rules that a testbench reaches least often: the order of
the descriptor queue cursors, the ownership of the sequencer's buffers and
contexts, and the FIFOs that must never lose, repeat or reorder an entry. Each
proof runs on the real RTL module inside a small harness in ``dv/formal``. The
harness drives the inputs freely, constrains them only where a neighbour has a
rule of its own, and checks the properties as immediate assertions. The
descriptor queue, the sequencer and the LLR FIFO are proved at their shipped
sizes, because their sizes are fixed localparams. The flop FIFO is proved at
a width of 4 bits and depths of 3 and 4, which covers both ways its pointers
wrap. The combiner's progress bound is checked, not proved: a bounded model
check covers every trace of 40 cycles from reset.

``make formal`` runs the seven SymbiYosys tasks below and fails when any of them
ends in anything but PASS. A failed, undecided or timed-out proof (900 s per
task) is a failure. Each task writes ``build/formal/<file>@<task>.log`` and its
working folder beside it, where a counterexample is left as ``trace.vcd`` or,
for a failed induction step, ``trace_induct.vcd``.

Results
-------

Every proof but the combiner's is a full proof, either by property-directed
reachability (abc pdr) or by k-induction at depth 6 (smtbmc with Yices, or
Bitwuzla for the sequencer, where Yices did not finish the induction step in
240 s). The combiner's task is a bounded model check (abc bmc3) at depth 40.
The times are the wall-clock seconds of each task in one serial ``make formal``
on the 8-core machine, which took 99 s in all (64 s with ``make -j8 formal``)
before the sequencer's proof grew and the combiner's task was added. Those two
times are from later runs on the same machine under a heavy load from other
jobs, in which the other tasks took four to nineteen times their figures here.

======================= ================= ======================== ======= ================
Task                    Module            Engine                   Kind    Result as run
======================= ================= ======================== ======= ================
bz_ctrl_queue@prove     bz_ctrl_queue     abc pdr                  full    proved, 10 s
bz_fifo@depth3          bz_fifo, depth 3  abc pdr                  full    proved, 14 s
bz_fifo@depth4          bz_fifo, depth 4  abc pdr                  full    proved, 1 s
bz_seq@prove            bz_seq            smtbmc (Bitwuzla),       full    proved, 76 s
                                          k-induction 6
bz_demap_fifo@control   bz_demap_fifo     smtbmc, k-induction 6    full    proved, 2 s
bz_demap_fifo@order     bz_demap_fifo     smtbmc, k-induction 6    full    proved, 62 s
bz_comb@progress        bz_comb           abc bmc3, depth 40       bounded no failure, 21 s
======================= ================= ======================== ======= ================

Forty cycles are enough for skipped and short frames, discards, erasures and
absent units at every LATE_TIMEOUT from 0 to 3, but not for a frame of full
length, which is 321 beats or more, nor for the ``18N + 1`` cycles after which
a later frame starts the timer during a discard. That last start is checked in
simulation only. The combiner's frame-order rule was not attempted.

Properties
----------

Each property is proved by the task named for its module and is also checked
in simulation by the concurrent assertions in the last column. Names that
start with ``a_q_``, ``a_f_``, ``a_s_`` or ``a_d_`` are in
``dv/checkers/bz_formal_props_chk.sv``, and the others are in the checker of
the unit.

================================================ ================ ==========================================
Property                                         Module           Simulation copy
================================================ ================ ==========================================
Cursors in order, retire <= ingress <= loader    bz_ctrl_queue    ``a_cursor_order``
<= tail, whatever the neighbours pulse
Level at most 4, level and full flag match the   bz_ctrl_queue    ``a_level``
cursors
No push accepted when full                       bz_ctrl_queue    ``a_no_push_when_full``, ``a_q_full_reject``
Tail moves by one, on an accepted push only      bz_ctrl_queue    ``a_push_tag``, ``a_q_tail_step``
Loader, ingress and retire move by one, on       bz_ctrl_queue    ``a_q_loader_step``, ``a_q_ingress_step``,
their own done only                                               ``a_q_retire_step``, ``a_q_retire_guard``
Loader and ingress views valid exactly when      bz_ctrl_queue    ``a_q_valid``, ``a_ld_desc_tag``,
their cursor has an entry ahead, with its tag                     ``a_in_desc_tag``
A queued descriptor reaches both views intact    bz_ctrl_queue    ``a_q_track_queued``, ``a_q_track_ld``,
until it retires                                                  ``a_q_track_in``
Level at most the depth, ready and valid match   bz_fifo          ``a_f_level``
the level
Pointers in range, their distance matches the    bz_fifo          ``a_f_ptr``, ``a_f_level_step``
level, which moves by push minus pop
Output held while stalled                        bz_fifo          ``a_f_out_hold``
A word leaves at its place in line, once and     bz_fifo          ``a_f_track_inside``, ``a_f_track_data``
unchanged
z buffers, slot parts and sbar parts are taken   bz_seq           ``a_s_take_free``, ``a_s_pick_free``
from the free pools only, and a part of a split
buffer only at the N it was split at
An offered z buffer stays offered, and the same, bz_seq           ``a_s_offer_hold``
until it is taken
An owned z buffer, slot or sbar part is never    bz_seq           ``a_s_mf_busy``, ``a_s_zb_busy``,
free, lies in its buffer at the owner's N and                     ``a_s_slot_busy``, ``a_s_sb_busy``
belongs to a live block
No two live blocks own the same buffer or part,  bz_seq           ``a_s_zb_pair``, ``a_s_slot_pair``,
and blocks sharing a physical buffer have one N                   ``a_s_sb_pair``
No one-port sbar bank is read and written in     bz_seq           ``a_s_sb_port``, ``a_sb_one_access``
one cycle
Live contexts run from the oldest to the         bz_seq           ``a_s_ctx_ring``, ``a_s_ctx_count``
allocation pointer
Final passes start in block order                bz_seq           ``a_s_final_order``
No pass starts while an older block of a larger  bz_seq           ``a_s_switch``, ``a_switch_wait``
N has a pass to issue before its final pass
IDFT credit at most 64 and equal to issued       bz_seq           ``a_s_credit``, ``a_credit_max``
minus popped subcarriers
Beats held match the FIFO state                  bz_demap_fifo    ``a_d_held``
No RAM overflow or underflow, pointers match     bz_demap_fifo    ``a_ram_no_overflow``,
the word count                                                    ``a_ram_no_underflow``, ``a_d_ptr``
No overwrite of the staged word or a buffered    bz_demap_fifo    ``a_stage_no_overwrite``,
word                                                              ``a_out_no_overwrite``, ``a_d_out_ring``
AXI4-Stream beat held while stalled              bz_demap_fifo    ``a_llr_stable``, ``a_d_valid``
A beat leaves at its place in line, once and     bz_demap_fifo    ``a_d_track_inside``, ``a_d_track_beat``
unchanged
An awaited frame starts or is erased within      bz_comb          ``a_wait_progress``
18N + 1 + LATE_TIMEOUT + 3 cycles, sequencer
stalls not counted
It does so within LATE_TIMEOUT + 2 cycles of a   bz_comb          ``a_wait_quick``
unit showing it, of a unit showing a later one
while no lane discards, or of exactly one unit
not being absent
No frame is awaited while all four units are     bz_comb          ``a_wait_present``
absent
A header shown while all four units are absent   bz_comb          ``a_absent_return``
clears every absent mark
A started frame beats or ends within             bz_comb          ``a_pay_progress``
LATE_TIMEOUT + 1 cycles of its last beat
================================================ ================ ==========================================

Harnesses
---------

A FIFO that loses, repeats or reorders nothing is proved with a tracked entry.
The harness lets the prover pick one accepted input, records its value and the
number of entries ahead of it, and counts that number down on every output. The
entry must be at the output, unchanged, when the count reaches zero, and it is
no longer tracked afterwards. Because the pick is free, this covers every entry
of every trace. The descriptor queue tracks a slot tag the same way, from push
to retire.

The sequencer harness ``bz_seq_fv.sv`` keeps its own record of who owns what,
as the neighbours see it: the z buffers the MF has claimed but not handed over,
and for every context the z buffer, slot and sbar buffer it holds. It also
numbers blocks as they are allocated, counts the passes each block has started
and counts final passes as they start. The split pools are proved through
their busy bits and split N, which must match the parts the live blocks hold. The
scalar unit and the buffer RAMs are replaced by the empty modules in
``bz_seq_stubs.sv``, so their outputs are free. Note that this makes the scalar
done events arbitrary, which only makes the proof stronger for the rules above.

The LLR FIFO harness replaces ``bz_ram_sp`` with ``bz_ram_sp_fv.sv``, a RAM
that remembers one address chosen by the prover and returns arbitrary data
everywhere else. The harness assumes that the word holding the tracked beat is
written to that address. A trace that writes it elsewhere is covered by another
choice of address, so nothing is lost by this. The macro tiling inside the real
``bz_ram_sp`` is outside this proof.

The combiner harness ``bz_comb_fv.sv`` runs the real lanes, skew FIFOs and
datapath with free radio-unit streams. It reads the lane classification and
the absent marks from inside ``bz_comb`` to tell when a frame is awaited, and
counts the cycles until it starts or is erased, leaving out the cycles in which
the sequencer has no z buffer or context slot for it.

k-induction needs the properties to be inductive, so the sequencer and LLR
FIFO harnesses carry helper assertions. They tie the harness records to the
pass counters, the free pools and the issue pipeline of ``bz_seq``, and locate
the tracked beat in the output buffer, the word being read, the RAM ring, the
staged word or the staging register of ``bz_demap_fifo``. Helpers are proved
like any other assertion.

Neighbour rules
---------------

The descriptor queue and the flop FIFO need no assumptions: every done and
every valid may pulse at any time. The other two harnesses assume the
following of their neighbours.

==================== ================================================================
Module               Assumption
==================== ================================================================
bz_seq               The MF claims a z buffer only when one is free, and delivers a
                     block only when a context is free.
bz_seq               A block that is not erased hands over a z buffer the MF claimed
                     earlier and has not handed over since.
bz_seq               A block descriptor has a size code up to N256 and 1 to 4 passes.
bz_seq               ``dm_pass_done`` names a live context. A final pass is done
                     only after its last z and xbar read, and for the oldest block.
bz_seq               The demapper never reads and writes one sbar bank in the same
                     cycle, whatever the handles.
bz_seq               The IDFT pops only issued subcarriers.
bz_demap_fifo        The demapper never sends more beats than the FIFO holds (1,280).
bz_comb              The descriptor queue holds up to four slots, hands the loader and
                     the ingress the next slot in order, moves on the combiner's done
                     pulses and shows its tail tag. Every slot has N = 64, one or two
                     blocks and the same user mask and erase flag.
bz_comb              LATE_TIMEOUT is constant, 0 to 3.
bz_comb              The normalize path writes each subcarrier 6 cycles after it
                     enters.
==================== ================================================================

Simulation copies
-----------------

``dv/checkers/bz_formal_props_chk.sv`` is bound to ``bz_ctrl_queue``,
``bz_fifo`` (every instance), ``bz_seq`` and ``bz_demap_fifo``. Besides the
copies in the table above, it asserts every neighbour rule that the proofs
assume, so a simulation also checks what the proofs rest on. Tracked entries
are picked at random. The induction helpers of the harnesses have no copies.
With the file in the testbench file list, all 21 cases of the central build
passed in the simulator.

Checking the harnesses
----------------------

A proof with an assumption that is too strong passes for nothing, so every
harness was run against a planted fault in a scratch copy of the RTL. Each of
the faults below made its proof fail.

================= ============================================== ==================
Module            Planted fault                                  Failed assertion
================= ============================================== ==================
bz_ctrl_queue     push accepted when full                        level at most 4
bz_fifo           output read at the write pointer               tracked word
bz_seq            release frees the other slot                   free pool helper
bz_seq            final passes out of block order                final order
bz_seq            a part of a buffer split at another N taken    sbar pick free
bz_seq            N-switch wait left out of the issue rule       switch wait
bz_seq            issue ignores the IDFT credit                  credit at most 64
bz_demap_fifo     read allowed with a full output buffer         no overwrite
bz_demap_fifo     wrong beat kept when a word completes          tracked beat
bz_demap_fifo     read pointer wraps one word early              pointer range
bz_comb           timer starts only when a unit shows the        quick wait bound,
                  awaited frame itself                           step 7
bz_comb           a payload gap is never late                    payload bound, step 7
bz_comb           all four units absent taken as one unit        no wait with all
                  present                                        absent, step 10
bz_comb           with all four absent a header clears only its  marks cleared on
                  own unit's mark                                return, step 7
================= ============================================== ==================

Channel estimator
-----------------

The estimator's proofs cover its descriptor queue and status FIFO, the hand-off
of its four RAMs between the units, the one-port RAM banks and the packet ends
of the channel stream. Each proof runs one real unit of ``bz_ce_top`` inside a
harness in ``dv/formal`` (``bz_ce_<unit>_fv.sv``) and checks immediate
assertions, because Yosys takes no concurrent ones. ``make formal-ce`` runs the
eight tasks below, and any result but PASS (900 s per task) fails the target.
Each task writes ``build/formal-ce/<file>@<task>.log`` and its working folder
beside it. The times below are wall-clock seconds from one ``make -j2
formal-ce`` on the shared machine.

==================== ============ =================================== ======= =============
Task                 Module       Engine                              Kind    Result as run
==================== ============ =================================== ======= =============
bz_ce_ctrl@queue     bz_ce_ctrl   abc pdr                             full    proved, 43 s
bz_ce_ctrl@status    bz_ce_ctrl   abc pdr                             full    proved, 19 s
bz_ce_ctrl@range     bz_ce_ctrl   abc pdr                             full    proved, 10 s
bz_ce_in@prove       bz_ce_in     smtbmc (Yices), k-induction 8       full    proved, 2 s
bz_ce_idft@prove     bz_ce_idft   smtbmc (Yices), k-induction 4       full    proved, 3 s
bz_ce_idft@status    bz_ce_idft,  smtbmc (Yices), k-induction 4       full    proved, 3 s
                     bz_ce_noise
bz_ce_dft@prove      bz_ce_dft    smtbmc (Yices), k-induction 4       full    proved, 2 s
bz_ce_out@prove      bz_ce_out    abc pdr                             full    proved, 25 s
==================== ============ =================================== ======= =============

The control unit is proved with its APB port, counters and interrupt free.
The queue task tracks one accepted record from push to pop, and the status
task tracks one status entry the same way. The range task shows that every
record at the queue head passed the field checks. The other four harnesses
keep their own record of who holds each RAM, as the neighbours see it through
the tokens and release pulses, and assert that the unit reads, writes and
offers its token only while that record allows it.

The RAMs, the pilot lanes and the sequence table are replaced by the empty
modules of ``bz_ce_stubs.sv``, so their outputs are free and the proofs hold
whatever the data. The stub of ``bz_ce_fft`` keeps the lane's framing (valid,
first and output index) but takes 3 cycles instead of N + 31. No property
proved here depends on that figure. The k-induction harnesses carry helper
assertions that place every sample of a slot in the read, lane and write
pipeline by a ghost count from the take. Helpers are proved like any other
assertion and have no simulation copies.

Estimator properties
~~~~~~~~~~~~~~~~~~~~

Names that start with ``a_q_``, ``a_s_``, ``a_n_``, ``a_i_``, ``a_d_``,
``a_o_`` or ``a_x_`` are in ``dv/checkers/bz_ce_formal_props_chk.sv``, and the
others are in the checker of the unit (``bz_ce_<unit>_chk.sv``).

================================================ ==================== ==========================================
Property                                         Task                 Simulation copy
================================================ ==================== ==========================================
Queue level at most 4, valid and full match      bz_ce_ctrl@queue     ``a_queue_level``, ``a_level_step``
the level, level moves by push minus pop
No push accepted when full, and the next tag     bz_ce_ctrl@queue     ``a_push_when_full``, ``a_push_tag``
moves by one on an accepted push only
A pushed record carries the next tag             bz_ce_ctrl@queue     ``a_q_push_tag``
The head carries the next tag less the level,    bz_ce_ctrl@queue     ``a_queue_tags``, ``a_head_tag``
and is never erased
A record reaches the head at its place in line,  bz_ce_ctrl@queue     ``a_q_rec_order``, ``a_q_rec_count``
whole and unchanged
Every record at the queue head is within the     bz_ce_ctrl@range     ``a_q_head_range``
field limits
Status level at most 4, room matches the level,  bz_ce_ctrl@status    ``a_stat_room``, ``a_stat_level``,
no pop of an empty FIFO, no push lost                                 ``a_stat_pop_empty``,
                                                                      ``a_stat_no_overflow``
STATUS reads 0 when the FIFO is empty            bz_ce_ctrl@status    ``a_status_empty``
STATUS gives the head entry as pushed (noise     bz_ce_ctrl@status    ``a_s_read_fields``, ``a_s_read_prdata``
variance, tag, erased) and the level, when the
FIFO is not empty
A status entry reaches the head at its place in  bz_ce_ctrl@status    ``a_stat_order``
line, unchanged
No pilot RAM write while the IDFT holds the      bz_ce_in@prove       ``a_no_write_owned``, ``a_one_access``
RAMs, and no write in a cycle the IDFT reads
A token that is not erased is offered only       bz_ce_in@prove       ``a_tok_after_writes``, ``a_owned_no_token``
after the last write, and not while the IDFT
holds the RAMs
Every token is within the field limits           bz_ce_in@prove       ``a_n_tok_range``
The offered token is held until taken            bz_ce_in@prove       ``a_tok_hold``
A slot is taken only while the IDFT and the      bz_ce_idft@prove     ``a_tap_one_owner``, ``a_take_room``
tap RAM are free and the status FIFO had room
in the cycle before
Taps are written, pilots read and released only  bz_ce_idft@prove     ``a_tap_write_in_phase``,
by the owner                                                          ``a_pil_read_owned``, ``a_pil_release_count``
The token is offered only while the tap RAM is   bz_ce_idft@prove     ``a_i_offer_owned``
not held by the DFT phase
No noise power or tap write once the token is    bz_ce_idft@prove     ``a_i_offer_quiet``,
offered, and the offer is held                                        ``a_noise_before_offer``,
                                                                      ``a_out_tok_hold``
No status push finds the FIFO full               bz_ce_idft@status    ``a_stat_no_overflow``
A slot is taken only while the tap RAM, the      bz_ce_dft@prove      ``a_take_free``
slot and the output RAM are free
Taps are read and released only by the owner,    bz_ce_dft@prove      ``a_tap_read_owned``,
and never read in a cycle the IDFT writes                             ``a_tap_release_owned``, ``a_tap_one_access``
The output RAM is written only by the owner      bz_ce_dft@prove      ``a_oram_write_owned``
The token is offered only while the output RAM   bz_ce_dft@prove      ``a_d_offer_owned``, ``a_out_tok_stable``
is not held by the output unit, and held until
taken
A token is taken only after the last release,    bz_ce_out@prove      ``a_take_released``, ``a_ram_read_owned``,
the RAM is read only while owned and never in                         ``a_ram_one_access``, ``a_release_due``
a cycle the DFT writes, one release per token
No push into a full skid FIFO                    bz_ce_out@prove      ``a_skid_room``
One packet end per token: tokens taken less      bz_ce_out@prove      ``a_o_packets``, ``a_o_owed_positive``,
TLAST beats sent equals the packet ends the                           ``a_o_one_token``
unit holds, and never goes below 0
The channel stream is held while stalled         bz_ce_out@prove      ``a_chn_stable``
Every lane of both phases frames its output at   bz_ce_idft@prove     ``a_x_lane_valid``, ``a_x_lane_first``,
the fixed latency of its N                                            ``a_x_lane_index``
================================================ ==================== ==========================================

The field limits are: N code not 3, ``1 <= L <= 3N/16``, ``m <= 5``,
``L + 2^m <= N/4``, and q odd and below 2N. The IDFT proof checks the framing of
lane 0 only, as its helper ``h_lane``, on the stub's 3 cycles. The simulation
copy checks every lane of both phases at the real latency (``CE_FFT_LAT_64``,
``_128`` and ``_256``).

Estimator neighbour rules
~~~~~~~~~~~~~~~~~~~~~~~~~

==================== ================================================================
Harness              Assumption
==================== ================================================================
every harness        Reset is asserted in the first cycle.
bz_ce_ctrl           The noise unit pushes a status entry only while the FIFO has room
                     or is popped in the same cycle.
bz_ce_ctrl (range)   An APB access phase follows the setup phase of the same transfer,
                     with the same address, direction and data.
bz_ce_in             The queue head is within the field limits, which the range task
                     proves. The IDFT reads the pilot RAMs and releases them only while
                     it holds them.
bz_ce_idft           The ingress holds its offer, and its records are within the field
                     limits. The DFT phase releases the tap RAM only while it holds it.
                     In the status task the status FIFO level is kept beside the noise
                     unit, and room is its level below 4.
bz_ce_dft            The IDFT holds its offer, writes taps and offers a token only while
                     the DFT phase does not hold the tap RAM, and its records are within
                     the field limits. The output unit releases only what it holds.
bz_ce_out            The DFT phase writes and offers only between two releases, and
                     holds its offer.
==================== ================================================================

Each rule assumed of a neighbour is proved as an assertion in that
neighbour's own task. For example, the DFT harness assumes that the IDFT offers
only while the tap RAM is free, and the IDFT task proves it as
``a_i_offer_owned``. Two rules are checked in simulation only: the APB
protocol (``a_apb_setup``, ``a_apb_hold``) and the IDFT passing its record on
unchanged (``a_rec_kept``), on which the DFT's field limits rest.

The proofs leave out the datapath (samples, estimates, noise variance and
saturation counts, which the model comparison checks), the real lane latency,
the macro tiling inside ``bz_ram_sp`` and ``bz_ram_dp``, the sequence table
contents, what the ingress does with pilot stream errors beyond RAM ownership,
and the counters and interrupt of the control unit, which have simulation
checks only.

``dv/checkers/bz_ce_formal_props_chk.sv`` is bound to ``bz_ce_ctrl``,
``bz_ce_in``, ``bz_ce_idft``, ``bz_ce_dft``, ``bz_ce_out`` and ``bz_ce_fft``
(every lane of both phases). Its shadow copies of the queue and the status FIFO
hold every record and entry, where a proof tracks one. With the file in both
file lists, all 36 runs of ``make test-ce-top`` and the 3 runs of ``make
test-ce-chain`` passed in the simulator. Every one of its
assertions was shown to fire on a planted fault in a scratch copy of the RTL,
with one case of ``make test-ce-top`` each:

===================================================== =============== ====================
Planted fault                                         Case            Failed assertion
===================================================== =============== ====================
record flipped on its way into a queue that is not    back_to_back    ``a_q_rec_order``
empty
record with tag 3 accepted but not queued             back_to_back    ``a_q_rec_count``
pushed record given the next tag plus one             smoke           ``a_q_push_tag``
STATUS noise variance read from the next entry        status_full     ``a_s_read_fields``,
                                                                      ``a_s_read_prdata``
q odd check left out of the push rules                desc_refused    ``a_q_head_range``
token record given m + 4                              smoke           ``a_n_tok_range``
IDFT takes a slot while the DFT holds the tap RAM     back_to_back    ``a_i_offer_owned``
IDFT offers its token while it still writes taps      smoke           ``a_i_offer_quiet``
DFT frees the output RAM at the hand-over, not the    back_to_back    ``a_d_offer_owned``
release
erased packet sent without TLAST                      pil_skip_bad_a  ``a_o_packets``
TLAST on every beat                                   smoke           ``a_o_owed_positive``
every token also marked erased in the output unit     pil_skip_bad_a  ``a_o_one_token``
IDFT lane 5 drops one output beat                     back_to_back    ``a_x_lane_valid``
IDFT lane 5 marks a first beat mid-frame              back_to_back    ``a_x_lane_first``
IDFT lane 5 gives a wrong index at position 17        back_to_back    ``a_x_lane_index``
===================================================== =============== ====================

Downlink precoder
-----------------

The precoder's proofs cover its descriptor queue, status FIFO and limit
commit in the control unit, the plane pairs and slot tokens of the loader,
the one-port banks of the H planes and A buffers, and the packets of the
antenna stream. As for the estimator, each proof runs one real unit of
``bz_pc_top`` inside a harness in ``dv/formal`` (``bz_pc_<unit>_fv.sv``) and
checks immediate assertions. ``make formal-pc`` runs the tasks below and
fails when any of them ends in anything but PASS (900 s per task). Each task writes ``build/formal-pc/<file>@<task>.log`` and
its working folder beside it. The times are wall-clock seconds from one
``make -j3 formal-pc`` on the shared machine.

==================== ============ =================================== ======= =============
Task                 Module       Engine                              Kind    Result as run
==================== ============ =================================== ======= =============
bz_pc_ctrl@queue     bz_pc_ctrl   abc pdr                             full    proved, 85 s
bz_pc_ctrl@status    bz_pc_ctrl   abc pdr                             full    proved, 31 s
bz_pc_ctrl@limit     bz_pc_ctrl   abc pdr                             full    proved, 95 s
bz_pc_load@use       bz_pc_load   smtbmc (Yices), k-induction 4       full    proved, 193 s
bz_pc_load@tokens    bz_pc_load   smtbmc (Yices), k-induction 4       full    proved, 4 s
bz_pc_load@banks     bz_pc_load,  abc pdr                             full    proved, 4 s
                     H planes
bz_pc_inv@abuf       bz_pc_inv    smtbmc (Bitwuzla), k-induction 1    full    proved, 37 s
bz_pc_ant@packets    bz_pc_ant    smtbmc (Bitwuzla), k-induction 4    full    proved, 23 s
bz_pc_ant@headers    bz_pc_ant    smtbmc (Bitwuzla), k-induction 4    full    proved, 42 s
==================== ============ =================================== ======= =============

Every task is a full proof, none is bounded. The loader's pair and token
proofs were first run by property-directed reachability as one task and did
not finish in 600 s, so they are split in two and proved by k-induction. The
use task follows the busy bits and the ledger of ended slots with the tokens
left out, and the tokens task follows the tokens with the releases left
free. Yices did not finish the induction step of the inverse in 600 s at
depths 1 and 3, and took about 450 s for the antennas unit's headers, so
these two harnesses run in Bitwuzla.

The sizes are small where the unit allows it. The loader and the antennas
unit are proved with every slot and block at N = 64, which keeps the beat
counters short, because no rule proved here depends on N. The datapaths are
replaced by the empty modules of ``bz_pc_stubs.sv``: the H plane and A
buffer banks, the Gram engine, the normalization and the complex products
leave their outputs free, so the proofs hold whatever the channel, the Gram
words and the products are. An inverse engine keeps one rule of the real
one, a done pulse for every start, and takes any number of cycles instead of
about 410. The k-induction harnesses carry helper assertions (names that
start with ``h_``). In the loader they tie the ledger of ended slots to the
harness's record of the pairs, place every queued token by its tag and state
that a first beat let in by the framer's registered decision still meets
what allowed it, in
the inverse they match each queued token with an A word to its engine and
tie the held power request to the port, and
in the antennas unit they give every beat in the pipeline and the output
FIFO its place in the packet. Helpers are proved like any other assertion
and have no simulation copies.

Precoder properties
~~~~~~~~~~~~~~~~~~~

The harnesses keep their own record of each plane pair as the neighbours see
it: the slot that owns it, whether the power unit has ended its preparation,
whether the symbols unit has released it, whether the inverse has taken the
slot's closing token (its last token, or its abort token), and how many of
its tokens the unit still holds. Names that start with ``a_p_``, ``a_b_`` or
``a_o_`` are in ``dv/checkers/bz_pc_formal_props_chk.sv``, and those that
start with ``a_a_`` are in ``dv/checkers/bz_pc_inv_props_chk.sv``.

================================================ ==================== ==========================================
Property                                         Task                 Simulation copy
================================================ ==================== ==========================================
A pair is allocated only while both its busy     bz_pc_load@use       ``a_p_alloc_free``, ``a_p_alloc_one``,
bits are clear, one pair at a time, and the                           ``a_alloc_free``
pair 0 first rule never takes a busy pair
Each busy bit equals the harness's record, so    bz_pc_load@use       ``a_p_prep_ghost``, ``a_p_use_ghost``
the preparing bit is cleared only by the power
unit's end of the owning slot and the using bit
only by the release of the owning slot
The release of a skipped slot clears no bit      bz_pc_load@use       ``a_p_skip_ignored``
The slot being loaded holds both parts of its    bz_pc_load@use,      ``a_p_loading_use``, ``a_p_loading_prep``
pair, and its tokens are not yet closed          bz_pc_load@tokens
Every token of a loaded slot carries the pair    bz_pc_load@tokens    ``a_p_tok_pair``
of the slot with its tag, while that pair is
being prepared and before its closing token
Tokens leave in slot order, and nothing of a     bz_pc_load@tokens    ``a_p_tok_order``, ``a_tok_order``
slot follows its last or abort token
A skipped slot's abort token stands alone, has   bz_pc_load@tokens    ``a_p_skip_tok``, ``a_p_abort_tok``,
first set, subcarrier 0 and last clear; an                            ``a_p_first_tok``
erased slot's abort token has first and last
clear; a first token has subcarrier 0
No release of a pair's preparing part while the  bz_pc_load@tokens    ``a_p_prep_idle``, ``a_release_idle``
loader holds a token of the pair
One access per H plane bank and cycle: the       bz_pc_load@banks     ``a_b_one_access``, ``a_bank_wr_ant``,
loader's row write, the antennas unit's read                          ``a_bank_ant_pow``
and the power unit's read
The power unit reads a plane only with its       bz_pc_load@banks     ``a_b_pow_read``, ``a_b_pow_wr``,
request and the grant, the plane it asks for,                         ``a_bank_wr_pow``, ``a_gnt_resv``
and never in a cycle with a row write into
either plane (the grant may be high without a
request)
Rows are written only into a pair that is        bz_pc_load@banks     ``a_b_wr_owned``, ``a_wr_owned``
owned by both parts
One access per A buffer and cycle: the           bz_pc_inv@abuf       ``a_a_one_access``
inverse's write, the symbols unit's read and
the power unit's read
A power read serves the request the inverse      bz_pc_inv@abuf       ``a_a_pow_read``, ``a_a_gnt_read``,
holds, at its pair and subcarrier, and the                            ``a_a_gnt_req``, ``a_gnt_after_read``,
grant comes in the cycle after the read, while                        ``a_gnt_read``
the request is still held
An A word is written only into a pair that has   bz_pc_inv@abuf       ``a_a_wr_held``
a token inside the inverse
A slot's closing token leaves the inverse with   bz_pc_inv@abuf       ``a_a_close_last``
no other token of its pair behind it
Eight beats for every record and none for a      bz_pc_ant@packets    ``a_o_owed``, ``a_o_pop_owed``
marker: beats owed equal the beats held in the
record, the pipeline and the output FIFO, and
no beat leaves that is not owed
No push into a full output FIFO                  bz_pc_ant@packets    ``a_o_no_overflow``, ``a_push_room``
TLAST on beat 8N - 1 of every packet and on no   bz_pc_ant@packets    ``a_o_tlast``, ``a_last_position``
other beat
The stream holds still while stalled             bz_pc_ant@packets    ``a_out_hold``
A release marker waits until every earlier beat  bz_pc_ant@packets    ``a_o_marker_wait``, ``a_o_use_marker``,
has left, then releases its own pair once                             ``a_release_empty``
Every beat carries the tag and block index of    bz_pc_ant@headers    ``a_o_tuser``
its block
================================================ ==================== ==========================================

Work in flight at a release is proved in three parts, one a unit, with a
count of the pair's work held in each: tokens queued in the loader, tokens
inside the inverse and beats inside the antennas unit. The power unit and
the symbols unit are not proved. Their share rests on two rules that the
proofs assume and the simulation asserts: the power unit ends a slot only
after it has taken the slot's closing token, and the symbols unit sends a
slot's release marker after the slot's last record.

Precoder neighbour rules
~~~~~~~~~~~~~~~~~~~~~~~~

==================== ================================================================ ==========================
Harness              Assumption                                                       Simulation copy
==================== ================================================================ ==========================
every harness        Reset is asserted in the first cycle.
bz_pc_load           The channel source holds a beat it offers, with its tag and      ``a_source_hold``
                     TLAST, until the beat is taken.
bz_pc_load           The queue head is held until taken, carries the next tag in      ``a_take_tag``
                     order and N = 64, and the level is 0 exactly when the queue is
                     empty.
bz_pc_load           The power unit ends a pair's slot once, and only after the       ``a_p_prep_rule``
                     inverse has taken the slot's closing token (the use task drops
                     the token condition).
bz_pc_load           The symbols unit releases the ended slots in order, one at a     ``a_p_use_rule``
                     time, and the release of a slot that owns a pair names that pair
                     (the tokens task leaves the releases free).
bz_pc_load (banks)   The power unit reads only a pair being prepared, the antennas    ``a_b_pow_rule``,
                     unit only a pair in use whose preparation has ended.             ``a_b_ant_rule``
bz_pc_load (banks)   The slot being loaded holds both busy bits of its pair, which    ``a_p_loading_use``,
                     the use and tokens tasks prove.                                  ``a_p_loading_prep``
bz_pc_inv            The loader holds its offer, and sends no token of a pair after   ``a_c_hold``,
                     the slot's closing token until that token has left the inverse.  ``a_a_after_close``
bz_pc_inv            The symbols unit reads only a pair with no token inside the      ``a_a_sym_rule``
                     inverse.
bz_pc_inv            The power unit holds its read request, with its pair and         ``a_a_pow_hold``
                     subcarrier, until the grant.
bz_pc_ant            Every slot has N = 64. The symbols unit holds its offer, sends   ``a_o_rec_hold``,
                     the records of a block from subcarrier 0 to N - 1 with one tag   ``a_o_rec_k``,
                     and block index, and sends a release marker only between blocks. ``a_o_rec_block``,
                                                                                      ``a_o_rec_marker``
==================== ================================================================ ==========================

Every rule above is asserted in simulation by the copy named beside it, so a
top-level run also checks what the proofs rest on. The two rules on the
loader's internal state are proved in the use and tokens tasks, which the
banks task relies on. ``dv/checkers/bz_pc_formal_props_chk.sv`` is bound to
``bz_pc_load`` and ``bz_pc_ant``, and ``dv/checkers/bz_pc_inv_props_chk.sv`` to
``bz_pc_inv``. Both are in ``dv/pc_tb/tb.f``. With both files in the list,
all 40 runs of ``make test-pc-top`` passed in the simulator and none of these
assertions fired. The two ``limits_commit`` runs pass because the testbench
places their limit commits against the beta step by rerunning the case (three
runs each).

The proofs leave out the datapath (Gram words, inverses, powers, beta and
output samples, which the model comparison checks), the power unit and the
symbols unit, the real latency of the inverse engines, the macro tiling
inside ``bz_ram_sp``, the erased flag of the output beats, and N = 128 and
256 in the loader and the antennas unit, which the simulation copies check
at every N.

Checking the precoder harnesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each task was run against planted faults in a scratch copy of the RTL, and
each fault below made its proof fail with the assertion named.

=============== ==================================================== ==================================
Task            Planted fault                                        Failed assertion
=============== ==================================================== ==================================
load@use        a new slot always takes pair 0                       ``a_p_alloc_free``
load@use        a new slot takes both pairs when pair 0 is free      ``a_p_alloc_one``
load@use        the power unit's end of one pair clears the other    ``a_p_prep_ghost``
load@use        a release clears the other pair's using bit          ``a_p_use_ghost``
load@use        allocation leaves the using bit clear                ``a_p_use_ghost``
load@use        the release of a skipped slot is not dropped         ``a_p_skip_ignored``
load@tokens     an erased slot's abort token names the other pair    ``a_p_tok_pair``
load@tokens     the loading slot records the other pair              ``a_p_loading_prep``
load@tokens     a skipped slot's token carries the previous tag      ``a_p_tok_order``
load@tokens     a skipped slot's token has first clear               ``a_p_tok_pair``
load@tokens     an erased slot's abort token has last set            ``a_p_abort_tok``
load@tokens     a skipped slot's token has last set                  ``a_p_skip_tok``
load@use        the framer's registered decision ignores the free    ``a_p_alloc_free``
                pair
load@banks      the power unit reads in a reserved cycle             ``a_b_pow_read``
load@banks      rows are written into the other pair                 ``a_b_wr_owned``
load@banks      the power unit reads without a request               ``a_b_pow_read``
load@banks      the grant is held back only for the plane written    ``a_b_pow_wr`` (full task)
inv@abuf        the power unit's read ignores the A word write       ``a_a_one_access``, ``a_a_pow_read``
inv@abuf        a token is offered before its A word is written      ``a_a_one_access``
inv@abuf        the A word is written into the other pair            ``a_a_wr_held``
inv@abuf        abort tokens are offered but never leave the queue   ``a_a_close_last``
inv@abuf        the held request is not cleared by its read          ``a_a_pow_read``
inv@abuf        the grant is raised in the cycle of the read         ``a_a_gnt_read``
inv@abuf        the power read takes the symbols unit's address      ``a_a_pow_read``
ant@packets     TLAST on the last beat of every subcarrier           ``a_o_tlast``
ant@packets     seven beats per record                               ``a_o_owed``
ant@packets     beats issued without output FIFO credit              ``a_o_no_overflow``
ant@packets     a release names the other pair                       ``a_o_use_marker``
ant@packets     TUSER changes with TREADY                            ``a_o_hold``
ant@packets     a marker does not wait for the beats ahead of it     ``a_o_marker_wait`` (step)
ant@headers     a beat takes its tag from the next record offered    ``a_o_tuser``
=============== ==================================================== ==================================

The fault runs are bounded model checks from reset (abc bmc3, 30 to 60
cycles) with the helper assertions left out (``-D PC_FV_NO_HELPERS``), so the
failure is on the property and comes with a trace from reset. A few were
run with smtbmc instead, which names every assertion that fails at the
first failing step. The rows on the framer's decision and on the power
unit's reads of the H planes and A buffers were run on the RTL after its
port timing fixes (registered stream ready, H plane grant from the row
reservation, registered A buffer request), with smtbmc at 12 cycles. The
framer's decision row and the row of the power unit's reads in a reserved
cycle were run again, at 16 cycles, once the loader registered the channel
beat. The plane fault needs two pairs in preparation, beyond 12 cycles, and
was shown by the full banks task. The other rows date from the RTL before
those fixes.
A marker may
only come between blocks, and a block is 64 records, so the marker fault is
beyond a short trace. It was shown by the full task, whose induction step
fails on ``a_o_marker_wait``. Four properties have not been shown to fail
on a planted fault: ``a_p_first_tok`` and ``a_p_prep_idle``, whose faults
need traces of more than 64 channel beats, ``a_p_loading_use``, and
``a_o_pop_owed``.

The simulation copies were checked the same way, with two faults planted in
a scratch copy of the RTL and one top-level run each. With the release of a
skipped slot no longer dropped, ``chn_tags@1`` fired ``a_p_skip_ignored``,
``a_p_use_ghost``, ``a_b_wr_owned`` and the neighbour rule ``a_b_ant_rule``.
With TLAST left off the packets of erased slots, ``chn_erase@1`` fired
``a_o_tlast``. The copies of the power unit's reads were checked on the RTL
after its port timing fixes, with one ``mixed@1`` run a fault:

============================================== ======================================
Planted fault                                  Copies that fired
============================================== ======================================
the power unit reads an H plane in a reserved  ``a_b_one_access``, ``a_b_pow_read``,
cycle                                          ``a_b_pow_wr``
the H plane grant is held back only for the    ``a_b_pow_wr`` (with the run's error
plane written                                  limit raised past the unit checker's)
the A buffer grant is raised in the cycle of   ``a_a_gnt_read``
the read
the held A buffer request is not cleared by    ``a_a_pow_read``, ``a_a_gnt_req``
its read
the power unit's A buffer read ignores the     ``a_a_one_access``, ``a_a_pow_read``
A word write
============================================== ======================================
