Channel estimator test plan
===========================

The estimator is tested at its ports against the estimator's Python model.
Each case is a JSON file in ``dv/tests/cases/ce``. The model's case generator
turns it into a stimulus script, the pilot beats and the expected channel
beats, status entries and register values, and the testbench ``bz_ce_tb``
plays the script and compares everything the block returns. The port checker
``bz_ce_top_chk`` is bound into every run, and any failed assertion fails the
run.

Testbench
---------

``bz_ce_tb`` is a module-based SystemVerilog testbench in ``dv/ce_tb``. It
contains:

================================ =============================================
Part                             Job
================================ =============================================
script thread                    runs ``script.txt`` line by line: pushes,
                                 pilot packets, gaps, holds, resets, drains,
                                 checks and writes
APB master                       the detector's ``bz_tb_apb_master``, shared by
                                 the script and the status reader, one access
                                 at a time
pilot source                     ``bz_ce_tb_pil_src``, sends one packet per
                                 ``pkt`` line, beat ``i`` of ``COUNT`` due
                                 ``CYCLES * i / COUNT`` cycles after the start
channel sink                     ``bz_ce_tb_chn_sink``, TREADY random (70%),
                                 always high, or held low by ``sink_hold``
status reader                    reads STATUS every 8 cycles and, when valid,
                                 checks the entry and writes STATUS_POP,
                                 unless ``status_hold`` stops it
scoreboard                       ``bz_ce_tb_sb``, compares every channel beat
                                 (TDATA, TUSER, TLAST) and every status entry
                                 with the model's files, in order
watchdogs                        the case's cycle limit from ``meta.json``, and
                                 200,000 cycles without a beat on either stream
================================ =============================================

A run passes when the simulator exits 0 and the testbench prints
``case NAME: PASSED``. The testbench fails a run on any of these:

* a channel beat or status entry that differs from the model, arrives when
  none is expected, or is still missing at the end of the script,
* a ``push`` whose PSLVERR is not the model's ERR, or a ``check`` that reads
  another value. A ``check`` or ``write`` of an address that is not in the map
  must return PSLVERR, and every other access must not (a DESC_PUSH written by
  ``write`` is left to the model),
* QUEUE, read before every accepted push, with a next tag other than the
  count of accepted pushes since reset, a level above 4, a full bit that
  disagrees with the level or a spare bit set,
* a STATUS entry that is not valid, has a level outside 1 to 4 or a spare bit
  set, and a STATUS read of anything but 0 while the FIFO is empty,
* after the drain at the end: STATUS not 0, IRQ_STATUS bit 0 set, or
  SLOTS_DONE other than the number of packets whose TLAST the sink took since
  the last reset (skipped when the script writes SLOTS_DONE),
* a watchdog time-out or a failed assertion.

An accepted push (ERR 0) waits while QUEUE shows the queue full, because the
model cannot know when the ingress takes a descriptor. A refused push is sent
at once.

Reset in mid-traffic
--------------------

A ``reset`` line drops ``rst_n`` between two clock edges, at 0.4, 0.9 or 1.6 ns
after the edge as the seed picks, and holds it low for 4 to 7 edges. A
``pkt`` line just before the ``reset`` is cut by it half way, so pilot beats
still move when ``rst_n`` falls. The pilot source keeps offering beats until
edge A (the second edge that samples ``rst_n`` low). Just after A the
testbench checks that ``pready``, ``s_pil_tready``, ``m_chn_tvalid`` and
``irq`` are low, and moves the scoreboard to the next part of ``chn.txt`` and
``status.txt``. It releases ``rst_n`` 0.3 ns after an edge (call it edge 0,
so R is edge 3). Then, 0, 1 or 2 edges after the release (the seed modulo 3),
it offers the first beat of the script's next ``pkt`` and starts an APB read
of ID in the same cycle. The read must return 0x43450100 without PSLVERR and
complete exactly at edge ``max(4, start + 2)``, that is, extended over R when
it starts before R and without a wait state after. The pilot beat must be
held until the block takes it, and the rest of the case must match the model.

The detector's reset monitor runs in every case with a ``reset`` line. It
fails the run when ``pready``, ``pslverr``, ``irq``, ``s_pil_tready`` or
``m_chn_tvalid`` changes between clock edges, when any of them but
``pslverr`` is high from the edge after A up to R, when ``pready`` is low
after R, or when ``s_pil_tready`` is low at the edge after R, where the input
buffer is empty. The detector's test plan (section Reset runs) gives the
details.

Short power-up reset
--------------------

