# Szolnok-BF

Szolnok-BF is a 128-channel digital ultrasound beamformer for the front-end
ASIC of a cart-based cardiac and general-imaging scanner. It sits between the
analog front ends and the host image processor, runs from one 425 MHz clock
(ten cycles per 42.5 MHz ADC sample) and targets ASAP7. The RTL is
SystemVerilog.

```
 16 AXI4-Stream lanes                                                               AXI4 manager
 (8 channels each)                                                                  128 bits
  ───────► szb_rxin ──► szb_cdly ──► szb_fdly ──► szb_sum ──► szb_iqd ──────────► szb_dma ───► host memory
           lanes, DC,   128 rings    16 slices    beam sums,  NCO, FIR,            line writer,
           mask, map    4 taps,      x 4 interp.  gain        decimation,          descriptor ring,
                        8-sample     8 taps,                  RF bypass            table fetch
                        windows      1/64 sample                                      ▲
                           ▲ delay      ▲ phase, weight                               │ fetch
                        szb_dgen ───────┘                                             │
                        exact delays, 4 square-root lanes,                            │
                        interpolation, dynamic aperture                               │
                           ▲ load bus                                                 │
  APB4 ───────────────► szb_cfg ◄──► szb_valid                                        │
                        registers, two banks, commit queue, loader ◄─────────────────┘
                           ▲ list, swap               │ load bus
                        szb_seq: time base,        szb_txbf ──► szb_safe ──► pulser_o, hv_sel_o
                        firing list, boundaries    delays,      burst, duty, HV,
                                                   waveforms    code, watchdog, clamp
```

## Release 1.0

Release 1.0 contains the whole receive path (lanes to published lines, four
beams per firing, RF or IQ), the transmit path with the safety limiter, the
double-banked profiles with the validator, the commit queue and the firing
sequencer, the APB4 registers with the C header `sw/szb_regs.h`, the AXI4 DMA,
the specification in `doc/`, the Python reference model and the testbenches,
six SymbiYosys proofs and the mutant table. The known issues below are part of
the release. Not in this release: coherent plane-wave and diverging-wave
compounding, the 256-channel build that cascades partial sums between two
chips, coded excitation with pulse compression, per-region sound-speed
correction, and dead-element detection with aperture re-weighting.

## Features

- 16 AXI4-Stream lanes with lane framing, marker alignment, a filler for a
  single lost group, resynchronization of a failed lane on the 64-sample
  marker spacing and realignment after a loss of every lane; DC removal,
  saturation counts, channel mask and element map per firing.
- One 1,024-sample ring per element with four taps, eight-sample windows
  primed over four frames and a run-time guard that keeps every read inside
  the written part of the ring, with ring distance 1,023 legal.
- Exact delays every 16 samples from element positions, beam origin, steering
  angle and sound speed, with linear interpolation between and a dynamic
  aperture from the F-number.
- 8-tap, 64-phase fine-delay interpolation from a mirrored 33-set table, with
  apodization, exact slice sums, a saturating beam sum and a 64-point depth
  gain curve.
- IQ demodulation per beam: an NCO whose phase follows the depth index, so a
  Doppler ensemble is coherent, and a 32-tap symmetric FIR with decimation by
  1, 2, 4 or 8, or RF bypass.
- Transmit delays at 2.35 ns resolution, three-level waveforms of up to 64
  segments and 2-bit pulser codes scattered through the element map.
- A safety limiter on a static limits port: burst length, duty cycle with a
  block bound, HV level, code 11 and a host watchdog. A violating cycle is
  never driven, and the fault stays latched until a clear key is written.
- Two banks of 64 transmit and 64 receive profiles, each with its own firing
  list of 4,096 entries, a validator (CRC, format, map, mask, ring range, PRI,
  transmit limits, transmit end and list duty, also across a swap), a
  two-command commit queue with image and list fetch in one command, and a swap
  only at a firing boundary.
- A 128-bit AXI4 DMA that publishes whole RF or IQ lines through a descriptor
  ring and drops and counts a line that it cannot write whole.
