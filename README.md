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

## Contents

Release 1.0 contains the whole receive path (lanes to published lines, four
beams per firing, RF or IQ), the transmit path with the safety limiter, the
double-banked profiles with the validator, the commit queue and the firing
sequencer, the APB4 registers with the C header `sw/szb_regs.h`, the AXI4 DMA,
the specification in `doc/`, the Python reference model and the testbenches,
six SymbiYosys proofs and the mutant table. Since then the block has gained
coherent plane-wave and diverging-wave compounding across firings
(`doc/compounding.rst`). The known issues below are part of the block. Not
yet built: the 256-channel build that cascades partial sums between two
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
- Coherent compounding: plane-wave and diverging-wave transmit profiles,
  whose transmit term the delay generator adds to every receive delay;
  compound groups of 2 to 16 list entries that share a receive profile and
  are summed per beam in `szb_cmp` (one accumulator RAM per beam, rounding by
  a profile shift, saturation flagged and counted) into one published line
  with its group size in the descriptor; groups cut by STOP, a fault, the
  holdoff or a swap counted once per beam in `DROP_COMPOUND`; a GROUP bit per
  commit that makes the swap wait for a boundary with no open group; the
  validator's group, wave, virtual-source and per-pair ring checks.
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
| `make test-long` | the cases of `dv/tests/long.list`, which are too long for a CI run (today `cmp_k16_iq_full`); outside CI |
| `make elab` | Yosys `read_slang` on both builds; fails on a latch, a combinational loop or an undriven or multiply driven net |
| `make formal` | the SymbiYosys tasks of `dv/formal`, one file per property; a failed, undecided or timed-out task fails it |
| `make mutants` | the rows of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) against the tests named beside them, and the equivalence proofs of the rows proved equivalent, repeated with eqy and SymbiYosys |
| `make coverage` | Verilator line, branch and covergroup coverage, merged with `verilator_coverage`, with a table per unit; `COVERAGE_FROM=test` reports what `make test COVERAGE=1` measured, otherwise it runs the list itself (`COVERAGE_TESTS` selects tests); fails on a unit below 90% of lines or branches or a bin neither hit nor excluded |
| `make synth` | the full top synthesized unit by unit with the OpenROAD flow and `syn/config.mk` (repeated blocks mapped once), the netlists stitched under `szb_top` and timed whole with OpenSTA at the slow corner, summarized by `syn/report.py`; `make synth SYNTH_TOP=unit` synthesizes one unit alone; outside CI |
| `make pnr` | the reduced top synthesized with its units kept as modules, each unit cut from that netlist and laid out alone with the shared `syn/config.mk` and `syn/constraint.sdc` (the coarse and fine delay by their distinct parts, the configuration unit apart from its validator, `PNR_UNITS` selects units), then setup and hold at both corners, area, wire length, DRC count and power per unit from `syn/pnr_report.py`, and a summary of every unit with the RTL commit of its netlist; a unit not laid out, a missing report or section, a negative slack or a DRC violation fails it; outside CI |
| `make gls` | the reduced case `linear16` on the synthesized netlist of `make pnr` (`GLS_NETLIST` selects another): reset and the first 200 cycles after it from X in Icarus with the ASAP7 cell models, every control output known and every output equal to a recording of the RTL run, then the whole case in Verilator on the same netlist flattened by Yosys with the cell functions of the liberty files, through the case runner with every published line checked bit-exact against the model and every commit checked; outside CI |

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

The figures above come from a run before the compounding cases joined the
list. On the merged block (113 tests, 17 formal tasks, 70 mutant rows),
`.ci/run` passed on a clean clone with an empty HOME in 83 min 9 s (4,989 s)
on two cores pinned with `taskset`, 154 CPU minutes in all: `make lint` 32 s,
`make test COVERAGE=1` 3,018 s (1,004 s for the two instrumented testbench
builds, then 2,014 s and 3,839 CPU s for the tests, of which the unit tests
took 1,710 CPU s), `make coverage` 3 s, `make elab` 311 s, `make formal` 207 s
and `make mutants` 1,416 s (2,695 CPU s).

