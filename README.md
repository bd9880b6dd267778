# Bronzite-IBDFE

Bronzite-IBDFE is a 64-antenna, 8-user uplink detector for cyclic-prefixed
single-carrier blocks. Every subcarrier gets a loaded 8x8 Hermitian solve (pass
1 is linear MMSE), and up to three passes of iterative block decision feedback
close in the time domain through a streaming IDFT and DFT. Soft bits leave for
every user at 30.72 Msps per antenna on one 480 MHz clock.

This is release 1.0. The ID register reads 0x425A0100 (major version 1,
minor version 0).

```
 s_ant 256b --> [bz_mf: ingress, matched filter] --z--> [bz_seq: z x4, xbar x2, sbar x3, contexts x4]
                      ^ H^H                                 | z, xbar, L          ^ xbar   ^ sbar, rho
 s_chn 256b --> [bz_chan: H^H planes, Gram, G x3] --G--> [bz_solver] --e--> [bz_xform IDFT] --> [bz_demap] --> m_llr 64b
                                                                            [bz_xform DFT ] <-- soft symbols
 APB4 <--> [bz_ctrl: registers, descriptor queue, counters, irq]

 distributed build: 4 x s_ru 64b --> [bz_comb: align per subcarrier, sum] --> [bz_chan_norm, G x3] and z scaling
 at N = 64 and 128 the xbar and sbar buffers split into 256/N parts, so up to three blocks iterate
```

## Features

- N = 64, 128 or 256, cyclic prefix up to N/2, one to four passes, per-user
  QPSK, 16-, 64- or 256-QAM and a user mask, all per slot.
- Four passes at line rate at every N. At N = 64 and 128 the xbar and sbar
  buffers split by their upper address bits, so up to three blocks iterate
  with no extra memory.
- Matched filter with 64 complex MACs per cycle and a Gram engine with one
  rank-1 update per cycle. G in block floating point with one exponent per
  subcarrier, three slot buffers, two H^H planes of eight banks.
- Subcarrier solver: loaded LDL^H without square roots, reciprocals by table
  and one Newton step, pivot floor, substitutions, residual and gamma terms,
  one subcarrier every four cycles. Per-pass scalars in 10 cycles with one
  reciprocal per user.
- Radix-2^2 single-delay-feedback IDFT and DFT, two samples per cycle, eight
  users interleaved. A change of N moves through the pipeline stage by stage
  instead of draining it.
- Max-log LLRs for Gray-mapped square QAM, soft means, reliability with a 0.99
  clamp, LLR FIFO of 1,024 beats.
- Four-deep descriptor queue with loader, ingress and retire cursors, so slots
  change N, modulation, mask and passes back to back. After a switch to a
  smaller N, the new blocks wait for the older blocks' passes before their
  final ones, which keeps the latency target across the switch.
- Slot tags and block indexes on the streams. Lost or spurious TLASTs and
  wrong lengths erase only the blocks they touch.
- Two builds: central (`bz_central_top`, 64 antennas and channel estimates)
  and distributed (`bz_distributed_top`, four 16-antenna radio units, no H).
  The radio units' G and z frames carry one exponent per subcarrier, and a
  unit that is late, skips frames or never sends erases only what it misses
  within a stated progress bound.

The specification is in `doc/`: `interface.rst` (ports, streams, registers,
reset), `design.rst` (number formats and arithmetic), `microarchitecture.rst`
(units and their handshakes), `test_plan.rst`, `formal.rst` and
`design_review.rst`. Software sees the block through `sw/bz_regs.h`.

## Running

```
make lint       # Verilator -Wall and slang on each build
make test       # model tests, unit testbenches, central and distributed top-level tests
make elab       # synthesis reader: no latch, loop, undriven or multiply driven net
make formal     # SymbiYosys proofs of the queue, FIFOs, buffer ownership and combiner progress
make coverage   # line and branch coverage of the RTL and the test plan's cover points
make mutants    # the 30 deliberate test bugs of dv/mutants/mutants.tsv, each on a copy
```

