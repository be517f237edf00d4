#!/usr/bin/env python3
"""Interpolator coefficient generator"""

import argparse
import pathlib
import sys

import numpy as np
from scipy import linalg

PHASES = 64
TAPS = 8
STORED = PHASES // 2 + 1
OFFSETS = np.arange(TAPS) - 3
UNIT_TAP = 3
FRACTION_BITS = 14
COEF_MIN = -(1 << 15)
COEF_MAX = (1 << 15) - 1
SAMPLE_MIN = -(1 << 13)
SAMPLE_MAX = (1 << 13) - 1
INTERP_MIN = -(1 << 15)
INTERP_MAX = (1 << 15) - 1
PRODUCT_BITS = 30
SUM_BITS = 33
BAND_EDGE = 0.27
GRID_TAIL = 3
MEAN_WEIGHT = 12.0
NARROW_WEIGHT = 5.0
NARROW_PERIODS = 2.0
GRID_POINTS = 512
ERROR_DELAYS = 4096
SPECTRUM_POINTS = 1024
FRACTIONAL_BANDWIDTH = 0.5
ENVELOPE_PERIODS = 2.0 * np.sqrt(2.0 * np.log(2.0)) / (2.0 * np.pi * FRACTIONAL_BANDWIDTH)

# Energy roll-off of a 50% bandwidth pulse centered at f_s/4
BAND_TAIL = 0.25 / (2.0 * np.pi * ENVELOPE_PERIODS)

# Energy of a narrowband pulse at f_s/4, weighted again in the error of each row
NARROW_WIDTH = 0.25 / (2.0 * np.pi * NARROW_PERIODS)

PKG_PATH = pathlib.Path("rtl/fdly/szb_fdly_coef_pkg.sv")
DOC_PATH = pathlib.Path("doc/coefficients.rst")


def band_weight(frequency, band_edge, tail):
    """Flat to the band edge, then the energy roll-off of a pulse there."""
    excess = np.maximum(frequency - band_edge, 0.0)
    if tail <= 0.0:
        return np.where(excess > 0.0, 0.0, 1.0)
    return np.exp(-((excess / tail) ** 2))


