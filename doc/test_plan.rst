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
                                           numpy.fft and the scaling schedule
``bz_tb``           ``make test-top``      central build, every case not named ``dist_``
``bz_tbd``          ``make test-dist``     distributed build, the ``dist_`` cases
=================== ====================== ===============================================

A top-level case is a JSON file in ``dv/tests/cases``. The model turns it into
stream files and expected results, and the testbench plays the streams, pushes
the descriptors over APB and compares every LLR beat, status read and counter.
A top-level run is named ``CASE@SINK@SEED``, with ``@reset`` for a run that
also resets the block in mid-traffic. The LLR sink is ``random`` (random
backpressure), ``ready`` (always ready) or ``freeze`` (long stalls that freeze
a pass midway). Every case runs with a random sink and a random initial state,
and ``make test-top`` adds the extra runs of ``TOP_EXTRA_RUNS``.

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
slot switches changing N, modulations, mask     ``slot_switch``, ``mod_n64``, ``err_chn_ahead``
and passes while blocks iterate
status registers, gamma and rho per user        every case (read after each block)
saturation and pivot counters, interrupts       ``mod_n64``, ``pivot_clamp``, ``noise_min``
descriptor queue four deep, full                ``throughput``, ``queue_full``
rejected descriptor pushes                      ``err_desc``, ``queue_full``
=============================================== ===================================================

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
backpressure freezing a pass midway             ``multipass@freeze@3``, ``mod_n128@freeze@4``
radio-unit stream that never arrives            ``dist_silent_unit``, ``dist_absent``,
                                                ``dist_absent_early``
every unit missing the first frame while one    ``dist_skip_first``
unit has sent nothing since reset
partial G and z with one exponent per           model tests, ``dist_skew`` (random exponent
subcarrier, faded subcarriers, exponents        additions per subcarrier), ``dist_exp_clamp``
differing between units
radio unit stopping inside a frame              ``dist_stall``
late and nearly late radio-unit frames          ``dist_late_z``, ``dist_late_g``,
                                                ``dist_near_late``
damaged partial z and G frames                  ``dist_drop_z``, ``dist_drop_g``, ``dist_counts``
exponent clamp in the combiner                  ``dist_exp_clamp``
lost, early and extra antenna TLAST             ``err_ant_tlast``
antenna tags ahead, behind, index past count    ``err_ant_tags``
spurious antenna TLAST in mid-block             ``err_ant_spurious``
channel TLAST lost, tag ahead, wrong length     ``err_chn_tlast``, ``err_chn_ahead``,
                                                ``err_chn_length``
channel packet of one beat, expected or stale   ``err_chn_one_beat``
slot with user mask 0                           ``mask_zero``
full-scale inactive users                       ``inactive_full``
reset in mid-traffic, access right after reset  ``slot_switch@random@6@reset``,
                                                ``mod_n64@freeze@7@reset``, ``dist_skew@reset``,
                                                ``dist_drop_g@reset``
=============================================== ===================================================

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
a cover point of the table above that was never hit.

Files or lines left out are listed in ``dv/cov/exclusions.txt``, one per line
with its reason. These are the simulation models of the RAM macros, the three
generated constant tables, functions that are only called in localparams (their
bodies run at elaboration, so their counters stay at zero) and one decode arm
that cannot be reached.

Results
-------

The figures below are verilator_coverage's summary of one ``make coverage``
run from an empty build directory (43 runs, all passed, every cover point
hit). Figures are points hit over points.

=========== ================= =================
Unit        Line points       Branch points
=========== ================= =================
chan        78/78             124/124
comb        79/79             103/104
common      24/24             36/36
ctrl        38/38             45/46
demap       113/113           189/190
mf          45/45             96/98
seq         88/88             165/166
solver      106/107           94/94
xform       30/30             134/134
total       601/602 (99.8%)   986/992 (99.4%)
=========== ================= =================

The seven points not reached are listed below with what would reach them.

============================== ===============================================
Point                          Not exercised
============================== ===============================================
``bz_ctrl.v:368``              a write to IRQ_STATUS, which the testbench never
                               does
``bz_mf.v:230``                the first beat of an expected block waiting for
                               a z buffer or context queue room
``bz_mf.v:245``                a block skipped by a tag ahead while the context
                               queue is full
``bz_seq.v:514``               a DFT write to an iteration slot in the cycle
                               that its reading pass issues its last subcarrier
``bz_demap_dim.v:296``         an active user whose B mantissa is zero
``bz_sol_func.vh:21``          the upper clamp of the 17-bit squared-magnitude
                               sum
``bz_comb.v:370``              a payload gap counter held at 0xFFFF
============================== ===============================================