The changes since then, each measured on its own as CPU seconds (user and
system) with an empty compiler cache on the shared machine, are these. Lint
and elaboration now run beside `make test`, which should save about half of
their 343 s, during which one core was idle. The top-level
testbenches build in the test pool beside the unit tests. Verilator's gate
optimization is turned off for them (`-fno-gate`), because it took most of
their front end: 73 CPU s instead of 355 s for the full testbench and 30 s
instead of 205 s for the reduced one, with the same amount of C++. Their RTL
is compiled at -O1 instead of -Os, which took 408 CPU s instead of 549 s to
compile the reduced testbench. Three reduced cases simulated in 101 CPU s
without the gate optimization and in 96 s at -O1, against 97 s before, and
wrote the same lines. `valid_unit` compiles its simulation code at -O1 and
took 163 CPU s instead of 298 s, and its four mutant rows stop at the first
failing run (133 CPU s, where the run above took 453 s). By these figures
the run should take about 20 CPU minutes and 10 min of wall time less,
which still leaves it above the 60-minute limit. A pinned run of this
version has not finished yet.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| delay error of active taps against float64 geometry | 1/16 sample (0.0625) | focused transmit 0.0236 samples worst (full build) and 0.0234 (reduced), plane waves 0.0243 (both), diverging waves 0.0411 (full) and 0.0332 (reduced) | `make test` (`dgen_unit`); `make -C dv/unit/dgen test-full` |
| fixed-point error of the exact points | below 1/256 sample | 0.0027 samples worst (diverging waves, full build) | `make test` (`dgen_unit`); `make -C dv/unit/dgen test-full` |
| RF error against float64 delay-and-sum, focused point targets | 48 dB below signal | 50.9 dB linear at f_s/4 (101 effective channels), 50.9 dB phased at f_s/4 and 53.1 dB at f_s/8 (111), each over the 8 lines of the case, with the echoes generated in the testbench at the sample indices that the receive delays expect; lowest single line 49.6, 49.6 and 52.6 dB | `make test` (`top_rf48_*`) |
| envelope peak of on-axis point targets against their round trip 2kR | none given | +0.02 samples on average (-0.10 to +0.23) for the 8 targets of `cmp_diverging_phased_rf_full`, +0.03 for the 2 of `cmp_diverging_phased_full`, +0.14 and +0.07 for the RF and IQ profiles of `cmp_plane_linear_full`, +0.01 in `rf48_linear_full` and +0.18 in `rf48_phased_fs4`, each within 0.03 samples of the float64 delay-and-sum of the same echoes | `make test` (`top_cmp_*`, `top_rf48_*`, line check) |
| published lines against the fixed-point model | bit-exact | every published line of every top-level case | `make test` (`top_*`) |
| 128 channels by 4 beams at full rate | no dropped sample | every line of `full128_linear` and of `iq_decimation_full` (4 beams of IQ at decimation 1 to 8) published, no lane error, no drop counted | `make test` (`top_full128_linear`, `top_iq_decimation_full`) |
| host write stall for a whole frame | every line written whole or counted as dropped, no receive sample lost, recovery when the host resumes | a 128-line frame stalled for 330,240 cycles (129 PRIs): 250 lines dropped whole and counted as DROP_OVERFLOW, published and dropped lines equal to the firings, 0 lane errors, and the line target of 40 published lines reached after the stall, every line bit-exact | `make test` (`top_host_stall_full_frame`) |
| IQ error against float64 demodulation | none given | 66.8 to 75.9 dB below signal (unit), 58.6 to 68.5 dB at the top, apart from `iq_saturation`, which clips on purpose (7.2 dB); 61.0 dB for the compound lines of three diverging waves, and 54.1 dB against the float64 demodulation of the float64 compounded delay-and-sum | `make test` (`iqd_unit`, `top_iq_*`, `top_cmp_diverging_phased_full`) |
| commit to swap | first firing boundary after validation, within one PRI, no mixed-bank line, no skipped firing | first boundary in all 16 cases that commit while running; worst 10,201 cycles from the pass seen at `STATUS` to the swap, in a PRI of 10,240 (`commit_reject_queued`); 0 mixed-bank lines, 0 skipped firings | `make test` (`check_commit` in every top-level case) |
| violation to pulser clamp | 4 cycles | 0 cycles for every cause (the violating cycle is not driven); at the top level BURST, HV, CODE and DUTY by forcing the transmit codes, WATCHDOG from the registers | `make test` (`safe_unit`, `top_tx_force_*`, `top_tx_duty_restart`, `top_tx_watchdog_fault`) |
| compounded lines against the fixed-point model | bit-exact | every published line of the 11 reduced compounding cases (plane and diverging waves, K from 2 to 8, RF and IQ, all swap modes, cuts, stall and reset) and of `cmp_plane_linear_full`, `cmp_diverging_phased_full` (three diverging waves, IQ at decimation 4 over 13,312 samples, full build) and `cmp_diverging_phased_rf_full` (the same waves in RF, four beams); the 4 lines of the K = 16 group of `cmp_k16_iq_full` | `make test` (`top_cmp_*`); `make test-long` (`top_cmp_k16_iq_full`) |
| RF error of plane-wave compounding against a float64 compounded delay-and-sum | 48 dB below signal | 51.9 dB (5 plane waves, 128-element linear array, 4 beams, 61 effective channels) | `make test` (`top_cmp_plane_linear_full`) |
| RF error of diverging-wave compounding against a float64 compounded delay-and-sum | 48 dB below signal | 52.3 dB at f_s/4 (3 virtual sources 15 mm behind the 64-element phased array, 4 beams steered from -40 to 30 degrees, 63.8 effective channels) | `make test` (`top_cmp_diverging_phased_rf_full`) |
| compounding at full rate | 4 beams of IQ at decimation 1, 16,383 samples, K = 16, no lost sample | at the top level (`cmp_k16_iq_full`, full build): 16 plane-wave firings, the 4 compound lines of 16,383 IQ samples each published and bit-exact, DROP_COMPOUND 0, every other drop counter 0, 0 lane errors, in 2,733,521 cycles (37.7 CPU min of simulation, 3.6 CPU min of line check at 2.7 GB); in the unit test (full configuration) every sample of the 4 x 16,383-sample group compounded and emitted with the fixed 7-cycle latency | `make test-long` (`top_cmp_k16_iq_full`); `make test` (`cmp_unit`) |
| compound commit and cuts | first boundary, zero mixed-bank lines, no skipped firing; in GROUP mode the first boundary with no open group | `cmp_commit_cut`: swap at the first boundary, the open group cut and counted once per beam (2); `cmp_commit_group`: swap after 3 boundaries with a group open, no cut; `cmp_commit_repeat`: 3 GROUP swaps, 20 lines, no cut; `cmp_swap_to_singles`: cut counted at the swap; 0 mixed-bank lines and 0 skipped firings in all | `make test` (`check_commit`, `top_cmp_*`) |
| compound line whole or counted | every group published whole or counted once per beam | STOP, fault and probe change mid-group each counted once with the next group whole; `cmp_host_stall`: 10 lines published and 6 dropped whole and counted | `make test` (`top_cmp_stop_run`, `top_cmp_fault_run`, `top_cmp_probe_run`, `top_cmp_host_stall`) |
| full bank and list validation | 65,536 cycles | 62,500 cycles worst case (full build, `pass_compound_worst_case` and `pass_worst_case`) | `make test` (`valid_unit`) |
| last IQ output after last RF input | 24 frames | 16.5 frames | `make test` (`iqd_unit`) |
| mutants | 30 one-line faults, each killed, proved equivalent or waived (at most two) | 62 drawn rows: 52 killed, 8 proved equivalent (proofs repeated in every run), 2 waived; 11 proof rows killed by a trace from reset (rows 47 and 76 to 78 run again after the `line_bank` invariants were added, 154 s); row 79, written for the demodulator's numbering check, killed by `iqd_unit`; the 21 rows 55 to 75 took 12 min (1,010 CPU s) with two jobs, and a whole run of the table before rows 49 to 54 were added took 27 min 23 s (2,334 CPU s), with rows 47 and 48 not judged, because their proof harnesses did not yet elaborate with the compounding configuration (both are killed on the current harnesses, and rows 49 to 51 too) | `make mutants JOBS=2`, `scripts/mutants.py run --id 55 ... --id 75 --jobs 2`, `scripts/mutants.py run --id 47 --id 76 --id 77 --id 78 --jobs 1`, `scripts/mutants.py run --id 79 --jobs 1`, `dv/mutants/mutants.rst` |
| line and branch coverage per unit | 90% | every unit at 96.4% or more of lines and 96.8% or more of branches (lowest: `szb_safe` 54 of 56 lines, `szb_cfg` 267 of 276 lines and 149 of 154 branches); 89 of 118 covergroup bins hit, 18 of the rest with a reason; measured on the unit tests and 54 reduced cases, on the RTL before the coarse-delay copies, not on the full-build cases, `ring_range_entry_bound` or the random and duty cases added later | `make coverage` (see known issues) |
| setup slack at 425 MHz, slow corner, before placement | 0 or more | +43.0 ps for the stitched full top (3,537,921 cells), on the limits port of the safety limiter; every unit timed alone +43.0 ps or more (table below); measured before the limits register and the unit port budgets, not run again since | `make synth`, `syn/time_unit.sh` |
| reduced layout, setup and hold at WC and BC | 0 or more | from the netlist of f9092da: `szb_seq` routed with 0 DRC and hold met (+8.7 / +20.5 ps), setup missed by 178.5 ps at WC on two paths from port to port; `szb_cmp` stopped in the clock tree step on hold at its input registers (-514.3 ps left). From the netlist of 373f624, with estimated parasitics only: `szb_rxin` +198.5 ps setup and +19.0 ps hold after global route, `szb_txbf` +28.8 ps and +18.7 ps after global route and not through detailed route, `szb_fdly_interp` +566.8 ps and +0.0 ps after the clock tree. The other units not routed (layout table below) | `make pnr PNR_UNITS=<unit>` |

