Downlink precoder microarchitecture
===================================

The precoder has six units behind one reset synchronizer. A slot is prepared
in one of two plane pairs while the blocks of the slot before it are
precoded from the other pair. A pair is an H plane (eight one-port banks of
2,048 words of 192 bits, one antenna's eight users a word), an A buffer (256
words of 1,159 bits), and the beta of the slot, which the power unit holds.

::

  s_chn -> [load: framing, H planes, Gram, C + alpha I] --C word, token--> [inv: LDL^H, inverse, A buffers]
                |  H plane port (preparing pair)                               | token
                +------------------------------------------------------> [pow: power pass, beta step] --status--> ctrl
  s_sym -> [sym: framing, beta A s] --u, F--> [ant: conj(h) u, round] -> m_ant
                ^ A buffer port (pair in use)   ^ H plane port (pair in use)
  APB <-> [ctrl: registers, descriptor queue, limit tables, status FIFO, counters, irq]

Every unit-to-unit stream is valid/ready unless the table says otherwise, and
every signal is named after the unit that drives it (``ld_``, ``inv_``,
``pow_``, ``sym_``, ``ant_``, ``ctl_``). Widths and record layouts are the
localparams of ``rtl/pc/bz_pc_defs.vh``.

The reset synchronizer asserts and releases the internal reset just after a
rising edge of ``clk``. ``pready``, ``s_chn_tready`` and ``s_sym_tready`` open
from a flip-flop of their unit (``ctrl_live_q``, ``ld_live_q``,
``sym_live_q``) one edge after the release, so no unit has a path from its
``rst_n`` to an output. The same flip-flop gates the APB access, and in the
symbols unit the framer's view of the port.

Slots, tokens and pairs
-----------------------

The loader takes the queue head at the first beat of the slot's channel
packet and allocates the free pair (pair 0 first when both are free). Every
64 beats it has the Gram of one subcarrier and sends a C word with a
subcarrier token ``{abort, last, first, pair, ncode, tag, k}`` to the
inverse. The inverse keeps the tokens in order and hands each to the power
unit when the subcarrier's A word is written. When a packet erases a slot,
the loader sends one token with ``abort`` set after any tokens it already
sent for that slot. This token has ``first`` clear and the slot's pair. A
skipped slot, which never had a pair, gives a lone abort token with ``first``
set, and the power unit pushes its erased entry without a
``pow_prep_done``. The power
unit ends the slot at its ``last`` or ``abort`` token: a last token starts
the beta step, an abort pushes the erased status entry. Status entries are
therefore pushed in slot order.

At the end of every slot (loaded or erased) the loader pushes a slot record
``{erased, pair, mask, blocks, ncode, tag}`` to the symbols unit through an
eight-entry FIFO. The symbols unit takes a loaded slot's blocks once
``pow_beta_ready[pair]`` is set.

Each pair has two busy bits in the loader, set together at allocation.
``pow_prep_done[p]`` clears the preparing bit when the power unit has ended
the slot (beta step finished or abort taken). ``ant_use_done[p]`` clears the
using bit. The symbols unit ends every slot, whether after its last block,
early by a later tag, or at once for an erased slot's record, by sending a
release marker through the antennas unit, and the antennas unit pulses
``ant_use_done[p]`` when the marker reaches its output, that is, after the
slot's last beat has left ``m_ant``. A pair is free when both bits are clear. The symbols unit releases
every record in order, a skipped slot's included, and the loader keeps the
ended slots in order so that it can ignore the release of a skipped slot. The
pair field of a skipped slot's record and token is nominal, and no unit reads
a plane or an A buffer for it.

A C word's token is queued at the subcarrier's 64th beat, and C words are
offered at least 64 cycles apart. An abort token carries the subcarrier of
the beat that erased the slot. A packet without TLAST on beat ``64N`` erases
its slot there, so a last token is never followed by an abort. The H plane
read data come from the macro outputs through two multiplexers in the cycle
``PC_RD_LAT`` after the grant, so the consumers register them. The loader also clears
``pow_beta_ready[p]`` by ``ld_alloc[p]``. The checkers count work in flight
per pair and assert it zero at every release.

