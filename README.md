# Bronzite-IBDFE

Bronzite-IBDFE is a 64-antenna, 8-user uplink detector for cyclic-prefixed
single-carrier blocks. Every subcarrier gets a loaded 8x8 Hermitian solve (pass
1 is linear MMSE), and up to three passes of iterative block decision feedback
close in the time domain through a streaming IDFT and DFT. Soft bits leave for
every user at 30.72 Msps per antenna on one 480 MHz clock.

This is release 1.0. The ID register reads 0x425A0100 (major version 1,
minor version 0). Two companion blocks share the repository and the common
RTL, each with its own top, file list, documents, model and tests: a
64-antenna uplink channel estimator (`bz_ce_top`, see Channel estimator
below) and a downlink regularized zero-forcing precoder with per-antenna
power limits (`bz_pc_top`, see Downlink precoder).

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
  subcarrier, three slot buffers, two H^H planes of eight banks (twice the
  3.1 Mbit of the requirements, see the known issues).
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
  within a stated progress bound. When every unit has dropped out, the
  combiner waits for the first header and then times all four afresh.
- One asynchronous reset input, sampled at both edges by the synchronizer in
  each top. The internal reset changes just after a clock edge and every
  port opens from a flop one edge later, so a block reset alone never moves
  a handshake between edges for a running neighbour. The estimator and the
  precoder work the same way.

The specification is in `doc/`: `interface.rst` (ports, streams, registers,
reset), `design.rst` (number formats and arithmetic), `microarchitecture.rst`
(units and their handshakes), `test_plan.rst`, `formal.rst` and
`design_review.rst`. Software sees the block through `sw/bz_regs.h`.

## Running