The six properties are proved by `make formal` at small sizes, each also
written as concurrent SVA that runs in every simulation. The times are those
of `make formal JOBS=2` pinned to two cores with `taskset`, on the shared
eight-core machine at a load of about 23, not in CI: 4 min 36 s for all 17
tasks, proofs and covers. The cover tasks took 14.6 s (`bank_swap`), 110.0 s,
9.7 s and 20.3 s (`line_bank`), 16.4 s and 103.3 s (`line_whole`), 13.4 s
(`pulser_clamp`) and 22.4 s (`ring_read`).

| property | task | harness | method and depth | time |
|---|---|---|---|---|
| a bank swaps only at a firing boundary after a validator pass | `bank_swap` | `szb_cfg_commit` with the real `szb_seq`, validator result, commits, probe and fetches free | unbounded (abc pdr) | 6.6 s |
| no line carries two bank tags | `line_bank` | `szb_sum` with `szb_iqd`, then `szb_cmp` (two beams, two accumulator entries), then `szb_dma` from its input | unbounded for `szb_sum` with `szb_iqd` (k-induction, depth 14, three auxiliary invariants; an RF line and the first and last sample of a two-sample IQ line reached in cycles 190 to 199), unbounded for `szb_cmp` (abc pdr; a compound IQ line reached), and 20 cycles to the descriptor (an IQ descriptor reached) | 58.3 s, 14.5 s and 23.9 s |
| no pulser output is nonzero while a fault is latched or transmit is held off | `pulser_clamp` | `szb_txbf` with `szb_safe` as in the top, 8 channels | unbounded (k-induction, depth 14) | 15.4 s |
| burst length never exceeds its limit | `burst_limit` | `szb_safe`, 4 channels, free codes | unbounded (k-induction, depth 8) | 3.3 s |
| a coarse-delay read never overtakes the write | `ring_read` | one `szb_cdly` element, full 1,024-entry ring, four taps, ring contents free | unbounded (k-induction, depth 2) | 35.2 s |
| every line is written whole or counted as dropped | `line_whole` | `szb_cmp` (two beams, two accumulator entries), then `szb_dma` (one beam, 2-beat buffer, two descriptors) | unbounded for `szb_cmp` (abc pdr; a compound line and a cut group's count reached), and 21 cycles for `szb_dma` (the smallest bound that reaches a drop of every cause; first publication at 19, overflow at 20) | 8.5 s and 67.0 s |

The constraints in `syn/constraint.sdc` give the ports of the block an input
and output delay of 700 ps (maximum) and 50 ps (minimum). A port between two
units gets half the period on each side, 1,175 ps as maximum input and output
delay, so that a path from one unit into the next fits in the 2,350 ps cycle
whenever both units meet their own constraints. For hold, the receiving unit
assumes 50 ps and the driving unit must hold its output for 50 ps (a minimum
output delay of -50 ps). With 0 ps on both sides, the clock tree step of
`szb_cdly_elem` stopped at the flow's limit of hold buffers (1,035 inserted,
-11.4 ps left). The transmit codes and HV level from `szb_txbf`
into `szb_safe`, and the registered limits into `szb_safe`, `szb_seq` and
`szb_cfg`, leave a register (or a few gates after one) and are checked in the
cycle in which the pulser is driven, so these ports get 700 ps on the
receiving side and 1,650 ps on the driving side. Half the period on each side
failed there: placed by `make pnr` and timed with estimated wires, `szb_safe`
missed by 195.5 ps from the limits and 162.7 ps from the transmit codes,
while its paths between registers had +593.8 ps. A unit port that is a block port as well (the lanes of `szb_rxin`,
the APB port and interrupt of `szb_cfg`, the AXI4 port of `szb_dma`, the
pulser outputs of `szb_safe`) keeps 700 and 50 ps. The block registers
`safe_limits_i` once, so no safety check starts at a block port.

