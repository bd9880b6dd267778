Bronzite-IBDFE test plan
========================

The detector is checked against the transaction-level model at three levels.
The model's own tests hold its integer operators equal to the vector path and
pass 1 equal to MMSE. The solver and the transform engine, the two hardest
units, have testbenches of their own with vectors from scipy.linalg and
numpy.fft, and so does the sequencer's scalar unit, with vectors from the
model. Everything else is tested at the ports of the two builds, where the
model gives the expected LLRs, gamma, rho and counters of every case. The SVA
checkers of ``dv/checkers`` are bound in every run, and any failed assertion
fails the run.

Testbenches
-----------

=================== ====================== ===============================================
Testbench           Target                 Checks
=================== ====================== ===============================================
model tests         ``make test-model``    operators, pass 1 against MMSE, LDL^H error
                                           bound, rho range, radio-unit frames and
                                           combiner, case generation
``dv/unit/solver``  ``make test-solver``   solver and reciprocal against scipy.linalg
                                           and the model, pivot floor, the RTL's D
                                           and L of every column against the model
                                           and within the LDL^H error bound
``dv/unit/scal``    ``make test-scal``     per-pass scalars against the model, with rho
                                           and sums of other handles in the same cycles
``dv/unit/xform``   ``make test-xform``    IDFT and DFT at N = 64, 128 and 256 against
                                           numpy.fft and the scaling schedule, frames
                                           of different N back to back at the least
                                           spacing
``bz_tb``           ``make test-top``      central build, every case not named ``dist_``
``bz_tbd``          ``make test-dist``     distributed build, the ``dist_`` cases
=================== ====================== ===============================================

A top-level case is a JSON file in ``dv/tests/cases``. The model turns it into
stream files and expected results, and the testbench plays the streams, pushes
the descriptors over APB and compares every LLR beat, status read and counter.
A top-level run is named ``CASE@SINK@SEED``, with ``@reset`` for a run that
also resets the block in mid-traffic and ``@short2`` or ``@short3`` for a run
whose power-up reset is held for only two or three rising edges. The LLR sink
is ``random`` (random backpressure), ``ready`` (always ready) or ``freeze``
(long stalls that freeze a pass midway). Every case runs with a random sink
and a random initial state, and ``make test-top`` adds the extra runs of
``TOP_EXTRA_RUNS``.

Every check of the testbench has a name (``backpressure``, ``latency``,
``counters`` and so on), which its error message carries. At the end of a
failed run the testbench lists the failed checks, with ``scoreboard`` for LLR
mismatches, ``checker`` for the bound checkers' failures, ``watchdog`` for
a stalled stream and the stream monitor's own names (section Stream rules). A run that fails today is listed in
``dv/tests/known_failures.txt`` with the one check it fails and the reason.
Such a run is reported but does not fail the target only when that check is
the only one listed and every error message of its log is that check's own,
so an LLR mismatch or a failed assertion in a listed run still fails the
target. ``make test-judge`` checks this judgement on made-up logs.

Features
--------

=============================================== ===================================================
Feature                                         Covered by
=============================================== ===================================================
N = 64, one pass, QPSK                          ``smoke``
every modulation at N = 64, 128 and 256         ``mod_n64``, ``mod_n128``, ``mod_n256``
per-user modulations and partial masks          ``mixed``, ``mod_n256``
two to four passes                              ``multipass``, ``weak_user``, ``mask_zero``,
                                                ``throughput``
full load, no input backpressure, latency       ``throughput`` (``ready`` sink, spread antenna
                                                blocks, 12,000-cycle latency limit), and
                                                ``dist_paced`` of ``make measure-perf-dist``
                                                (radio units paced at the block period, slots
                                                of 4, 5 and 14 blocks)