```
make lint       # Verilator -Wall and slang on each build and each companion block
make test       # model tests, unit testbenches, top-level and chained tests of every block
make elab       # synthesis reader: no latch, loop, undriven or multiply driven net
make formal     # SymbiYosys proofs of queues, FIFOs, ownership, one-port banks and progress
make coverage   # line and branch coverage of the RTL and the test plans' cover points
make mutants    # each block's 30 deliberate test bugs (dv/mutants/*.tsv), each on a copy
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
| SRAM in macros | 8,371,520 bits (8.37 Mbit): H^H planes 6,389,760, G buffers 909,312, sequencer buffers 704,512, transform delay lines and input buffer 266,240, LLR FIFO 101,696 |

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
cells) is laid out by its front end, its first and last LDL columns (column
0, `make pnr-sol_col`, and column 7, `make pnr-sol_col7`) and its back end,
and the distributed build's normalize path as a part of the channel unit
(`chan_dnorm`). The transform engine is to be laid out whole, with its
input buffer and output registers (`make pnr-xform`). DRC is the router's own check, and no KLayout
DRC or LVS was run. `make equiv-UNIT` proves the routed netlist equal to the
unit's RTL from reset, with registers matched freely and the RAM macros
compared at their pins.

Unit ports are timed against a virtual clock, `clk_port`, that stands for
the neighbours' registers on the same balanced tree. The layout gives it the
unit's own tree as source latency, the median clock arrival at the registers
at WC. It sets the figure after clock tree synthesis, for the repair, and
again on the routed tree for the sign-off figures (`syn/pnr/port_clock.tcl`),
because the routed tree came out up to 120 ps faster than the first estimate.
In register terms an input has 945 ps outside the unit and an output 1,240
ps, so a driver (793 ps from its clock to the port) and a receiver (1,088 ps
from the port to its register, setup and uncertainty included) that both meet
their budgets leave 150 ps for the wire. `syn/bz.sdc` shows the arithmetic.
The minimum delays cover the 50 ps hold uncertainty once per connection: an
output must change no earlier than 30 ps after its own edge at BC, and an
input may change 30 ps after the edge. With ports timed this way, hold repair
keeps the flow's cap on buffers, except in the channel unit and its normalize
path (see the known issues). The solver column's `col_p_in` now takes 518 ps
to its registers, setup and uncertainty included, and the column has 37 %
fewer cells than with the old constraints.

Every unit takes its reset from the synchronizer in its top, a flop on the
clock, so a unit's `rst_n` is timed as the synchronous input it is, with the
same port delays as any other input. The recovery and removal checks at the
unit's asynchronous set and clear pins are then timed like setup and hold,
and the layout buffers and repairs the reset net like a data net. Only at a
top is `rst_n` the board's reset, and there the one exception in
`syn/bz.sdc` covers the arc into the synchronizer's first flop. The budget
check leaves `rst_n` out because the synchronizer has no layout, so the top's
reset net must reach every unit within the 945 ps of its input delay. The sign-off
report gives the worst recovery and removal slack at both corners, for all
paths and between registers alone. It also counts the set and clear pins
that are not tied off and the checks on them, because an empty report would
otherwise look like a pass. A layout fails on a negative figure, on a pin
without its check or on a missing figure, and a unit without such pins
reads none. The layouts in the table below were made while `rst_n` was still
left out of timing, so they have no recovery or removal figures.

The layouts below come from two RTL commits, each named in the table's RTL
column. Most were made from 8ee5b23, the normalize path's extra stage. Two
later changes did not get every unit laid out again: ctrl (and the
estimator's control unit) were laid out again from cb348c2, whose APB
response comes from flops, and the normalize path's rounding add was split
once more in 3df9d55, which neither `make pnr-chan_dnorm` nor `make pnr-chan`
has seen (its synthesis alone, `make synth-unit`, gives +125.4 ps). So the
table is not from one commit of the final RTL (see the known issues). The
sign-off figures of ctrl, seq and the solver column were taken again by
`make pnr-signoff-UNIT` once the port clock was aligned on the routed
tree. Earlier attempts with
one fixed port clock for every unit (540 and 720 ps) are not listed. RTL
figures, slacks in ps, area with the macros. Every listed layout has every
net routed.

| Unit | Target | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | RTL | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| ctrl | `make pnr-ctrl` | 8,555 | 1,091 | +145.3 | +44.0 | +600.9 | +22.8 | 0 | proved | cb348c2 | pass (second attempt, APB response from flops; the first, at 8ee5b23, missed setup by 301.4 ps on the APB path through the unit) |
| chan | `make pnr-chan` | 261,282 | 343,868 | +21.7 | +19.1 | +308.2 | -0.8 | 0 | proved | 8ee5b23 | misses: hold -0.8 ps at BC on two paths from `norm_word_s6` into RAM macros with a 50 ps hold time (first attempt; the second, with a 45 ps hold margin, stopped in the clock-tree repair at the buffer cap after 99,274 hold buffers) |
| mf | `make pnr-mf` | | | | | | | | | | not laid out, no time left |
| seq | `make pnr-seq` | 106,873 | 42,588 | +195.7 | +26.9 | +379.5 | +15.5 | 0 | proved | 8ee5b23 | pass |
| solver front end | `make pnr-sol_front` | 104,904 | 13,401 | +209.6 | +27.1 | +592.3 | +16.4 | 0 | proved | 8ee5b23 | pass |
| solver column 0 | `make pnr-sol_col` | 170,106 | 21,072 | +112.0 | +32.0 | +374.1 | +8.5 | 0 | proved | 8ee5b23 | pass |
| solver back end | `make pnr-sol_back` | 98,855 | 13,183 | +264.9 | +25.8 | +647.2 | +14.5 | 0 | proved | 8ee5b23 | pass |
| xform | `make pnr-xform` | | | | | | | | | | not laid out, no time left |
| demap | `make pnr-demap` | 84,159 | 15,678 | -314.7 | +56.1 | -232.7 | +15.3 | 0 | proved | 8ee5b23 | misses: setup -314.7 ps at WC, setup -232.7 ps at BC (handshake and side-buffer read through the unit) |
| comb | `make pnr-comb` | 82,077 | 10,431 | -228.9 | +29.6 | -189.1 | +21.3 | 0 | proved | 8ee5b23 | misses: setup -228.9 ps at WC, setup -189.1 ps at BC (handshakes through the unit) |
| chan normalize path (distributed) | `make pnr-chan_dnorm` | 120,570 | 53,864 | +145.7 | +31.3 | +429.3 | +17.0 | 0 | proved | 8ee5b23 | pass (second attempt, hold buffer cap 40 %) |

The sequencer and the transform engine route because the layout reads copies
of the two register-file macro views with their M4 blockage over the whole
macro (`scripts/macro_lef.py`, written at build time outside the repository).
The PDK's views leave a 0.1 um gap beside the pins without a blockage, where
the router put vias and left about 100 violations a macro. Both units also
keep a 10 um macro halo at 30 % utilization.

`make budget-check` reads the routed units' port reports and times every
connection between units in `bz_central_top`, `bz_distributed_top` and
`bz_ce_top`, through the solver's parts to the ports of the instance. Each
side is a delay measured from its own register's clock in its own layout, so
the launch and capture latencies of the two layouts drop out, as they do on
a balanced top-level tree.

The solver's columns do not all hold the same logic. A column with rows below
its pivot (0 to 6) scales its part of L and updates the trailing sums, and a
column with columns before it (1 to 7) squares L^-1 and sums the gamma terms.
Column 0 has only the first kind and column 7 only the second, so each of
the two is laid out and times its own column. A port of columns 1 to 6 is
timed by every layout whose column has logic of the same kind at that port,
with the longer delay, and the check prints which layout times which column.
A connection whose receiving port has no timed path behind it fails, because
the logic there is untimed. A driving port without a timed path is a
constant and is only noted.

The figures that follow were taken before these two changes, with column 0
timing every column. The connection that was worst with the old constraints, `fr_p_s8` of
the solver's front end to the column's `col_p_in` (-305.8 ps), now leaves
985.8 ps. On the layouts of the table it timed 94 connections, and every one
leaves at least 150 ps for the wire: the least is 812.9 ps
(`ctrl.ctrl_in_desc` to `comb.ctrl_in_desc`). It still fails. 12 connections
have a path through a unit from port to port (see the known issues), 45 touch
the solver's own logic around its parts (its input stage, the three
`bz_sol_hold` delay lines and its output stage), which has no layout, and 82
touch a unit without a layout (ce_dft 12, ce_idft 21, mf 28, xform 21).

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
the routed netlist equal to the unit's RTL. The layouts below are of RTL
commit 8ee5b23 (the estimator's RTL is that of 420e457), at the WC and BC
corners at 480 MHz, with every net routed, and `make budget-check` times the
connections between them.

| Unit | Target | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | RTL | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| bz_ce_ctrl | `make pnr-ce_ctrl` | 3,789 | 485 | +186.1 | +27.6 | +617.1 | +24.5 | 0 | proved | cb348c2 | pass (second attempt, APB response from flops; the first, at 8ee5b23, missed setup by 304.7 ps on the APB path through the unit) |
| bz_ce_in | `make pnr-ce_in` | 42,421 | 60,012 | -222.7 | +35.2 | -185.7 | +16.6 | 0 | proved | 8ee5b23 | misses: setup -222.7 ps at WC, setup -185.7 ps at BC (descriptor handshake through the unit) |
| bz_ce_idft | `make pnr-ce_idft` | | | | | | | | | | not laid out, no time left |
| bz_ce_noise | `make pnr-ce_noise` | 5,695 | 699 | +77.8 | +39.6 | +558.4 | +24.2 | 0 | proved | 8ee5b23 | pass |
| bz_ce_dft | `make pnr-ce_dft` | | | | | | | | | | not laid out, no time left |
| bz_ce_out | `make pnr-ce_out` | 14,963 | 221,100 | +263.7 | +57.0 | +395.2 | +8.9 | 0 | proved | 8ee5b23 | pass (second attempt, hold margin 45 ps) |

Area includes the macros (16 in bz_ce_in and bz_ce_idft, 32 in bz_ce_dft, 64
in bz_ce_out). The first layout of bz_ce_out missed hold at BC by 4.4 ps on
the address of its RAM macros, whose hold time is 50 ps, with the common
25 ps repair margin, so that unit is repaired with 45 ps, as bz_ce_idft is.
bz_ce_ctrl and bz_ce_in miss setup only on paths through the unit from port
to port (see the known issues). bz_ce_idft and bz_ce_dft were not laid out
again with these constraints. The sign-off figures of bz_ce_ctrl and bz_ce_noise
were taken again by `make pnr-signoff-UNIT` once the port clock was aligned
on the routed tree.

## Downlink precoder

The downlink precoder is the second companion block, with its own top
(`bz_pc_top`), file list (`rtl/precoder.f`), registers, queue and interrupt.
It takes a slot's channel estimates for 64 antennas and 8 users, forms the
regularized zero-forcing precoder `A = (conj(H)^H conj(H) + alpha I)^-1` of
every subcarrier, scales all antennas by one factor beta so that none exceeds
its own power limit, and maps each block's user symbols onto the 64 antennas
as `x = beta conj(H) A s`. Its channel input has exactly the detector's
channel-stream format, so the estimator's `m_chn` feeds it directly. It
reuses the RAM wrappers, FIFO, reset synchronizer, product stages and the
reciprocal of `rtl/common` and the detector's counter, and changes no
detector or estimator RTL.

```
 s_chn 256b --> [bz_pc_load: tags, rows, Gram, C + alpha I] --> H planes 0/1 (8 banks each)
                      | C word per subcarrier
                [bz_pc_inv: 7 engines, LDL^H, inverse] --> A buffers 0/1
                      | token per subcarrier               ^
                [bz_pc_pow: |conj(h) A|^2, p_a, beta] <-----+-- H plane being prepared
 s_sym 256b --> [bz_pc_sym: tags, u = beta 2^-e A s] --> [bz_pc_ant: x = conj(h) u, round] --> m_ant 256b
 APB4 <--> [bz_pc_ctrl: registers, descriptor queue, limit tables, status FIFO, counters, irq]
