# Bronzite-IBDFE

Bronzite-IBDFE is a 64-antenna, 8-user uplink detector for cyclic-prefixed
single-carrier blocks. Every subcarrier gets a loaded 8x8 Hermitian solve (pass
1 is linear MMSE), and up to three passes of iterative block decision feedback
close in the time domain through a streaming IDFT and DFT. Soft bits leave for
every user at 30.72 Msps per antenna on one 480 MHz clock.

```
 s_ant 256b --> [bz_mf: ingress, matched filter] --z--> [bz_seq: z x4, xbar x2, sbar x3, contexts x4]
                      ^ H^H                                 | z, xbar, L          ^ xbar   ^ sbar, rho
 s_chn 256b --> [bz_chan: H^H planes, Gram, G x3] --G--> [bz_solver] --e--> [bz_xform IDFT] --> [bz_demap] --> m_llr 64b
                                                                            [bz_xform DFT ] <-- soft symbols
 APB4 <--> [bz_ctrl: registers, descriptor queue, counters, irq]

 distributed build: 4 x s_ru 64b --> [bz_comb: align, rescale, sum] --> [bz_chan_norm, G x3] and z scaling
```

## Features

- N = 64, 128 or 256, cyclic prefix up to N/2, one to four passes, per-user
  QPSK, 16-, 64- or 256-QAM and a user mask, all per slot.
- Matched filter with 64 complex MACs per cycle and a Gram engine with one
  rank-1 update per cycle. G in block floating point with one exponent per
  subcarrier, three slot buffers, two H^H planes of eight banks.
- Subcarrier solver: loaded LDL^H without square roots, reciprocals by table
  and one Newton step, pivot floor, substitutions, residual and gamma terms,
  one subcarrier every four cycles.
- Radix-2^2 single-delay-feedback IDFT and DFT, two samples per cycle, eight
  users interleaved.
- Max-log LLRs for Gray-mapped square QAM, soft means, reliability with a 0.99
  clamp, LLR FIFO of 1,024 beats.
- Four-deep descriptor queue with loader, ingress and retire cursors, so slots
  change N, modulation, mask and passes back to back.
- Slot tags and block indexes on the streams. Lost or spurious TLASTs and
  wrong lengths erase only the blocks they touch.
- Two builds: central (`bz_central_top`, 64 antennas and channel estimates)
  and distributed (`bz_distributed_top`, four 16-antenna radio units, no H).

The specification is in `doc/`: `interface.rst` (ports, streams, registers,
reset), `design.rst` (number formats and arithmetic), `microarchitecture.rst`
(units and their handshakes) and `design_review.rst`. Software sees the block
through `sw/bz_regs.h`.

## Running

```
make lint       # Verilator -Wall and slang on each build
make test       # model tests, unit testbenches, central and distributed top-level tests
make elab       # synthesis reader: no latch, loop, undriven or multiply driven net
make formal     # SymbiYosys proofs of the queue, FIFOs and buffer ownership
make coverage   # line and branch coverage of the RTL and the test plan's cover points
make mutants    # the 30 deliberate test bugs of dv/mutants/mutants.tsv, each on a copy
```

`.ci/run` installs what these need (Python packages in a virtual environment
under `build/`) and runs them in this order. The measurements below have their
own targets and are not part of CI. `make synth` needs the ASAP7 platform of
the OpenROAD flow. Tool commands are kept in `tools/` (see
`tools/README.rst`).

## Measured results

Every figure names the make target that produced it and says whether it came
from the RTL or from the bit-accurate model.

### Accuracy (model)

`make measure-accuracy` runs the bit-accurate model against its
double-precision twin and against float linear MMSE, at N = 256, CP = 32,
four passes, 200 blocks per point, SNR 0 to 30 dB and power spreads of 0 and
20 dB. The RTL matches the model bit for bit on every block it was run on (see
below), so these figures hold for the RTL.

| Target | Limit | Central build | Distributed build |
|---|---|---|---|
| Final-pass MSE against the double-precision model, worst user | 0.15 dB | 0.038 dB | 0.245 dB (miss) |
| First-pass MSE against float linear MMSE, worst user | 0.1 dB | 0.047 dB | 0.255 dB (miss) |
| LLR sign disagreement, 20 dB, 64-QAM, no spread | 0.1 % | 0 % | 0 % |
| LLR sign disagreement, 20 dB, 64-QAM, 20 dB spread | 0.1 % | 0.044 % | 0.067 % |

The distributed column comes from `make measure-accuracy-dist`, which feeds
the detection with the four radio units' partial G and z as their frames carry
them. Its only misses are at SNR 30 dB with a 20 dB spread.

### Throughput and latency (RTL)

`make measure-perf` runs the central build with the antenna stream paced at
line rate ((N + CP) x 15.625 cycles a block), an always-ready LLR sink and
every user at 256-QAM, and checks every LLR against the model.

