Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below came with a failing case that
was worked through the plan step by step. The plan was fixed, and the table
names the test or run that covers each fix. A second round of cases, found
later by reading the plan and the requirements, is in the second table.

Every covering case named here exists and passes on the committed RTL in
``make test``, except the two line-rate switch runs named in the third table,
which are known failures on their backpressure check.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One queue head fed both the loader and the ingress. The first blocks of
       slot S arrive while S-1 is still at the head, so they were framed with
       the wrong N, plane, G and modulations. Waiting for the head instead
       stalled every slot switch by about 27,000 cycles.
     - critical
     - Three queue cursors (loader, ingress, retire). A block copies the
       ingress entry, with its plane, G buffer and slot tag, into its context.
     - Top-level case ``slot_switch``: back-to-back slots that change N,
       modulations, mask and passes while the previous slot's last blocks
       iterate.
   * - 2
     - The paired schedule A1 B1 A2 B2 cannot pair blocks that arrive 4,500
       cycles apart, and strict X/Y turns with in-order final passes deadlock
       when a 4-pass slot is followed by a 1-pass slot.
     - critical
     - The solver issues the oldest pass that may run, final passes in block
       order. Steady order p1(k) p3(k-1) p2(k) p4(k-1), round trip at most
       2,452 cycles.
     - Top-level cases ``throughput`` (full load, latency) and
       ``slot_switch`` (4 to 1 and 4 to 2 on back-to-back slots) with the
       cycle watchdog.
   * - 3
     - Two iteration slots had to hold a block until its final pass was
       demapped, so a new block overwrote a context whose final pass was
       still in the IDFT and demapper.
     - critical
     - Block state is split. The solver side is freed when the final pass
       leaves the solver. A ring of four contexts, whose handle travels with
       each pass, and three sbar buffers hold the demapper side.
     - Top-level case ``throughput`` with modulation changes across slot
       switches, every block's LLRs checked against the model.
   * - 4
     - Pass 1 of a block that reuses an iteration slot read the previous
       block's sbar and rho.
     - serious
     - Pass 1 forces sbar = 0 and rho = 0 whatever the buffers hold.
     - Model tests of pass 1 against MMSE with stale sbar and rho, and the
       top-level cases ``throughput`` and ``slot_switch``, in which every
       iteration slot is reused by later blocks and all LLRs match the
       model.
   * - 5
     - Three z buffers left 160 to 620 cycles of margin when a block's beats
       are spread over the block period.
     - serious
     - Four z buffers.
     - Top-level case ``throughput`` with the antenna source spreading each
       block evenly over 4,500 cycles. No input backpressure.
   * - 6
     - With two G buffers, back-to-back slots needed at least six blocks.
       Shorter slots stalled the input.
     - serious
     - Three G buffers. Minimum four blocks per slot at N = 256.
     - Top-level case ``throughput``, which includes four-block slots.
   * - 7
     - The one-port rule undercounted accesses. The LLR FIFO needs two writes
       and one read per cycle at 256-QAM and sbar two reads and two writes.
     - serious
     - LLR FIFO of four-beat words behind a write staging register. sbar in
       two banks of four-sample words.
     - Top-level case ``throughput`` (all users 256-QAM, always-ready sink)
       with the assertion that the transforms never stall on the LLR FIFO.
   * - 8
     - A lost antenna TLAST merged two blocks and shifted every later block
       into the wrong slot. A dropped radio-unit beat made the lockstep pop
       read a header as payload.
     - critical
     - Slot tag and block index in TUSER. The ingress realigns by tag and
       emits the skipped blocks as erased. Radio-unit frames are length
       checked and resynchronized at TLAST.
     - Top-level cases ``err_ant_tlast`` (lost and early TLAST, extra
       beats) and ``err_ant_tags``, and the distributed cases
       ``dist_drop_z`` and ``dist_drop_g``.
   * - 9
     - The first APB access after reset met registers still held by the
       reset synchronizer, so the write was lost.
     - serious
     - PREADY and every TREADY are driven from the synchronized reset. An
       access that starts in the first cycle after release is extended.
     - Top-level reset test: reset in mid-traffic, then an APB write and a
       stream beat in the first cycle after ``rst_n`` rises.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A radio unit that stops inside a frame, after its header, was never
       late and never gave a length error, so the combiner waited for ever.
     - critical
     - The late limit also applies to payload progress up to TLAST. On expiry
       the block (or for G the slot) is erased, the others' remainders are
       discarded and the stalled stream is discarded through its next TLAST.
     - Distributed case ``dist_stall``: units stop inside a z payload and
       inside a G payload and come back later.
   * - 2
     - One lost channel TLAST made the loader consume the next slot's packet
       and then meet a tag ahead of its entry, with no rule for it.
     - critical
     - A channel packet whose tag is ahead erases the skipped slots and loads
       its own. A packet whose tag is behind is discarded. Both are counted.
     - Top-level case ``err_chn_tlast``.
   * - 3
     - A spurious early TLAST left the rest of the block with the old index.
       It was taken as a short next block, and every later block was shifted
       by one.
     - critical
     - A packet whose first beat carries a tag behind the expected one is
       discarded through TLAST and counted, and the cursor stays.
     - Top-level case ``err_ant_spurious``.
   * - 4
     - A damaged partial-G frame erased one block, and the rest of the slot
       used the bad G.
     - serious
     - A G frame of the wrong length erases every block of its slot. Only a z
       frame of the wrong length erases a single block.
     - Distributed case ``dist_drop_g``.
   * - 5
     - A slot with no active users never retired, because a context and a
       descriptor were freed only at a last LLR.
     - serious
     - A context is freed when its final pass has left the demapper with all
       its LLRs in the FIFO, and a slot retires when its last block is freed,
       whether or not it gave LLRs.
     - Top-level case ``mask_zero``.
   * - 6
     - A full-scale inactive user set the block exponent and cost the active
       users up to four bits of G and z precision.
     - serious
     - The exponent is taken over the diagonals of active users only.
     - Top-level case ``inactive_full`` against the model.