- A testbench with behavioral models of the AFEs (point-target echoes
  generated from the programmed geometry and the pulser's transmit instants),
  the pulser (its own checks of code 11, HV changes, burst and duty at the
  pins) and host memory, checked against a Python model in fixed point and
  float64, with directed cases and cases drawn from fixed seeds by
  `dv/tests/random_cases.py`.

The specification starts at `doc/index.rst`. `doc/interface.rst` gives the
ports, the lane format, the arithmetic of the receive and transmit paths, the
bank images, the descriptor ring and the registers. `sw/szb_regs.h` is the
register header for software. `doc/design_review.rst` lists the review
findings with the tests that cover them.

## Build and test

The test command is

```
make lint test elab formal mutants
```

and `.ci/run` runs it with `make test COVERAGE=1` followed by
`make coverage COVERAGE_FROM=test`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full (`szb_top`) and reduced (`szb_top_reduced`) builds |
| `make test` | builds both top-level testbenches, then every test of `dv/tests/tests.list`: the model self-tests, the unit testbenches and the top-level cases, each checked against the Python model (lines bit-exact against the samples that the AFE model sent, pulser outputs cycle by cycle, commit timing at the registers); with `COVERAGE=1` every build is instrumented for coverage |
| `make elab` | Yosys `read_slang` on both builds; fails on a latch, a combinational loop or an undriven or multiply driven net |
| `make formal` | the SymbiYosys tasks of `dv/formal`, one file per property; a failed, undecided or timed-out task fails it |
| `make mutants` | the rows of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) against the tests named beside them, and the equivalence proofs of the rows proved equivalent, repeated with eqy and SymbiYosys |
| `make coverage` | Verilator line, branch and covergroup coverage, merged with `verilator_coverage`, with a table per unit; `COVERAGE_FROM=test` reports what `make test COVERAGE=1` measured, otherwise it runs the list itself (`COVERAGE_TESTS` selects tests); fails on a unit below 90% of lines or branches or a bin neither hit nor excluded |
| `make synth` | the full top synthesized unit by unit with the OpenROAD flow and `syn/config.mk` (repeated blocks mapped once), the netlists stitched under `szb_top` and timed whole with OpenSTA at the slow corner, summarized by `syn/report.py`; `make synth SYNTH_TOP=unit` synthesizes one unit alone; outside CI |
| `make pnr` | the reduced top synthesized with its units kept, each unit cut from that netlist and laid out alone with the shared `syn/config.mk` and `syn/constraint.sdc`, then setup and hold at both corners, area, wire length, DRC count and power per unit, summarized by `syn/pnr_report.py`; outside CI |
| `make gls` | the reduced case `linear16` on the synthesized netlist of `make pnr` (`GLS_NETLIST` selects another): reset and the first 200 cycles after it from X in Icarus with the ASAP7 cell models, every control output known and every output equal to a recording of the RTL run, then the whole case in Verilator through the case runner with its lines checked bit-exact against the model; outside CI |