four passes at line rate for N = 64 and 128     ``load_n64``, ``load_n128`` (``measure-perf``)
slot switches at line rate with blocks in       ``switch_n256_n64``, ``switch_n256_n128``,
flight                                          ``switch_n64_n256``, ``switch_n128_n256``
four passes to one at line rate                 ``switch_p4_p1_n64``
slot switches changing N, modulations, mask     ``slot_switch``, ``mod_n64``, ``err_chn_ahead``,
and passes while blocks iterate                 ``switch_n128_n64``
status registers, gamma and rho per user        every case (read after each block)
saturation and pivot counters, interrupts       ``mod_n64``, ``pivot_clamp``, ``noise_min``
descriptor queue four deep, full                ``throughput``, ``queue_full``
rejected descriptor pushes                      ``err_desc``, ``queue_full``
=============================================== ===================================================

Line rate
---------

A line-rate run paces every antenna block over its symbol time, (N + CP) x
15.625 cycles (30.72 Msps on the 480 MHz clock), sends the channel estimates
back to back and drains the LLRs with an always-ready sink. It must meet the
targets of the requirements at every N with CP = N/8:

* no antenna backpressure after the first antenna beat,
* every block's last LLR within 12,000 cycles of its last antenna beat,
* the solver busy at least 85% of the time over 50 blocks with four passes,
* every LLR, status read and counter equal to the model.

``make measure-perf`` runs ``throughput`` and the cases of
``dv/tests/cases/perf`` this way, judges every target from the logs and prints
one row per run. A row fails on a miss, on a crash or failed assertion, and on a
figure it cannot find in the log. The solver's busy time counts four cycles per
issued subcarrier, over the span from the first issue to the last, and is only
shown for the shorter ``rate_`` runs, whose start and end weigh more.

=================== ======== ======== ======== ================================
Case                N        Passes   Blocks   Purpose
=================== ======== ======== ======== ================================
``throughput``      256      4        50       full load as the requirements
                                               state it
``load_n64``        64       4        50       full load at N = 64
``load_n128``       128      4        50       full load at N = 128
``rate_nN_pP``      N        P        12, 18   the passes that each N sustains
=================== ======== ======== ======== ================================

The slot switches run in ``make test-top`` with the same pacing and the
backpressure and latency limits (``TB_LINE_RATE_CASES`` in ``dv/tb/tb.mk``).
Every user is 256-QAM, so the LLR drain is the heaviest one, and every slot has
four passes except the one-pass slots of ``switch_p4_p1_n64``. The new slot's
blocks arrive while the old slot's last blocks still iterate.

A slot's channel loads while the slot before it streams and takes 64 N + 20
cycles, so that slot, together with any idle time ahead of the next, must last as
long. This gives at least four blocks per slot at every N with CP = N/8, and
eight blocks at N = 128 ahead of an N = 256 slot. Even 14 blocks at N = 64
(15,750 cycles) are short of the 16,404 cycles of an N = 256 channel, so
``switch_n64_n256`` idles the antenna stream for one N = 64 block period before
the switch. The model tests check every line-rate case against this rule.

``make measure-switch`` runs the cases of ``dv/tests/cases/switch`` with the
same pacing and sink: switches from N = 256 to 64, from 256 to 128 and from
128 to 64, each followed by enough blocks of the smaller N for the antenna
stream to return to its line-rate schedule, with one or three N = 256 slots
or a slot of 14 blocks before the switch, slots of 4 or 14 blocks after it,
and two runs that switch twice. Three cases also run with each block's beats
sent one a cycle from its start (run name ``CASE@burst``). The testbench
prints, for every antenna block, the most cycles a beat was taken after its
due cycle, the most beats due and not yet taken, and the cycles held back so
far; ``dv/perf/switch_table.py`` reports these from each switch to the next
and fails a run whose LLRs, status or counters differ from the model, whose
worst latency is above 12,000 cycles, or whose lines are missing, malformed
or disagree with the run's totals. The held-back cycles are the figure of a
known miss against the no-backpressure target and are reported, not judged.

Corner cases
------------

The table lists the corner cases of the requirements and the findings of the
design review, with the case that reaches each of them.

=============================================== ===================================================
Corner case                                     Covered by
=============================================== ===================================================
user 20 dB down, G near singular                ``weak_user``, ``inactive_full``
noise_var at its minimum                        ``noise_min``
singular G, pivot floor                         ``pivot_clamp``, solver unit testbench
modulation and N change while two blocks        ``slot_switch`` (4 to 1 and 4 to 2 passes)
iterate
N change at line rate with blocks in flight     ``switch_n256_n64``, ``switch_n256_n128``,
                                                ``switch_n64_n256``, ``switch_n128_n256``