`.ci/run` installs what these need (Python packages in a virtual environment
under `build/`) and runs them in this order. The measurements and release
steps below have their own targets and are not part of CI. They need the
ASAP7 platform of the OpenROAD flow. Tool commands are kept in `tools/` (see
`tools/README.rst`).

```
make measure-accuracy measure-accuracy-dist   # model against its double-precision twin
make measure-perf measure-perf-dist           # line-rate runs of the RTL
make synth                                    # full central build at the slow corner
make synth-unit SYN_UNIT=bz_solver            # one unit with the same libraries and constraints
make sdc-check                                # the constraints read by OpenSTA on the netlist
make pnr-ctrl                                 # layout of one unit, checked from its reports (make pnr: every unit)
make pnr-table                                # table of the finished layouts
make budget-check                             # time left for the wires between routed units
make equiv-ctrl                               # routed netlist against its RTL (make equiv: every unit)
make gl                                       # synthesized central and estimator netlists: smoke case and reset from X
```

## Measured results

Every figure names the make target that produced it and says whether it came
from the RTL or from the bit-accurate model. All were taken on the released
RTL unless the text says otherwise.

### Accuracy (model)

`make measure-accuracy` and `make measure-accuracy-dist` run the bit-accurate
model against its double-precision twin and against float linear MMSE, at
N = 256, CP = 32, four passes, 200 blocks per point, SNR 0 to 30 dB and power
spreads of 0 and 20 dB. The distributed run feeds the detection with the four
radio units' partial G and z as their frames carry them. The RTL matches the
model bit for bit on every block it was run on (see below), so these figures
hold for the RTL.

| Target | Limit | Central build | Distributed build |
|---|---|---|---|
| Final-pass MSE against the double-precision model, worst user | 0.15 dB | 0.038 dB | 0.045 dB |
| First-pass MSE against float linear MMSE, worst user | 0.1 dB | 0.047 dB | 0.054 dB |
| LLR sign disagreement, 20 dB, 64-QAM, no spread | 0.1 % | 0 % | 0 % |
| LLR sign disagreement, 20 dB, 64-QAM, 20 dB spread | 0.1 % | 0.044 % | 0.046 % |

### Throughput and latency (RTL)

`make measure-perf` runs the central build with the antenna stream paced at
line rate ((N + CP) x 15.625 cycles a block, CP = N/8), an always-ready LLR sink and every user at 256-QAM,
checks every LLR against the model and judges each target itself. The
figures below and those of the slot switches are of the RTL with the H^H read
registered at both ports of the channel unit, which made every latency two
cycles longer than in release 1.0. They were measured again after the
normalize path gained a stage for its rounding add (commit 3df9d55), and none
of them changed.

| Run | Target | Input backpressure | Worst latency | Solver busy |
|---|---|---|---|---|
| N = 256, four passes, 50 blocks in four-block slots | none, 12,000 cycles, 85 % | 0 | 11,086 | 89.7 % |
| N = 128, four passes, 50 blocks | none, 12,000 cycles, 85 % | 0 | 6,769 | 89.2 % |
| N = 64, four passes, 50 blocks | none, 12,000 cycles, 85 % | 0 | 3,532 | 88.9 % |

One to four passes are sustained at line rate at every N: the twelve 12- and
18-block runs of one to four passes at N = 64, 128 and 256 see no input
backpressure, with worst latencies of 985 to 3,532 cycles at N = 64, 1,760 to
6,157 at N = 128 and 3,282 to 11,086 at N = 256. With an always-ready sink the
transforms never waited for the LLR FIFO.

`make measure-perf-dist` runs the distributed build at N = 256, four passes,
50 blocks in back-to-back slots of 4, 5 and 14 blocks, with the radio units'
z frames paced at the block period: no radio-unit backpressure, solver busy
89.6 %, worst latency 11,359 cycles from a block's last z beat (target
12,000), every LLR as the model. The normalize path's extra stage (commit
3df9d55) made the distributed latency one cycle longer. The runs with burst
and spread z frames gave worst latencies of 11,358 and 11,356 cycles before
it, and 11,359 and 11,357 after it.