| Measurement | Target | Result |
|---|---|---|
| Input backpressure, 50 blocks, N = 256, CP = 32, four passes, slots of four blocks | none | 0 cycles |
| Solver busy over that run | at least 85 % | 89.7 % |
| Last LLR after the block's last antenna beat, worst block | 12,000 cycles | 11,088 cycles |
| Transform stalls on the LLR FIFO with an always-ready sink | none | 0 cycles |

Sustained passes at line rate with CP = N/8, from the same target (a pass
count is sustained when the antenna stream sees no backpressure):

| N | 1 pass | 2 passes | 3 passes | 4 passes |
|---|---|---|---|---|
| 64 | yes | yes | yes | no (3,171 cycles held over 18 blocks) |
| 128 | yes | yes | yes | yes |
| 256 | yes | yes | yes | yes |

`make measure-perf-dist` repeats the full-load run on the distributed build
(50 blocks, radio-unit z frames paced at the block period): no radio-unit
backpressure, worst latency 11,112 cycles from the last z beat.

### Bit-exact agreement (RTL)

`make test` runs the model tests (196), the solver and transform unit
testbenches, 28 central top-level runs over 22 cases (over 160 blocks, 19 of
them erased by stream faults) and 15 distributed runs over 13 cases (62
blocks).
`make measure-perf` adds 242 paced blocks and `make measure-perf-dist` 100.
The RTL matched the model bit for bit on every one of these blocks, in LLRs,
status and counters.

### Coverage, proofs and mutants (RTL)

| Target | Result |
|---|---|
| `make coverage` | Verilator line points 601 of 602 (99.8 %) and branch points 986 of 992 (99.4 %) over both builds' runs, exclusions with reasons in dv/cov/exclusions.txt, all 36 cover points of the test plan hit |
| `make formal` | six SymbiYosys tasks proved in full (no bounded result): descriptor queue ordering, the FIFO and the LLR FIFO losing or duplicating nothing, and the sequencer's buffer ownership and final-pass order |
| `make mutants` | 23 of 30 killed, 2 proved equivalent, 2 waived, 3 surviving (known issues) |

### Synthesis (RTL, slow corner)

`make synth` synthesizes the full central build at 480 MHz (2,083 ps) with
every RAM over 4,096 bits on the PDK's macros.

| Figure | Result |
|---|---|
| Worst setup slack, synthesis layout estimate | +9.3 ps |
| Worst setup slack, unbuffered timing report | -423.3 ps (3,305 failing endpoints) |
| Cells, registers | 1,249,915, 245,614 |
| Area | 537,618 um2, of which 350,000 um2 in macros |
| Memory macros | 180: 80 of 2048x39 (H^H), 17 of 256x256, 13 of 256x32, 9 of 256x128, 1 of 256x64, 3 of 64-deep one-port, 48 of 128x64 and 9 of 64x64 register files |

## Known issues

| Issue | Figure and reason |
|---|---|
| Timing at 480 MHz is not signed off | `make synth`: +9.3 ps on the synthesis layout estimate, -423.3 ps and 3,305 failing endpoints on the unbuffered timing report, mostly a register feeding one 18x18 product (2,475 endpoints in the solver). Two rounds of RTL fixes were made. No layout was run, so neither figure is post-route. |
| Distributed build misses the MSE targets at SNR 30 dB with a 20 dB spread | `make measure-accuracy-dist`: first pass 0.255 dB, final pass 0.245 dB, against 0.1 and 0.15. The radio units' frames carry 16-bit mantissas with one exponent per frame, which leaves a user 20 dB down about nine bits of partial G. Passing needs a wider payload or per-subcarrier exponents, which is an interface change. |
| Solver area above the plan | 433 multipliers against about 290, because the shared schedule lands eight critical updates of a column in two phases. |
| Scalar turnaround above its budget | 36 cycles after the solver's sum against 10. Frames wait at the demapper input for their scalars, about 700 cycles over the 200 passes of the full-load run, which still meets its targets. |
| Combiner timer start | When every unit has skipped a frame while another unit has sent nothing since reset, that frame's timer never starts, and it waits until the silent unit sends. No case reaches it. |
| Release steps not run | No layout (`make pnr`), no equivalence check of a netlist, no gate-level simulation from unknown state. |
| RAM wrapper read hold | The wrappers keep the last read word in flops (about 10,700), because the macros change their output on write and idle cycles. |
| Three mutants survive | `make mutants`: of the 30 deliberate test bugs, 23 are killed by their tests, 2 are proved equivalent and 2 are waived with reasons (dv/mutants/waivers.txt). M11, M19 and M24 survive, each a value that we expect never reaches an output, with neither a test nor a proof yet (dv/mutants/known.txt). They are reported as failed without failing the run. |
| LDL^H error bound | Checked on the model's factors in the solver vector generator. The RTL's internal L and D are checked only through bit-exact outputs. |
