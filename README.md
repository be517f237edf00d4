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
| `make synth` | the full top synthesized unit by unit with the OpenROAD flow and `syn/config.mk` (repeated blocks mapped once), the netlists stitched under `szb_top` and timed whole with OpenSTA at the slow corner, summarized by `syn/report.py`; `make synth SYNTH_TOP=unit` synthesizes one unit alone; `SYNTH_UNITS` selects the units of the top, `SYNTH_UNITS_ONLY=1` stops before the top level logic, and `SYNTH_REUSE=1` takes the netlists and unit timings left by an earlier run; outside CI |
| `make pnr` | the reduced top synthesized with its units kept as modules, each unit cut from that netlist and laid out alone with the shared `syn/config.mk` and `syn/constraint.sdc` (the coarse and fine delay by their distinct parts, the configuration unit apart from its validator, `PNR_UNITS` selects units), then setup and hold at both corners, area, wire length, DRC count and power per unit from `syn/pnr_report.py`, and a summary of every unit with the RTL commit of its netlist; a unit not laid out, a missing report or section, a negative slack or a DRC violation fails it; outside CI |
| `make gls` | the reduced case `linear16` on the synthesized netlist of `make pnr` (`GLS_NETLIST` selects another): reset and the first 200 cycles after it from X in Icarus with the ASAP7 cell models, every control output known and every output equal to a recording of the RTL run, then the whole case in Verilator on the same netlist, each unit mapped by Yosys to the cell functions of the liberty files and compiled as a library of its own, through the case runner with every published line checked bit-exact against the model and every commit checked; outside CI |

`.ci/run` installs ccache (Debian) and the Python packages (NumPy, SciPy,
pytest), shares one compiler cache between all Verilator builds of the run and
runs the test command. Verilator 5, slang, Yosys, SymbiYosys with Bitwuzla and
eqy must be on the path. Tests listed in `dv/tests/known_failures.txt` run and
are reported, but do not fail `make test`; the list is empty at present.
On a clean clone with an empty HOME, `.ci/run` with coverage passed in 51 min
14 s on two cores pinned with `taskset`, on an eight-core machine shared with
other builds, with 115 tests, 17 formal tasks and 74 mutant rows (72 run, 2
waived). It took 99.9 CPU minutes in all (user and system, as `times` reports
at the end of the run). The steps took these times.

| step | wall time | CPU time |
|---|---|---|
| `make test COVERAGE=1` | 1,770 s | 3,241 s: 1,053 s for the two instrumented testbench builds from an empty compiler cache (reduced 415 s, full 638 s), 931 s for the unit tests and model self-tests, 1,253 s for the 97 top-level cases |
| `make lint`, beside `make test` | 133 s | not counted apart |
| `make elab`, beside `make test` | 346 s | not counted apart |
| `make coverage COVERAGE_FROM=test` | 2 s | |
| `make formal` | 180 s | |
| `make mutants` | 1,118 s | 2,156 s |

Lint and elaboration run in the background while `make test` keeps both
cores busy, so their time is part of that of `make test`. The top-level
testbenches build in the test pool beside the unit tests, without Verilator's
gate optimization (`-fno-gate`), with their RTL compiled at -O1 and the host
software at -O0. A unit testbench compiles as one file, and in `make mutants`
as one file per class, so that a mutant rebuild takes every file that its
change left alone from the compiler cache. `make mutants` also starts the
other rows of a test only after its first row has built it.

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
| setup slack at 425 MHz, slow corner, before placement | 0 or more | every unit of 853b097 timed alone +43.0 ps or more (`szb_safe`, from the limits port), with the port budgets of `syn/constraint.sdc` (table below); the stitched top of 853b097 not timed, because OpenSTA needed more than the 7 GB of its run; +43.0 ps for the stitched top before compounding and the port budgets (3,537,921 cells) | `make synth SYNTH_UNITS_ONLY=1`, `syn/time_unit.sh`; `make synth` |
| synthesized netlist passes one top-level case | one top-level case passes on the netlist | on the reduced netlist of 373f624 (547,329 cells, 66,182 flops, 92 macros) in Verilator: the whole `linear16` case, 53,457 cycles, 8 of 8 lines bit-exact, 0 lane errors, 0 pulser violations, commit check passed (no commit is written while running, so it has nothing to time); in Icarus from X: every control output known after reset and 200 cycles equal to the RTL run; the two parts run by two calls (known issues) | `make gls` (its Verilator part), `make gls GLS_STEPS=icarus` |
| reduced layout, setup and hold at WC and BC | 0 or more | from the netlist of f9092da: `szb_seq` routed with 0 DRC and hold met (+8.7 / +20.5 ps), setup missed by 178.5 ps at WC on two paths from port to port (since registered in the RTL). From the netlist of 373f624, on estimated or global-route parasitics only: `szb_cmp` +706.2 ps setup and +20.2 ps hold after global route, its detailed route stopped by memory; `szb_rxin` +198.5 ps and +19.0 ps and `szb_txbf` +28.8 ps and +18.7 ps after global route, their detailed routes not finished; `szb_fdly_interp` +566.8 ps and +0.0 ps after the clock tree. The other units not laid out (layout table in `doc/implementation.rst`) | `make pnr PNR_UNITS=<unit>` |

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