`.ci/run` installs ccache (Debian) and the Python packages (NumPy, SciPy,
pytest), shares one compiler cache between all Verilator builds of the run and
runs the test command. Verilator 5, slang, Yosys, SymbiYosys with Bitwuzla and
eqy must be on the path. Tests listed in `dv/tests/known_failures.txt` run and
are reported, but do not fail `make test`; the list is empty at present.
On a clean clone with an empty HOME, `.ci/run` with coverage passed in 91 min
34 s on two cores pinned with `taskset`, on an eight-core machine shared with
other builds at a load average of 13 to 19, with 97 tests, 12 formal tasks and
43 mutant rows, 110 CPU minutes in all. `make test COVERAGE=1` took 52 min 48
s of it: 28 min 6 s for the two instrumented testbench builds with an empty
compiler cache, and 24 min 42 s (40 CPU minutes) for the tests, of which the
unit tests took 18 CPU minutes and the 9 full-build cases 10.5. `make coverage
COVERAGE_FROM=test` took 9 s. Built alone from an empty cache and without
coverage, the reduced testbench takes 7.2 CPU minutes (`make tb-reduced
BUILD_JOBS=2`) and the full one 23.3 CPU minutes (`make tb-full
BUILD_JOBS=2`). Most of a build used to be the host software of the testbench,
two generated files of 10 MB each. They are now compiled at -O0, which took 50
CPU seconds for one of them compiled alone, where -Os had taken more than 8.7
CPU minutes without finishing. The release's run took 54 min 14 s and about
101 CPU minutes, 28 min of it for the two builds.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| delay error of active taps against float64 geometry | 1/16 sample (0.0625) | 0.0236 samples worst (full build), 0.0234 (reduced) | `make test` (`dgen_unit`); `make -C dv/unit/dgen test-full` |
| fixed-point error of the exact points | below 1/256 sample | 0.0022 samples worst | `make test` (`dgen_unit`) |
| RF error against float64 delay-and-sum, focused point targets | 48 dB below signal | 50.8 dB linear at f_s/4 (101 effective channels), 51.4 dB phased at f_s/4 and 53.0 dB at f_s/8 (111), with the echoes generated in the testbench | `make test` (`top_rf48_*`) |
| published lines against the fixed-point model | bit-exact | every published line of every top-level case | `make test` (`top_*`) |
| 128 channels by 4 beams at full rate | no dropped sample | every line of `full128_linear` and of `iq_decimation_full` (4 beams of IQ at decimation 1 to 8) published, no lane error, no drop counted | `make test` (`top_full128_linear`, `top_iq_decimation_full`) |
| host write stall for a whole frame | every line written whole or counted as dropped, no receive sample lost, recovery when the host resumes | a 128-line frame stalled for 330,240 cycles (129 PRIs): 250 lines dropped whole and counted as DROP_OVERFLOW, published and dropped lines equal to the firings, 0 lane errors, and the line target of 40 published lines reached after the stall, every line bit-exact | `make test` (`top_host_stall_full_frame`) |
| IQ error against float64 demodulation | none given | 66.8 to 75.9 dB below signal (unit), 58.8 to 68.8 dB at the top, apart from `iq_saturation`, which clips on purpose (6.8 dB) | `make test` (`iqd_unit`, `top_iq_*`) |
| commit to swap | first firing boundary after validation, within one PRI, no mixed-bank line, no skipped firing | first boundary in all 16 cases that commit while running; worst 10,201 cycles from the pass seen at `STATUS` to the swap, in a PRI of 10,240 (`commit_reject_queued`); 0 mixed-bank lines, 0 skipped firings | `make test` (`check_commit` in every top-level case) |
| violation to pulser clamp | 4 cycles | 0 cycles for every cause (the violating cycle is not driven); at the top level BURST, HV, CODE and DUTY by forcing the transmit codes, WATCHDOG from the registers | `make test` (`safe_unit`, `top_tx_force_*`, `top_tx_duty_restart`, `top_tx_watchdog_fault`) |
| full bank and list validation | 65,536 cycles | 56,100 cycles worst case (full build) | `make test` (`valid_unit`) |
| last IQ output after last RF input | 24 frames | 16.5 frames | `make test` (`iqd_unit`) |
| mutants | 30 one-line faults, each killed, proved equivalent or waived (at most two) | 38 drawn rows: 30 killed, 6 proved equivalent (proofs repeated in every run), 2 waived; 5 proof rows killed by a trace from reset | `make mutants`, `dv/mutants/mutants.rst` |
| line and branch coverage per unit | 90% | every unit at 96.4% or more of lines and 96.8% or more of branches (lowest: `szb_safe` 54 of 56 lines, `szb_cfg` 267 of 276 lines and 149 of 154 branches); 109 of 118 covergroup bins hit, the other 9 excluded with a reason; lines and branches measured on the unit tests and every reduced case, covergroups also on the full-build cases | `make test COVERAGE=1` and `make coverage COVERAGE_FROM=test` in `.ci/run` (see known issues) |
| setup slack at 425 MHz, slow corner, before placement | 0 or more | +43.0 ps for the stitched full top (3,537,921 cells), on the limits port of the safety limiter; every unit timed alone +43.0 ps or more (table below) | `make synth`, `syn/time_unit.sh` |
| reduced layout, setup and hold at WC and BC | 0 or more | `szb_seq`, `szb_safe`, `szb_sum` and `szb_txbf` routed with no negative slack and 0 DRC violations; worst setup +146.9 ps (WC, `szb_safe`), worst hold +6.6 ps (WC, `szb_seq`); the other units not routed (layout table below) | `make pnr` |