Unit ports
----------

Control to loader:

===================== ==== ================================================
Signal                Bits Meaning
===================== ==== ================================================
ctl_desc_valid        1    queue not empty
ctl_desc              42   head descriptor record
ld_desc_take          1    pop the head (one per cycle at most), from a
                           register
===================== ==== ================================================

The loader pops the head in the cycle after it has taken the descriptor, and
makes no decision on the queue head in the cycle of a pop, when it is one
entry stale. Control decides a push in the APB setup phase from its queue
level and the pop of that cycle, so a take in the access cycle never changes
it.

A packet whose tag ``T'`` is ahead puts the loader into its skip state at
once. The loader erases the slots ``T`` up to ``T' - 1`` one pop every other
cycle as their descriptors reach the head, and then goes back to the head
state, where the packet waits for the descriptor of ``T'``. The skip does not
wait for that descriptor first, because with a full queue it could never be
pushed.

The channel stream's inputs go straight into registers. Every beat the
loader takes goes into a beat register and the framer works on it in the
next cycle, and TUSER and TLAST are registered in every cycle, so after a
cycle in which a first beat waited they show that beat. The loader looks at
such a beat for one cycle, with the beat register empty, and takes or
discards it from the next cycle. A packet therefore costs two cycles more
than its beats, after an idle stream as well as directly behind the packet
before. Inside a packet the stream runs at one beat a cycle.
``s_chn_tready`` comes from registers. It counts the beat in the beat
register, and the room it needs for a new subcarrier's token and C word
leaves out the pops of the same cycle, because ``inv_c_ready`` must not
reach the port.

Loader to inverse (valid/ready): ``ld_c_valid``, ``inv_c_ready``,
``ld_c_word`` (1,148 bits, from a register), ``ld_c_mask`` (8), ``ld_c_tok``
(18). An abort token carries no C word. The loader sends at most one C word per 64 cycles.

Inverse to power (valid/ready): ``inv_tok_valid``, ``pow_tok_ready``,
``inv_tok`` (18). The A word of the token's subcarrier is in the A buffer
when the token is offered.

H plane ports, owned by the loader, fixed latency ``PC_RD_LAT`` (2) from the
cycle a request is granted to the cycle the data is valid. ``ld_h_gnt`` comes
from the loader's row reservation alone and holds back the power unit's read
of either plane in a reserved cycle. The loader reserves the plane in the
cycle it requests a row write, which it decides from the beat register. The power unit reads when ``pow_h_req``
and ``ld_h_gnt`` are both high. The antennas unit and the power unit never
read the same pair, because a pair is in use only after its preparation has
ended, and the checker asserts it.

===================== ==== ================================================
Signal                Bits Meaning
===================== ==== ================================================
pow_h_req             1    power unit read of the preparing pair
pow_h_pair            1    its pair
pow_h_addr            11   row ``(k, g)``, address ``8k + g``
ld_h_gnt              1    a request is granted this cycle (low in a cycle
                           reserved for the loader's write, which comes at
                           most once in eight cycles)
ld_h_pow_rdata        1536 row: bank j (antenna 8g + j) at [192j+191:192j]
ant_h_req             1    antennas unit read of the pair in use, always
                           granted
ant_h_pair            1
ant_h_addr            11
ld_h_ant_rdata        1536
===================== ==== ================================================

A buffer ports, owned by the inverse. The symbols unit's read has the same
fixed latency. The power unit holds its request until it is granted. The
inverse registers the request, reads the buffer in the first cycle in which
neither its own write nor a symbols unit read meets that pair, and raises
``inv_a_gnt`` from a register in the cycle after the read. The word is valid
from the cycle after the grant and holds until the power unit's next grant,
so the power unit takes it ``PC_RD_LAT`` after the grant as before.

===================== ==== ================================================
Signal                Bits Meaning
===================== ==== ================================================
pow_a_req             1    power unit read of the preparing pair
pow_a_pair            1
pow_a_addr            8    subcarrier k
inv_a_gnt             1    the held request has been read (the inverse's
                           write and the symbols unit go first)