three blocks iterating in parts of split        ``rate_n64_p4``, ``rate_n128_p4`` of
buffers, two parts of one sbar bank read and    ``make measure-perf``, with the sequencer
written in one cycle                            checker's buffer map and one-port assertions
backpressure freezing a pass midway             ``multipass@freeze@3``, ``mod_n128@freeze@4``
radio-unit stream that never arrives            ``dist_silent_unit``, ``dist_absent``,
                                                ``dist_absent_early``
three units absent while the fourth sends,      ``dist_three_absent``, ``dist_three_absent_hold``,
then their return                               ``dist_three_absent_flush``
a unit discarding an erased frame for longer    ``dist_discard_hold``
than ``18N + 1`` cycles while the others show
a later frame, so that only the ``18N + 1``
rule starts the awaited frame's timer
the combiner's progress bounds, measured at     ``dist_discard_hold``, ``dist_three_absent``,
the ports                                       ``dist_three_absent_hold``,
                                                ``dist_three_absent_flush``, ``dist_all_absent``,
                                                ``dist_all_absent_skew``,
                                                ``dist_all_absent_one_back``
every unit missing the first frame while one    ``dist_skip_first``
unit has sent nothing since reset
every unit marked absent, then all four         ``dist_all_absent``, ``dist_all_absent_gap``,
sending the next slots together                 ``dist_three_absent_flush``
every unit marked absent, then all four         ``dist_all_absent_skew``
coming back with skew
every unit marked absent, then only one         ``dist_all_absent_one_back``
coming back
z header whose block index is not below the     ``dist_bad_index_now``, ``dist_bad_index_later``,
block count of the slot its tag names, in the   ``dist_counts``, model tests
awaited or a later slot
z header of an earlier slot with any block      ``dist_bad_index_stale``, model tests
index, discarded as stale
partial G and z with one exponent per           model tests, ``dist_skew`` (random exponent
subcarrier, faded subcarriers, exponents        additions per subcarrier), ``dist_exp_clamp``
differing between units
radio unit stopping inside a frame              ``dist_stall``
late and nearly late radio-unit frames          ``dist_late_z``, ``dist_late_g``,
                                                ``dist_near_late``
damaged partial z and G frames                  ``dist_drop_z``, ``dist_drop_g``, ``dist_counts``
exponent clamp in the combiner                  ``dist_exp_clamp``
combined z saturating at both ends, with        ``dist_inactive_full``
inactive users at full scale
LATE_TIMEOUT at 0xFFFF, frame timer and         ``dist_long_timeout``
payload gap counter at the top of their range
lost, early and extra antenna TLAST             ``err_ant_tlast``
antenna tags ahead, behind, index past count    ``err_ant_tags``
spurious antenna TLAST in mid-block             ``err_ant_spurious``
channel TLAST lost, tag ahead, wrong length     ``err_chn_tlast``, ``err_chn_ahead``,
                                                ``err_chn_length``
channel packet of one beat, expected or stale   ``err_chn_one_beat``
slot with user mask 0                           ``mask_zero``
full-scale inactive users                       ``inactive_full``
reset in mid-traffic, access right after reset  ``slot_switch@random@6@reset``,
                                                ``mod_n64@freeze@7@reset``,
                                                ``slot_switch@ready@8@reset``, ``dist_skew@reset``,
                                                ``dist_drop_g@reset``
shortest power-up reset from a random state     ``smoke@random@S@short2``,
                                                ``smoke@random@S@short3``,
                                                ``dist_smoke@short2@S``,
                                                ``dist_smoke@short3@S``
=============================================== ===================================================

Reset runs
----------