The six properties are proved by `make formal` at small sizes, each also
written as concurrent SVA that runs in every simulation. The times were taken
from `make formal JOBS=2` in the two-core run of `.ci/run` above (73 s for all
twelve tasks, proofs and covers).

| property | task | harness | method and depth | time |
|---|---|---|---|---|
| a bank swaps only at a firing boundary after a validator pass | `bank_swap` | `szb_cfg_commit` with the real `szb_seq`, validator result, commits, probe and fetches free | unbounded (abc pdr) | 2.4 s |
| no line carries two bank tags | `line_bank` | `szb_sum` with `szb_iqd`, then `szb_dma` from its input | bounded, 40 cycles (an RF line; IQ lines lie beyond the bound) and 20 cycles (to the descriptor) | 14.5 s and 13.7 s |
| no pulser output is nonzero while a fault is latched or transmit is held off | `pulser_clamp` | `szb_txbf` with `szb_safe` as in the top, 8 channels | unbounded (k-induction, depth 14) | 9.7 s |
| burst length never exceeds its limit | `burst_limit` | `szb_safe`, 4 channels, free codes | unbounded (k-induction, depth 8) | 1.5 s |
| a coarse-delay read never overtakes the write | `ring_read` | one `szb_cdly` element, full 1,024-entry ring, four taps, ring contents free | unbounded (k-induction, depth 2) | 21.6 s |
| every line is written whole or counted as dropped | `line_whole` | `szb_dma`, one beam, 4-beat buffer, two descriptors | bounded, 20 cycles (first publication at 19) | 23.2 s |

Synthesis at the full configuration, timed on data pins only because resets
are unbuffered before placement. The units were synthesized one by one and
stitched into one netlist under `szb_top`, which OpenSTA timed whole within a
16 GB memory limit. The last run took the netlists of the units whose RTL had
not changed from the run before, and synthesized the coarse delay (after its
control copies), the sequencer, the DMA and the configuration unit again
(19 min of synthesis and stitching, 10 min of timing). The unit rows give
each unit timed alone, from the same netlists.

| unit | cells | flops | macros | worst setup slack |
|---|---|---|---|---|
| `szb_top` (stitched) | 3,537,921 | 360,297 | 552 | +43.0 ps |
| `szb_seq` | 1,689 | 247 | 0 | +837.2 ps |
| `szb_sum` | 31,246 | 3,066 | 0 | +872.5 ps |
| `szb_rxin` | 272,569 | 38,466 | 0 | +509 ps |
| `szb_dma` | 52,586 | 8,790 | 16 | +708.3 ps |
| `szb_cfg` with `szb_valid` | 106,497 | 10,404 | 24 | +455.4 ps |
| `szb_txbf` | 109,240 | 11,269 | 0 | +596 ps |
| `szb_iqd` | 92,781 | 8,129 | 0 | +539 ps |
| `szb_safe` | 44,118 | 5,952 | 0 | +43.0 ps |
| `szb_dgen` | 525,030 | 94,980 | 0 | +637.5 ps |
| `szb_fdly` | 1,144,410 | 63,402 | 0 | +889.2 ps |
| `szb_cdly` | 1,157,717 | 115,574 | 512 | +838.6 ps |

The stitched top meets 425 MHz before placement. Its ten worst paths all
start at the limits port of the safety limiter, which carries the 700 ps
input delay of the constraints, and end in the limiter's block threshold,
history sum and burst counters (+43.0 to +70.5 ps).

The coarse delay registers a copy of every control that enters its elements
for each group of four elements (32 copies), decoded one cycle ahead from the
time base and the record, so that no control net reaches more than four
elements. The largest control fanout left is 113 loads, on one copy. Timed
alone, its worst path runs from the record input into the copies (+838.6
ps). Before
the copies, the stitched top missed 425 MHz by 20,214 ps and the coarse delay
alone by 18,057.5 ps, on two nets that fanned out into all 128 elements
(2,818 and 1,664 loads). The copies cost 4,237 flops.