Synthesis at the full configuration, timed on data pins only because resets
are unbuffered before placement. `make synth` synthesizes the units one by one,
maps the repeated coarse delay element, fine delay interpolator and slice
once, stitches the netlists into one netlist under `szb_top` and times it
whole at the slow corner. OpenSTA reads the stitched netlist with the
slow-corner libraries only, without the layout views and design database of
the flow, which needed up to 16 GB for the stitched top. Each unit is
then timed alone from the same netlists by `syn/time_unit.sh`, with the
constraints on its own ports.

The rows marked 35671fc are from `make synth` on the RTL of 35671fc (this
release with compounding) and the current `syn/constraint.sdc`, with its half
period budgets on the ports between units. The other rows are from earlier
runs with 700 ps on every unit port: `szb_dgen` and `szb_cmp` on the RTL
with compounding, the rest on the RTL before compounding and the limits
register.

| unit | RTL | cells | flops | macros | worst setup slack | worst path |
|---|---|---|---|---|---|---|
| `szb_top` (stitched) | before compounding | 3,537,921 | 360,297 | 552 | +43.0 ps | limits port into the block threshold of the safety limiter |
| `szb_seq` | before compounding | 1,689 | 247 | 0 | +837.2 ps | not recorded |
| `szb_sum` | before compounding | 31,246 | 3,066 | 0 | +872.5 ps | not recorded |
| `szb_rxin` | 35671fc | 272,569 | 38,466 | 0 | +34.0 ps | `time_i[33]` (time base) through an inverter with 114 loads into the lane FIFO of lane 0 (`mem_q[3][100]`) |
| `szb_dma` | 35671fc | 53,620 | 8,922 | 16 | -141.9 ps (total -249.7 ps), fails | `fetch_req_i[57]` into `fetch_ack_o` (port to port, see below) |
| `szb_cfg` with `szb_valid` | 35671fc | 248,440 | 29,178 | 24 | -248.7 ps (total -513.6 ps), fails | `tx_fault_i` through the write refusal of the registers into `tx_clear_o` and `tx_kick_o` (port to port, see below) |
| `szb_txbf` | 35671fc | 109,240 | 11,269 | 0 | +63.5 ps | `wait_q[7]` of group 5 through the OR of the 16 groups into `hv_o[0]`, which has 700 ps of the period (1,650 ps output delay) |
| `szb_iqd` | before compounding | 92,781 | 8,129 | 0 | +539 ps | not recorded |
| `szb_safe` | before compounding | 44,118 | 5,952 | 0 | +43.0 ps | limits port into the block threshold |
| `szb_dgen` | compounding | 557,112 | 97,967 | 0 | +490.8 ps | reciprocal scale into the high products of the exact delay |
| `szb_fdly` | before compounding | 1,144,410 | 63,402 | 0 | +889.2 ps | tap multiplier of the interpolator |
| `szb_cdly` | 35671fc | 1,157,717 | 115,574 | 512 | +363.6 ps | `dly_line_i[1]` (line record) through the position compare into `control_q[105]` (one of the 32 control copies, 32 loads) |
| `szb_cmp` | compounding | 14,912 | 3,464 | 64 | +1,359.8 ps | `sum_q` through the address choice into the accumulator macros |

The `szb_cdly` row took 56 min of timing alone on the shared machine (3.7 GB).

The `szb_cmp` and `szb_dgen` rows come from the RTL with compounding, each
unit synthesized and timed alone at full size (`make synth SYNTH_TOP=szb_cmp`,
2 min, and `make synth SYNTH_TOP=szb_dgen`, 60 min). The stitched top and the
other rows were synthesized before compounding. The worst path of the delay
generator runs from the reciprocal scale into the high products of the exact
delay (+490.8 ps). The 64 macros of
`szb_cmp` are its four accumulators of 16,384 x 40 bits, 16
`fakeram7_2048x39` each. Its worst path runs from the valid bit of the write
stage (`sum_q`) through the choice between write and read address into the
address pins of the 16 macros of one accumulator (940.2 ps of 2,300 ps).

The stitched top of the RTL before compounding met 425 MHz before placement.
Its ten worst paths all started at the limits port of the safety limiter,
which then carried the 700 ps input delay of the constraints, and ended in
the limiter's block threshold, history sum and burst counters (+43.0 to
+70.5 ps).

The configuration unit and the DMA miss 425 MHz when timed alone, on paths
that run through gates only from an input port to an output port. Under the
composed budgets such a path has no time at all, because the 1,175 ps input
delay and the 1,175 ps output delay fill the period, so it fails by the delay
of its own gates. In the configuration unit `tx_fault_i` refuses a write
(`run_refused`), which gates `tx_kick_o` and `tx_clear_o` (-248.7 ps), and
`group_open_i` holds `swap_req_o` (-16.3 ps). In the DMA the fetch request
valid drives `fetch_ack_o` (-141.9 ps) and the sum of the compound drop inputs drives
`line_drop_o` (-107.8 ps). Whether these paths meet in the stitched top,
where they start and end at registers of the neighbouring units, has not been
timed.