A reset run waits until beats move on the input streams and LLRs leave, and
then drops ``rst_n`` between two edges, 0.4, 0.9 or 1.6 ns after the edge as
the seed modulo 3 picks (0.7 ns in the distributed build). The sources keep
offering beats until edge A, the second edge that samples ``rst_n`` low, and
go idle just after it. ``rst_n`` is released 0.3 ns after an edge, so R is
the third edge after the release. The testbench then checks the following:

* ``pready``, ``pslverr``, ``irq`` and every TREADY and TVALID of the block
  change only in the time step of a rising edge of ``clk``. In a zero-delay
  simulation this is the step a change must fall in, so an output that
  follows ``rst_n`` between edges fails the run.
* ``pready``, ``irq`` and every TREADY and TVALID are low at every edge from
  the one after A up to R, and ``pready`` is high at every other edge after
  the first reset.
* An APB access whose setup phase is in the first cycle after the release is
  extended through R and completes at the edge after R.
* After the release the case runs again from the start and must match the
  model.

The monitor, ``dv/tb/bz_tb_reset_mon.sv``, is shared by every top-level
testbench, and its failures count as the ``reset_timing`` check. A reset run
also fails when the monitor saw no output change, no edge in reset or fewer
releases than the run has resets, so a monitor that did not run cannot pass.

The combiner's progress bounds are checked at the ports, where an erase shows
as a rise of ``irq`` with only the RU_LATE interrupt enabled. In
``dist_discard_hold`` the awaited frame must be erased between
``18N + 1 + LATE_TIMEOUT`` and ``18N + 1 + LATE_TIMEOUT + 9`` cycles after the
first later header is accepted, the interface's bound plus 6 cycles for the
way from the port to the skew FIFO's head and from RU_LATE to ``irq``. The
three-absent cases check the interface's first bound from the erase that left
one unit present, with the 8 cycles in which the next frame must be awaited
added, and the LATE_TIMEOUT + 2 bound from the fourth unit's header of each
frame that it shows alone. In ``dist_three_absent_hold`` LATE_TIMEOUT is below
``18N + 1``, so the fourth unit is still discarding the erased G frame when the
next frame is awaited. The discard holds that frame's timer, and the fourth
unit is never counted late. In ``dist_three_absent_flush`` the fourth unit
dribbles that discard for longer than ``18N + 1`` cycles and LATE_TIMEOUT
together. The fallback then starts the timer, the next frame must be erased
``18N + 1 + LATE_TIMEOUT`` to ``8 + 18N + 1 + LATE_TIMEOUT + 3`` cycles after
the G frame, and the fourth unit is marked absent as well. With all four units
absent the next frame waits for a header, so the fourth unit is late only for
that one frame, the three others for each frame of the slot, and the next slot
is combined. In ``dist_all_absent`` every unit is marked absent long before the
units send the next slot, and the awaited frame must be erased within
LATE_TIMEOUT + 2 cycles (plus the 6 port cycles) of their first header.
``dist_all_absent_gap`` reaches the same state through a z frame that the last
present unit holds back for three timeouts, and its late header, being stale by
then, must not start the timer.

The first header after every unit is marked absent clears every unit's mark.
In ``dist_all_absent_skew`` unit 0 shows the next slot's G header first and
units 2, 1 and 3 follow 10, 50 and 100 cycles later. No unit may count late
before it has shown its header, so the awaited z frame, which no unit sends,
must be erased 100 to LATE_TIMEOUT + 2 cycles (plus the 6 port cycles) after
unit 0's header, and the later slots are combined with every unit in time. In
``dist_all_absent_one_back`` only unit 0 comes back. The three silent units
are now timed, so that z frame must be erased LATE_TIMEOUT to LATE_TIMEOUT + 2
cycles (plus 6) after unit 0's header. They are marked absent again at its
erase and count late once for every later frame, so every later block is
erased.

Short power-up reset
--------------------

A control flop that is left out of the reset usually takes a defined value
during a long reset, once the reset flops that feed it have been clocked
through. After a reset of only a few edges it can still hold its random
power-up value. The short-reset runs drop ``rst_n`` at the start of the
simulation, hold it low across exactly two or three rising edges of ``clk``
and release it just after the last one. The testbench counts those edges and
fails the run if the count is not the one asked for. The case then runs as
usual against the model, with every bound checker on.

