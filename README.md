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
make measure-switch                           # the antenna schedule after a switch to a smaller N
make synth                                    # full central build at the slow corner
make synth-unit SYN_UNIT=bz_solver            # one unit with the same libraries and constraints
make sdc-check                                # the constraints read by OpenSTA on the netlist
make pnr-ctrl                                 # layout of one unit, checked from its reports (make pnr: every unit)
make pnr-table                                # table of the finished layouts
make budget-check                             # time left for the wires between routed units
make equiv-ctrl                               # routed netlist against its RTL (make equiv: every unit)
make gl                                       # synthesized central, estimator and precoder netlists: smoke case and reset from X
```

## Measured results

Every figure names the make target that produced it and says whether it came
from the RTL or from the bit-accurate model. The line-rate, latency and
slot-switch figures of the three blocks were measured on the final RTL of
this release. The accuracy figures come from the model, which every
top-level and chained run of `make test` matches bit for bit on the final
RTL. The tests, coverage, proofs, mutants, synthesis, layouts and gate-level
runs are of the final RTL.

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
checks every LLR against the model and judges each target itself.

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
12,000), every LLR as the model. The runs with burst and spread z frames
give worst latencies of 11,359 and 11,357 cycles.

The slot-switch cases of `make test-top` run at line rate with blocks in
flight and check input backpressure and latency:

| Case | Slots | Input backpressure | Worst latency | Result |
|---|---|---|---|---|
| `switch_n256_n64` | 2 x (N = 256, 4 blocks), 2 x (N = 64, 6 blocks) | 11,136 cycles | 11,491 | fails on backpressure (known issue) |
| `switch_n256_n128` | 2 x (N = 256, 4 blocks), 2 x (N = 128, 4 blocks) | 7,726 cycles | 11,505 | fails on backpressure (known issue) |
| `switch_n64_n256` | N = 64, 14 blocks, one idle N = 64 block period, 2 x (N = 256, 4 blocks) | 0 | 11,086 | pass |
| `switch_n128_n256` | N = 128, 8 blocks, then 2 x (N = 256, 4 blocks) | 0 | 11,086 | pass |
| `switch_p4_p1_n64` | 2 x (N = 64, 6 blocks, four passes), 2 x (N = 64, 6 blocks, one pass) | 0 | 3,532 | pass |

`make measure-switch` follows the antenna stream after a switch to a smaller
N until it is back on its line-rate schedule (RTL, central build, cases in
`dv/tests/cases/switch`). Every run starts from reset with every user at
256-QAM, four passes, CP = N/8 and an always-ready LLR sink; the slots are
pushed back to back and each slot's channel is offered as soon as the stream
takes it. Antenna block k is due at k block periods ((N + CP) x 15.625 cycles:
4,500, 2,250 and 1,125 at N = 256, 128 and 64) after the first beat, on a
fixed schedule, with its 8N beats either spread evenly over its period
(spread) or sent one a cycle from its due cycle (burst). For each beat the
testbench records how many cycles after it could first have been taken it was
taken (late), how many beats were due and not yet taken (waiting: what a
buffer in front of the detector holds), and the cycles in which
`s_ant_tvalid` is high and `s_ant_tready` low (held back).

| Switch | Runs (slots after the switch) | Pacing | Most late | Most beats waiting | Back on schedule after | Held back in all |
|---|---|---|---|---|---|---|
| N = 256 to 64 | `n256_n64_x8` (8 x 14 blocks), `n256x3_n64_x8`, `n256b14_n64_x8`, `n256_n64b4_x28` (28 x 4 blocks) | spread | 7,308 cycles | 3,327 beats | 70 blocks | 39,674 cycles |
| N = 256 to 64 | `n256_n64_x8@burst` | burst | 4,858 | 2,407 | 49 | 24,724 |
| N = 256 to 128 | `n256_n128_x4` (4 x 14 blocks), `n256x3_n128_x4` | spread | 3,428 | 1,561 | 21 | 16,856 |
| N = 256 to 128 | `n256_n128b4_x14` (14 x 4 blocks) | spread | 3,428 | 1,561 | 21 | 16,879 |
| N = 256 to 128 | `n256_n128_x4@burst` | burst | 978 | 979 | 9 | 2,296 |
| N = 128 to 64 | `n128x3_n64_x8` (8 x 14 blocks) | spread | 2,935 | 1,337 | 26 | 12,717 |
| N = 128 to 64 | `n128x3_n64_x8@burst` | burst | 1,711 | 1,024 | 17 | 5,503 |

The runs of a row differ in what comes before the switch (one or three slots
of four N = 256 blocks, or one slot of 14) and in the slot size after it, and
give the same lateness, waiting beats and catch-up. A beat is 256 bits, so
3,327 beats are 851,712 bits, 6.5 N = 64 blocks. In every run the latest beat
is in the fifth block after the switch. From there the stream gains about 100
cycles a block at N = 64 (spread, 2,828 cycles every 28 blocks), and once it
is back on schedule it is not held back again. Held back since the switch
from N = 256 to 64 (spread, slots of 14 blocks), after 14, 28, 42, 56 and 70
blocks: 12,686, 19,095, 27,031, 33,431 and 39,674 cycles, and 39,674 after
84, 98 and 112 blocks. Every LLR, status word and counter matches the
bit-accurate model in every run, and the worst latency is 11,505 cycles or
less in all but one.

Two runs switch from N = 256 to 64 twice, with a slot of four N = 256 blocks
between, after one idle N = 64 block period that the N = 256 channel load
needs. In `n256_n64_again` the second switch comes 88 blocks after the first,
with the stream back on schedule, and gives the same figures as the first. In
`n256_n64_twice` it comes 32 blocks after the first: the stream catches up
only within the N = 256 slot, whose first two blocks are taken 4,877 and 2,425
cycles late, and the second switch then gives 8,220 cycles late, 3,742 beats
waiting, back on schedule after 78 blocks, 45,055 cycles held back, and a
worst latency of 12,403 cycles, above the 12,000-cycle target, so this run
fails `make measure-switch` (known issue).

### Bit-exact agreement (RTL)

`make test` runs the model tests (298), the reciprocal, solver, scalar and
transform unit testbenches, 51 central top-level runs over 28 cases and 46
distributed runs over 28 cases, on the final RTL. Every run starts from a
random initial state, with the bound checkers' assertions on. The runs
include a reset in mid-traffic in each build, with `rst_n` falling between
two clock edges and a monitor that fails the run when any port output
changes between edges, and 16 short power-up resets in each build, held low
across two or three edges from sixteen starting states. The RTL matched the model bit for bit
on every block of these runs and of the `make measure-perf`,
`make measure-perf-dist` and `make measure-switch` runs, in LLRs, status and
counters. Two central runs,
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
| `make coverage` | Verilator line points 693 of 694 (99.9 %) and branch points 1,160 of 1,164 (99.7 %) over both builds' 95 runs on the final RTL, exclusions with reasons in dv/cov/exclusions.txt, every cover point of the test plan hit. Of the seven other cover points of the bound checkers, the sequencer checker's `c_three_slots` is not hit in the distributed runs |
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
| Worst setup slack at data pins, unplaced netlist | +48.3 ps, 0 failing of 289,235 endpoints |
| Cells, registers | 1,407,495, 266,834 |
| Area | 556,450 um2, of which about 350,000 um2 in macros |
| Memory macros | 180 |
| SRAM in macros | 8,371,520 bits (8.37 Mbit): H^H planes 6,389,760, G buffers 909,312, sequencer buffers 704,512, transform delay lines and input buffer 266,240, LLR FIFO 101,696 |

These figures are of the final RTL (commit 18702fb, whose files of the
central build are those of this release). `make synth-unit` gave every unit
a positive data-pin setup slack on the RTL at commit e3edafb (ctrl +185.7 ps,
chan +82.3, mf +65.2, seq +36.1, solver +27.9, xform +178.9, demap +92.0,
comb +143.3). It was not run again on the final RTL, where the layouts below
give each unit's figures.

### Layout, equivalence and gate level (RTL, outside CI)

`make pnr-UNIT` synthesizes one unit and lays it out under the OpenROAD flow
from one config (`syn/pnr/config.mk`) and the shared constraints, at the WC
and BC corners at 480 MHz, and `scripts/pnr_check.py` fails the target on any
miss or on a report section it cannot read. `make pnr` lays out every unit of
the table in turn, and fails if any one of them misses. The central build is
about 1.4 million cells, so it is laid out unit by unit. The solver (about
720,000 cells) is laid out by its parts: the front end, each of its eight LDL
columns (column 0 as `make pnr-sol_col`, columns 1 to 7 as `make pnr-sol_col1`
to `make pnr-sol_col7`, each in a wrapper in `syn/pnr/parts` that sets COL),
the back end, and its own logic around them (`bz_sol_io`: the input stage,
the three `bz_sol_hold` delay lines and the output stage, `make pnr-sol_io`).
The distributed build's normalize path is laid out as a part of the channel
unit (`chan_dnorm`). The transform engine is laid out whole, with its input
buffer and output registers (`make pnr-xform`). DRC is the router's own
check, and no KLayout DRC or LVS was run. `make equiv-UNIT` proves the
routed netlist equal to the unit's RTL from reset, with registers matched
freely and the RAM macros compared at their pins.

Unit ports are timed against a virtual clock, `clk_port`, that stands for
the neighbours' registers on the same balanced tree. The layout gives it the
unit's own tree as source latency, the median clock arrival at the registers
at WC. It sets the figure after clock tree synthesis, for the repair, and
again on the routed tree for the sign-off figures (`syn/pnr/port_clock.tcl`),
because the routed tree can be up to 120 ps faster than the first estimate.
In register terms an input has 945 ps outside the unit and an output 1,240
ps, so a driver (793 ps from its clock to the port) and a receiver (1,088 ps
from the port to its register, setup and uncertainty included) that both meet
their budgets leave 150 ps for the wire. `syn/bz.sdc` shows the arithmetic.
A path from an input port to an output port of a unit would have to fit both
budgets, so no unit has one: every such connection has a register on one
side. The minimum delays cover the 50 ps hold uncertainty once per
connection: an output must change no earlier than 30 ps after its own edge at
BC, and an input may change 30 ps after the edge. Hold repair keeps the
flow's cap of 20 % buffers, except where nearly every register needs a hold
buffer: the channel unit and its normalize path (40 %), the estimator's IDFT
and DFT units (60 %) and the combiner (80 %), each with its reason in
`syn/pnr/config.mk`.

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
reads none.

The table below lists the layout of every unit of the three blocks with
these constraints, each made by its `make pnr-UNIT` target. The RTL column
names the commit the layout was made from, and no file of the unit changed
after it. Every layout has every net routed and was proved equal to its RTL
by `make equiv-UNIT` on the same routed netlist. Every unit passes except
the precoder's loader, whose miss is listed in the known issues. Slacks are
in ps and area includes the macros.

| Unit | Target | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | Recovery WC / BC | Removal WC / BC | DRC | Equivalence | RTL | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ctrl | `make pnr-ctrl` | 8,492 | 1,089 | +143.3 | +28.8 | +580.7 | +23.0 | +878.4 / +949.8 | +51.8 / +51.2 | 0 | proved | 18702fb | pass |
| chan | `make pnr-chan` | 263,683 | 343,924 | +25.5 | +55.0 | +248.2 | +9.3 | +164.6 / +298.5 | +360.4 / +465.7 | 0 | proved | 7b0c154 | pass |
| mf | `make pnr-mf` | 225,317 | 28,341 | +174.6 | +30.3 | +507.8 | +13.9 | +662.4 / +768.0 | +53.4 / +120.5 | 0 | proved | 847e086 | pass |
| seq | `make pnr-seq` | 110,432 | 42,825 | +146.4 | +23.2 | +381.5 | +6.8 | +329.1 / +477.0 | +267.3 / +351.8 | 0 | proved | 25377a0 | pass |
| solver front end | `make pnr-sol_front` | 103,873 | 13,369 | +213.3 | +26.0 | +566.4 | +16.7 | +642.6 / +753.4 | +40.5 / +125.4 | 0 | proved | 1e3d0f3 | pass |
| solver column 0 | `make pnr-sol_col` | 172,341 | 21,335 | +109.6 | +45.7 | +324.9 | +14.7 | +109.6 / +324.9 | +91.8 / +239.3 | 0 | proved | 1e3d0f3 | pass |
| solver column 1 | `make pnr-sol_col1` | 173,010 | 21,598 | +129.2 | +56.7 | +384.7 | +13.4 | +242.5 / +420.7 | +133.3 / +256.5 | 0 | proved | 1e3d0f3 | pass |
| solver column 2 | `make pnr-sol_col2` | 165,479 | 20,654 | +111.3 | +28.2 | +386.9 | +16.1 | +256.8 / +399.9 | +110.4 / +259.2 | 0 | proved | 1e3d0f3 | pass |
| solver column 3 | `make pnr-sol_col3` | 161,810 | 20,077 | +140.4 | +21.2 | +417.7 | +9.6 | +305.0 / +452.0 | +28.0 / +191.6 | 0 | proved | 1e3d0f3 | pass |
| solver column 4 | `make pnr-sol_col4` | 147,338 | 18,343 | +164.8 | +30.0 | +403.5 | +7.7 | +453.9 / +530.2 | +77.2 / +228.5 | 0 | proved | 1e3d0f3 | pass |
| solver column 5 | `make pnr-sol_col5` | 132,433 | 16,373 | +146.9 | +22.3 | +423.5 | +16.5 | +254.6 / +458.9 | +85.9 / +202.1 | 0 | proved | 1e3d0f3 | pass |
| solver column 6 | `make pnr-sol_col6` | 122,940 | 15,106 | +137.7 | +43.4 | +373.1 | +19.9 | +170.1 / +373.1 | +423.2 / +420.0 | 0 | proved | 1e3d0f3 | pass |
| solver column 7 | `make pnr-sol_col7` | 82,875 | 10,232 | +185.5 | +53.2 | +422.3 | +13.1 | +241.0 / +422.3 | +86.3 / +211.5 | 0 | proved | 1e3d0f3 | pass |
| solver back end | `make pnr-sol_back` | 98,465 | 13,162 | +253.5 | +26.3 | +652.6 | +16.8 | +714.8 / +824.5 | +69.2 / +104.9 | 0 | proved | 1e3d0f3 | pass |
| solver's own logic | `make pnr-sol_io` | 25,244 | 3,000 | +60.7 | +37.7 | +522.8 | +23.5 | +673.0 / +817.4 | +87.0 / +91.9 | 0 | proved | 1e3d0f3 | pass |
| xform | `make pnr-xform` | 194,860 | 34,644 | +219.3 | +36.0 | +449.2 | +15.2 | +333.0 / +495.3 | +255.8 / +317.9 | 0 | proved | 18702fb | pass |
| demap | `make pnr-demap` | 87,926 | 16,175 | +105.4 | +34.5 | +511.0 | +11.7 | +486.8 / +693.0 | +123.4 / +146.8 | 0 | proved | 137ee11 | pass |
| comb | `make pnr-comb` | 82,685 | 10,502 | +447.3 | +43.5 | +699.1 | +18.3 | +740.5 / +840.2 | +113.8 / +124.9 | 0 | proved | 9eb9dee | pass |
| chan normalize path (distributed) | `make pnr-chan_dnorm` | 121,152 | 53,939 | +66.6 | +27.6 | +463.5 | +16.8 | +394.5 / +567.1 | +176.6 / +253.0 | 0 | proved | 18702fb | pass |
| ce_ctrl | `make pnr-ce_ctrl` | 3,772 | 483 | +189.9 | +43.2 | +614.4 | +23.9 | +933.1 / +971.2 | +80.0 / +68.1 | 0 | proved | 18702fb | pass |
| ce_in | `make pnr-ce_in` | 42,945 | 60,082 | +270.4 | +32.3 | +529.3 | +16.6 | +678.4 / +711.3 | +204.5 / +267.1 | 0 | proved | ca3b24f | pass |
| ce_idft | `make pnr-ce_idft` | 302,554 | 47,199 | +224.7 | +49.1 | +574.6 | +24.9 | +312.0 / +574.6 | +205.6 / +228.5 | 0 | proved | ca3b24f | pass |
| ce_noise | `make pnr-ce_noise` | 5,696 | 699 | +110.7 | +40.3 | +575.0 | +24.2 | +861.9 / +943.5 | +74.1 / +62.4 | 0 | proved | 18702fb | pass |
| ce_dft | `make pnr-ce_dft` | 302,594 | 102,196 | +236.0 | +49.3 | +494.7 | +29.8 | +382.2 / +502.9 | +229.5 / +300.8 | 0 | proved | ca3b24f | pass |
| ce_out | `make pnr-ce_out` | 14,336 | 220,908 | +270.8 | +57.8 | +429.3 | +11.9 | +331.8 / +480.2 | +88.7 / +287.6 | 0 | proved | 18702fb | pass |
| pc_ctrl | `make pnr-pc_ctrl` | 16,178 | 2,203 | +149.0 | +32.1 | +597.8 | +20.1 | +677.8 / +845.5 | +79.7 / +72.3 | 0 | proved | 18702fb | pass |
| pc_load | `make pnr-pc_load` | 214,599 | 298,221 | -27.0 | +67.6 | +273.8 | -6.8 | +22.3 / +273.8 | +447.7 / +494.1 | 0 | proved | 55c3e18 | misses: setup slack -27.0 ps at WC; hold slack -6.8 ps at BC (known issues) |
| pc_inv | `make pnr-pc_inv` | 313,056 | 65,346 | +222.6 | +60.2 | +474.8 | +8.6 | +281.4 / +528.2 | +190.0 / +254.5 | 0 | proved | 18702fb | pass |
| pc_pow | `make pnr-pc_pow` | 289,179 | 38,649 | +255.5 | +15.8 | +711.5 | +8.3 | +700.9 / +773.9 | +30.4 / +120.5 | 0 | proved | 18702fb | pass |
| pc_sym | `make pnr-pc_sym` | 80,086 | 10,354 | +240.9 | +55.7 | +610.8 | +17.8 | +746.4 / +842.3 | +99.8 / +115.4 | 0 | proved | 18702fb | pass |
| pc_ant | `make pnr-pc_ant` | 216,686 | 29,353 | +230.3 | +7.2 | +618.9 | +17.6 | +486.5 / +673.5 | +96.6 / +150.0 | 0 | proved | 18702fb | pass |

The sequencer and the transform engine route because the layout reads copies
of the two register-file macro views with their M4 blockage over the whole
macro (`scripts/macro_lef.py`, written at build time outside the repository).
The PDK's views leave a 0.1 um gap beside the pins without a blockage, where
the router put vias and left about 100 violations a macro. Both units also
keep a 10 um macro halo at 30 % utilization.

`make budget-check` reads the routed units' port reports and times every
connection between units in `bz_central_top`, `bz_distributed_top`,
`bz_ce_top` and `bz_pc_top`, and inside the solver between its parts. Each
side is a delay measured from its own register's clock in its own layout, so
the launch and capture latencies of the two layouts drop out, as they do on
a balanced top-level tree. Each solver column is timed from its own layout.
A connection whose receiving port has no timed path behind it fails, because
the logic there would be untimed. A driving port without a timed path is a
constant and is only noted.

On the layouts of the table `make budget-check` timed 348 connections of the
four tops and between the solver's parts, and every one leaves at least 150
ps for the wire: the least is 559.5 ps (`sol_back.bk_t_out` to
`sol_io.sol_t_s`). No connection runs through a unit from port to port. The
check still fails, on 5 connections whose receiving port has no timed path
behind it (see the known issues).

`make gl` runs the synthesized netlists of the three blocks in the simulator
with the PDK's cell models. Each is made by `make synth`, `make
synth-estimator` or `make synth-precoder` at the slow corner, and each run
starts from X with rst_n low. Every reset run checks that every TVALID and
TREADY, PREADY, PSLVERR and the interrupt are known for 400 cycles after the
release, and every smoke run matches its model.

| Netlist | RTL | Cells | Data-pin setup slack | Reset from X | Smoke case |
|---|---|---|---|---|---|
| `bz_central_top` (`make synth`) | 18702fb | 1,407,495 | +48.3 ps, 0 of 289,235 failing | `gl-reset` pass | `gl-smoke` pass (`smoke`, two N = 64 blocks) |
| `bz_ce_top` (`make synth-estimator`) | cc87a1f | 440,338 | +79.9 ps, 0 of 99,923 failing | `gl-ce-reset` pass | `gl-ce-smoke` pass (one slot at N = 64, 4,096 channel beats) |
| `bz_pc_top` (`make synth-precoder`) | 3ff6cb6 | 811,213 | +35.9 ps, 0 of 160,059 failing | `gl-pc-reset` pass | `gl-pc-smoke` pass (`dv/gl/pc_smoke.json`, one slot, one block) |

`make sdc-check` read the constraints cleanly on the central netlist of
`make synth` (commit 18702fb). On the estimator's netlist of an earlier
release it showed that the reset exception at the top matches the
synchronizer's first flop (`u_rst_sync.rst_meta_q`) and nothing else.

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
| 64 | 0 | 1,156 cycles | 9,454 | 10,500 |
| 128 | 0 | 2,246 cycles | 18,798 | 20,500 |
| 256 | 0 | 4,426 cycles (limit 5,000) | 37,486 | 40,000 |

Bit-exact agreement (RTL): `make test-ce-top` runs 29 cases (52 runs) against
the model, among them every N, L, Q, T and mask changing between back-to-back
slots, a path at delay N/8, a user 20 dB down, saturating estimates, the sink
held through a whole output phase while two more slots' pilots arrive, every
kind of damaged pilot packet, tags wrapping, refused descriptors, a full
queue, a full status FIFO, reset in mid-slot with the port timing monitor
and short power-up resets from sixteen starting states. Every channel beat, status
entry and counter matched. `make test-ce-chain` runs three chained cases
(slots changing N and modulations, a short A and a B without its A), and every
LLR matched the two models chained.

Closure (RTL):

| Target | Result |
|---|---|
| `make coverage-ce` | Verilator line points 736 of 736 and branch points 340 of 340 over the 52 runs of `make test-ce-top` on the final RTL, three exclusions with reasons in dv/cov/ce_exclusions.txt, all 17 cover points hit |
| `make formal-ce` | eight SymbiYosys tasks, all full proofs, unit by unit with the neighbours as constrained free inputs: the descriptor queue and the status FIFO lose, duplicate and reorder nothing, queued descriptors stay within their field limits, no memory has two owner slots, and no one-port bank sees a read and a write in one cycle. Every property also runs as concurrent SVA in the simulator (doc/formal.rst) |
| `make mutants-estimator` | 30 deliberate test bugs of dv/mutants/ce_mutants.tsv (15 in control logic): 28 killed by their tests, 2 waived with reasons (dv/mutants/ce_waivers.txt) |

Synthesis (RTL, slow corner, 480 MHz, data pins only, the detector's
libraries, macros and constraints): on the final RTL `make synth-estimator`
gives 440,338 cells, 87,679 registers and 404,398 um2, with 96
fakeram7_2048x39 and 64 register-file macros (the transform lanes' delay
lines of 16 words and more), and a worst data-pin setup slack of +79.9 ps
with no failing endpoint of 99,923. Its units, each on its own with
`make synth-unit`, on an earlier RTL that kept the delay lines of 16 and 32
words in flops:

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
the routed netlist equal to the unit's RTL. The figures are in the table of
the detector's layout section, and the gate-level runs of the estimator's
netlist are listed there too.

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
64 to 256 waited 10,383 cycles (bound 11,128), 128 to 256 3,101 (bound
4,378), 64 to 128 2,191 (bound 2,936), and every switch that the interface
allows to be gapless waited 0 cycles.

Bit-exact agreement (RTL): `make test-pc-top` runs 33 cases (59 runs) from a
random initial state with every unit checker bound, among them every N,
masks changing between back-to-back slots, alpha = 0, a user 20 dB down,
limits with one antenna binding and two antennas one code apart, the whole
limit table committed while slots run with commits in the cycle before, the
first cycle and the middle of a beta step, every channel and symbol framing
error, a slot ended early with the sink held, the sink held through a block
while the next channel arrives, N changing, a full queue and refused
descriptors, status FIFO overflow, tags wrapping, output saturation, a
channel packet ahead of a full queue, a reset in mid-slot with the port
timing monitor and short power-up resets. Every antenna beat, status entry and counter matched the
model, and every loaded slot's beta met the exact bound on the model's
accumulators. `make test-pc-chain` runs three chained cases (N and masks
changing, two pilot slots erased by the estimator, alpha set by firmware
from the estimator's noise estimate), and every beat matched the two models
chained. The inverse unit testbench (`make test-pc-inv`) matched the model on
1,300 subcarriers and held the error bound at 0.658 of it at worst.

Closure (RTL):

| Target | Result |
|---|---|
| `make coverage-pc` | Verilator line points 856 of 857 (99.9 %) and branch points 720 of 728 (98.9 %) over the 59 runs of `make test-pc-top` on the final RTL, five exclusions with reasons in dv/cov/pc_exclusions.txt, all 16 cover points of the test plan hit |
| `make formal-pc` | nine SymbiYosys tasks, all full proofs: the descriptor queue and status FIFO lose, duplicate and reorder nothing and every dropped entry is counted, the committed limit table never changes during a beta step, a plane pair is allocated only when free and released only by its own slot, tokens carry their pair in slot order, one access per one-port H plane bank and A buffer per cycle, and every record gives its eight output beats with TLAST on beat 8N - 1 and release markers behind the slot's last beat. The loader and antennas proofs run at N = 64 with the datapaths and RAMs as free stand-ins; every property also runs as concurrent SVA in every top-level run (doc/formal.rst) |
| `make mutants-precoder` | 30 deliberate test bugs of dv/mutants/pc_mutants.tsv (15 in control logic): 26 killed by their tests, 4 proved equivalent by `scripts/mutant_equiv.py` (P12 and P18, reset values overwritten before any read, P12 behind the reset synchronizer; P24, a block index that reaches only release markers; P25, a conjugate select on a diagonal whose imaginary part is 0), none waived, none surviving. P14 left the table when its line was split, and P31 was drawn in its place |

Synthesis (RTL, slow corner, `make synth-unit`, 480 MHz, data pins only, the
detector's libraries, macros and constraints), on the RTL before the
control flags took their reset: every unit and the whole block meet with no
failing endpoint. On the final RTL of this release `make synth-precoder`
gives 811,213 cells, 148,367 registers and +35.9 ps with no failing endpoint
of 160,059.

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
planes and 606,208 in the A buffers and the inverse's stores.

Layout (RTL, outside CI): `make pnr-pc_UNIT` lays out each precoder unit
with the shared config and constraints, and `make equiv-pc_UNIT` proves the
routed netlist equal to the unit's RTL. The figures and the gate-level runs
of the precoder's netlist are in the detector's layout section, and
`make budget-check` times the precoder's connections with the others.

## Known issues

| Issue | Figure and reason |
|---|---|
| Antenna backpressure at a line-rate switch to a smaller N | Measured by `make measure-switch` on the RTL (central build, every user 256-QAM, four passes, CP = N/8, an always-ready LLR sink, slots back to back, and each block's beats spread evenly over its period on a fixed line-rate schedule). After a switch from N = 256 to N = 64 the antenna stream falls up to 7,308 cycles behind its schedule, with up to 3,327 beats (851,712 bits, 6.5 N = 64 blocks) due and not taken, and it is back on schedule after 70 blocks of N = 64. It is held back 12,686 cycles over the first 14 blocks, 27,031 over 42, and 39,674 from block 70 on, however many blocks follow. From N = 256 to 128 the figures are 3,428 cycles, 1,561 beats, 21 blocks and at most 16,879 cycles held back, and from N = 128 to 64 they are 2,935 cycles, 1,337 beats, 26 blocks and 12,717 cycles. They hold for a switch made with the stream on schedule, with one or three slots of four N = 256 blocks or one slot of 14 before it and slots of 4 or 14 blocks after it. A buffer in front of the detector would therefore hold up to 3,327 beats through one such switch (measured as waiting beats, not run with such a buffer). A second switch before the stream has caught up adds to the figures (3,742 beats in `n256_n64_twice`, see the next row), and a stream that sends each block's beats one a cycle from its start falls less far behind (table in Throughput and latency). The new blocks wait for the older blocks' passes under the N-switch rule, and the four z buffers and four block contexts, sized for N = 256, cannot hold them. Splitting the z buffers and contexts at small N as the xbar and sbar buffers are split touches the matched filter, the combiner and both tops, and was not done. The `make test-top` cases `switch_n256_n64` and `switch_n256_n128` (held back 11,136 and 7,726 cycles, slots in Throughput and latency) are listed in dv/tests/known_failures.txt and reported as failed without failing the target. |
| Latency above 12,000 cycles at a second switch before the stream has caught up | `make measure-switch` fails on run `n256_n64_twice`, paced as above. It switches from N = 256 to 64, sends 28 blocks of N = 64, then four N = 256 blocks after one idle N = 64 block period, and then 112 blocks of N = 64. The first N = 64 block after the second switch has a latency of 12,403 cycles and the third N = 256 block one of 12,230 cycles, against the target of 12,000. The stream, still behind from the first switch, delivers the N = 256 blocks closer together than their period (the first two are taken 4,877 and 2,425 cycles late), and the N = 64 blocks that follow wait for their passes. With the stream back on schedule before the N = 256 slot (`n256_n64_again`) the worst latency is 11,491 cycles. |
| A line-rate switch from N = 64 to N = 256 needs a pause | The N = 256 channel estimates take 16,404 cycles to load while the slot before streams, and the longest N = 64 slot lasts 15,750 cycles, so `switch_n64_n256` idles the antenna stream for one N = 64 block period before the switch. This follows from the channel stream's width. |
| Timing depends on the synthesis margin | `make synth-unit SYN_UNIT=bz_solver` without the margin leaves 2,292 failing endpoints (-198.3 ps) inside single 18x18 products, where one operand bit drives 18 to 23 gates. |
| Solver area above the plan | 433 multipliers against about 290, because the shared schedule lands eight critical updates of a column in two phases. |
| RAM wrapper read hold | The wrappers keep the last read word in flops (about 10,700), because the macros change their output on write and idle cycles. |
| Combiner progress check is bounded | `make formal` task `bz_comb@progress` is a bounded check at depth 40 with LATE_TIMEOUT 0 to 3. The 18N + 1 fallback of the lateness timer is checked in simulation only (`dist_discard_hold`, `dist_three_absent_flush`). |
| Port clock at one latency for both corners | The port clock has one source latency, the unit's tree at WC. At BC the tree takes about half as long, so the layout widens the output minimum delay by the difference, and inputs are checked for hold at BC with that difference (40 to 380 ps) to spare. Input hold is therefore checked at WC only. The figure is the median over the registers, so in a unit with a wide tree (seq: 363 to 581 ps after clock tree synthesis) a register far from the median is timed at its ports against a clock up to 100 ps away from its own. |
| Hold buffers on a third of some units | With 50 ps of hold uncertainty nearly every register needs a hold buffer, and the repair after the clock tree adds more than the flow's cap of 20 % of the cells in some units, so `syn/pnr/config.mk` raises the cap for them: the channel unit and its normalize path 40 %, the estimator's IDFT and DFT units 60 % (98,847 and 96,375 hold buffers in `make pnr-ce_idft` and `make pnr-ce_dft`, about a third of their cells) and the combiner 80 % (26,375 after the tree in `make pnr-comb`). The buffers cost area and power that a smaller hold uncertainty would save. |
| Unit budgets with connections left untimed | `make budget-check` on the layouts of the table: 348 connections timed, each with at least 150 ps for the wire (the least 559.5 ps). It fails on 5 connections whose receiving port has no timed path behind it (see Untimed receiving ports). |
| Estimator laid out by units only | The estimator's units were not laid out together, so the wiring between them is timed only by `make budget-check` from the units' port reports. |
| Precoder commits placed by reruns | A limit commit in the exact cycle a beta step starts needs the step's first cycle, which no port shows, so the testbench watches the top's `pow_beta_busy` wire and `make test-pc-top` reruns `limits_commit` (up to four runs, three as measured) until every commit lands where the case aims it. Only the last run is judged. |
| Precoder proofs at one size with assumed neighbours | The loader and antennas proofs of `make formal-pc` run at N = 64, and they assume the neighbours' documented rules (the power unit ends a slot only after its closing token, the symbols unit releases in order and reads only a prepared pair). The power and symbols units themselves are not proved. Every assumption except reset and N = 64 is asserted in every top-level run. Four properties (`a_p_first_tok`, `a_p_prep_idle`, `a_p_loading_use`, `a_o_pop_owed`) have not been shown to fail on a planted fault, and the older fault rows of doc/formal.rst date from the RTL before the precoder's port-path fixes. |
| Precoder mutant proofs name synthesized flip-flops | The equivalence proofs of P12, P18, P24 and P25 name flip-flops as synthesis derives them, so an RTL edit near them can rename one, and the proof then fails until the name is looked up again. |
| Precoder channel stream during a beta step | The power unit has one set of accumulators, so while it runs a slot's beta step (about 270 cycles) the inverse takes no new subcarrier, and a channel packet that directly follows the slot before sees `s_chn_tready` low for up to about 300 cycles. The interface states this, and no line-rate target is affected. |
| Precoder loader misses setup and hold | `make pnr-pc_load` on the final RTL (55c3e18, second attempt after the stream inputs, the C word and the H plane write data were registered): setup -27.0 ps at WC on one path, from `ctl_desc_valid` through the skip decision into `ld_rec_q`, where the hold repair put about 24 buffers (about 600 ps) on the register's D pin, and hold -6.8 ps at BC from the registered row `u_hram.hram_row_q` into the data pins of the H plane macros (50 ps hold time), where the hold repair stopped at the flow's cap of 20 % (40,715 of 40,973 buffers). The routed netlist is proved equal to its RTL. A third run of the same RTL with the cap raised to 40 % for this unit met setup (+33.8 ps at WC) but missed hold at BC by 10.8 ps on the same macro pins, so the cap was left as it was. The hold miss needs delay between the row register and the macro pins that the repair does not add, and the setup path the descriptor's valid from a register, changes of RTL and layouts that were not made. |
| Demapper's wait for late scalars not reached by the tests | The demapper takes a block's first sample before its scalars are known to be ready and holds it in its first stage until they are. No run of `make test` has scalars late, so that wait is reached only by a run with a temporary bind that held `seq_ctx_rdy` low around first samples (three cases, 5 to 13 waits each, bit-exact with the checkers on), which is not in the repository. |
| H^H held in two planes, 6.3 Mbit against 3.1 Mbit | The central build holds two H^H planes of eight banks of 2,048 x 192 bits, 6,291,456 bits of H^H in 80 fakeram7_2048x39 macros (6,389,760 bits of macro capacity, about 271,000 um2), where the requirements give 3.1 Mbit, one plane. The second plane, 40 macros and about 135,500 um2, lets the next slot's channel load while the last blocks of the slot before still pass the matched filter, so the channel stream is held only until the slot two before has cleared it. With one plane the load would start only after the previous slot's last block, and at N = 256 it takes 16,404 cycles, about 3.6 block periods in which the antenna stream would be held at every slot boundary, against the target of no input backpressure over back-to-back slots. One plane at line rate needs the loader to write each subcarrier's H^H right behind the matched filter's last read of it, which was not built. |
| Reset wiring at the tops | The reset of every unit comes from the synchronizer at its top, which has no layout, so the reset tree between them is covered only by the 945 ps input delay of each unit, and `make budget-check` leaves `rst_n` out. In `make pnr-sol_col` the reset reaches its flops through a chain of 34 buffers and meets recovery by 109.6 ps at WC. |
| Untimed receiving ports | `make budget-check` fails five connections whose receiving port has no timed path behind it: `demap.dm_d_c`, `dm_d_last` and `dm_d_n` and the solver's `sol_e_last` into `xform`, and `xform.xf_xb_last` into `seq`. Each port is read by no register in its layout, and the bound checkers read them at the unit's ports. |
| No chained run resets one block alone | Every block's reset run checks its own ports with the monitor, and the running neighbour's safety rests on that property. No chained run resets the estimator alone while it feeds the detector or the precoder, or the other way round, because the chained testbenches share one reset and their models do not follow a slot cut by a lone reset. |
| Short power-up runs pass on both sides of the flag resets | The estimator's short power-up runs failed on 13 of 16 starting states before its DFT flags took the reset and pass now. The same runs of the detector and the precoder passed both before and after their control flags took the reset, so no run shows that any of those flags mattered. |
| No full-chip layout | The layout is unit by unit, and the top-level wiring between units was not laid out or timed after placement. |
| M11 waived, not proved | The reset value of the matched filter's block z-buffer index is expected to be unobservable, but no proof was made (dv/mutants/waivers.txt). |
| Estimator mutants E15 and E26 waived, not proved | Both change a reset value that is overwritten before it is read (the noise unit's adder-tree valid and the output RAM read address). We expect both to be equivalent at the estimator's ports, but no proof was made (dv/mutants/ce_waivers.txt). |