Third review
------------

The third round covered two changes to the plan, three blocks iterating at
N = 64 and 128 and more precision in the radio units' frames, and the cases
that the work on them turned up.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - N = 64, CP = 8, four passes at line rate. With two iteration slots a
       256-cycle pass cannot cover a round trip of about 8N + 260 cycles, so
       the solver idled about 500 cycles of every 1,125-cycle block period
       and the antenna stream was held back 3,171 cycles over 18 blocks. The
       scalars took 36 cycles after the solver's sums against a budget of 10.
     - serious
     - The xbar and sbar buffers split into 256/N parts by their upper
       address bits, which gives up to three iterating blocks at N = 64 and
       128. A buffer split at one N is handed out at another N only when all
       its parts are free. One reciprocal per user brings the scalars to 10
       cycles.
     - ``make measure-perf`` runs ``load_n64``, ``rate_n64_p4`` and
       ``load_n128`` (no backpressure), cover point ``c_three_iterating``,
       the sequencer checker's pool assertions, ``bz_seq@prove`` and
       ``make test-scal``.
   * - 2
     - An N = 256 four-pass slot followed by an N = 64 or N = 128 slot with
       blocks in flight. Oldest-first issue alternated N, and every
       alternation drained both transforms: worst latency 13,774 and 15,904
       cycles.
     - serious
     - After a switch to a smaller N, a block of the new N issues no pass
       until every older block of a larger N has issued the pass before its
       final one. Waiting for the final pass itself put three N = 128 final
       passes back to back (12,747 cycles and LLR FIFO stalls). The
       transforms change N stage by stage behind the last frame of the old N
       instead of draining.
     - Top-level cases ``switch_n256_n64`` and ``switch_n256_n128`` (worst
       latency 11,491 and 11,505 cycles, but the antenna stream is still
       held back, so both are known failures, and ``make measure-switch``
       follows it until it is back on schedule), ``switch_n64_n256``,
       ``switch_n128_n256`` and ``switch_p4_p1_n64``, checker and proof
       property ``a_switch_wait``, ``make test-xform`` runs ``switch8`` and
       ``switch9``.
   * - 3
     - With split buffers, the write-back of p3(k-1) and the read of p2(k)
       can own parts of one physical one-port RAM and meet on one bank in
       the same cycle, a lost write or a wrong read.
     - serious
     - xbar uses the two-port wrapper. The demapper reads and writes the two
       sbar banks on opposite phases whatever the handles, so a shared
       one-port bank sees one access per cycle.
     - Sequencer checker ``a_sb_bank`` and ``a_sb_one_access`` in every run
       (372 shared-buffer cycles in ``rate_n64_p4``), proof property
       ``a_sb_port``.
   * - 4
     - With one exponent per partial-G frame, a user 20 dB down keeps about
       nine bits of partial G on a faded subcarrier: first pass 0.255 dB,
       final pass 0.245 dB at SNR 30 dB with a 20 dB spread. With per-
       subcarrier G alone the first pass still missed (0.118 dB), limited by
       the 16-bit z mantissas. 24-bit G frames (24N + 1 beats) fit in no gap
       between z frames and raise the latency to about 13,400 cycles.
     - serious
     - G frames keep 18N + 1 beats and carry one exponent per subcarrier.
       z frames carry 18-bit parts and one exponent per subcarrier in 5N + 1
       beats. The combiner aligns each subcarrier on its own.
     - ``make measure-accuracy-dist``, ``make measure-perf-dist`` with slots
       of 4, 5 and 14 blocks, distributed cases ``dist_skew``,
       ``dist_exp_clamp`` and ``dist_sizes``.
   * - 5
     - Every unit skips a frame while another unit has sent nothing since
       reset. The frame's timer started only on a header of that frame, so
       it never started and the combiner hung.
     - critical
     - A header of a later frame, or at most one unit not absent, also
       starts the timer, and the progress bound is stated.
     - Distributed case ``dist_skip_first``, checker ``a_wait_progress`` and
       ``a_wait_quick``, ``bz_comb@progress`` (bounded, depth 40).
   * - 6
     - A unit that skipped a slot comes back while the others still discard
       the erased G frame. Its later header started the next frame's timer,
       the draining units were counted late and the next slot was erased.
     - serious
     - A later header starts the timer only while no unit discards, and in
       any case after 18N + 1 cycles.
     - Distributed cases ``dist_absent_early`` and ``dist_discard_hold``.
   * - 7
     - Three units absent while the fourth drains an erased G frame longer
       than LATE_TIMEOUT. The lone-unit start marked the fourth unit absent
       and every queued frame was erased at once, including a slot that all
       four units sent later.
     - serious
     - The lone-unit start is held during a discard in the same way.
     - Distributed cases ``dist_three_absent_hold`` and
       ``dist_three_absent_flush``.
   * - 8
     - The shared constraints give every unit port 700 ps outside the unit, in
       and out. A path between two units with logic on both sides can then
       take up to twice 1,333 ps of the 2,083 ps period, and no unit layout
       times it. The H^H read between the matched filter and the channel
       unit crossed an 860 um die with a 1,536-bit plane multiplexer behind
       an unregistered port and left thousands of picoseconds short.
     - serious
     - The H^H read is registered at both ports of the channel unit, and the
       matched filter waits two more cycles per beat. The constraints now time
       ports against the unit's own clock tree with budgets that compose: 945
       ps before an input and 1,240 ps after an output, so a driver and a
       receiver that both meet them leave 150 ps for the wire. A check script
       reads the routed units' port reports and lists every connection that
       leaves less than 150 ps for the wire. The connections it still lists
       are in the README's known issues.
     - ``make budget-check`` on the routed units, and ``make test-top``,
       ``make measure-perf`` with the longer H^H read.

