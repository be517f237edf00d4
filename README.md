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
           mask, map    4 taps each  x 4 interp.  (szb_iqd to come)    descriptor ring,
                           ▲            ▲                              table fetch
                           │ p          │ phase, weight                   ▲
                        szb_dgen ───────┘                                  │ fetch
                        exact delays, 4 sqrt lanes,                        │
                        interpolation, dynamic aperture                    │
                           ▲ load bus                                      │
  APB4 ───────────────► szb_cfg ◄──► szb_valid                             │
                        registers, two banks, commit queue, loader ◄──────┘
                           ▲ list, swap
                        szb_seq: time base, firing list, boundaries
  pulser_o, hv_sel_o ◄── held at clamp (szb_txbf and szb_safe to come)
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
  list of 4,096 entries, a validator, a two-command commit queue with table
  fetch and a swap only at a firing boundary.
- A 128-bit AXI4 DMA that publishes whole lines through a descriptor ring and
  drops and counts a line that it cannot write whole.

The specification is in `doc/interface.rst`, which includes the image,
descriptor and register sections. `sw/szb_regs.h` is the register header for
software. `doc/design_review.rst` lists the review findings with their tests.

## Build and test

The test command is

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the full and reduced builds,
`make test` runs every unit and top-level test in `dv/tests/tests.list`, and
`make elab` elaborates both builds in Yosys and rejects latches, loops and
undriven or multiply driven nets. `.ci/run` installs the Python packages and
runs the three targets.

## Measured results

Results are filled in from the runs named beside them.

## Known issues

- The transmit units (`szb_txbf`, `szb_safe`) are not built. `pulser_o` and
  `hv_sel_o` come from a register held at clamp, and the validator's TX_LIMIT
  and DUTY checks are reserved.
- The IQ demodulator (`szb_iqd`) is not built. Only the RF format is produced,
  and the validator rejects IQ profiles.
- `make coverage`, `make formal`, `make synth` and `make pnr` do not exist yet.