Every other case holds the power-up reset low across twelve rising edges. The
cases ``reset_short_1`` and ``reset_short_2`` set ``power_reset_edges``, so
the testbench drops ``rst_n`` 0.1 ns after time zero and releases it 0.3 ns
after the first or the second rising edge. Nothing else happens before the
release, and one normal slot follows it. Every bound checker is active from
the first edge on, and none may fire. A flop that relies on its initial value
or on a long reset shows only on some starting states, so both cases also run
from seeds 2 to 8. The one-edge reset is shorter than the two edges the
interface asks for and is kept as the harder case, because the synchronizer
still asserts the internal reset for one cycle after it.

Runs
----

``make test-ce-top`` generates every case into ``build/ce_tb/cases`` and runs
each once from a random initial state with the sink of its ``meta.json``. A
run is named ``CASE@SEED``, or ``CASE@SEED@SINK`` when the sink is forced. The
extra runs of ``CE_EXTRA_RUNS`` in ``dv/ce_tb/tb.mk`` repeat some cases with
the other sink and other seeds, take ``reset_mid`` through all three
release offsets and the short power-up resets through eight seeds. Every run leaves ``build/ce_tb/runs/RUN.log`` and
``RUN.result``, and the target fails when any run fails.
``make test-ce-top-verilator`` runs the same on a Verilator build, which is
the one that measures coverage.

Two cases also judge the performance targets. ``smoke`` must give its status
entry within 5,000 cycles and its last channel beat within 10,500 cycles of
its last pilot beat (N = 64, idle block, ready sink), and ``line_rate`` must
see no backpressure on any pilot beat but the first of a packet. ``make
measure-ce-perf`` runs the line-rate cases of ``dv/tests/cases/ce/perf`` at
every N in the same testbench, each against the latency target of its N
(10,500, 20,500 and 40,000 cycles). Every run prints these figures on its
``[meas]`` line.

Cases
-----

==================== =========================================================
Case                 Checks
==================== =========================================================
smoke                one slot at N = 64, every user, L = 8, Q = 4, latency
                     and status targets
sizes                one slot at each N back to back, the largest noise
                     window at N = 256
zc_roots             roots 1, 3, 5 and 7 at N = 256 and 128, which between
                     them read every entry of the Zadoff-Chu table
fields               L, Q, T, mask and root changing on every back-to-back
                     slot, extremes of L and ``L + Q``
threshold            threshold off, then high enough to zero noise-only and
                     weak kept taps
weak_user            one user 20 dB below the others, with and without the
                     threshold
delay_edge           last path at a delay of N/8 at N = 64 and 128
est_sat              saturated estimates counted per user in EST_SAT
cnt_sat              EST_SAT0 stopping at 0xFFFF and CNT_SAT set
back_to_back         short slots back to back, pilots as fast as the block
                     takes them
line_rate            pilots paced at line rate with eight data blocks between
                     slots, no backpressure
tag_wrap             twenty slots, tags wrapping modulo 16, a skip and a
                     behind packet across the wrap
desc_refused         every field rule and a full queue refused, legal
                     extremes accepted, counter and interrupt clears
pil_early_tlast      TLAST before beat 8N in an A and in a B block
pil_missing_tlast    TLAST missing at beat 8N, found later in the same or a
                     later packet
pil_b_without_a      B without its A, then the late A and B, now behind
pil_a_again          A sent twice before its B, also after a bad A
pil_tag_ahead        skipped slot, lost B, skip onto a B, skip onto a short A
pil_skip_bad_a       a tag ahead after a short A, which ends the erased slot
                     and counts one error (ERR_PIL) for the skip
pil_tag_behind       packets behind by 1, 8 and 15
pil_block2           block indices 2 and 15, one with a later slot's tag
status_full          status reader stopped until the FIFO is full and the
                     fifth slot waits, then released
sink_hold            sink held through a whole output phase while two more
                     slots' pilots arrive
reset_mid            reset with a slot's pilots and two slots' outputs in
                     flight, then a new run from tag 0
reset_short_1, _2    power-up reset held low across one or two rising edges
                     from a random state, then one slot
random_1             random legal slots at N = 64
random_2             random legal slots at N = 64 and 128, random sink
random_3             random legal slots at every N
==================== =========================================================

Checker
-------

``dv/checkers/bz_ce_top_chk.sv`` is bound to ``bz_ce_top``. It rebuilds the
synchronizer's two flip-flops on ``rst_n``, and a third flip-flop, set one edge
after their release, marks edge R. Its assertions are:

======================== ======================================================
Assertion                Rule
======================== ======================================================
a_quiet_in_reset         from the edge after A up to R: pready, s_pil_tready,
                         m_chn_tvalid, irq low