Channel estimator
-----------------

The estimator's plan was reviewed on its own, with the requirements, the plan
and the detector's channel-stream, descriptor and format sections. The
reviewer worked cases through the plan and found five faults, all fixed in the
plan before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The sink holds ``m_chn_tready`` low during slot 0's output. Slot 1
       waits for the output RAM after its IDFT, and slot 2's pilots are
       accepted because the pilot RAMs are free. Nothing stopped slot 2's
       IDFT from writing its taps and threshold level over slot 1's, so slot
       1's DFT transformed slot 2's taps. Without backpressure, slots 9,000
       cycles apart let the next IDFT overwrite taps the DFT was still
       reading.
     - high
     - Every memory has one owner slot. The next IDFT starts only when the
       DFT of the slot before has read its last tap and no longer needs its
       level, and the next DFT only when the output RAM has been read out.
     - Estimator cases ``sink_hold`` (sink held through a whole output phase
       while two more slots' pilots arrive) and ``back_to_back``, every beat
       against the model. Checker assertions ``a_tap_one_owner``,
       ``a_tap_write_unowned``, ``a_tap_read_owned`` and
       ``a_oram_write_owned`` in every run.
   * - 2
     - One pilot block with eight cyclic shifts gives each user N/8 taps, 32
       at N = 256, which is the customer's prefix. A channel that fills the
       prefix puts its last path into the next user's tap 0, and with
       L = 31 and Q = 1 a 1 % path at delay 31 falls on the noise tap, so
       the noise estimate comes out 33 to 257 times too high.
     - high
     - Two pilot blocks with a cover code (users 0 to 3 send +X +X, users 4
       to 7 +X -X) and cyclic shifts of N/4. Windows of N/4 taps, L up to
       3N/16, noise taps ``[L, L + Q)`` with ``L + Q <= N/4``.
     - ``make measure-ce-accuracy`` with L = N/8 + 1 and paths up to delay
       N/8 at every N, estimator case ``delay_edge`` (last path at N/8) and
       the chained cases of ``make test-ce-chain``.
   * - 3
     - Q11.0 output rounding adds 1/6 LSB^2 per estimate. With ``noise_var``
       0x01A3, N = 256 and L = 8 the twin's error is 3.27 LSB^2, so rounding
       alone put the model 0.22 dB behind an unrounded twin, whatever the
       internal arithmetic does.
     - medium
     - The 0.1 dB target compares against the twin's estimate rounded to
       Q11.0, so it measures the internal arithmetic. The unrounded twin's
       MSE is reported beside it, and the design specification fixes the
       input level.
     - ``make measure-ce-accuracy`` over the full grid, which reports both
       figures.
   * - 4
     - The status entry was to carry the noise estimate, pushed about 2,350
       cycles after the last pilot beat, and the slot's saturation counts,
       known only at the end of the DFT phase 16,000 cycles later. Either
       the counts were lost or the noise target was missed.
     - medium
     - The entry holds the noise estimate, tag and erased flag. Estimate
       saturations go to per-user counters that move as the DFT phase
       writes.
     - Estimator cases ``est_sat`` and ``cnt_sat``, every status entry and
       counter against the model.
   * - 5
     - The latency and rate targets assumed an idle estimator. With one data
       block per slot at N = 256 the next slot's DFT waits for the output
       RAM and its last beat leaves 59,500 cycles after its pilot, and at
       CP = 0 eight block periods (32,000 cycles) are shorter than the DFT
       and output phases (33,084).
     - medium
     - The noise and latency targets hold for slots of eight or more data
       blocks (ten block periods between pilot pairs) at any CP. Shorter
       slots hold the pilot stream back without loss.
     - ``make measure-ce-perf`` (N = 64, 128 and 256, CP = 0 and N/8, eight
       data blocks between slots: backpressure, noise and last-beat
       latency) and estimator case ``back_to_back`` (short slots, no loss).

Downlink precoder
-----------------

The precoder's plan was reviewed in the same way, with the requirements, the
plan and the detector's and estimator's stream and format sections. Five
faults were found and fixed in the plan before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - User mask 0x7F, users 4 to 6 20 dB down, alpha for 30 dB SNR. The
       masked user's diagonal of ``C`` (alpha, or 1 LSB squared) inverts to
       about 2^13 times the strong users' entries and sets the one exponent
       of ``A``, so their 18-bit mantissas keep about 5 bits. The strong
       users lose about 12 dB of SINR, and the masked pivot counts as
       clamped on every subcarrier.
     - critical
     - The masked diagonal takes the normalized block's full-scale mantissa
       after the exponent is set from the active users alone. The masked
       row and column of ``A`` are zeroed, and masked users never set an
       exponent or count as clamped.
     - ``make measure-pc-accuracy`` points with users masked beside a user
       20 dB down at 30 dB SNR, precoder case ``mask_change`` (masks
       changing between back-to-back slots, every beat against the model,
       CLAMP at 0), and the model test of the same slot.
   * - 2
     - Firmware derates all 64 antennas with 64 APB writes while slots run.
       A beta step that starts after the 20th write takes a torn table, and
       if the limiting antenna is among the rest, antennas 20 to 63 transmit
       up to 3 dB above the intended limit for up to 14 blocks.
     - high
     - Pending and committed limit tables with a commit register. Beta
       steps read the committed table. A commit applies from the first beta
       step that starts after it, and one that meets a running step waits
       for its end.
     - Precoder case ``limits_commit`` (the whole table rewritten and
       committed while slots run, with commits in the cycle before a beta
       step, in its first cycle and inside it), every status entry and beat
       against the model. Proof ``bz_pc_ctrl@limit`` and the control
       checker's ``a_l_no_copy_busy``, ``a_l_held`` and ``a_l_release``.
   * - 3
     - N = 64, blocks 5 and later of slot S dropped upstream, so a block
       tagged S+1 ends S early and frees its pair while the antennas unit
       still holds u for the last subcarriers and the sink stalls. The
       channel of S+2 loads into that plane and the last subcarriers go out
       precoded with the channel of S+2. The same happens when a short
       channel packet erases a slot whose subcarriers are still in the
       inverse and the power pass.
     - medium
     - Every kind of end releases a pair only when the symbols unit, the
       antennas unit and its output stage, the inverse and the power pass
       hold no work of the slot. The release travels as a marker behind the
       slot's last beat, and a count of work in flight per pair is asserted
       zero at release.
     - Precoder cases ``early_end_held`` (a slot ended early by a later tag
       with the sink held) and ``chn_short`` (a short channel packet while
       the next channel waits), and the pair assertions of the loader's
       checker in every run.
   * - 4
     - The reciprocal of ``P_a`` and the inverse square root are
       approximate, so rounding beta down could still give a code 0.01 LSB
       too high and exceed ``P_a`` by parts per million, and two antennas
       with close ratios could be ranked wrongly. The exact bound failed on
       a few percent of slots.
     - medium
     - The limiting antenna is found by cross-multiplication, and beta is
       checked by multiplication against every antenna and stepped down one
       code while any check fails.
     - The model test of the exact bound over many random slots, precoder
       case ``limits_close`` (two antennas whose ratios are one code apart,
       both orders), and the testbench's bound check on the RTL's own beta
       in every run.
   * - 5
     - A six-block slot at N = 64 lasts 6,750 cycles, but an N = 256 slot
       after it needs about 16,984 cycles of preparation once the pair
       frees, so the symbol stream stalls for about 10,200 cycles. Six
       blocks at N = 128 before N = 256 leave about 3,500.
     - medium
     - The gapless condition is the slot in use lasting at least
       ``64 N_next`` plus the beta time. The interface states the limit and
       the resulting gap, and the target is split into constant-N and
       N-changing cases.
     - ``make measure-pc-perf`` line-rate runs at each N with six-block
       slots, and the run with N growing and shrinking, which checks the
       gap against the interface's figure and that nothing is lost.

Reset and stream faults
-----------------------

These cases were worked through the released RTL, its constraints and its
layout reports after the design was complete. Each changed the design or the
sign-off, and the fix was reviewed against the same case before it was
merged.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Distributed build, slots A (3 blocks) and B queued. Before A's G
       frame, radio unit 2 sends a two-beat z frame tagged B with block
       index 7. The lane took the header as a later frame, so unit 2 counted
       as having missed every frame of A and B, and all five blocks left
       erased with RU_LATE[2] = 5.
     - high
     - The control unit exports the block count of every queued slot, and
       the lane checks a z header's block index against the slot its tag
       names before the header can count as a later frame. A bad index is a
       framing error of that unit and erases nothing.
     - ``dist_bad_index_now``, ``dist_bad_index_later``,
       ``dist_bad_index_stale`` and the combiner checker's ``a_bad_block``.
   * - 2
     - Distributed build, LATE_TIMEOUT 300, slots A, B and C queued. Unit 0
       alone sends A's G frame, so every unit ends up marked absent. From
       then on every awaited frame was erased at once, and B and C were lost
       although all four units sent them on time.
     - high
     - With all four units absent the awaited frame waits for a header, and
       the first header clears every absent mark, so the frame is timed with
       LATE_TIMEOUT for every unit. The timer's start and the progress bound
       count exactly one present unit, not at most one.
     - ``dist_all_absent``, ``dist_all_absent_gap``,
       ``dist_all_absent_skew``, ``dist_all_absent_one_back``,
       ``dist_three_absent_flush``, the checker's ``a_wait_present`` and
       ``a_absent_return``, and ``bz_comb@progress``.
   * - 3
     - Precoder, four descriptors queued and none taken, then a channel
       packet tagged 5. The loader started its skip only once the packet's
       own descriptor was queued, which a full queue never allows, so the
       block hung with every push refused.
     - critical
     - A packet that is ahead starts the skip at once. The queued slots in
       front are erased as they reach the head, which frees the queue, and
       the packet then waits for its own descriptor.
     - Precoder cases ``chn_ahead_4``, ``chn_ahead_5`` and ``chn_ahead_6``,
       and the model test of a packet ahead of a full queue.
   * - 4
     - Estimator, random power-up state, ``rst_n`` low across one or two
       edges. The DFT's first and keep flags had no reset, so random first
       flags reached the lanes and a lane checker fired after the release.
     - medium
     - Every control register that rides beside an unreset data pipeline
       (valid, first, last, keep, tags, indexes, selects and slot records)
       takes the reset in every unit of the three blocks. Data words stay
       unreset.
     - ``reset_short_1`` and ``reset_short_2`` of the estimator and
       precoder testbenches from eight starting states each, and the
       detector's ``smoke@random@N@short2`` and ``@short3`` runs and
       ``dist_smoke@shortE@N`` runs, sixteen in each build.
   * - 5
     - The estimator feeds the precoder, and the precoder's ``rst_n`` falls
       20 ps before a clock edge. The internal reset cleared asynchronously,
       so ``s_chn_tready`` fell inside the estimator's setup window, and the
       estimator's FIFO pointer and its TVALID could disagree about the
       beat. The same held at every stream port and at PREADY.
     - high
     - The reset synchronizer samples ``rst_n`` at both edges, so the
       internal reset asserts and releases just after a clock edge, and
       every port opens from a flop of its own one edge after the release.
       No unit has a path from its reset to an output port.
     - The port timing monitor of every reset run (``CASE@reset`` of both
       detector builds, ``reset_mid`` of the estimator and precoder), which
       fails a run when a port output changes between edges, and the P12
       mutant proof with the two-edge reset.
   * - 6
     - Every unit layout false-pathed ``rst_n``, which inside a unit is the
       synchronizer's output, so no recovery or removal check and no path
       from the reset was timed, and ``pready = rst_n`` passed untimed.
     - high
     - A unit's ``rst_n`` is timed as a synchronous input. Only the arc into
       the synchronizer's first flop at a top is false. The layout verdict
       includes recovery and removal slack at both corners.
     - ``make pnr-UNIT`` for every unit, whose check reads the recovery and
       removal figures and the count of timed pins.
   * - 7
     - The solver's columns 1 to 7 hold gamma-term and squaring logic that
       column 0 does not, and only column 0 was laid out. The budget check
       passed a connection whose side had no timed path.
     - medium
     - Every column is laid out on its own, each column's ports are timed
       from its own layout, and a receiving port without a timed path fails
       the budget check.
     - ``make pnr-sol_col`` and ``make pnr-sol_col1`` to ``make
       pnr-sol_col7``, and ``make budget-check``.