The fine delay timed alone has no negative slack. Its worst path is the tap
multiplier of the interpolator (+889.2 ps), as for the interpolator (15,523
cells) and the slice with its four interpolators (71,149 cells) timed alone.
The figure of the whole fine delay is the top of its complete path report,
because the summary line of that run was lost; a run with the corrected
summary was stopped after 75 min on the loaded machine. Timing it takes 20 min
or more, most of it spent placing the input delays on its 68,608 input bits.

The safety limiter meets 425 MHz with its block maximum restructured: the
compare of each channel with the maximum and its OR over the 128 channels run
beside the checks instead of after the drive, and both block-end sums are
formed from registers and only selected, so the violating cycle is still
never driven (no added latency).

The reduced top, synthesized whole as the first step of the layout, has
470,901 cells, 52,377 flops and 84 macros. Most of the cells are arithmetic
per beam and per slice that `szb_cfg_t` does not scale with 16 channels, 2
lanes and 2 beams kept: the delay generator (93,219), the coarse delay
(78,184), the configuration unit with the validator (73,577), the fine delay
(72,292) and the demodulator (48,930). The fields that do scale (profiles,
image and list depth, ring depth, output buffer) are held in macros.

The reduced top of this release, synthesized whole (469,468 cells, 52,929
flops), meets 425 MHz before placement with +234.4 ps, its worst path running
from the limits port into the safety limiter. Synthesized from the RTL before
the coarse-delay control copies, it missed by 1,066.3 ps (total -691,373 ps),
on the element valid of the receiver driving the ring macros of the coarse
delay through one inverter with 81 loads, which the copies remove.

The reduced top is laid out unit by unit, because as one block it is about
eight times what routes in the 24 GB here (about 60,000 cells take 18 GB),
and routing would take about 16 hours at 30,000 cells an hour. The units are
cut from a synthesized reduced netlist and laid out alone with the shared
`syn/config.mk` and `syn/constraint.sdc`. `szb_seq` and `szb_safe` were cut
from the reduced netlist of the RTL before the coarse-delay copies, which is
the RTL of this release for both. `szb_sum` and `szb_txbf` were cut from the
reduced netlist of an earlier version, whose RTL of these two units differs
from this release only in assertions, which synthesis does not read.

| unit (reduced) | cells | stage reached | setup WC / BC | hold WC / BC | DRC | wire, core, cells | power at WC |
|---|---|---|---|---|---|---|---|
| `szb_seq` | 1,669 | routed, `syn/pnr_report.py` PASS | +712.3 / +838.0 ps | +6.6 / +22.5 ps | 0 | 5,160 um, 567 um², 268 um² (47 %) | 0.17 mW |
| `szb_sum` | 15,302 | routed, `syn/pnr_report.py` PASS | +573.1 / +1,186.0 ps | +45.8 / +23.4 ps | 0 | 51,445 um, 4,834 um², 2,142 um² (44 %) | 16.0 mW |
| `szb_txbf` | 17,123 | routed, `syn/pnr_report.py` PASS | +317.0 / +1,256.1 ps | +54.7 / +24.9 ps | 0 | 68,202 um, 5,691 um², 2,469 um² (43 %) | 2.14 mW |
| `szb_safe` | 8,980 | routed, `syn/pnr_report.py` PASS | +146.9 / +945.7 ps | +24.5 / +20.8 ps | 0 | 37,159 um, 3,200 um², 1,410 um² (44 %) | 1.10 mW |
| `szb_rxin`, `szb_iqd` | 27,778 and 48,930 | placed and clock tree built, not routed | | | | | |
| `szb_cfg` | 73,577 | placed, not routed | | | | | |
| `szb_cdly`, `szb_dgen` | 78,184 and 93,219 | not laid out | | | | | |
| `szb_fdly`, `szb_dma`, top level logic | | not laid out, because the reduced synthesis does not keep them as modules | | | | | |

No setup or hold slack is negative in any routed unit, and no unit has a
total negative slack. The detailed routing of `szb_sum` took 2 h 1 min and
that of `szb_txbf` 1 h 30 min on a machine loaded with other runs, with about
6 GB each. A first routing of `szb_txbf` was stopped by the machine running
out of memory and was started again from its global route.

## Known issues

- The units laid out and the gate-level netlist were cut from, or are, the
  reduced netlist synthesized before the coarse-delay control copies, which
  missed 425 MHz before placement by 1,066.3 ps on the ring write path that
  the copies remove. The reduced top of this release meets it (+234.4 ps)
  but was synthesized too late to be laid out or simulated at gate level.