These paths, and the two of `szb_seq` in the layout section below, are now
broken by registers in the RTL, and the rows above predate that change. The
sequencer registers its holdoff, fault, bank valid and swap request inputs,
the commit logic registers `group_open_i`, the registers unit registers
`tx_violation_i` and decodes the kick and clear apart from the RUN refusal,
and the DMA registers its fetch request valid and its `line_done_o`,
`line_drop_o` and `halt_o` events. The cycles that moved at the block ports
are given in the specification (firing timeline, watchdog and DMA events).
A search of both builds elaborated by Yosys, each unit kept whole, that
followed every input bit through the combinational cells to the outputs and
stopped at flip-flops and synchronous RAM reads, found the paths above, plus the AXI response into `line_done_o`, `line_drop_o` and `halt_o`
of the DMA and `tx_violation_i` into `tx_kick_o` and `tx_clear_o`, and none
in the other units. It found none after the change. The search is not part of the project,
because the unit timing of `make synth` finds such a path. The units have not been
synthesized or laid out again since. After the change the 55 reduced cases
that commit, cut, stop, fault, fetch or drop (`top_commit_*`, `top_cmp_*`,
`top_tx_*`, `top_tb_*`, the host stall, drop and lane cases of
`dv/tests/tests.list`) passed, with every swap of a default commit at the
first boundary after its pass, at worst 10,084 cycles after it in a PRI of
10,240 (`commit_reject_queued`), 0 mixed-bank lines and 0 skipped firings
(`python3 dv/run_tests.py --list <those lines> --jobs 2`). The full-build
cases were not run again.

The coarse delay registers a copy of every control that enters its elements
for each group of four elements (32 copies), decoded one cycle ahead from the
time base and the record, so that no control net reaches more than four
elements. The largest control fanout left is 113 loads, on one copy. Timed
alone with 1,175 ps on its inputs, its worst path runs from the record input
into the copies (+363.6 ps). Before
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

The reduced top that `make pnr` synthesized from commit f9092da (the RTL
with coherent compounding) has 547,329 cells, 66,182 flops and 92 macros,
with every unit kept as a module and none of their sub-modules. Most of the
cells are arithmetic per beam and per slice that `szb_cfg_t` does not scale
with 16 channels, 2 lanes and 2 beams kept: the configuration unit with the
validator (143,848, of which the validator holds 136,388), the delay
generator (101,112), the coarse delay (74,489), the fine delay (72,387) and
the demodulator (47,102). The fields that do scale (profiles, image and list
depth, ring depth, output buffer) are held in macros. The synthesis took
75 min (4,516 s) on the shared machine, with a peak of 2.0 GB. No RTL
changed from f9092da to 373f624, and the netlist that `make pnr` synthesized
from 373f624 has the same 547,329 cells. It took 76 min (4,580 s), with the
same peak.

The reduced top of the release before the limits register, synthesized whole
(469,468 cells, 52,929 flops), met 425 MHz before placement with +234.4 ps,
its worst path running from the limits port into the safety limiter.
Synthesized from the RTL before the coarse-delay control copies, it missed by
1,066.3 ps (total -691,373 ps), on the element valid of the receiver driving
the ring macros of the coarse delay through one inverter with 81 loads, which
the copies remove. The netlist of f9092da has not been timed whole.

The reduced top is laid out unit by unit, because as one block it is about
nine times what routes in the 24 GB here (about 60,000 cells take 18 GB),
and routing would take about 18 hours at 30,000 cells an hour. Each unit is
cut from the synthesized netlist and laid out alone with the shared
`syn/config.mk` and `syn/constraint.sdc`. A pin wired straight from a port
of the unit to a part is timed in the part's own layout.

These units are laid out whole: `szb_seq`, `szb_safe`, `szb_sum`,
`szb_txbf`, `szb_rxin`, `szb_iqd`, `szb_cmp`, `szb_dma` and `szb_valid`.
These are laid out by their distinct parts:

| unit | parts laid out |
|---|---|
| `szb_cdly` | one of the 16 identical elements (`szb_cdly_elem`), and the logic with its elements cut off at their pins (`szb_cdly_logic`) |
| `szb_fdly` | one of the 4 identical interpolators (`szb_fdly_interp`), one of the 2 identical slices with its interpolators cut off (`szb_fdly_slice_logic`), and the logic with its slices cut off (`szb_fdly_logic`) |
| `szb_dgen` | one of the 2 identical square-root lanes (`szb_dgen_sqrt`), the exact-point logic with its lanes cut off (`szb_dgen_exact_logic`), one of each pair of identical sub-modules (`szb_dgen_wave`, `szb_dgen_focus`, `szb_dgen_interp`, `szb_dgen_cordic`), and the logic with all of these cut off (`szb_dgen_logic`) |
| `szb_cfg` | the configuration unit with its validator cut off (`szb_cfg`), and the validator alone (`szb_valid`) |
| `szb_top` | the top level logic with every unit cut off (`szb_top_logic`) |

The delay generator is cut at every sub-module, not only at its two
square-root lanes, because the lanes are a small part of it. Mapped to
generic gates by Yosys (`synth -run :fine`, `techmap` and `abc -g` on the
unit's module of the canonical RTL that `make pnr` read for 373f624, with
its sub-modules kept), the unit has 79,077 gates, of which each lane has
5,358 and the exact-point logic around the lanes 37,293. Scaled to the 101,112 cells of the unit in the netlist, the
exact-point logic with its lanes cut off comes to about 47,700 cells, as
large as `szb_iqd`, and the rest of the unit with the lanes cut off to
about 87,400. A layout of the exact-point logic therefore needs the memory
of `szb_iqd` (below).

Every figure in the table below was measured by `make pnr` with the
`PNR_UNITS` named in its row and `PNR_JOBS=1`, on the shared machine. The
rows of f9092da were run with `PNR_CORES=2` and at most two units at a time,
and the rows of 373f624 with `PNR_CORES=3` (2 for `szb_fdly_interp`), two or
three units at a time and a synthesis beside them, at a load average of 12
to 15 on the eight cores. The run time is the wall time from the cut of the
netlist to the last corner timed, or to the stage reached.