inv_a_pow_rdata       1159 A word
sym_a_req             1    symbols unit read of the pair in use, always
                           granted
sym_a_pair            1
sym_a_addr            8
inv_a_sym_rdata       1159
===================== ==== ================================================

Power unit and control:

===================== ==== ================================================
Signal                Bits Meaning
===================== ==== ================================================
pow_beta_busy         1    a beta step runs, from its first cycle
pow_limit_idx         6    antenna whose committed limit is read
ctl_limit             16   committed limit of ``pow_limit_idx``, one cycle
                           after the index
pow_stat_valid        1    status push, one cycle
pow_stat              35   entry ``{be, bm, erased, tag, antenna}``
===================== ==== ================================================

The commit in control copies the pending table at the end of the commit's
access cycle when ``pow_beta_busy`` is low in that cycle. Otherwise it is
held and copied at the end of the first cycle in which ``pow_beta_busy`` is
low. The power unit raises ``pow_beta_busy`` in the first cycle of the step,
at least one cycle before it presents the first ``pow_limit_idx``, and keeps
it high until the step's last limit read has returned.

Power unit to symbols unit and loader: ``pow_beta_ready[1:0]``, ``pow_bm0``,
``pow_be0``, ``pow_bm1``, ``pow_be1`` (beta of each pair, valid while ready),
``pow_prep_done[1:0]`` (one-cycle pulses to the loader). Loader to power
unit: ``ld_alloc[1:0]`` (one-cycle pulses).

Loader to symbols unit: ``ld_slot_valid``, ``sym_slot_ready``, ``ld_slot``
(20). The symbols unit takes a record into a one-record register, and
``sym_slot_ready`` is high while that register is empty.

The symbols unit also takes the first beat of a symbol packet into a one-beat
register, and its framer decides on that register. The beat is taken as soon
as the current slot could start a block with it (the slot is taken, its beta
was ready a cycle earlier and an item can be issued), or a cycle after its
tag was seen to be behind, so ``s_sym_tready`` comes from registers. The
block's first item is issued the cycle after the beat arrives, which keeps a
stream at line rate free of backpressure. A packet whose tag is ahead has its
first beat taken while the current slot is still open. That beat then waits
in the register, with ``s_sym_tready`` low, while the slots before it end and
its own slot's beta step finishes.

Symbols unit to antennas unit (valid/ready), one subcarrier a
transfer at most every eight cycles:

===================== ==== ================================================
Signal                Bits Meaning
===================== ==== ================================================
sym_u_valid           1
ant_u_ready           1
sym_u                 288  ``u18[u]`` at [36u+35:36u]
sym_u_f               7    output shift F
sym_u_k               8    subcarrier
sym_u_ncode           2
sym_u_pair            1
sym_u_tag             4
sym_u_block           4
sym_u_zero            1    send zeros (erased slot)
sym_u_erased_all      1    erased flag on every beat (erased slot)
sym_u_erased_last     1    erased flag on the packet's last beat
sym_u_release         1    marker only: release ``sym_u_pair`` once every
                           earlier beat has left
===================== ==== ================================================

Counter events to control, one-cycle pulses with amounts: ``ld_chn_err``,
``sym_err``, ``sym_skip`` with ``sym_skip_count`` (4), ``inv_clamp_count``
(4), ``ant_sat_count`` (5), ``ant_block_done``, ``ctl_`` status FIFO push
comes from ``pow_stat_valid``. The antennas unit gives ``ant_use_done[1:0]``
to the loader.

Rates
-----

=========== ================================================================
Unit        Rate
=========== ================================================================
load        one channel beat a cycle, a row written every eight beats, the
            Gram one antenna a cycle, a C word every 64 cycles
inv         one subcarrier per 64 cycles sustained, several in flight
pow         one antenna a cycle, a row read every eight cycles, an A word
            per subcarrier; beta step of 64 cycles per check round
sym         one A row a cycle, a subcarrier every eight cycles
ant         one output beat a cycle, a row read a cycle
=========== ================================================================
