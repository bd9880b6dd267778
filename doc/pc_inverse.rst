Precoder inverse unit
=====================

The inverse unit (``bz_pc_inv``) turns every C word from the loader into the
A word of its subcarrier, bit-exact to the steps of section Inverse of the
precoder design specification, and writes it to the A buffer of the token's
pair. It does so with seven identical engines that each work on one
subcarrier at a time. An engine needs about 410 cycles for one subcarrier,
and the loader sends at most one C word every 64 cycles, so seven engines
keep up with the loader and leave a few cycles spare.

Data path
---------

A C word first passes the front end (``bz_pc_inv_front``), which finds the
largest active diagonal, the equilibration ``q`` of every user and the pivot
floor, and forms the scaled matrix ``B``. Three cycles after the C word is
taken, ``B`` is loaded into the register file of the next engine in turn.

An engine (``bz_pc_inv_eng``) holds one complex multiplier (four 18 by 18
products), an accumulator, a rounding unit and a register file of 100
complex slots. Every sum of the inverse is a job: its terms are issued on
consecutive cycles, one product each, and the last term carries the post
step that rounds, saturates and writes the result back to a slot. The
constant 4096 is an operand of its own, so a term such as ``B[i][j] 2^12``
is just another product. Pivots leave through the detector's reciprocal
(``bz_recip``), and the exponents ``E`` and ``f`` are kept in registers
beside the slots.

=========== =================================== ============================
Slots       First holds                         Later holds
=========== =================================== ============================
0 to 7      ``B[k][k]``                         ``b[k][k]``
8 to 35     ``B[u][v]``, then ``uu[v][u]``      ``b[v][u]``
36 to 63    ``l[v][u]``                         ``Am[u][v]``
64 to 91    ``Mi[v][u]``
92 to 99    ``ym[k]``                           ``Am[k][k]``
=========== =================================== ============================

Operand A reads slots 0 to 35 and ``Mi``, operand B reads ``l``, ``ym`` and
``Mi``, which keeps each read multiplexer at 64 entries. The A word is
wired straight from slots 36 to 63 and 92 to 99, with masked rows and
columns forced to zero, and ``ea`` from the exponent registers.

The engine pipeline, counted from the cycle a term is issued:

===== ===================================================================
Cycle Step
===== ===================================================================
0     operand read from the register file
1     products
2     real and imaginary sums of the products, negation
3     accumulate
4, 5  rounding shift (coarse, then fine with a clip to 21 bits)
6     round half up, saturate, write back
===== ===================================================================

A result can therefore be read by a term issued seven cycles after the last
term of its sum. A pivot goes on through the floor clamp, ``norm`` and the
reciprocal, and ``ym`` and ``ye`` can be read 15 cycles after the pivot's
last term. The block exponent ``f`` can be read seven cycles after the last
diagonal of ``X``.

The schedule
------------

``scripts/gen_pc_inv_ucode.py`` builds the jobs (pivots, ``uu``, ``l``,
``Mi``, ``b``, the diagonals of ``X``, then the rest of ``X``), schedules
them as contiguous bursts against the latencies above, and writes the table
``rtl/pc/bz_pc_inv_ucode.v``: one entry per issue cycle, 396 issues in 409
cycles. Jobs are chosen by their longest path to the end, and a burst may
start before its last operand is ready as long as each term finds its
operands when it is issued. Before writing the table, the script replays it
cycle by cycle on random matrices, with every register and exponent read at
its real time, and compares the result with a direct evaluation of the
steps. ``make check-pc-inv-ucode`` runs the replay again and checks that the
committed table is the one the script writes.

Tokens, A buffers and the clamp count
-------------------------------------

Every token taken from the loader, an abort token among them, enters one
queue in arrival order. Engines are taken and freed in turn, so they finish
in the order of their tokens. When an engine finishes, its A word is
written in the next cycle to the A buffer of the token's pair at address
``k``, and its token can leave for the power unit from the cycle after. The
engine stays busy until its token has left, which is how a stalled power
unit holds back the C port. An abort token leaves as soon as it reaches the
head of the queue. The latency from a C word taken to its token offered is
418 cycles.

The A buffers are one-port RAMs. The inverse's write has priority, the
symbols unit's read is always granted, and the power unit's read is granted
when neither of those uses the same buffer. Read data follow the grant by
``PC_RD_LAT`` cycles.

CLAMP must never count a pivot clamp of an erased slot, and a slot can be
erased by a short channel packet after some of its subcarriers have left the
inverse. Each engine therefore counts the clamps of its own subcarrier, and
the unit sums them per slot as the slot's tokens leave. When the slot's last
token leaves, the sum is handed to the counter at most 15 a cycle. An abort
token drops the sum of its slot. The counter thus moves about 420 cycles
after the slot's last C word, plus up to 137 cycles of draining at
``N = 256``.

Verification
------------

``make test-pc-inv`` writes model vectors with ``dv/pc_model/gen_inv.py``
(random, near-singular, a user 20 dB down with alpha 0, masked users) and
appends edge cases from ``dv/unit/pc_inv/gen_extra.py`` (users 40 to 70 dB
down, copies of one user, zero channels, full-scale channels). The
testbench drives them at one C word every 64 cycles, then with gaps,
bursts, a stalling power unit and symbol-port reads, and compares every A
word, every token and the clamp total with the model. A last run starts
from random initial values. ``dv/unit/pc_inv/check_bound.py`` then checks
the error bound of the design specification on the A words the RTL wrote.
The checkers ``dv/checkers/bz_pc_inv_chk.sv`` and ``bz_pc_inv_eng_chk.sv``
cover the handshakes, the token order, the word written before its token,
the token queue, one access per A buffer per cycle and the pair ownership
of the symbols unit's reads.