| unit (reduced) | RTL of the netlist | cells | stage reached | setup WC / BC | hold WC / BC | DRC | wire, core, cells | power at WC | run time | measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| `szb_cmp` | f9092da | 6,374 and 8 macros (netlist) | placed, clock tree step stopped at the flow's limit of hold buffers (below) | no violation (estimated wires, after the clock tree) | -727.9 ps at WC before repair, -514.3 ps after 2,965 hold buffers (estimated wires) | | core 70,328 um², cells and macros 28,460 um² (40 %) | | 29 min to the stop | `make pnr PNR_UNITS=szb_cmp` |
| `szb_fdly_interp` | 373f624 | 15,591 (netlist) | clock tree built and hold repaired (406 hold buffers), stopped at the start of routing to leave memory to the routes of `szb_rxin` and `szb_txbf` | +566.8 ps, worst of both corners (estimated wires, after the clock tree) | +0.0 ps, worst of both corners (estimated wires, after repair) | | core 4,822 um², cells 1,981 um² (41 %) | 12.2 mW (estimated wires) | 26 min to the clock tree | `make pnr PNR_UNITS=szb_fdly_interp` |
| `szb_rxin` | 373f624 | 26,449 (netlist) | global route with no overflow, setup and hold repaired after it; detailed route stopped in its first iteration to keep the route of `szb_txbf` within the memory share (below) | +198.5 ps at WC, the worse corner (global-route parasitics) | +19.0 ps at BC, the worse corner (global-route parasitics) | | 142,241 um (global route), core 9,156 um², cells 4,002 um² (44 %) | 6.21 mW (global-route parasitics) | 80 min to the stop | `make pnr PNR_UNITS=szb_rxin` |
| `szb_txbf` | 373f624 | 16,839 (netlist) | global route with no overflow, setup and hold repaired after it; detailed route still running in its fourth iteration when this row was written (violations 5,972, 622 and 404 after the first three iterations, 214 at 70 % of the fourth) | +28.8 ps at WC, the worse corner (global-route parasitics) | +18.7 ps at BC, the worse corner (global-route parasitics) | | 111,762 um (global route), core 5,760 um², cells 2,502 um² (43 %) | 3.43 mW (global-route parasitics) | 108 min to the fourth iteration | `make pnr PNR_UNITS=szb_txbf` |
| `szb_seq` | f9092da | 2,231 | routed, `syn/pnr_report.py` FAIL on setup (two port-to-port paths, below) | -178.5 / -86.0 ps | +8.7 / +20.5 ps | 0 | 5,326 um, 568 um², 274 um² (48 %) | 0.18 mW | 29 min | `make pnr PNR_UNITS=szb_seq` |

`szb_seq` misses setup on exactly two paths, both running from the holdoff
input through gates of the unit to an output with no register between:
`holdoff_i` to `group_cut_o` (-178.5 ps at WC) and to `swap_ack_o` (-160.3 ps).
The budgets of `syn/constraint.sdc` give such a path 1,175 ps outside the
unit on each side of it, so it has no time left in the unit whatever its
logic, and it can only be met with a register in the RTL. Every path of the
unit that starts or ends at a register meets (+518.7 ps worst at WC).

The clock tree step of `szb_cmp` stopped with 497 endpoints below 0 ps of
hold slack, nearly all of them the input registers of a beam (`in_q`), which
take `beam_i` straight from the port. The eight accumulator macros spread the
unit over a core of 267 by 267 um, and the clock reaches these registers
several hundred picoseconds after the clock pin, while the constraints let
the input change 50 ps after the edge. The flow inserted 2,965 hold buffers
before it reached its limit, with 514.3 ps still missing. Clock trees built
by hand on the placed unit with the flow's clock tree command, with smaller
sink clusters (10 sinks, 20 um) or a buffer every 20 um, left the same miss
before repair (-649.6 to -801.3 ps against -673.8 ps with the settings of
`make pnr`, estimated wires), so no layout of `szb_cmp` was finished.

The memory of a layout run peaks in the detailed route. There `szb_txbf`
(16,839 cells in the netlist) took 6.5 GB in its first three iterations,
while no earlier stage of `szb_txbf`, `szb_rxin` or `szb_fdly_interp` took
more than 1.1 GB. At that rate of 0.39 GB per thousand cells of the netlist,
`szb_rxin` needs about 10 GB, and `szb_iqd` (47,102 cells) and the
exact-point logic of the delay generator (about 47,700) about 18 GB each.
The runs of 373f624 shared a memory limit of 10 GB with a synthesis of
1.8 GB, so the route of `szb_rxin` was stopped in its first iteration when
the group reached 9.5 GB, and `szb_fdly_interp` was stopped before its
route. Each can go on from the stage it reached with `PNR_RESUME=1` and
`PNR_STAGES="route finish"`, given the netlist in `PNR_NETLIST`.

The layouts are kept in `build/pnr/units/<unit>`, each with one log per stage
and `report.txt` once routed and timed.

## Known issues

- The AFE model times the echoes of each firing from the sample index of its
  start frame, which it takes from the first pulse, the launch of the
  transmit profile and the first cycle with `tready` high after reset,
  rounded to the nearest frame. A transmit that comes up to four cycles off
  its firing therefore leaves the echoes in place, and the line check does
  not see it. The transmit cases compare the pulser pins with the transmit
  model cycle by cycle (`check_pulser`), the others do not. For all 1,081
  transmits of the top-level list whose pulses follow their profile,
  `tready` rose one cycle after the block cycle 0 that the pulses imply,
  which the interface specification leaves open.