def expansion():
    """Map from the free coefficients to the full 64-row table.

    Row 0 is fixed, rows 1 to 31 are free, row 32 is symmetric with four free
    taps, and rows 33 to 63 mirror rows 31 to 1.
    """
    index = {}
    for phase in range(1, PHASES // 2):
        for tap in range(TAPS):
            index[(phase, tap)] = len(index)
    middle = PHASES // 2
    for tap in range(TAPS // 2):
        index[(middle, tap)] = len(index)
    matrix = np.zeros((PHASES, TAPS, len(index)))
    fixed = np.zeros((PHASES, TAPS))
    fixed[0, UNIT_TAP] = 1.0
    for phase in range(1, PHASES):
        stored = phase if phase <= middle else PHASES - phase
        for tap in range(TAPS):
            stored_tap = tap if phase < middle else TAPS - 1 - tap
            if stored == middle:
                stored_tap = min(tap, TAPS - 1 - tap)
            matrix[phase, tap, index[(stored, stored_tap)]] = 1.0
    return matrix, fixed


def phase_basis(omega, phase):
    """Response of one row relative to its own delay, per tap."""
    return np.exp(1j * np.outer(omega, OFFSETS - phase / PHASES))


def design_table(band_edge, tail, mean_weight, narrow_weight):
    """Joint least-squares taps of all phases, with the mean response weighted."""
    frequency = np.linspace(0.0, band_edge + GRID_TAIL * tail, GRID_POINTS)
    omega = 2.0 * np.pi * frequency
    band = band_weight(frequency, band_edge, tail)
    narrow = narrow_weight * np.exp(-(((frequency - 0.25) / NARROW_WIDTH) ** 2))
    root_weight = np.sqrt(band + narrow)[:, None]
    mean_root_weight = np.sqrt(band)[:, None]
    matrix, fixed = expansion()
    unknowns = matrix.shape[2]
    blocks = []
    targets = []
    mean_block = np.zeros((len(omega), unknowns), dtype=complex)
    mean_target = np.ones(len(omega), dtype=complex)

    # Error of each phase row against its own delay. A mirrored row has the
    # same error magnitude as its source, so rows 1 to 31 count twice.
    for phase in range(PHASES):
        basis = phase_basis(omega, phase)
        block = basis @ matrix[phase]
        target = 1.0 - basis @ fixed[phase]
        mean_block += block / PHASES
        mean_target -= (basis @ fixed[phase]) / PHASES
        if 0 < phase < STORED:
            count = 1.0 if phase == PHASES // 2 else 2.0
            blocks.append(block * root_weight * np.sqrt(count))
            targets.append(target * root_weight[:, 0] * np.sqrt(count))

    # Error of the response averaged over the phases, common to every channel
    scale = np.sqrt(mean_weight * PHASES)
    blocks.append(mean_block * mean_root_weight * scale)
    targets.append(mean_target * mean_root_weight[:, 0] * scale)

    stacked = np.vstack(blocks)
    target = np.concatenate(targets)
    real_matrix = np.vstack([stacked.real, stacked.imag])
    real_target = np.concatenate([target.real, target.imag])
    solution, _, _, _ = linalg.lstsq(real_matrix, real_target, lapack_driver="gelsy")
    table = fixed + matrix @ solution
    return table[:STORED]


def quantize(table):
    scaled = np.round(table * (1 << FRACTION_BITS)).astype(np.int64)
    if scaled.min() < COEF_MIN or scaled.max() > COEF_MAX:
        sys.exit("coefficient out of 16-bit range")
    return scaled


def full_table(stored):
    """All 64 rows, with rows 33 to 63 mirrored from rows 31 to 1."""
    rows = [stored[phase] if phase < STORED else stored[PHASES - phase][::-1]
            for phase in range(PHASES)]
    return np.array(rows)


def accumulator_range(coefs):
    """Extremes of the tap sum over all 14-bit sample windows."""
    high = np.where(coefs > 0, coefs * SAMPLE_MAX, coefs * SAMPLE_MIN).sum(axis=1)
    low = np.where(coefs > 0, coefs * SAMPLE_MIN, coefs * SAMPLE_MAX).sum(axis=1)
    return int(low.min()), int(high.max())


def response(coefs, frequency):
    """Complex response of each phase row at frequencies in units of f_s."""
    omega = 2.0 * np.pi * np.asarray(frequency)
    return (coefs / (1 << FRACTION_BITS)) @ np.exp(1j * np.multiply.outer(OFFSETS, omega))


def channel_error(coefs, frequency, with_rounding):
    """Mean squared error of one channel relative to a unit sinusoid, per frequency."""
    omega = 2.0 * np.pi * np.atleast_1d(frequency)
    rows = response(coefs, omega / (2.0 * np.pi))
    if with_rounding:
        # Delays uniform over one sample, rounded to the nearest 64th
        delays = (np.arange(ERROR_DELAYS) + 0.5) / ERROR_DELAYS
        steps = np.round(delays * PHASES).astype(int)
        phase = steps % PHASES
        whole = steps // PHASES
        actual = rows[phase] * np.exp(1j * np.outer(whole, omega))
        ideal = np.exp(1j * np.outer(delays, omega))
    else:
        actual = rows
        ideal = np.exp(1j * np.outer(np.arange(PHASES) / PHASES, omega))
    return np.mean(np.abs(actual - ideal) ** 2, axis=0)


def pulse_error(coefs, center):
    """Channel error over the spectrum of a Gaussian pulse at a centre frequency."""
    frequency = (np.arange(SPECTRUM_POINTS) + 0.5) * 0.5 / SPECTRUM_POINTS
    sigma = center / (2.0 * np.pi * ENVELOPE_PERIODS)
    energy = (np.exp(-(((frequency - center) / sigma) ** 2))
              + np.exp(-(((frequency + center) / sigma) ** 2)))
    errors = np.concatenate([channel_error(coefs, chunk, True)
                             for chunk in np.array_split(frequency, SPECTRUM_POINTS // 128)])
    return np.sum(energy * errors) / np.sum(energy)


def pulse_mean_error(coefs, center):
    """Error of the phase-averaged response over the spectrum of a Gaussian pulse."""
    frequency = (np.arange(SPECTRUM_POINTS) + 0.5) * 0.5 / SPECTRUM_POINTS
    omega = 2.0 * np.pi * frequency
    sigma = center / (2.0 * np.pi * ENVELOPE_PERIODS)
    energy = (np.exp(-(((frequency - center) / sigma) ** 2))
              + np.exp(-(((frequency + center) / sigma) ** 2)))
    rows = response(coefs, frequency)

    # Delays uniform over one sample, rounded to the nearest 64th, as a beam sees them
    delays = (np.arange(ERROR_DELAYS) + 0.5) / ERROR_DELAYS
    steps = np.round(delays * PHASES).astype(int)
    phase = steps % PHASES
    whole = steps // PHASES
    relative = rows[phase] * np.exp(1j * np.outer(whole - delays, omega))
    shared = np.abs(relative.mean(axis=0) - 1.0) ** 2
    return np.sum(energy * shared) / np.sum(energy)


def mean_error(coefs, frequency):
    """Squared error of the response averaged over the phases, relative to a unit sinusoid."""
    omega = 2.0 * np.pi * frequency
    rows = response(coefs, frequency) * np.exp(-1j * omega * np.arange(PHASES) / PHASES)
    return max(abs(rows.mean() - 1.0) ** 2, 1e-24)


def decibels(value):
    return 10.0 * np.log10(value)


def write_package(stored, path):
    lines = [
        "// Generated by scripts/gen_coefficients.py; do not edit",
        "",
        "package szb_fdly_coef_pkg;",
        "",
        f"  localparam int unsigned CoefFraction = {FRACTION_BITS};",
        "",
        "  // Rows 0 to 32 by phase, taps from q - 3 to q + 4",
        "  localparam logic signed [szb_pkg::CoefSets-1:0][szb_pkg::WindowTaps-1:0]"
        "[szb_pkg::CoefWidth-1:0] Coef = '{",
    ]
    rows = []

    # List the highest index first, as a packed array literal needs
    for phase in reversed(range(STORED)):
        taps = ", ".join(
            f"-16'sd{-value}" if value < 0 else f"16'sd{value}"
            for value in reversed(stored[phase].tolist())
        )
        rows.append(f"      '{{{taps}}}")
    lines.append(",\n".join(rows))
    lines += ["  };", "", "endpackage", ""]
    path.write_text("\n".join(lines))


def write_document(stored, errors, settings, ranges, path):
    band_edge, tail, mean_weight, narrow_weight = settings
    row_sums = full_table(stored).sum(axis=1)
    rolloff = (f" and then falls off as the energy of a pulse of 50% bandwidth centered at "
               f"f_s/4, a Gaussian of {tail:.3f} f_s," if tail > 0.0 else "")
    low, high = ranges
    rounding = 1 << (FRACTION_BITS - 1)
    interp_low = (low + rounding) >> FRACTION_BITS
    interp_high = (high + rounding) >> FRACTION_BITS
    lines = [
        ".. Generated by scripts/gen_coefficients.py; do not edit.",
        "",
        "Interpolator coefficients",
        "=========================",
        "",
        "The fine delay uses 64 phases of eight taps. Rows 0 to 32 are listed "
        "below, and rows 33 to 63 are their mirror images, "
        "``C[ph][j] = C[64 - ph][7 - j]``. Row 32 is symmetric and row 0 is a "
        "plain tap at ``q``, so whole-sample delays stay exact.",
        "",
        "The rows are fitted together by least squares, with the mirror "
        "symmetry built in, and rounded to signed 16-bit values with "
        f"{FRACTION_BITS} fraction bits. The fit minimizes the error of each of "
        "the 64 rows against its own delay, plus the error of the response "
        f"averaged over the phases with weight {mean_weight:g}. Both errors are "
        f"weighted flat from 0 to {band_edge:g} f_s{rolloff} so that the fit covers "
        "pulses of up to 50% bandwidth at every center frequency up to f_s/4. "
        f"The error of each row is also weighted {narrow_weight:g} times by the "
        "energy of a pulse at f_s/4 with a Gaussian envelope of "
        f"{NARROW_PERIODS:g} periods, a Gaussian of {NARROW_WIDTH:.3f} f_s.",
        "",
        "The averaged error is the same on every channel and so adds coherently "
        "in the beam sum. The error that differs between phases falls with the "
        "number of channels summed, but not in proportion to it, because the "
        "central elements of an echo on the beam axis keep nearly one phase over "
        "the whole echo and add the error of that row coherently. A small aperture "
        "with narrowband echoes depends mostly on the error of each row near "
        "f_s/4, and a large aperture with wideband echoes mostly on the averaged "
        "error, so the weights balance the two.",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "",
        "   * - ``ph``",
    ]
    for tap, offset in enumerate(OFFSETS):
        position = "q" if offset == 0 else f"q {'+' if offset > 0 else '-'} {abs(offset)}"
        lines.append(f"     - ``C[ph][{tap}]`` (``{position}``)")
    for phase in range(STORED):
        lines.append(f"   * - {phase}")
        for value in stored[phase]:
            lines.append(f"     - {value}")
    lines += [
        "",
        "Over every window of 14-bit samples the tap sum ``acc`` stays between "
        f"{low:,} and {high:,}, and the interpolated sample ``y`` between "
        f"{interp_low:,} and {interp_high:,}, so ``y`` always fits 16 bits. "
        f"The row sums lie between {int(row_sums.min()):,} and "
        f"{int(row_sums.max()):,}, not exactly at {1 << FRACTION_BITS:,}, because "
        "the fit weights DC no more than any other frequency in the band.",
        "",
        "Accuracy",
        "--------",
        "",
        "The table below gives the error of one channel as its mean squared "
        "error relative to the signal. The first column takes a sinusoid with "
        "the delays at exact 64ths of a sample. The other columns take delays "
        "spread evenly over one sample and rounded to the nearest 64th, which "
        "is what a channel sees in operation. The narrowband column is a "
        "sinusoid at the given frequency. The 50% bandwidth column is a pulse "
        "with a Gaussian envelope whose standard deviation is "
        f"{ENVELOPE_PERIODS:.2f} periods of the center frequency, which gives "
        "a bandwidth of half the center frequency at -6 dB. Its error is "
        "weighted by the pulse energy over frequency. The last two columns "
        "give the error of the response averaged over the phases, which is "
        "the part that every channel shares, for the sinusoid with the 64 "
        "exact delays and for the pulse with the rounded delays. The generator "
        "computes these figures each time it writes this page.",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "",
        "   * - frequency",
        "     - table alone",
        "     - narrowband",
        "     - 50% bandwidth",
        "     - phase average",
        "     - phase average, 50% bandwidth",
    ]
    for label, exact, narrow, wide, mean, wide_mean in errors:
        lines += [
            f"   * - {label}",
            f"     - {exact:.1f} dB",
            f"     - {narrow:.1f} dB",
            f"     - {wide:.1f} dB",
            f"     - {mean:.1f} dB",
            f"     - {wide_mean:.1f} dB",
        ]
    lines += [
        "",
        "Generating and checking",
        "-----------------------",
        "",
        "``scripts/gen_coefficients.py`` writes this page and the package "
        "``szb_fdly_coef_pkg`` together. Its defaults are the committed design. "
        "To change the table, change the defaults, run "
        "``python3 scripts/gen_coefficients.py`` from the repository root and "
        "commit both files. The script refuses a table whose row 0 is not a "
        "plain tap, whose row 32 is not symmetric, or whose products, tap sum "
        "or interpolated sample could overflow.",
        "",
        "The rows listed here specify the table. The reference model and the "
        "fine-delay testbench read them from this page and mirror rows 33 to "
        "63 themselves, so neither depends on the package. "
        "``make -C dv/unit/fdly coef_check``, the first step of ``fdly_unit``, "
        "runs the generator into the build folder and compares both files "
        "with the committed ones byte for byte, so it fails when either was "
        "edited by hand or the generator has changed.",
        "",
        "Other tables",
        "------------",
        "",
        "The sine table of the demodulator's NCO is the block's other constant "
        "table. ``scripts/gen_iqd_sine.py`` writes it to ``szb_iqd_sine_pkg`` "
        "from the formula of the interface specification (IQ demodulation) and "
        "checks the folded table against that formula before it writes. "
        "``iqd_unit`` regenerates the package first and fails when it differs "
        "from the committed one. The low-pass filter coefficients are fields of the "
        "receive profile, written by the host, and not a constant table.",
        "",
    ]
    path.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--band-edge", type=float, default=BAND_EDGE, help="flat band edge in f_s")
    parser.add_argument("--tail", type=float, default=BAND_TAIL, help="roll-off above the edge in f_s")
    parser.add_argument("--mean-weight", type=float, default=MEAN_WEIGHT,
                        help="weight of the phase-averaged error")
    parser.add_argument("--narrow-weight", type=float, default=NARROW_WEIGHT,
                        help="extra weight of each row's error over a narrowband pulse at f_s/4")
    args = parser.parse_args()
    root = pathlib.Path(args.root)

    # Design and quantize the table
    print(f"designing {PHASES} phases of {TAPS} taps jointly, band {args.band_edge:g} f_s, "
          f"roll-off {args.tail:g} f_s, mean weight {args.mean_weight:g}, "
          f"narrowband weight {args.narrow_weight:g}")
    stored = quantize(design_table(args.band_edge, args.tail, args.mean_weight, args.narrow_weight))
    coefs = full_table(stored)

    # Check the fixed rows and the mirror
    unit = np.zeros(TAPS, dtype=np.int64)
    unit[UNIT_TAP] = 1 << FRACTION_BITS
    if not np.array_equal(stored[0], unit):
        sys.exit("row 0 is not a plain tap at q")
    if not np.array_equal(stored[PHASES // 2], stored[PHASES // 2][::-1]):
        sys.exit("row 32 is not symmetric")
    print(f"stored rows 0 to {STORED - 1}, row 0 a plain tap, row {PHASES // 2} symmetric")

    # Check that the rows keep unity gain at DC
    dc_gain = coefs.sum(axis=1)
    print(f"row sums: {dc_gain.min()} to {dc_gain.max()} (unity is {1 << FRACTION_BITS})")

    # Check that no intermediate value can overflow
    low, high = accumulator_range(coefs)
    rounding = 1 << (FRACTION_BITS - 1)
    interp_low = (low + rounding) >> FRACTION_BITS
    interp_high = (high + rounding) >> FRACTION_BITS
    product = int(np.abs(coefs).max()) * (1 << 13)
    print(f"largest product magnitude {product}, tap sum {low} to {high}, "
          f"interpolated sample {interp_low} to {interp_high}")
    if product > (1 << (PRODUCT_BITS - 1)):
        sys.exit(f"product can overflow {PRODUCT_BITS} bits")
    if low + rounding < -(1 << (SUM_BITS - 1)) or high + rounding >= (1 << (SUM_BITS - 1)):
        sys.exit(f"tap sum can overflow {SUM_BITS} bits")
    if interp_low < INTERP_MIN or interp_high > INTERP_MAX:
        sys.exit("interpolated sample can overflow 16 bits")

    # Measure the per-channel and the common error
    errors = []
    for label, frequency in (("f_s/8", 0.125), ("f_s/4", 0.25), ("0.3 f_s", 0.3)):
        exact = decibels(channel_error(coefs, frequency, with_rounding=False)[0])
        narrow = decibels(channel_error(coefs, frequency, with_rounding=True)[0])
        wide = decibels(pulse_error(coefs, frequency))
        mean = decibels(mean_error(coefs, frequency))
        wide_mean = decibels(pulse_mean_error(coefs, frequency))
        print(f"error per channel at {label}: {exact:.1f} dB table alone, {narrow:.1f} dB "
              f"narrowband, {wide:.1f} dB 50% bandwidth, {mean:.1f} dB phase average, "
              f"{wide_mean:.1f} dB phase average at 50% bandwidth")
        errors.append((label, exact, narrow, wide, mean, wide_mean))

    # Write the package and the document
    for path in (PKG_PATH, DOC_PATH):
        (root / path).parent.mkdir(parents=True, exist_ok=True)
    write_package(stored, root / PKG_PATH)
    print(f"wrote {PKG_PATH}")
    write_document(stored, errors, (args.band_edge, args.tail, args.mean_weight, args.narrow_weight),
                   (low, high),
                   root / DOC_PATH)
    print(f"wrote {DOC_PATH}")


if __name__ == "__main__":
    main()