```

### Features

- N = 64, 128 or 256, user mask, alpha (UQ22.2, zero allowed) and 1 to 14
  blocks, all per slot from a four-deep descriptor queue.
- `C = conj(H)^H conj(H) + alpha I` summed exactly and kept in block floating
  point with one exponent per subcarrier, from the active users alone. A
  masked user takes the full-scale diagonal and a zero row, so it never sets
  an exponent or counts as a clamped pivot.
- The inverse by LDL^H without square roots (the detector's reciprocal),
  the inverse of the unit triangle and `A = L^-H D^-1 L^-1`, with per-user
  equilibration and a stated error bound, one subcarrier every 64 cycles from
  seven engines that each run a fixed schedule.
- Per-antenna power limits in a pending and a committed table of 64 entries.
  A commit applies from the next beta step, so a derating never tears
  across slots.
- beta from the exact power of every antenna over the slot
  (`|conj(h[a]) A|^2`, 64 products an antenna a cycle, 64 accumulators across
  exponents), the limiting antenna by cross-multiplication, the inverse
  square root by table and one Newton step, rounded down and checked by
  multiplication against every antenna, so `beta^2 S_ref p_a <= P_a` holds
  exactly.
- 16-bit I/Q output, rounded and saturated, with every 18-bit product in its
  own stage.
- Two plane pairs owned by one slot each, released only when no unit holds
  work of the slot. The detector's tag rules on the channel stream, and tag,
  block-index and length rules on the symbol stream. Erased slots and blocks
  leave as all-zero packets with an erased flag, so the radio's block timing
  holds.

The specification is in `doc/pc_interface.rst` (ports, streams, registers,
reset, performance), `doc/pc_design.rst` (formats and arithmetic),
`doc/pc_microarchitecture.rst` (units and their handshakes),
`doc/pc_inverse.rst` (the inverse engines) and `doc/pc_test_plan.rst`.
Software sees the block through `sw/bz_pc_regs.h`.

### Running

The precoder's checks are part of the CI targets above. Its own targets:

```
make test-pc-model          # model tests (pytest), the inverse against scipy.linalg, the exact power bound
make test-pc-inv            # inverse unit testbench, 1,300 subcarriers against the model and the error bound
make test-pc-load test-pc-pow test-pc-sym   # unit testbenches of the other units
make test-pc-top            # top-level runs against the model, from random initial state
make test-pc-chain          # the estimator into the precoder, every beat against both models
make coverage-pc formal-pc mutants-precoder
make measure-pc-accuracy    # model against its double-precision twin
make measure-pc-perf        # line-rate runs of the RTL
make synth-unit SYN_UNIT=bz_pc_top
```

### Measured results

Accuracy and power (model, `make measure-pc-accuracy`): the bit-accurate model
against its double-precision twin with the same alpha, N = 64, 128 and 256,
SNR 0, 10, 20 and 30 dB, power spreads of 0 and 20 dB, and mask 0x7F with
users 4 to 6 20 dB down at every SNR and N: 36 points of 200 blocks (20 slots
of 10 blocks, each slot with its own channel with paths within N/8). The SINR
of every user is taken at the receivers with the double channel, the block's
16-bit output and the point's noise. All 36 points pass.

| Target | Limit | Worst over the grid |
|---|---|---|
| Per-user SINR, model against the twin | 0.15 dB | 0.0145 dB |
| `beta^2 S_ref p_a <= P_a` for every antenna and slot | exact | exact on all 720 slots |
| Limiting antenna's power against its limit | 98 % or more | 99.979 % |
| Mean output power of every antenna over a point, from the 16-bit output | limit + 2 % | 65.4 % of the limit |

The mean power of an antenna over a point stays far below its limit because
each slot has its own channel and limiting antenna. The measured power of
each slot's limiting antenna scatters with the random symbols between 98.8
and 101.7 % of its limit around the exact 99.98 %, and is reported but not
judged. The model tests (`make test-pc-model`) also check the exact bound on
many random slots and the inverse against `scipy.linalg`, and the inverse
stays within 0.61 of the error bound of the design specification on every
channel tried.

Line rate (RTL, `make measure-pc-perf`): 50 blocks in back-to-back slots of
six blocks at one N, symbols paced at one block every `(N + N/8) x 15.625`
cycles, channel source always valid, ready sink, every beat, status entry
and counter against the model.

| N | Symbol backpressure | beta after the slot's last channel beat | Last antenna beat after the block's last symbol beat |
|---|---|---|---|
| 64 | 0 | 867 cycles at most | 40 cycles |
| 128 | 0 | 867 cycles at most | 40 cycles |
| 256 | 0 | 867 cycles at most | 40 cycles |
| Limit | 0 | 1,500 | 150 |

The run with N growing and shrinking between slots (`perf/n_change`) loses
nothing, and every slot switch stays within the interface's stated gap:
64 to 256 waited 10,378 cycles (bound 11,128), 128 to 256 3,101 (bound
4,378), 64 to 128 2,186 (bound 2,936), and every switch that the interface
allows to be gapless waited 0 cycles.

Bit-exact agreement (RTL): `make test-pc-top` runs 28 cases (40 runs) from a
random initial state with every unit checker bound, among them every N,
masks changing between back-to-back slots, alpha = 0, a user 20 dB down,
limits with one antenna binding and two antennas one code apart, the whole
limit table committed while slots run with commits in the cycle before, the
first cycle and the middle of a beta step, every channel and symbol framing
error, a slot ended early with the sink held, the sink held through a block
while the next channel arrives, N changing, a full queue and refused
descriptors, status FIFO overflow, tags wrapping, output saturation and a
reset in mid-slot. Every antenna beat, status entry and counter matched the
model, and every loaded slot's beta met the exact bound on the model's
accumulators. `make test-pc-chain` runs three chained cases (N and masks
changing, two pilot slots erased by the estimator, alpha set by firmware
from the estimator's noise estimate), and every beat matched the two models
chained. The inverse unit testbench (`make test-pc-inv`) matched the model on
1,300 subcarriers and held the error bound at 0.658 of it at worst.

Closure (RTL):

| Target | Result |
|---|---|
| `make coverage-pc` | Verilator line points 795 of 797 (99.7 %) and branch points 620 of 628 (98.7 %) over the 40 runs of `make test-pc-top`, five exclusions with reasons in dv/cov/pc_exclusions.txt, all 16 cover points of the test plan hit |
| `make formal-pc` | nine SymbiYosys tasks, all full proofs: the descriptor queue and status FIFO lose, duplicate and reorder nothing and every dropped entry is counted, the committed limit table never changes during a beta step, a plane pair is allocated only when free and released only by its own slot, tokens carry their pair in slot order, one access per one-port H plane bank and A buffer per cycle, and every record gives its eight output beats with TLAST on beat 8N - 1 and release markers behind the slot's last beat. The loader and antennas proofs run at N = 64 with the datapaths and RAMs as free stand-ins; every property also runs as concurrent SVA in every top-level run (doc/formal.rst) |
| `make mutants-precoder` | 30 deliberate test bugs of dv/mutants/pc_mutants.tsv (15 in control logic): 26 killed by their tests, 4 proved equivalent by `scripts/mutant_equiv.py` (P12 and P18, reset values overwritten before any read, P12 behind the reset synchronizer; P24, a block index that reaches only release markers; P25, a conjugate select on a diagonal whose imaginary part is 0), none waived, none surviving. P14 left the table when its line was split, and P31 was drawn in its place |

Synthesis (RTL, slow corner, `make synth-unit`, 480 MHz, data pins only, the
detector's libraries, macros and constraints), on the final RTL: every unit
and the whole block meet with no failing endpoint.

| Unit | Cells | Registers | Memory macros | Worst setup slack (ps) |
|---|---|---|---|---|
| bz_pc_top | 801,353 | 146,636 | 92 | +49.1 (0 of 156,710 failing) |
| bz_pc_ctrl | 10,429 | 2,621 | none | +111.0 |
| bz_pc_load | 122,876 | 22,903 | 80 fakeram7_2048x39 | +45.7 |
| bz_pc_inv | 205,877 | 43,786 | 12 (256-word) | +75.9 |
| bz_pc_pow | 226,180 | 39,389 | none | +127.3 |
| bz_pc_sym | 61,321 | 9,609 | none | +86.0 |
| bz_pc_ant | 180,123 | 28,360 | none | +120.0 |

SRAM: 6,995,968 bits (7.00 Mbit, limit 7.5 Mbit), 6,389,760 in the two H
planes and 606,208 in the A buffers and the inverse's stores. Before the
port-path fixes (RTL 513db15) ctrl, load, inv and sym each failed only on
paths from an input port to an output port (-364.1 to -261.8 ps), and the
fixes registered one side of each.

Layout (RTL, outside CI, `make pnr-pc_UNIT` with the shared config and
constraints, WC and BC at 480 MHz, router DRC 0 and every net routed in every
run, `make equiv-pc_UNIT` full proofs). Slacks in ps, setup and hold at WC
and at BC.

| Unit | Target | RTL | Cells | Setup WC | Hold WC | Setup BC | Hold BC | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|---|
| pc_ctrl | `make pnr-pc_ctrl` | final (cb348c2) | 16,384 | +197.6 | +38.4 | +613.0 | +22.1 | proved | pass (second attempt; the first, on 513db15, missed setup by 348.9 ps only on the APB path through the unit) |
| pc_load | `make pnr-pc_load` | final | 201,871 | -114.5 | +60.5 | +221.4 | +5.9 | proved | misses setup at WC on input port paths only, second attempt (45 ps hold margin; the first, on 513db15, missed on port paths and by 8.0 ps hold at BC into the H plane macros) |
| pc_inv | `make pnr-pc_inv` | 513db15 | 307,351 | -305.7 | +73.7 | -227.1 | +8.3 | proved | misses setup only on the A grant path through the unit, which the final RTL registers; not laid out again |
| pc_pow | `make pnr-pc_pow` | 513db15, unchanged since | 288,671 | +286.6 | +37.7 | +730.4 | +14.3 | proved | pass |
| pc_sym | `make pnr-pc_sym` | final (cb348c2) | 80,227 | +193.5 | +44.0 | +596.0 | +18.2 | proved | pass (second attempt; the first, on 513db15, missed setup by 360.3 ps only on the slot take path through the unit) |
| pc_ant | `make pnr-pc_ant` | 513db15, unchanged since | 219,064 | +234.4 | +46.2 | +589.8 | +5.3 | not run | layout passes; its routed netlist was lost before the equivalence run |

`make budget-check` now also reads `bz_pc_top`: on the layouts of 513db15
(load of the final RTL) it timed 58 precoder connections with at least
596.1 ps left for the wire each, and 8 connections failed because those
layouts of pc_inv and pc_sym still had their paths from port to port. It was
not run again on the later pc_ctrl and pc_sym layouts.

Gate level (`make gl`, the synthesized `bz_pc_top` of the final RTL, the
PDK's cell models, started from X): `gl-pc-reset` passes (every TVALID,
TREADY, PREADY, PSLVERR and irq known for 400 cycles after reset), and
`gl-pc-smoke` passes the case `dv/gl/pc_smoke.json` (one slot at N = 64, one
block, 5,897 cycles) against the model in about a minute; the case
`every_n` (35,759 cycles, 8,192 antenna beats) also passed on the netlist,
run by hand with `GL_PC_SMOKE_CASE`.

## Known issues

| Issue | Figure and reason |
|---|---|
| Antenna backpressure at a line-rate switch from N = 256 to a smaller N | `make test-top`, cases `switch_n256_n64` and `switch_n256_n128`: the stream is held back 11,132 and 7,725 cycles, while every LLR matches the model and the worst latency stays within 12,000 cycles. The new blocks wait for the older blocks' passes under the N-switch rule, and the four z buffers and four block contexts, sized for N = 256, cannot hold them. Splitting the z buffers and contexts at small N as the xbar and sbar buffers are split touches the matched filter, the combiner and both tops, and was not done. The two runs are listed in dv/tests/known_failures.txt and reported as failed without failing the target. |
| A line-rate switch from N = 64 to N = 256 needs a pause | The N = 256 channel estimates take 16,404 cycles to load while the slot before streams, and the longest N = 64 slot lasts 15,750 cycles, so `switch_n64_n256` idles the antenna stream for one N = 64 block period before the switch. This follows from the channel stream's width. |
| Timing depends on the synthesis margin | `make synth-unit SYN_UNIT=bz_solver` without the margin leaves 2,292 failing endpoints (-198.3 ps) inside single 18x18 products, where one operand bit drives 18 to 23 gates. |
| Solver area above the plan | 433 multipliers against about 290, because the shared schedule lands eight critical updates of a column in two phases. |
| RAM wrapper read hold | The wrappers keep the last read word in flops (about 10,700), because the macros change their output on write and idle cycles. |
| Combiner progress check is bounded | `make formal` task `bz_comb@progress` is a bounded check at depth 40 with LATE_TIMEOUT 0 to 3. The 18N + 1 fallback of the lateness timer is checked in simulation only (`dist_discard_hold`, `dist_three_absent_flush`). |
| Paths through a unit from port to port | A path from an input port to an output port has to fit both port budgets (945 + 1,240 ps of the 2,033 ps left after uncertainty), so it cannot meet them, and `make budget-check` fails its connections. In each of these units every path between registers meets. `make pnr-ce_in`: `ctrl_desc_valid` to `in_desc_pop`, -222.7 ps. `make pnr-demap`: `xf_i_pt`, `xf_i_valid`, `xf_i_first`, `xf_i_c`, `xf_i_n` and `seq_ctx_rdy` to `dm_sb_rd_en`, `dm_i_ready`, `dm_sb_wr_en`, `dm_sb_rd_hdl` and `dm_sb_rd_addr`, -314.7 ps. `make pnr-comb`: `seq_zb_free` to `comb_zb_take`, `seq_blk_ready` to `comb_blk_valid`, and `ctrl_in_erased`, -228.9 ps. Each needs a register on one side in the RTL, as the APB response of both control units now has (cb348c2, both laid out again and passing). |
| Port clock at one latency for both corners | The port clock has one source latency, the unit's tree at WC. At BC the tree takes about half as long, so the layout widens the output minimum delay by the difference, and inputs are checked for hold at BC with that difference (40 to 380 ps) to spare. Input hold is therefore checked at WC only. The figure is the median over the registers, so in a unit with a wide tree (seq: 363 to 581 ps after clock tree synthesis) a register far from the median is timed at its ports against a clock up to 100 ps away from its own. |
| Hold repair at the flow's cap | With 50 ps of hold uncertainty nearly every register needs a hold buffer, and the repair after the clock tree stopped at the flow's cap of 20 % of the cells in seq, the solver column, demap and the normalize path. The distributed normalize path routed 0.3 ps short of hold at BC in its first layout, so it and the channel unit are repaired with a cap of 40 % (`syn/pnr/config.mk`). |
| Unit budgets with connections left untimed | `make budget-check` on the layouts of this branch: 94 connections timed, each with at least 150 ps for the wire (the least 812.9 ps). It fails because 12 connections run through a unit from port to port, 45 touch the solver's own logic around its parts (input stage, `bz_sol_hold` delay lines, output stage), which has no layout, and 82 touch units that were not laid out with these constraints. |
| chan misses hold by 0.8 ps | `make pnr-chan`: the first complete layout of the channel unit, with its registered H^H read, in one attempt (261,282 cells, setup +21.7 ps at WC), misses hold at BC by 0.8 ps on two paths from `norm_word_s6` into the G buffer's RAM macros, whose hold time is 50 ps. Every other path meets. The second attempt, with the 45 ps hold margin of the estimator's RAM units, inserted 99,274 hold buffers in the clock-tree repair, reached the flow's buffer cap and stopped, so the config keeps the common margin for chan. The path also lies in the rounding stage that 3df9d55 split again after this layout. |
| Units not laid out with these constraints | mf, the transform engine and the estimator's bz_ce_idft and bz_ce_dft: no layout was made with this branch's constraints before the deadline, so their rows are empty and their connections are not timed. `make pnr-xform` lays out the transform engine whole, with its input buffer and output registers, and its IDFT and DFT pipelines alone remain as `make pnr-xf_idft` and `make pnr-xf_dft`. |
| Estimator laid out by units only | The estimator's units were not laid out together, so the wiring between them is timed only by `make budget-check` from the units' port reports. |
| Precoder commits placed by reruns | A limit commit in the exact cycle a beta step starts needs the step's first cycle, which no port shows, so the testbench watches the top's `pow_beta_busy` wire and `make test-pc-top` reruns `limits_commit` (up to four runs, three as measured) until every commit lands where the case aims it. Only the last run is judged. |
| Precoder proofs at one size with assumed neighbours | The loader and antennas proofs of `make formal-pc` run at N = 64, and they assume the neighbours' documented rules (the power unit ends a slot only after its closing token, the symbols unit releases in order and reads only a prepared pair). The power and symbols units themselves are not proved. Every assumption except reset and N = 64 is asserted in every top-level run. Four properties (`a_p_first_tok`, `a_p_prep_idle`, `a_p_loading_use`, `a_o_pop_owed`) have not been shown to fail on a planted fault, and the older fault rows of doc/formal.rst date from the RTL before the precoder's port-path fixes. |
| Precoder mutant proofs name synthesized flip-flops | The equivalence proofs of P12, P18, P24 and P25 name flip-flops as synthesis derives them, so an RTL edit near them can rename one, and the proof then fails until the name is looked up again. |
| Precoder channel stream during a beta step | The power unit has one set of accumulators, so while it runs a slot's beta step (about 270 cycles) the inverse takes no new subcarrier, and a channel packet that directly follows the slot before sees `s_chn_tready` low for up to about 300 cycles. The interface states this, and no line-rate target is affected. |
| Precoder layouts not all clean or from the final RTL | `make pnr-pc_load` misses setup by 114.5 ps at WC on input port paths only, in its second attempt: `s_chn_tuser` goes through the tag compare into the capture enable of the 1,536-bit row register, so the beat needs a register at the unit's input (one more cycle of latency, no throughput). `make pnr-pc_inv` was laid out only from 513db15, where it missed setup by 305.7 ps on the A grant path through the unit, which the final RTL registers. `make equiv-pc_ant` has no result, because its routed netlist was lost before the run (the layout passed). `make budget-check` was not run again after the last precoder layouts. |
| H^H held in two planes, 6.3 Mbit against 3.1 Mbit | The central build holds two H^H planes of eight banks of 2,048 x 192 bits, 6,291,456 bits of H^H in 80 fakeram7_2048x39 macros (6,389,760 bits of macro capacity, about 271,000 um2), where the requirements give 3.1 Mbit, one plane. The second plane, 40 macros and about 135,500 um2, lets the next slot's channel load while the last blocks of the slot before still pass the matched filter, so the channel stream is held only until the slot two before has cleared it. With one plane the load would start only after the previous slot's last block, and at N = 256 it takes 16,404 cycles, about 3.6 block periods in which the antenna stream would be held at every slot boundary, against the target of no input backpressure over back-to-back slots. One plane at line rate needs the loader to write each subcarrier's H^H right behind the matched filter's last read of it, which was not built. |
| No full-chip layout | The layout is unit by unit, and the top-level wiring between units was not laid out or timed after placement. |
| M11 waived, not proved | The reset value of the matched filter's block z-buffer index is expected to be unobservable, but no proof was made (dv/mutants/waivers.txt). |
| Estimator mutants E15 and E26 waived, not proved | Both change a reset value that is overwritten before it is read (the noise unit's adder-tree valid and the output RAM read address). We expect both to be equivalent at the estimator's ports, but no proof was made (dv/mutants/ce_waivers.txt). |