- A focused transmit leaves the origin of the stimulus beam at its `t0` for
  every beam, so only the beams with that origin, `t0` and sound speed have a
  round trip of 2kR, and the peak figure takes only those. Where the aperture
  grows with depth, the envelope peak lies up to about one sample deeper than
  2kR in the float64 delay-and-sum as well (+0.54 samples in `linear16`,
  +0.89 in `iq_decimation_full`), so the figure shows timing only next to the
  float64 line.
- Profile 4 of `beams_three_full` (RF, three beams with origins at -450,
  -150 and 150 um on elements, 44 effective channels at the deepest
  aperture) meets 48 dB over its three lines with 49.1 dB, in the top-level
  run (`make test`, `top_beams_three_full`) and in the error budget alike
  (`python3 dv/tests/run_rf_case.py --budget dv/tests/cases/beams_three_full.json`).
  The line of beam 0 alone gives 46.3 dB, which the line check prints as the
  lowest line, and beams 1 and 2 give 50.4 and 49.7 dB. The requirements do
  not say whether the 48 dB holds per profile or per line, and the design
  review measures it per profile. The echo timing does not decide it: with
  the echoes 4.9 samples later the model gives 48.8 dB for the profile and
  46.3 dB for beam 0.
- The line of beam 0 misses because it has the least to average and the
  most error without signal. The budget of that line (`--beam 0`) gives
  49.3 dB for the delay arithmetic and phase rounding together, 53.8 dB for
  the interpolator response, 58.6 dB for the output rounding, 59.4 dB for
  the apodization rounding, 60.2 dB for the 16-sample chord, 62.9 dB for the
  ADC and 64.6 dB for the interpolator rounding, each confirmed within 1 dB
  by the budget's independent estimate. Its own target is the shallowest (an
  echo at depth 662, where the aperture has 26 effective channels), and the
  echoes of the two deeper targets, 300 and 600 um off its axis, bring 37 %
  of its error with 0.1 % of its signal. At its on-axis echo the delay error
  averaged over the aperture is 0.36/256 sample late, with an rms of
  0.46/256 against 0.23/256 for independent roundings. The elements mirrored
  about the beam origin have equal delays and round alike (0.32/256), and
  the central elements, whose delay grows by almost exactly one sample per
  depth, keep the same rounding error over the whole echo. Of the lateness,
  0.11/256 comes from the chord of the convex delay curve, 0.09/256 from
  ties of `E` that round up, and most of the rest from these frozen
  roundings of the central elements. The chord, the delay arithmetic, the
  phase rounding and the interpolator response together give 47.3 dB on
  that line, so no change of the roundings after the interpolator (ADC,
  interpolator output, apodization, output) can bring it to 48 dB.
- The specification would reach 48 dB on the line of beam 0 with a phase
  step of 1/128 sample. A 128-phase table (65 stored rows instead of 33 in
  the constant lookup of every interpolator, 64 in the full build, and a
  7-bit phase in the delay records, with `E` unchanged) gives 48.1 dB for
  the line and 50.3 dB for the profile, and the coefficient generator gives
  it -46.7 dB per channel for a sinusoid at f_s/4 with rounded delays,
  against -42.3 dB at 64 phases. Rounding ties of the phase to even instead
  of up gives 46.8 and 49.7 dB at 64 phases, and 48.4 and 51.0 dB at 128
  phases. The 128-phase table for these figures was made by the coefficient
  generator with its phase count set to 128 and is not committed. The
  budget took it with `--coefficients <page> --phases 128`, and the ties
  with `--ties even`. The specification keeps 64 phases and ties up.
- `linear16` (16 elements, not required) gives 38.4 dB over its two lines
  in the top-level run and in the budget, and 38.1 dB for the line of beam
  0. With the echoes 4.9 samples later the model gives 40.6 dB, so on so few
  elements the figure depends on where the echo falls against the rounding.
  At its on-axis echo the delay averaged over the aperture is 0.98/256
  sample late, and the phase rounding row is 39.7 dB. This has not been
  analysed further.
- `cmp_k16_iq_full` (K = 16, IQ at decimation 1, 16,383 samples, four
  beams, full build) passes, but runs in `make test-long`, outside CI,
  because of its CPU time. Each of its 16 firings needs a PRI of at least
  L + count + 160 = 16,748 frames (16,896 as the case rounds it), so the run
  takes 2,733,521 cycles, of which 27,637 are the table fetch and validation
  and 22,200 the rounding. The one whole run took 37.7 CPU minutes of
  simulation (1,210 cycles per second, on the shared machine) and 3.6 CPU
  minutes of line check, far more than a CI run can give one test. The
  testbench build of that run compiled a file of the full build's delay
  datapath without optimization. Compiled as the rest, the same case ran at
  1,386 instead of 1,028 cycles per second in two 120,000-cycle runs side by
  side, 1.35 times the rate, which would still leave about 28 CPU minutes of
  simulation. The same rate and group size are checked in CI by `cmp_unit`
  in the full configuration, without the rest of the receive path.
- The validator with the compounding checks was synthesized and timed alone
  (`make synth SYNTH_TOP=szb_valid`, 35 min on the shared machine): 241,300
  cells and 28,064 flops, worst setup slack +571.2 ps at the slow corner
  before placement, none of its ten worst paths in the new units. The
  `szb_cfg` row of the synthesis table predates these checks. The transmit
  term pipeline (71,993 cells), its wave table (39,436 cells, 7,364 flops)
  and the pair bitmap of the list pass are held in flops, not in RAMs behind
  the wrapper.
