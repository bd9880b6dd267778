Downlink precoder test plan
===========================

The precoder is tested at its ports against its Python model, the hardest
unit (the inverse) also on its own, and the other units each have a small
unit testbench for bring-up. Each top-level case is a JSON file in
``dv/tests/cases/pc``. The model's case generator ``dv/pc_model/gen.py`` turns
it into a script, the channel and symbol beats, and the expected antenna
beats, status entries, register values and the per-slot power figures. The
testbench ``bz_pc_tb`` plays the script and compares everything the block
returns. The model and the testbench were written from the interface and
design specifications without reading the RTL.

Model tests
-----------

``make test-pc-model`` runs the pytest suite of ``dv/pc_model``. It checks
the formats and roundings of the design specification on their own, the
inverse against ``scipy.linalg`` together with the error bound of the design
specification, the inverse square root table against its closed form, the
exact power bound ``beta^2 S_ref p_a <= P_a`` over many random slots
(including two antennas whose ratios are one code apart and slots with
masked users beside a user 20 dB down, where CLAMP must stay 0), the limiting
antenna at 98 % of its limit or more, and the port rules of the interface
(every tag and length rule, a full queue, refused descriptors and limits, the
commit timing, status overflow and the counters).

Unit testbenches
----------------

============== ===================== ================================================
Unit           Target                Checks
============== ===================== ================================================
bz_pc_inv      ``make test-pc-inv``  A words and clamp bits of 1,000 model vectors
                                     (random, near-singular, alpha = 0 with a user
                                     20 dB down, masked users) bit-exact, at full
                                     rate and with gaps, and the error bound of the
                                     design specification on the RTL's own words
bz_pc_load     ``make test-pc-load`` Gram words bit-exact against the model, tokens,
                                     slot records, ERR_CHN, every plane read
bz_pc_pow      ``make test-pc-pow``  every status entry, beta per pair, the
                                     accumulators and R against the model, ties,
                                     step-downs, saturating A words
bz_pc_sym,     ``make test-pc-sym``  output beats of both units together against
bz_pc_ant                            the model, framing errors, releases and
                                     saturations
============== ===================== ================================================

Top-level testbench
-------------------