The constraints, the synthesis of the full build with the figures of
every unit, and the layout of the reduced build unit by unit are described
in `doc/implementation.rst`.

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
| `szb_cmp` | 373f624 | 6,374 and 8 macros (netlist), 13,236 after global routing, of which 4,145 hold buffers | globally routed, detailed routing stopped at the 3 GB memory limit of the run (below) | +706.2 / +918.4 ps (global-route parasitics) | +57.8 / +20.2 ps (global-route parasitics) | not routed | 127,212 um (global routes), 37,319 um², 28,659 um² (77 %) | 12.4 mW (global-route parasitics) | 19 min to the global routes | `make pnr PNR_UNITS=szb_cmp`, then `syn/pnr_grt_corner.tcl` at each corner (below) |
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

`szb_cmp` has a floorplan of its own, set in `syn/config.mk`. Its eight
accumulator macros (20.3 by 166.6 um each) stand in two rows of four, those
of beam 0 on the left with their pins to the right and those of beam 1 on
the right with their pins to the left, so that both face one channel of
24 um in the middle, which holds every cell. The core (218.7 by 170.6 um) is
only as large as the macros, their 2 um halos and the channel. The clock pin
is placed on the top edge above the channel, the inputs beside it and the
outputs on the bottom edge. The clock tree clusters up to 60 registers
within 100 um.

In the square core that `make pnr` sizes from the utilization, the macro
placer spread the macros over 267 by 267 um, the clock pin was placed in a
corner below them, and the clock reached the input registers (`in_q`) about
750 ps after the clock pin at WC. With the floorplan above no register
sees the clock later than 254 ps after the pin, and hold at the input registers is
-211.5 ps before repair instead of -727.9 ps (estimated wires, after the
clock tree). The 750 ps and the effect of each setting were measured on a
netlist of the same RTL with `szb_cmp` synthesized alone in its reduced
configuration, not on the netlist of the table.

The input registers take `beam_i` straight from the port, and the
constraints let it change 50 ps after the edge, so hold there still needs
about 210 ps of buffers at WC. The smallest buffer that the flow may use
adds about 25 ps, so the repair after the clock tree inserted 3,557 hold
buffers on 343 endpoints (with a margin of 20 ps), and the repair after
global routing another 588. The flow stops its own repair at 20 % of the
instances, about 1,700 buffers in this core, so the unit skips it and
repairs hold after the clock tree with a limit of 50 % (`syn/cmp_cts.tcl`).

Timed on its global routes at each corner (by `syn/pnr_grt_corner.tcl`
through the flow's `run` target, with the corner in `CORNERS`, as
`syn/pnr.sh` runs `syn/pnr_corner.tcl`), the unit meets setup and hold at
both corners. The worst hold slack at BC is +20.2 ps, at the chip enable and
address of one macro, and the worst setup slack is on the outputs
(`beam_o`, +706.2 ps at WC). The outputs change no earlier than 347 ps (WC)
and 201 ps (BC) after the clock pin, where the constraints ask for 50 ps.

Detailed routing did not finish. The 3 GB memory limit of the run stopped it
twice early in its first pass, at 3.17 GB with two threads and at 3.18 GB
with one (after 1.3 to 1.5 GB at 10 % of the pass), so there is no DRC
count, extracted timing or routed wire length for the unit yet. A run with
a larger memory share can go on from the global routes with
`PNR_RESUME=1 PNR_STAGES="route finish"` and the same `PNR_UNITS` and
`PNR_NETLIST`.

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

Each item gives the issue and its reason. The specification documents give
the analysis where there is one.

- Mutant row 20 (the reset value of `total_q` in `szb_cfg_commit`) is proved
  equivalent by `abc pdr` close to its 1,200 s limit on a loaded machine: in
  166 CPU s in the pinned CI run, but twice past the limit at a load of
  about 25, where `make mutants` fails. Nearly every output of the commit
  logic is in the cone of `total_q`, so the set-up cannot be narrowed.
- `make pnr` does not pass. Only the units in the layout table are laid
  out, and `szb_seq` and `szb_cmp` come from netlists older than the
  registered unit outputs and the shared square root (Implementation,
  Layout of the reduced top).
- The stitched full top of the current RTL has not been timed, because
  OpenSTA needed more than the 7 GB that its run was given. Every unit meets
  425 MHz alone, and the stitched top row is from the RTL before
  compounding (Implementation, Synthesis at full size).