- `make pnr` does not pass, and `szb_seq` is the only unit that has been
  routed and timed. It was routed from the netlist of f9092da, before its
  inputs were registered, and missed setup on the two paths from its
  holdoff input straight to `group_cut_o` and `swap_ack_o`. On the same
  netlist `szb_cmp` stopped in the clock tree step on hold at the input
  registers of its beams. From the netlist of 373f624 (the same RTL),
  `szb_txbf` did not finish its detailed route, `szb_rxin` was globally
  routed and `szb_fdly_interp` reached its clock tree (layout table). Not
  laid out from a current netlist: `szb_safe`, `szb_sum`, the coarse delay
  element and logic, the fine delay slice logic and logic, `szb_iqd`, and
  every unit whose RTL has changed since, with the registered unit ports and
  the shared square root (`szb_seq`, `szb_cfg`, `szb_valid`, `szb_dma`, the
  parts of `szb_dgen` and `szb_top_logic`). `szb_iqd` and the exact-point
  logic of the delay generator need about 18 GB in detailed route.
- The full top has not been synthesized (`make synth`) since the limits
  register and the unit port budgets, so its figures are from the RTL and
  constraints before them.
- `make gls` has not finished a whole case on the netlist, so the
  requirement that the synthesized netlist pass one top-level test is not
  met. On the netlist of 59ce6f0 its Icarus part passed: every control
  output known after reset, and the 200 cycles after the release equal to
  the RTL run (replay 1,132 s on the loaded machine). Yosys flattened the
  netlist with the cell functions in 19 min into 1,722,519 gates and 52,377
  flops (a 188 MB file). The Verilator build of the testbench around that
  form was still in Verilator's front end after 15 min at 11.2 GB, and was
  stopped to keep the run within its memory share of the machine, so no
  published line has been compared on a netlist. A build on a machine with
  more memory free, or a simulator that compiles the netlist in parts, is
  still needed.
- The 60-minute limit of `.ci/run` on two cores is not shown. On the merged
  block, before the speedups of Build and test, the run with coverage took 83
  min 9 s on two pinned cores and 154 CPU minutes, more than the 120 that two
  cores give in an hour.
- The full-build cases are measured for their covergroup bins only, not for
  lines and branches, because the line instrumentation of the full testbench
  did not build within 48 minutes in an earlier attempt, far beyond the time
  of a CI run. The line and branch figures come from the unit tests and the
  reduced cases.
- The host software of the top-level testbench is compiled at -O0, because
  Verilator inlines all of its tasks into one coroutine of over 100,000 lines
  whose optimization took most of each testbench build. The RTL is still
  compiled at -Os.
- The checks of `check_commit` and `check_pulser` know the firings from the
  published lines and the list. Where a write stall drops the lines of the
  first firings after a swap, the list alone cannot tell which of them
  swapped, so `check_commit` takes the one whose boundary holds the swap seen
  at `STATUS`, and still checks that it is the first boundary after the pass.
- The `szb_dma` parts of `line_bank` and `line_whole` are bounded at small
  sizes (20 and 21 cycles). Several beams in the DMA, long lines, drain, halt
  and restart are covered by simulation only. abc pdr was tried on both
  tasks in place of the bound and stopped after 15 minutes each on the shared
  machine, with 1 of the 2 assertions of the `line_bank` task and 3 of the 20
  of the `line_whole` task proved. An induction proof would need invariants
  of the descriptor ring, the line records and the AXI writer, which have not
  been written. The `szb_sum` and `szb_iqd` part of `line_bank` and the
  `szb_cmp` parts are unbounded.
- The cover task of the `szb_sum` and `szb_iqd` part of `line_bank` looks
  for its covers only in cycles 190 to 199, because a step without a trace
  costs the solver minutes at that depth. It shows that the harness admits an
  IQ line of two samples. That its last sample cannot come before cycle 186
  was found once by a cover run from cycle 185, which CI does not repeat.
- With a plane or diverging wave, the delay of a tap outside the aperture
  can fall with depth (on the side away from the steering of a steered beam,
  up to 90/256 sample per depth in the profiles of `dgen_unit`). The coarse
  delay keeps such a window where it is, so if the element entered the
  aperture while its delay was still below the highest delay it had, the tap
  would stay at zero weight with DELAY_RANGE set until its delay caught up.
  Inside the aperture the delay never falls (steering within 45 degrees and
  F-number 1.0 or more). No active tap fell in the wave profiles of
  `dgen_unit` or in the compounding cases, but the validator has no rule that
  excludes it.
- The DUTY check before a GROUP-mode swap counts 17 old firings at twice
  `burst_max` each, because neither the validator nor the commit logic knows
  how many firings the open group still has. A list near the duty limit can
  therefore be rejected in GROUP mode and pass in the default mode.
- Each compound accumulator word has 40 bits and the widest one-port macro
  has 39, so the RAM wrapper spends two `fakeram7_2048x39` columns per word:
  64 macros in the full build and 8 in the reduced build, about half of whose
  bits are unused.
- The ring property has no proof row in the mutant table. Its planted fault
  fails the induction step only, and a bounded check from reset to the depth
  of the fault (55 cycles) did not finish in CI time.
- Mutant row 58 writes one element past the end of the compounding unit's
  accumulator register array. The language ignores that write, so the row's
  kill by `cmp_unit` rests on Verilator's handling of it, not on a defined
  change of the design.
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
- The AFE model places the echoes on the sample indices that the receive
  delays assume, as an ideal front end whose sample with index n is taken in
  frame n. With a real front end you fold the delay of its lanes (about four
  samples in this testbench) into `t0` or `t_w`, and for a focused transmit
  also the transmit latency and the waveform lead, which `t_w: "auto"` of a
  plane or diverging wave already holds.
- The pulser model counts a transmit that pauses for 1,270 cycles or more as
  two transmits, so it checks such a burst in parts.
- The commit figure is taken from `STATUS` polled over APB, so it resolves 28
  to 40 cycles, and a pass one or two cycles before a boundary cannot be told
  from a pass at the boundary.
- An APB access to a unit register block that never answers waits for ever.
- `coef_check` in `fdly_unit` compares the regenerated coefficient table with
  the committed one byte for byte, so a machine whose floating-point library
  rounds one coefficient differently fails it.