Each length runs from eight random starting states, because such a flop shows
only from some of them. The central build runs ``smoke`` with seeds 1 to 8 for
two edges and 9 to 16 for three (``TOP_SHORT_RESET_RUNS``). The distributed
build does the same with ``dist_smoke``, one fault-free slot of two N = 64
blocks (``DIST_SHORT_RESET_RUNS``). The 32 runs take a few minutes at
``-j2``, and ``make test-top-quick`` includes ``smoke@random@1@short2``.

The interface requires ``rst_n`` to be held low for at least two rising edges,
so a pulse across one edge is not run. Once the synchronizer samples both
edges, such a pulse may not reset the block at all.

Stream rules
------------

The scoreboard sees every LLR, but not when the block takes an input beat. A
change of TREADY timing that the interface forbids often leaves the LLRs
intact, so two monitors check these rules at the ports. They see nothing but
the ports, so the gate-level smoke run binds the central build's monitor to
the netlist as well.

``dv/checkers/bz_stream_chk.sv`` is bound to ``bz_central_top``. It follows
the accepted descriptor pushes on APB and the loader's expected slot on the
channel stream by the tag rules of the specification. On the antenna stream
it follows the ingress cursor as long as every packet taken is the expected
block at its length. The checks that compare the two streams stop for the
rest of the run at the first packet, or first beat offered, that is not the
expected one, because the block may erase slots before it takes such a beat.
Each check has its own name in the testbench's list of failed checks, so a
run can be listed in ``dv/tests/known_failures.txt`` for one of them.

=================== ===========================================================
Check               Fails when
=================== ===========================================================
``chn_descriptor``  the first beat of a channel packet moves while its tag
                    names a slot 0 to 7 ahead of the loader's expected slot
                    that has not been pushed
``ant_descriptor``  the same on the antenna stream, measured from the cursor
``ant_first_beat``  the first beat of the expected antenna block moves at or
                    before the edge at which its slot's channel packet ended,
                    loaded or erased, unless it is the slot's first block and
                    the slot before has its channel; or more than 16 beats of
                    a slot move before its channel packet ended
``chn_plane``       the first beat of slot k's channel packet moves at or
                    before the edge of the last antenna beat of slot k - 2,
                    whose block must have left the matched filter to free the
                    H^H plane
=================== ===========================================================

For example, with slots 0 and 1 pushed and slot 0 streaming, the first beat
of block 0 of slot 1 may move once slot 0's channel has loaded, because the
cursor stays on slot 0 until its last block has left the input buffer. Up to
16 beats of slot 1 may then move before the last beat of slot 1's channel
packet (12 in ``mod_n64@random@1``), and the 17th fails the check.

``dv/checkers/bz_dist_port_chk.sv`` is bound to ``bz_distributed_top`` and
checks the reset window in every run, the power-up reset included, where the
reset monitor runs only in reset runs. From the edge after A up to R,
``pready``, every ``s_ru_tready``, ``m_llr_tvalid`` and ``irq`` must be low and
nothing may move (``reset_ports``). After R ``pready`` must be high and
``s_ru_tready``, ``m_llr_tvalid``, ``irq`` and every LLR beat must be free of X
(``outputs_known``). The X checks can only fail in a four-state run, because
the two-state start of ``make test-dist`` has no X. The distributed testbench
counts these failures in its error total.

The rules these monitors cannot see are the input buffer's fill level behind
``s_ant_tready``, a free z buffer, the G buffer's release by the solver and a
discarded antenna packet's rate, because each depends on state behind the
ports. The line-rate runs bound the first of these through their
backpressure target.

Cover points
------------

The cover points are ``cover property`` statements of
``dv/checkers/bz_cover_chk.sv``, which is bound into ``bz_central_top`` and
samples its ports and the handshakes between its units. ``make coverage``
fails when any of them is never hit.

======================== ==========================================================
Cover point              Hit when
======================== ==========================================================
``c_final_N_MOD``        a final pass starts at the demapper with N and one active
                         user's modulation, for each of the 12 pairs (for example
                         ``c_final_n256_64qam``)