- `make gls` ran its Icarus and Verilator parts in two calls on the reduced
  netlist of 373f624, because both together did not fit the memory of the
  run, and no netlist of the current RTL has been simulated (Verification,
  Gate-level simulation).
- The input registers of `szb_cmp` need about 4,000 hold buffers in its
  reduced layout, because the unit budget lets an input change 50 ps after
  the edge while the clock reaches these registers up to 254 ps later. A
  budget in which the driving unit holds its outputs longer would need far
  fewer, and has not been decided.
- `cmp_k16_iq_full` (K = 16, IQ at decimation 1, 16,383 samples, four beams,
  full build) passes, but runs only in `make test-long`, because it
  simulates 2.7 million cycles of the full build (about 38 CPU minutes). In
  CI, `cmp_unit` checks the same rate and group size in the full
  configuration without the rest of the receive path.
- One line of profile 4 of `beams_three_full` (beam 0, 26 effective
  channels at its echo) is 46.3 dB below signal, under the 48 dB target,
  while the profile gives 49.1 dB over its three lines, which is how the
  figure is taken. Only a 1/128-sample phase step would bring that line to
  48 dB (48.1 dB in the error budget), and the specification keeps 64 phases
  (Verification, Error budget, Three-beam profile).
- `linear16` (16 elements, no target) gives 38.4 dB. It has not been
  analysed further.
- The delay rounding to 1/64 sample costs -53.2 and -53.7 dB on
  `rf48_linear_full` and `rf48_phased_fs4`, just above the -54 dB share that
  the error budget gives one source. The totals meet 48 dB.
- With a plane or diverging wave the delay of a tap outside the aperture can
  fall with depth, and a tap that entered the aperture before its delay
  caught up would stay at zero weight with DELAY_RANGE set. The validator has
  no rule against it, and no test profile shows it.
- The DUTY check before a GROUP-mode swap counts 17 old firings at twice
  `burst_max`, because nothing knows how many firings the open group still
  has, so a list near the duty limit can be rejected in GROUP mode only.
- The validator keeps its transmit term pipeline, wave table and pair
  bitmap in flops, not in RAMs behind the wrapper (111,429 cells at full
  size in a run before the shared square root).
- A compound accumulator word has 40 bits and the widest one-port macro 39,
  so half the bits of its 64 macros (8 in the reduced build) are unused.
- The `szb_dma` parts of `line_bank` and `line_whole` are bounded at 20 and
  21 cycles, because the invariants that an induction proof of the
  descriptor ring, the line records and the writer needs are not written.
  Several beams, long lines, drain, halt and restart are simulated only.
- The cover task of the summation and demodulator part of `line_bank` looks
  only at cycles 190 to 199, because each step without a trace costs the
  solver minutes at that depth.
- The ring property has no proof row in the mutant table, because its
  planted fault fails only the induction step and a bounded check to its
  depth of 55 cycles does not finish in CI time.
- Mutant row 58 writes past the end of an array, which the language
  ignores, so its kill rests on Verilator's handling of that write.
- The full-build cases are measured for covergroup bins only, because the
  line instrumentation of the full testbench did not build within 48
  minutes.
- BURST, HV, CODE and DUTY faults cannot be reached from the ports, because
  the validator rejects such profiles and the limits port is static, so the
  top-level cases force the transmit codes inside the block.
- A fault or holdoff after a line's last sample cannot reach that line's
  header, so the line carries no TX_FAULT or TX_ABORTED flag.
- The AFE model takes each firing's start frame from its pulses, rounded to
  the nearest frame, so only the cycle-by-cycle pulser check of the transmit
  cases (`check_pulser`) sees a transmit up to four cycles off its firing.
- The AFE model is an ideal front end whose sample n is taken in frame n.
  With a real front end the host folds the lane delay (about four samples
  here) into `t0` or `t_w`.
- The peak-timing figure takes only the beams whose origin, `t0` and sound
  speed match the stimulus, because a focused transmit has one origin for
  every beam.
- Where a write stall drops the first lines after a swap, `check_commit`
  takes the swapped firing from the boundary seen at `STATUS`, because the
  list alone cannot tell it.
- The commit figure comes from `STATUS` polled over APB, so it resolves 28
  to 40 cycles.
- The pulser model checks a transmit that pauses for 1,270 cycles or more as
  two transmits.
- An APB access to a unit register block that never answers waits for ever.
- `coef_check` in `fdly_unit` compares the regenerated coefficient table
  byte for byte, so a floating-point library that rounds one coefficient
  differently fails it.
- The host software of the top-level testbench is compiled at -O0, because
  Verilator inlines it into one coroutine of over 100,000 lines whose
  optimization took most of each build.