- `make pnr` lays out the reduced top unit by unit, because as one block
  (470,901 cells) it is about eight times what routes in the memory here.
  `szb_seq`, `szb_safe`, `szb_sum` and `szb_txbf` are routed and meet setup
  and hold at both corners with no DRC violation; `szb_rxin`, `szb_iqd` and
  `szb_cfg` stopped before routing when an earlier run ended, and
  `szb_cdly` (78,184 cells) and `szb_dgen` (93,219) were not started, because
  each needs more than the memory left beside the other runs. The fine delay,
  the DMA and the top-level logic are not laid out, because the reduced
  netlist does not keep them as modules. `szb_sum` and `szb_txbf` come from
  the reduced netlist of an earlier version (same unit RTL apart from
  assertions).
- `make gls` has not finished a whole case on the netlist, so the
  requirement that the synthesized netlist pass one top-level test is not
  met. Its Icarus part passed on the reduced netlist synthesized before the
  coarse-delay copies: every control output known after reset, and 200 cycles
  after the release equal to the RTL run (replay 142 s). The Verilator build
  of the testbench around that 470,000-cell netlist was still in Verilator's
  own elaboration after 64 min of CPU time and 4.5 GB when this release was
  made, so no published line has been compared on a netlist.
- The 60-minute limit of `.ci/run` on two cores is not shown: the run with
  coverage took 91 min 34 s of wall time on a machine shared with other
  builds. Its 110 CPU minutes are within the 120 that two cores give in an
  hour, but a run on two idle cores has not been made.
- The full-build cases are measured for their covergroup bins only, not for
  lines and branches, because the line instrumentation of the full testbench
  did not build within 48 minutes in an earlier attempt, far beyond the time
  of a CI run. The line and branch figures come from the unit tests and the
  reduced cases.
- The exclusion of the three-beam bins of `cg_format` gives as its reason
  that no case plays three beams. That is a limit of the case list, not of
  the design, which plays three beams in the full build.
- The checks of `check_commit` and `check_pulser` know the firings from the
  published lines and the list. Where a write stall drops the lines of the
  first firings after a swap, the list alone cannot tell which of them
  swapped, so `check_commit` takes the one whose boundary holds the swap seen
  at `STATUS`, and still checks that it is the first boundary after the pass.
- `line_bank` and `line_whole` are bounded proofs at small sizes. IQ lines,
  several beams, long lines, overflow, drain, halt and restart are covered by
  simulation only.
- The ring property has no proof row in the mutant table. Its planted fault
  fails the induction step only, and a bounded check from reset to the depth
  of the fault (55 cycles) did not finish in CI time.
- The rounding of the delay to 1/64 sample costs -53.2 dB on
  `rf48_linear_full` and -53.7 dB on `rf48_phased_fs4`, just above the
  -54 dB share that the error budget gives one source
  (`python3 dv/tests/run_rf_case.py --budget`). The totals meet the 48 dB
  target.
- BURST, HV, CODE and DUTY faults cannot be reached from the ports, because
  the validator rejects such profiles, a validated list never trips DUTY and
  the limits port is static. At the top level they are reached only by
  forcing the transmit codes inside the block from the testbench.
- A fault or holdoff that arrives after a line's last sample cannot reach
  that line's header, so the line carries no TX_FAULT or TX_ABORTED flag.
- The transmit starts a fixed latency after the firing start and the lanes
  add their own latency, so the echoes of the AFE model reach the rings about
  five samples later than a profile with no transmit offset assumes. The line
  checks use the logged transmit instants, so they do not depend on it.
- The pulser model counts a transmit that pauses for 1,270 cycles or more as
  two transmits, so it checks such a burst in parts.
- The commit figure is taken from `STATUS` polled over APB, so it resolves 28
  to 40 cycles, and a pass one or two cycles before a boundary cannot be told
  from a pass at the boundary.
- An APB access to a unit register block that never answers waits for ever.
- `coef_check` in `fdly_unit` compares the regenerated coefficient table with
  the committed one byte for byte, so a machine whose floating-point library
  rounds one coefficient differently fails it.