``bz_pc_tb`` in ``dv/pc_tb`` is module-based SystemVerilog. It contains an
APB master (the detector's ``bz_tb_apb_master``) that runs the script, a
channel source and a symbol source that send their packets on their own
(paced at the script's span, or in bursts), an antenna sink (always ready,
random, or held in stretches of up to 2,000 cycles), a status reader, and a
scoreboard of every antenna beat, status entry and checked register. The
scoreboard also checks the RTL's own beta of every loaded slot against the
model's accumulators: every antenna must meet ``bm^2 acc[a] 2^z <= P[a]``,
the limiting antenna must be the one cross-multiplication picks, and it must
be loaded to 98 % of its limit or more. Every run starts the block from a
random initial state with every checker bound, and has a cycle watchdog.
The power-up reset is held low across twelve rising edges, or as many as the
case's ``power_reset_edges`` gives. The short ones catch a flop that relies
on its initial value or on a long reset, which shows only on some starting
states, so those cases run from eight seeds.

A commit at the start of a beta step needs the step's first cycle, which is
not seen at the ports, and whose distance from the slot's last channel beat
varies by about 60 cycles with the loader's traffic. The testbench watches
the top's ``pow_beta_busy`` wire (``PC_TB_BETA_BUSY`` in ``dv/pc_tb/tb.mk``),
records the starts it sees, and the make rule runs the case again with those
starts until every commit lands where the case aims it (up to four runs,
three for ``limits_commit``). Only the last run is judged.

A run passes when the simulator exits 0 and the testbench prints
``case NAME: PASSED``. ``make test-pc-top`` runs every case once with the
sink and symbol pacing of its ``meta.json`` and the extra runs of
``PC_EXTRA_RUNS``, which give cases the other sinks and bursty symbols and
take ``reset_mid`` through its release offsets and the short power-up
resets through seeds 2 to 8. ``make measure-pc-perf`` runs
the line-rate cases of ``dv/tests/cases/pc/perf`` and judges the targets of
the interface specification (section Performance).

In ``reset_mid`` the channel and symbol sources keep offering beats until
edge A, the second edge that samples ``rst_n`` low. ``rst_n`` is released
0.3 ns after an edge, so R is the third edge after the release, and the ID
read started 0, 1 or 2 edges after the release must complete at edge
``max(4, start + 2)``. The detector's reset monitor also runs in this case
(see the detector's test plan, section Reset runs). It fails the run when
``pready``, ``pslverr``, ``irq``, a TREADY or ``m_ant_tvalid`` changes between
clock edges, when any of them but ``pslverr`` is high from the edge after A up
to R, or when ``pready`` is low after R.

Cases
-----

==================== =========================================================
Case                 Checks
==================== =========================================================
every_n              slots at N = 64, 128 and 256 back to back
mask_change          masks changing between back-to-back slots, among them
                     0x7F with users 4 to 6 20 dB down and alpha for 30 dB,
                     CLAMP at 0
alpha_zero           alpha = 0 at N = 64 and 128, a user 20 dB down
weak_user            a user 20 dB down, then a 20 dB spread
limits_binding       limits differing per antenna with one binding
limits_close         two antennas whose ratios are one limit code apart,
                     both orders
limits_commit        the whole table rewritten and committed while slots run,
                     commits in the cycle before a beta step, in its first
                     cycle and inside it
chn_short            a short channel packet while the next channel waits, and
                     a long one
chn_erase            the estimator's one-beat erase packet
chn_tags             channel tag ahead (two slots erased) and behind
chn_ahead_4, _5, _6  a channel packet of tag 4, 5 or 6 offered while the
                     queue holds tags 0 to 3: the four slots are erased at
                     once, which frees the queue, the later slots in front
                     are erased as they are pushed, and the packet loads its
                     own slot, with ERR_CHN at 1
sym_tags             symbol tag ahead ends a slot early, tag behind discarded
sym_blocks           block index ahead and behind, a block at or past the
                     block count, short and long blocks
early_end_held       a slot ended early by a later tag with the sink held,
                     and the next slot loading into the freed pair
sink_hold_block      the sink held through a whole block while the next
                     slot's channel arrives
n_change             N growing and shrinking between slots
desc_refused         a full queue, refused descriptors and a zero limit
status_full          the status reader held over six slots, two entries
                     dropped and counted
tag_wrap             twenty slots, tags wrapping, an erased slot after the
                     wrap
out_sat              full-scale output, OUT_SAT counted, none in erased
                     blocks
regs                 the register map, reset values, unlisted addresses,
                     counter clears, IRQ_ENABLE and the interrupt line
reset_mid            reset in mid-slot, in a cycle in which a channel or
                     symbol beat moves in and an antenna beat is offered,
                     then an APB access and a beat on each stream in the
                     first cycle after reset ends
reset_short_1, _2    power-up reset held low across one or two rising edges,
                     then one slot, from eight starting states each (one
                     edge is below the interface's minimum and is kept as
                     the harder case)
mixed                random slots drawn on the seed
mixed_long           sixteen random slots at every N with up to six blocks,
                     limits spread over 10 dB, three descriptors ahead
mixed_damage         random slots with an erase packet, a channel packet and
                     a symbol packet with a tag behind between them
damage_201, _205,    random slots, each with one kind of stream damage drawn
_210                 on the seed (written by ``dv/pc_tb/damage_cases.py``)
cnt_sat              OUT_SAT stopping at 0xFFFF, CNT_SAT set, a write clearing
                     the counter
==================== =========================================================

The line-rate cases ``perf/rate_n64``, ``perf/rate_n128`` and
``perf/rate_n256`` send 50 blocks in slots of six at one N with the channel
always valid and a ready sink, and ``perf/n_change`` changes N between slots
at line rate.

Chained test
------------

``make test-pc-chain`` runs the channel estimator into the precoder, the
estimator's ``m_chn`` driving the precoder's ``s_chn`` directly
(``dv/pc_chain``). Its firmware reads each slot's estimator status entry and
sets the precoder's alpha from the noise estimate (``alpha = 8 noise_var``,
0 for an erased slot) before it pushes the precoder's descriptor. Every
channel beat between the blocks, every status entry of both blocks and every
antenna beat is checked against the two models chained. The cases change N
and masks between slots, and each of ``mixed`` and ``n256`` has a pilot slot
that the estimator erases, which reaches the precoder as the one-beat erase
packet.

Checkers
--------

``dv/checkers/bz_pc_top_chk.sv`` sees only the ports. It checks the ports in
reset and after R (``a_quiet_in_reset``, ``a_no_transfer_in_reset``,
``a_outputs_known``, ``a_no_wait_states``), the APB responses and register
map (``a_response_known``, ``a_unlisted_error``, ``a_error_read_zero``,
``a_listed_read_ok``, ``a_listed_write_ok``, ``a_zero_limit_refused``,
``a_read_only_write_ok``, ``a_id_value``, ``a_spare_bits_zero``), the
testbench's own APB and stream behaviour, and the antenna stream
(``a_ant_stable``, ``a_ant_known``, ``a_ant_user_held``, ``a_ant_last_user``,
``a_ant_erased_zero``, ``a_ant_packet_length``). Each unit has its own bound
checker in ``dv/checkers`` (``bz_pc_ctrl_chk``, ``bz_pc_load_chk``,
``bz_pc_pow_chk``, ``bz_pc_sym_chk``, ``bz_pc_ant_chk``) with its handshakes,
FIFOs, pair ownership, one access per one-port bank and the simulation copies
of the proofs of ``make formal-pc``.

``dv/checkers/bz_pc_stream_chk.sv`` is bound to ``bz_pc_top`` as well and
checks when the input streams may move, which the scoreboard cannot see. It
follows the accepted pushes on APB and the loader's expected slot on the
channel stream by the tag rules of the interface. On the symbol and antenna
streams it follows the expected block while every packet is that block at its
length. The checks that compare the streams stop for the rest of the run at
the first packet, or first beat offered, that is out of order.

==================== ==========================================================
Check                Fails when
==================== ==========================================================
``chn_descriptor``   the first beat of a channel packet moves while its tag
                     names a slot 0 to 7 ahead of the loader's expected slot
                     that has not been pushed
``chn_discard``      a beat of a channel packet being discarded (tag behind,
                     or past beat 64N) is held once a discarded beat of it has
                     moved
``sym_discard``      a symbol beat past beat N is held once a beat past N of
                     the same packet has moved, N being that of the latest
                     slot pushed with the packet's tag
``chn_pair``         the first beat of slot k's channel moves at or before the
                     edge of the last antenna beat of slot k - 2, which owns
                     the pair that slot k needs
``sym_beta``         a symbol beat after the first of a block moves at or
                     before the edge of its slot's last channel beat, before
                     which the slot's beta step cannot have finished
==================== ==========================================================

For example, in ``every_n`` slot 2's channel may start only after the last
antenna beat of slot 0, and the second symbol beat of each block only after
its slot's last channel beat. Every run prints these failures with
``[tb] case NAME: CHECK check:`` and counts them in its errors.

Cover points
------------

``dv/checkers/bz_pc_cover_chk.sv`` is bound to ``bz_pc_top``. ``make
coverage-pc`` fails when one of its points is never hit over the runs of
``make test-pc-top``. The last column names the cases written to reach each
point. The coverage report gives the total count of each point over all runs,
not the runs that hit it.

======================== ================================================ ===================
Cover point              Event                                            Aimed at by
======================== ================================================ ===================
c_slot_erased_entry      erased status entry pushed                       chn_short, chn_erase,
                                                                          chn_tags, tag_wrap
c_slot_beta_entry        status entry with beta pushed                    every case
c_chn_error              ERR_CHN event                                    chn_short, chn_erase,
                                                                          chn_tags
c_sym_error              ERR_SYM event                                    sym_tags, sym_blocks
c_sym_skip_many          several blocks skipped at once                   sym_tags, early_end_held
c_out_saturation         an output part saturated                         out_sat
c_status_drop            status entry dropped on a full FIFO              status_full
c_commit_in_step         commit while a beta step runs                    limits_commit
c_commit_held_release    held commit copied after the step                limits_commit
c_beta_step_down         a failed check round, beta steps down            limits_close, mixed
c_both_pairs_prepared    both pairs hold a slot with beta                 every_n, mixed
c_queue_full             four descriptors queued                          desc_refused
c_erased_block_beat      erased flag on a beat before TLAST               chn_erase, tag_wrap
c_n_grows, c_n_shrinks   N changing between slots                         every_n, n_change
c_tag_wraps              slot tag 0 after 15                              tag_wrap
======================== ================================================ ===================