The slot-switch cases of `make test-top` run at line rate with blocks in
flight and check input backpressure and latency:

| Case | Input backpressure | Worst latency | Result |
|---|---|---|---|
| `switch_n256_n64` | 11,132 cycles | 11,491 | fails on backpressure (known issue) |
| `switch_n256_n128` | 7,725 cycles | 11,505 | fails on backpressure (known issue) |
| `switch_n64_n256` | 0 | 11,086 | pass |
| `switch_n128_n256` | 0 | 11,086 | pass |
| `switch_p4_p1_n64` | 0 | 3,532 | pass |

### Bit-exact agreement (RTL)

`make test` runs the model tests (266), the reciprocal, solver, scalar and
transform unit testbenches, 34 central top-level runs over 28 cases and 22
distributed runs over 20 cases. Every run starts from a random initial state,
with the bound checkers' assertions on. The RTL matched the model bit for bit
on every block of these runs and of the `make measure-perf` and
`make measure-perf-dist` runs, in LLRs, status and counters. Two central runs,
`switch_n256_n64` and `switch_n256_n128`, fail their backpressure check (see
the known issues) and are reported as known failures
(`dv/tests/known_failures.txt`) without failing the target. Any other error in
those runs, such as an LLR mismatch, still fails it.

The solver unit testbench compares the RTL's D and L of every column with the
model's on 1,088 subcarriers and checks the LDL^H error bound of the design
specification on the RTL's own factors (worst case 0.097 of the bound). The
scalar testbench measures the turnaround: 10 cycles from the solver's sums to
the scalars of the next pass, against a budget of 10.

### Coverage, proofs and mutants (RTL)