a_no_transfer_in_reset   from the edge after A up to R: no pilot beat, channel
                         beat or APB transfer
a_outputs_known          after R: no X on pready, irq, s_pil_tready,
                         m_chn_tvalid
a_no_wait_states         after R: pready high
a_response_known         PSLVERR known, and PRDATA known on reads, at completion
a_unlisted_error         PSLVERR on every address that is not in the map
a_error_read_zero        PRDATA 0 with PSLVERR
a_listed_read_ok         no PSLVERR on a read of a listed register
a_listed_write_ok        no PSLVERR on a listed write other than DESC_PUSH
a_id_value               ID reads 0x43450100
a_apb_setup, a_apb_hold  the testbench's APB master keeps the protocol
a_chn_stable             m_chn held and TVALID kept while stalled
a_chn_known              no X on a channel beat
a_chn_spare_zero         TDATA bits outside the 12-bit fields are 0
a_chn_tag_held           TUSER constant within a packet
a_pil_stable             the pilot source holds a stalled beat
a_pil_valid_known        no X on s_pil_tvalid after R
======================== ======================================================

``dv/checkers/bz_ce_stream_chk.sv``, also bound to ``bz_ce_top``, checks the
pilot stream's input buffer from the ports. It counts the pilot beats since R
and follows the accepted pushes on APB. A pilot packet offered before its
push, as in ``reset_mid`` after the reset, must fill the buffer and only then
see TREADY low.

==================== ==========================================================
Check                Fails when
==================== ==========================================================
``pil_buffer``       ``s_pil_tready`` is low at the edge after R, or low at any
                     later edge before four pilot beats have moved since R
``pil_descriptor``   a fifth beat of a pilot packet with block index 0 or 1
                     moves while its tag is one of the next three tags to be
                     pushed, so that its slot is not queued
==================== ==========================================================

The window of three tags keeps the packet at most 7 ahead of the slot being
framed, which may already have left the queue of four, so the block cannot
take it for a packet that is behind and discard it. Every run prints these
failures with ``[tb] case NAME: CHECK check:`` and counts them in its errors.

Cover points
------------

The checker also counts the same points in plain code, because Verilator runs
no cover action outside its coverage build, and every run prints the counts
on its ``[cover]`` line. Each must be hit by the runs of
``make test-ce-top``:

======================== ======================================================
Cover point              Hit by
======================== ======================================================
c_chn_stall              runs with the random sink, sink_hold
c_pil_stall              every case, because a first beat waits while the
                         ingress reads its TUSER
c_erase_packet           pil_a_again, pil_b_without_a, pil_early_tlast,
                         pil_missing_tlast, pil_tag_ahead, tag_wrap
c_push_refused           desc_refused
c_reset_chn_valid        reset_mid
c_access_over_release    every run at the power-up release, and reset_mid with
                         a seed of 0 modulo 3 after the mid-traffic reset
======================== ======================================================

``dv/checkers/bz_ce_cover_chk.sv``, also bound to ``bz_ce_top``, holds the
cover points below. They are counted only in the coverage build, and ``make
coverage-ce`` fails when one of them is never hit. The last column gives the
runs of ``make test-ce-top`` that hit each point in the simulator.

==================== ======================================= =====================
Cover point          Event                                   Hit by
==================== ======================================= =====================
c_queue_full         QUEUE read with the full bit and level  desc_refused
                     4
c_status_full        valid STATUS read with level 4          status_full
c_held_sink_pilot    pilot beat taken after the sink has     sink_hold
                     held a channel beat for 1,024 cycles
c_counter_max        counter read of 0xFFFF                  cnt_sat
c_tag_wrap           packet with tag 0 after one with tag 15 tag_wrap, cnt_sat
c_packet_n64         full packet at N = 64                   every case but
                                                             zc_roots
c_packet_n128        full packet at N = 128                  sizes, zc_roots,
                                                             fields, delay_edge,
                                                             desc_refused,
                                                             est_sat, weak_user,
                                                             random_2, random_3
c_packet_n256        full packet at N = 256                  sizes, zc_roots
c_push_len_min       accepted push with L = 1                desc_refused, fields
c_push_len_max       accepted push with L = 3N/16            desc_refused, fields,
                                                             delay_edge, threshold
c_push_window_max    accepted push with L + 2^m = N/4        desc_refused, fields,
                                                             sizes, delay_edge,
                                                             threshold
==================== ======================================= =====================

Beyond these, the cases are written to reach every row of the pilot-stream
table of the interface specification and a full status FIFO with the IDFT
waiting.