``c_final_passP``        a final pass is the block's pass P, for P = 1 to 4
``c_erased_block``       an erased block is handed to the sequencer
``c_mask_zero``          a block of a slot with user mask 0 is handed over
``c_erased_slot``        the loader erases a slot
``c_n_change``           a frame of another N follows at the demapper
``c_llr_stall_final``    the LLR sink stalls while a final pass is in the demapper
``c_pass_frozen``        a frame stays stalled mid-way at the demapper for 64 cycles
``c_idft_full``          64 subcarriers are issued and not popped from the IDFT
                         input buffer
``c_contexts_full``      all four block contexts are live
``c_three_iterating``    three blocks are between the first subcarrier of pass 1 and
                         the last subcarrier of the final pass at the solver
``c_n_switch_wait``      the solver idles for 8 cycles while a block waits for its
                         first pass and an older block of a larger N has not issued
                         its final pass
``c_queue_full``         four descriptors are queued
``c_push_when_full``     a push is rejected while four descriptors are queued
``c_ant_stall``          the antenna stream is held back
``c_chn_stall``          the channel stream is held back
``c_err_desc``           a rejected descriptor push
``c_err_addr``           an access to an unlisted address
``c_err_ant``            an antenna framing error
``c_err_chan``           a channel framing error
``c_pivot_clamp``        a pivot clamp in any pass
``c_llr_sat``            a saturated LLR
``c_reset_in_traffic``   ``rst_n`` falls while blocks or descriptors are live
``c_apb_after_reset``    an APB setup phase in the first cycle after ``rst_n`` rises
======================== ==========================================================

Coverage
--------

``make coverage`` builds both top-level testbenches with Verilator's line and
user coverage, runs the same runs as ``test-top`` and ``test-dist``, merges the
data with ``verilator_coverage`` and writes ``report/report.txt`` under
``$(BUILD)/cov``. Verilator's line points are statement blocks (a ``case``
arm is one), and its branch points are the two arms of every ``if`` and
``?:``. A point is counted once per source location, so the instances of a
module, its parameter sets and the two builds add up to one point. The RTL
must reach 90% of its line points and 90% of its branch points in total, and
the report gives the figures per file and per unit together with the list of
points never reached. The target fails on a failed run, a total under 90% or
a cover point of the table above that was never hit. The runs listed in
``dv/tests/known_failures.txt`` are judged as in ``make test-top`` and then
left out of the report's own judgement.
A coverage run goes on past a failed check, so the data of a failed run is
still written, and any error message in its log marks the run as failed.

Files or lines left out are listed in ``dv/cov/exclusions.txt``, one per line
with its reason. These are the simulation models of the RAM macros, the three
generated constant tables, functions that are only called in localparams (their
bodies run at elaboration, so their counters stay at zero), and a decode arm
and a shift range guard that cannot be reached.

Results
-------

The figures below are verilator_coverage's summary of one ``make coverage``
run on the RTL of this release (95 runs of both builds, every cover point of
this plan hit). Figures are points hit over points.

=========== ================= =================
Unit        Line points       Branch points
=========== ================= =================
chan        97/97             174/174
comb        108/108           142/142
common      27/27             38/38
ctrl        40/40             50/50
demap       124/124           213/214
mf          53/53             114/116
seq         95/95             179/180
solver      99/100            98/98
xform       50/50             152/152
total       693/694 (99.9%)   1160/1164 (99.7%)
=========== ================= =================

The five points not reached are listed below with what would reach them.

============================== ===============================================
Point                          Not exercised
============================== ===============================================
``bz_mf.v:253``                the first beat of an expected block waiting for
                               a z buffer or context queue room
``bz_mf.v:268``                a block skipped by a tag ahead while the context
                               queue is full
``bz_seq.v:606``               a DFT write for a block in the cycle that its
                               reading pass issues its last subcarrier
``bz_demap_dim.v:351``         an active user whose B mantissa is zero
``bz_sol_func.vh:21``          the upper clamp of the 17-bit squared-magnitude
                               sum
============================== ===============================================