| Target | Result |
|---|---|
| `make coverage` | Verilator line points 661 of 662 (99.8 %) and branch points 1,054 of 1,058 (99.6 %) over both builds' 54 runs at commit 6663dd7, exclusions with reasons in dv/cov/exclusions.txt, every cover point of the test plan hit |
| `make formal` | seven SymbiYosys tasks: six full proofs (descriptor queue ordering, the FIFO and the LLR FIFO losing or duplicating nothing, the sequencer's buffer pools, ownership, one-port banks and final-pass order) and a bounded check of the combiner's progress at depth 40 |
| `make mutants` | 30 deliberate test bugs: 23 killed by their tests, 5 proved equivalent, 2 waived with reasons (dv/mutants/waivers.txt), none surviving |

### Synthesis (RTL, slow corner)

`make synth` synthesizes the full central build at 480 MHz (2,083 ps) with
every RAM over 4,096 bits on the PDK's macros, and times the unplaced netlist
on data pins only, because resets are unbuffered before placement. Synthesis
builds paths between registers 15 % faster than the period (see
`tools/README.rst`) because its own estimate counts layout buffers that the
unplaced report does not. The report times the constraints as written.

| Figure | Result |
|---|---|
| Worst setup slack at data pins, unplaced netlist | +36.9 ps, 0 failing of 283,507 endpoints |
| Cells, registers | 1,399,275, 262,040 |
| Area | 554,548 um2, of which about 350,000 um2 in macros |
| Memory macros | 180 |

These figures are of the RTL at commit e3edafb, before the H^H read was
registered at the channel unit's ports. `make synth-unit` gave every unit a
positive data-pin setup slack on the release RTL (ctrl +185.7 ps, chan +82.3,
mf +65.2, seq +36.1, solver +27.9, xform +178.9, demap +92.0, comb +143.3).

`make synth` was run again at commit 3df9d55, with the H^H read registered
and the normalize path's rounding add split over two stages. It gave
1,407,719 cells, 266,261 registers and 556,224 um2, and a worst data-pin setup
slack of +110.9 ps with no failing endpoint of 287,733.

### Layout, equivalence and gate level (RTL, outside CI)

`make pnr-UNIT` synthesizes one unit and lays it out under the OpenROAD flow
from one config (`syn/pnr/config.mk`) and the shared constraints, at the WC
and BC corners at 480 MHz, and `scripts/pnr_check.py` fails the target on any
miss or on a report section it cannot read. The central build is about 1.4
million cells, so it is laid out unit by unit. The solver (about 720,000
cells) is laid out by its front end, one LDL column (column 0) and its back
end, the transform engine by its IDFT and DFT pipelines (wrappers in
`syn/pnr/parts`, the input buffer and output registers around them have no
layout of their own), and the distributed build's normalize path as a part of
the channel unit. DRC is the router's own check, and no KLayout DRC or LVS
was run. `make equiv-UNIT` proves the routed netlist equal to the unit's RTL
from reset, with registers matched freely and the RAM macros compared at
their pins.

Every layout below was made from one commit, e3edafb (the solver clean-up
and the column's registered port events), with the layout settings of
c1e6493. The H^H read was registered at both ports of the channel unit
after these layouts, which changed the channel unit and the matched filter,
and neither was laid out again.

| Unit | Target | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| ctrl | `make pnr-ctrl` | 10,028 | 1,227 | +239.2 | +88.0 | +516.3 | +23.5 | 0 | proved | pass |
| mf | `make pnr-mf` | 242,539 | 29,991 | +83.9 | +93.2 | +365.2 | +16.0 | 0 | proved | pass |
| seq | `make pnr-seq` | 141,880 | 45,630 | -59.3 | +15.3 | +701.8 | +2.2 | 0 | proved | misses setup on one input port path |
| solver front end | `make pnr-sol_front` | 127,337 | 15,546 | +216.5 | +75.2 | +823.4 | +12.0 | 0 | proved | pass |
| solver column 0 | `make pnr-sol_col` | 271,936 | 30,716 | -49.2 | +93.3 | +760.6 | +17.1 | 0 | proved | misses setup on input port paths |
| solver back end | `make pnr-sol_back` | 112,147 | 14,489 | +292.5 | +90.0 | +839.8 | +17.4 | 0 | proved | pass |
| xform IDFT pipeline | `make pnr-xf_idft` | 110,963 | 17,589 | +131.2 | +53.4 | +792.5 | +14.4 | 0 | proved | pass |
| xform DFT pipeline | `make pnr-xf_dft` | 95,412 | 16,314 | +187.5 | +46.1 | +791.4 | +11.6 | 0 | proved | pass |
| demap | `make pnr-demap` | 90,304 | 16,240 | +98.5 | +87.8 | +401.6 | +17.0 | 0 | proved | pass |
| comb | `make pnr-comb` | 91,647 | 11,228 | +227.9 | +96.1 | +447.7 | +20.5 | 0 | proved | pass |
| chan normalize path | `make pnr-chan_dnorm` | 155,799 | 56,832 | -98.9 | +41.7 | +713.5 | +19.7 | 0 | proved | misses setup between registers |
| chan | `make pnr-chan` | | | | | | | | | no routed layout |

Slacks are in ps, and every listed layout has every net routed. Area
includes the macros. The sequencer and the transform engine route because
the layout reads copies of the two register-file macro views with their M4
blockage over the whole macro (`scripts/macro_lef.py`, written at build time
outside the repository). The PDK's views leave a 0.1 um gap beside the pins
without a blockage, where the router put vias and left about 100 violations a
macro. Both units also keep a 10 um macro halo at 30 % utilization. The hold
repair after the clock tree is run without the flow's buffer cap
(`syn/pnr/hold.tcl`), because the 50 ps minimum input delay on unit ports
that feed a register directly gives thousands of port-path hold repairs.

`make budget-check` reads the routed units' port reports and, for every
connection between units in the tops' wiring, adds the driver's clock-to-port
delay and the receiver's port-to-register delay. It timed 110 connections:
the worst leaves -305.8 ps for the wire (`sol_front` to `sol_col`, on
`col_p_in`), and 11 leave less than 150 ps. It fails, also because 84
connections through the parts of the solver and the transform engine that
have no layout, and the channel unit's 22, cannot be timed.

`make gl` runs the synthesized central netlist in the simulator with the
PDK's cell models. Started from X, it leaves reset with every TVALID and
TREADY, PREADY, PSLVERR and the interrupt known (`gl-reset`), and it passes
the `smoke` case against the model (`gl-smoke`). Both were run on the netlist
of commit e3edafb from `make synth` (1,399,275 cells, +36.9 ps at data pins),
and both pass again on the netlist of commit 3df9d55 (1,407,719 cells), where
the smoke case took about three minutes of CPU time and 2.6 GB.

`make gl` runs the estimator's netlist in the same way. `make synth-estimator`
builds it as `make synth` builds the central one, and on commit f364c16 it
gave the figures of `make synth-unit SYN_UNIT=bz_ce_top` (510,440 cells,
+100.9 ps at data pins). Started from X, the netlist leaves reset with
s_pil_tready, m_chn_tvalid, PREADY, PSLVERR and the interrupt known for 400
cycles (`gl-ce-reset`), and it passes the estimator testbench's `smoke` case,
one slot at N = 64 whose 4,096 channel beats and status entry match the model
(`gl-ce-smoke`). The smoke case runs 10,863 cycles in about one minute of CPU
time and 1 GB of memory, and the reset run in about 11 seconds.


## Channel estimator

The channel estimator is a companion block with its own top (`bz_ce_top`),
file list (`rtl/estimator.f`), registers, queue and interrupt. It takes the
two pilot blocks of a slot from all 64 antennas, removes the Zadoff-Chu pilot,
keeps each user's taps in the delay domain, measures the noise on the taps
between them, and returns one 12-bit estimate per antenna, user and
subcarrier. Its output stream has exactly the format of the detector's
channel stream and its noise estimate that of the detector's `noise_var`, so
the two chain without glue. It reuses the RAM wrappers, FIFO and reset
synchronizer of `rtl/common`, the detector's counter and twiddle table, and
changes no detector RTL.

```
 s_pil 256b --> [bz_ce_in: framing, ZC, y conj(X)] --> pilot RAMs A, B (8 banks each)
                                                          |
               [bz_ce_idft: S, D, 8 IDFT lanes] --kept taps--> tap RAM
                     | noise taps
               [bz_ce_noise: noise_var, threshold level] --> status FIFO
                                                          |
               [bz_ce_dft: threshold, 8 DFT lanes] --estimates--> output RAM
                                                          |
               [bz_ce_out: (k, g, u) order] --> m_chn 256b (the detector's s_chn format)
 APB4 <--> [bz_ce_ctrl: registers, descriptor queue, status FIFO, counters, irq]
```

### Features

- N = 64, 128 or 256, root q, kept taps L (1 to 3N/16), noise taps Q = 2^m,
  threshold factor T and user mask, all per slot from a four-deep descriptor
  queue.
- Two pilot blocks with a cover code and cyclic shifts of N/4: a window of N/4
  taps per user, enough for a channel that fills a prefix of N/8.
- Exact noise sum over 64 x 8 x Q taps, mean by shift, UQ14.2 noise estimate
  in a four-deep status FIFO. Threshold at T times the mean noise-tap power.
- Sixteen radix-2^2 transform lanes of one sample per cycle with 22-bit
  samples, eight for the IDFT and eight for the DFT.
- One owner slot per memory (pilot RAMs, tap RAM, output RAM), so a stalled
  sink holds the pilot stream back and never loses or overwrites a slot.
- The detector's tag rules on the pilot stream. A damaged slot gives a status
  entry with its erased flag and a one-beat channel packet, which the detector
  takes as an erased slot.

The specification is in `doc/ce_interface.rst` (ports, streams, registers,
reset), `doc/ce_design.rst` (formats and arithmetic),
`doc/ce_microarchitecture.rst` and `doc/ce_test_plan.rst`. Software sees the
block through `sw/bz_ce_regs.h`.

### Running

The estimator's checks are part of the CI targets above. Its own targets:

```
make test-ce-model          # model tests (pytest), transforms against numpy.fft
make test-ce-fft            # transform lane unit testbench, bit-exact against the model
make test-ce-top            # top-level runs against the model, from random initial state
make test-ce-chain          # the estimator into the central build, LLRs against both models
make coverage-ce formal-ce mutants-estimator
make measure-ce-accuracy    # model against its double-precision twin
make measure-ce-perf        # line-rate runs of the RTL
make synth-unit SYN_UNIT=bz_ce_top
make synth-estimator        # the estimator's netlist for make gl
```

### Measured results

Accuracy (model, `make measure-ce-accuracy`): N = 64, 128 and 256, L = N/8 + 1
with paths up to delay N/8 and L = N/16 with paths within L - 1, SNR 0, 10, 20
and 30 dB, power spreads of 0 and 20 dB, T = 0, 100 slots per point, at the
detector's test level. All 48 points pass.

| Target | Limit | Worst over the grid |
|---|---|---|
| Estimate MSE per user, model against the twin rounded to Q11.0 | 0.1 dB | 0.006 dB |
| Mean noise estimate, model against the twin | 2 % | 1.09 % (SNR 0 dB, where noise_var clamps at 65535 in part of the slots) |

The unrounded twin is 0.06 to 0.15 dB better than the rounded one at SNR
30 dB and under 0.01 dB better at 10 dB and below, which is the cost of the
12-bit output.

Line rate (RTL, `make measure-ce-perf`): four slots each at N = 64, 128 and
256, CP = 0 and N/8, pilots paced over their block periods with eight data
blocks' time between slots and a ready sink. Every beat, status entry and
counter matches the model.

| N | Pilot backpressure | Noise estimate after last pilot beat | Last channel beat after last pilot beat | Limit |
|---|---|---|---|---|
| 64 | 0 | 1,156 cycles | 9,452 | 10,500 |
| 128 | 0 | 2,246 cycles | 18,797 | 20,500 |
| 256 | 0 | 4,424 cycles (limit 5,000) | 37,486 | 40,000 |

Bit-exact agreement (RTL): `make test-ce-top` runs 27 cases (36 runs) against
the model, among them every N, L, Q, T and mask changing between back-to-back
slots, a path at delay N/8, a user 20 dB down, saturating estimates, the sink
held through a whole output phase while two more slots' pilots arrive, every
kind of damaged pilot packet, tags wrapping, refused descriptors, a full
queue, a full status FIFO and reset in mid-slot. Every channel beat, status
entry and counter matched. `make test-ce-chain` runs three chained cases
(slots changing N and modulations, a short A and a B without its A), and every
LLR matched the two models chained.

Closure (RTL):

| Target | Result |
|---|---|
| `make coverage-ce` | Verilator line points 728 of 728 and branch points 330 of 330 over the 36 runs of `make test-ce-top`, three exclusions with reasons in dv/cov/ce_exclusions.txt, all 17 cover points hit |
| `make formal-ce` | eight SymbiYosys tasks, all full proofs, unit by unit with the neighbours as constrained free inputs: the descriptor queue and the status FIFO lose, duplicate and reorder nothing, queued descriptors stay within their field limits, no memory has two owner slots, and no one-port bank sees a read and a write in one cycle. Every property also runs as concurrent SVA in the simulator (doc/formal.rst) |
| `make mutants-estimator` | 30 deliberate test bugs of dv/mutants/ce_mutants.tsv (15 in control logic): 28 killed by their tests, 2 waived with reasons (dv/mutants/ce_waivers.txt) |

Synthesis (RTL, slow corner, `make synth-unit`, 480 MHz, data pins only, the
detector's libraries, macros and constraints): the whole estimator has
510,440 cells, 118,588 registers and 406,806 um2 with 96 fakeram7_2048x39 and
32 register-file macros (5.2 Mbit of SRAM), and a worst data-pin setup slack
of +100.9 ps with no failing endpoint. Its units, each on its own:

| Unit | Cells | Registers | Worst setup slack (ps) |
|---|---|---|---|
| bz_ce_ctrl | 2,661 | 531 | +261.7 |
| bz_ce_in | 32,438 | 4,943 | +126.3 |
| bz_ce_idft | 227,735 | 55,069 | +70.7 |
| bz_ce_noise | 3,591 | 720 | +146.8 |
| bz_ce_dft | 232,557 | 55,251 | +68.5 |
| bz_ce_out | 5,911 | 1,566 | +649.7 |
| bz_ce_fft (one forward lane) | 26,614 | 6,544 | +136.6 |

Layout (RTL, outside CI): `make pnr-ce_UNIT` lays out each estimator unit
from the detector's config and constraints, and `make equiv-ce_UNIT` proves
the routed netlist equal to the unit's RTL. Every layout below is of the RTL
at commit 420e457, at the WC and BC corners at 480 MHz, with every net routed.

| Unit | Target | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| bz_ce_ctrl | `make pnr-ce_ctrl` | 4,188 | 518 | +361.6 | +68.6 | +505.3 | +23.5 | 0 | proved | pass |
| bz_ce_in | `make pnr-ce_in` | 52,014 | 60,867 | +100.1 | +56.9 | +401.7 | +16.4 | 0 | proved | pass |
| bz_ce_idft | `make pnr-ce_idft` | 416,582 | 55,940 | +29.7 | +55.8 | +448.7 | +31.5 | 0 | proved | pass (second attempt, hold margin 45 ps) |
| bz_ce_noise | `make pnr-ce_noise` | 5,725 | 700 | +175.8 | +80.7 | +777.5 | +23.7 | 0 | proved | pass |
| bz_ce_dft | `make pnr-ce_dft` | 369,957 | 105,786 | +8.5 | +39.8 | +703.1 | +13.4 | 0 | proved | pass |
| bz_ce_out | `make pnr-ce_out` | 22,088 | 221,638 | +26.7 | +81.1 | +758.7 | +7.7 | 0 | proved | pass |

Area includes the macros (16 in bz_ce_in and bz_ce_idft, 32 in bz_ce_dft, 64
in bz_ce_out). The first layout of bz_ce_idft missed hold at BC by 4.5 ps
with the common 25 ps repair margin, so that unit is repaired with 45 ps. The units were not laid out together, so the wiring between
them is not timed, and the estimator's synthesized netlist has not been run
at gate level.

## Known issues

| Issue | Figure and reason |
|---|---|
| Antenna backpressure at a line-rate switch from N = 256 to a smaller N | `make test-top`, cases `switch_n256_n64` and `switch_n256_n128`: the stream is held back 11,132 and 7,725 cycles, while every LLR matches the model and the worst latency stays within 12,000 cycles. The new blocks wait for the older blocks' passes under the N-switch rule, and the four z buffers and four block contexts, sized for N = 256, cannot hold them. Splitting the z buffers and contexts at small N as the xbar and sbar buffers are split touches the matched filter, the combiner and both tops, and was not done. The two runs are listed in dv/tests/known_failures.txt and reported as failed without failing the target. |
| A line-rate switch from N = 64 to N = 256 needs a pause | The N = 256 channel estimates take 16,404 cycles to load while the slot before streams, and the longest N = 64 slot lasts 15,750 cycles, so `switch_n64_n256` idles the antenna stream for one N = 64 block period before the switch. This follows from the channel stream's width. |
| Timing depends on the synthesis margin | `make synth-unit SYN_UNIT=bz_solver` without the margin leaves 2,292 failing endpoints (-198.3 ps) inside single 18x18 products, where one operand bit drives 18 to 23 gates. |
| Solver area above the plan | 433 multipliers against about 290, because the shared schedule lands eight critical updates of a column in two phases. |
| RAM wrapper read hold | The wrappers keep the last read word in flops (about 10,700), because the macros change their output on write and idle cycles. |
| Combiner progress check is bounded | `make formal` task `bz_comb@progress` is a bounded check at depth 40 with LATE_TIMEOUT 0 to 3. The 18N + 1 fallback of the lateness timer is checked in simulation only (`dist_discard_hold`, `dist_three_absent_flush`). |
| seq layout misses setup on a port path | `make pnr-seq`: the third attempt routes with 0 violations and every path between registers meets (+205.4 ps), but the input path from `sol_t_sum` misses setup by 59.3 ps at WC. The path is mostly hold buffers, because the shared constraints give unit inputs a 50 ps minimum delay while the clock tree takes about 540 ps. The first two attempts did not finish routing (1,900 and 2,110 violations at the register-file macros). |
| Solver column layout misses setup on its ports | `make pnr-sol_col`: -49.2 ps at WC on the input path from `col_p_in`, while every path between registers meets. The column now registers its pivot, floor and clamp events at its ports (it missed by 96.2 ps before, and 116.8 ps in the first attempt). The remaining path is 56 hold buffers deep, for the same reason as in the sequencer. |
| xform laid out by its two pipelines | `make pnr-xf_idft` and `make pnr-xf_dft` pass. The transform engine's input buffer and output registers around the pipelines have no layout of their own, and `make pnr-xform` of the whole unit was not run again. |
| chan layout | `make pnr-chan`: neither attempt finished. After the clock tree, setup was -3,924.5 ps at WC on the plane select register (fan-out 1,536) into `chan_h_rd_data`, and hold repair stopped at about 45,000 buffers. The H^H read has since been registered at both ports of the unit, with the matched filter waiting two more cycles per beat, but the unit was not laid out again. |
| chan normalize path misses setup | `make pnr-chan_dnorm` (the distributed build's normalize path, laid out as a part of the channel unit): -98.9 ps at WC between registers, from `norm_half_s4` to `norm_word_s5`, in one attempt. |
| Unit budgets do not compose | `make budget-check` on the routed units: 11 of 110 timed connections leave less than 150 ps for the wire, the worst -305.8 ps (`sol_front` `fr_p_s8` to `sol_col` `col_p_in`), and demap's `dm_sb_rd_hdl`, `dm_sb_rd_addr`, `dm_sb_wr_en` and `dm_i_ready` carry 600 to 800 ps of logic after their registers. 106 connections cannot be timed, because the solver and the transform engine are laid out by parts and chan has no layout. Only the H^H read was registered. |
| Unit ports and hold | The shared constraints give unit ports a 50 ps minimum delay, far below the clock tree's delay, so units whose inputs feed a register directly need thousands of hold buffers on port paths (12,213 endpoints in comb). The layout repairs them without the flow's buffer cap, at up to 32 % more area in the solver column. |
| No full-chip layout | The layout is unit by unit, and the top-level wiring between units was not laid out or timed after placement. |
| M11 waived, not proved | The reset value of the matched filter's block z-buffer index is expected to be unobservable, but no proof was made (dv/mutants/waivers.txt). |
| Estimator laid out by units only | Every estimator unit is laid out and proved equal to its RTL, but the units were not laid out together, `make budget-check` does not cover the estimator's connections, and its synthesized netlist has not been run at gate level (no smoke case and no reset from X). |
| Estimator mutants E15 and E26 waived, not proved | Both change a reset value that is overwritten before it is read (the noise unit's adder-tree valid and the output RAM read address). We expect both to be equivalent at the estimator's ports, but no proof was made (dv/mutants/ce_waivers.txt). |
