# Szolnok-BF

Szolnok-BF is a 128-channel digital ultrasound beamformer for the front-end
ASIC of a cart-based cardiac and general-imaging scanner. It sits between the
analog front ends and the host image processor, runs from one 425 MHz clock
(ten cycles per 42.5 MHz ADC sample) and targets ASAP7. The RTL is
SystemVerilog.

```
 16 AXI4-Stream lanes                                                  AXI4 manager
 (8 channels each)                                                     128 bits
  ───────► szb_rxin ──► szb_cdly ──► szb_fdly ──► szb_sum ──────────► szb_dma ───► host memory
           lanes, DC,   128 rings    16 slices    beam sums, gain      line writer,
           mask, map    4 taps each  x 4 interp.                       descriptor ring,
                           ▲            ▲                              table fetch
                           │ delay      │ phase, weight                   ▲
                        szb_dgen ───────┘                                  │ fetch
                        exact delays, 4 square-root lanes,                 │
                        interpolation, dynamic aperture                    │
                           ▲ load bus                                      │
  APB4 ───────────────► szb_cfg ◄──► szb_valid                             │
                        registers, two banks, commit queue, loader ◄──────┘
                           ▲ list, swap
                        szb_seq: time base, firing list, boundaries
  pulser_o, hv_sel_o ◄── register held at clamp
```

## Features

- 16 AXI4-Stream lanes with lane framing, marker alignment, resynchronization
  of a failed lane and realignment after a loss of every lane; DC removal,
  saturation counts, channel mask and element map per firing.
- One 1,024-sample ring per element with four taps and a run-time guard that
  keeps every read inside the written part of the ring.
- Exact delays every 16 samples from element positions, beam origin, steering
  angle and sound speed, with linear interpolation between and a dynamic
  aperture from the F-number.
- 4-tap, 16-phase fine-delay interpolation with apodization, exact slice sums,
  a saturating beam sum and a 64-point depth gain curve.
- Two banks of 64 transmit and 64 receive profiles, each with its own firing
  list of 4,096 entries, a validator, a two-command commit queue with image and
  list fetch in one command, and a swap only at a firing boundary.
- A 128-bit AXI4 DMA that publishes whole lines through a descriptor ring and
  drops and counts a line that it cannot write whole.

The specification starts at `doc/index.rst`. `doc/interface.rst` gives the
ports, the lane format, the arithmetic of the receive path, the bank images,
the descriptor ring and the registers. `sw/szb_regs.h` is the register header
for software. `doc/design_review.rst` lists the review findings with the tests
that cover them.

## Build and test

The test command is

```
make lint test elab
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full (`szb_top`) and reduced (`szb_top_reduced`) builds |
| `make test` | builds both top-level testbenches, then every test of `dv/tests/tests.list`: the model self-test, eight unit testbenches and the top-level cases, each checked bit-exact against the Python model |
| `make elab` | Yosys `read_slang` on both builds; fails on a latch, a combinational loop or an undriven or multiply driven net |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) against the tests named beside them |

`.ci/run` installs the Python packages (NumPy, SciPy, pytest) and runs
`make lint test elab mutants`. Verilator 5, slang and Yosys must be on the path.
On an 8-core machine the whole run takes about 20 minutes, and `make test`
ends with 33 passed and 3 failed, the three being the listed RF target cases.
Tests listed in `dv/tests/known_failures.txt` run and are reported, but do
not fail `make test`.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| delay error of active taps against float64 geometry | 1/16 sample (0.0625) | 0.0236 samples worst (full build), 0.0234 (reduced) | `make test` (`dgen_unit`, reduced); `make -C dv/unit/dgen test-full` |
| fixed-point error of the exact points | below 1/256 sample | 0.0022 samples worst | `dgen_unit` |
| published RF lines against the fixed-point model | bit-exact | every published line of every passing top-level case | `make test` (`top_*`) |
| RF error against float64 delay-and-sum, focused point targets | 48 dB below signal | 38.9 dB at f_s/4 (101 effective channels, linear; 111, phased), 39.3 dB at f_s/8 | `make test` (`top_rf48_*`), missed |
| full bank and list validation | 65,536 cycles | 49,892 cycles worst case (full build) | `valid_unit` |
| mutants (30 one-line faults) | each killed, proved equivalent or waived (at most two) | 20 killed, 4 proved equivalent, 2 waived, 3 open | `make mutants`, `dv/mutants/mutants.rst` |

## Known issues

- The 48 dB RF target is missed (best 38.9 dB at f_s/4, 39.3 dB at f_s/8 with
  four beams over on-axis targets). The 4-tap, 16-phase interpolator, the
  rounding of each delay to 1/16 sample and the off-axis targets of the other
  beams each cost several dB. Two coefficient designs were measured (per-phase
  least squares: 33.1 dB; joint least squares with a weight on the mean
  response: 38.9 dB). Meeting the target needs more phases or taps.
- The transmit units (`szb_txbf`, `szb_safe`) are not built. `pulser_o` and
  `hv_sel_o` come from a register held at clamp. The validator's TX_LIMIT and
  DUTY checks, the transmit-end check and the duty check across a swap are
  specified but not built.
- The IQ demodulator (`szb_iqd`) is not built. Only the RF format is produced,
  and the validator rejects IQ profiles.
- A dropped group on a lane that still holds a spare group causes no underrun.
  That lane delivers its samples one index early, without the error bit, until
  its next marker reveals the slip (up to 63 frames).
- The validator's ring-range margin keeps active taps of a validated profile
  below a ring distance of 1,023. Correct output at 1,023 on an active tap is
  tested in `cdly_unit` only. At the top level (`ring_limit`) only inactive taps
  reach 1,023.
- No synthesis or timing run exists yet (`make synth`, `make pnr`), so the
  425 MHz pipelining rests on one operation per stage by design. `make
  coverage` and `make formal` do not exist yet; properties 1, 2, 5 and 6 are
  concurrent SVA run in simulation only.
- The coarse delay keeps absolute positions per tap, about 116,000 flops in
  the full build.
- An APB access to a unit register block that never answers waits for ever.
- Mutants 6 (validator), 14 (fine delay) and 17 (summation) survive their
  tests and their equivalence proofs did not finish. They are listed as known
  survivors in `dv/mutants/mutants.tsv`.
- A stray `tuser` on the first word of an unmarked group is taken as a marker,
  and the lane can rejoin misaligned until a later marker or overflow
  resynchronizes it. No test injects this.
