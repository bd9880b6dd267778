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
ends in anything but PASS. A failed, undecided or timed-out proof (240 s per
task) is a failure. Each task writes ``build/formal/<file>@<task>.log`` and its
working folder beside it, where a counterexample is left as ``trace.vcd`` or,
for a failed induction step, ``trace_induct.vcd``.

Results
-------

Every proof but the combiner's is a full proof, either by property-directed
reachability (abc pdr) or by k-induction at depth 6 (smtbmc with Yices). The
combiner's task is a bounded model check (abc bmc3) at depth 40. The times are
the wall-clock seconds of each task in one serial ``make formal`` on the 8-core
machine, which took 99 s in all (64 s with ``make -j8 formal``) before the
combiner's task was added. That task took 23 s in a later serial run of all
seven tasks on the loaded machine.

===================== ================ ===================== ======= ================
Task                  Module           Engine                Kind    Result as run
===================== ================ ===================== ======= ================
bz_ctrl_queue@prove   bz_ctrl_queue    abc pdr               full    proved, 10 s
bz_fifo@depth3        bz_fifo, depth 3 abc pdr               full    proved, 14 s
bz_fifo@depth4        bz_fifo, depth 4 abc pdr               full    proved, 1 s
bz_seq@prove          bz_seq           smtbmc, k-induction 6 full    proved, 5 s
bz_demap_fifo@control bz_demap_fifo    smtbmc, k-induction 6 full    proved, 2 s
bz_demap_fifo@order   bz_demap_fifo    smtbmc, k-induction 6 full    proved, 62 s
bz_comb@progress      bz_comb          abc bmc3, depth 40    bounded no failure, 23 s
===================== ================ ===================== ======= ================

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
z buffers, slots and sbar buffers are taken      bz_seq           ``a_s_take_free``, ``a_s_pick_free``
from the free pools only
An owned z buffer, slot or sbar buffer is never  bz_seq           ``a_s_mf_busy``, ``a_s_zb_busy``,
free and belongs to a live block                                  ``a_s_slot_busy``, ``a_s_sb_busy``
No two live blocks own the same buffer           bz_seq           ``a_s_zb_pair``, ``a_s_slot_pair``,
                                                                  ``a_s_sb_pair``
Live contexts run from the oldest to the         bz_seq           ``a_s_ctx_ring``, ``a_s_ctx_count``
allocation pointer
Final passes start in block order                bz_seq           ``a_s_final_order``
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
while no lane discards, or of at most one unit
not being absent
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
numbers blocks as they are allocated and counts final passes as they start. The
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
bz_seq               The IDFT pops only issued subcarriers.
bz_demap_fifo        The demapper never sends more beats than the FIFO holds (1,280).
bz_comb              The descriptor queue holds up to four slots, hands the loader and
                     the ingress the next slot in order and moves on the combiner's
                     done pulses. Every slot has N = 64, one or two blocks and the same
                     user mask and erase flag.
bz_comb              LATE_TIMEOUT is constant, 0 to 3.
bz_comb              The normalize path writes each subcarrier 5 cycles after it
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
bz_seq            issue ignores the IDFT credit                  credit at most 64
bz_demap_fifo     read allowed with a full output buffer         no overwrite
bz_demap_fifo     wrong beat kept when a word completes          tracked beat
bz_demap_fifo     read pointer wraps one word early              pointer range
bz_comb           timer starts only when a unit shows the        quick wait bound,
                  awaited frame itself                           step 7
bz_comb           a payload gap is never late                    payload bound, step 7
================= ============================================== ==================
