#!/usr/bin/env python3
"""IQ demodulator unit test: stimulus, simulation and check against the model"""

import argparse
import math
import pathlib
import random
import subprocess
import sys

import numpy as np
from scipy import signal

import iqd_model as model

LOAD_RX_BASE = 384
WORD_DEPTH = 1
WORD_MODE = 2
WORD_NCO = 3
WORD_FIR = 20
WORD_GAIN = 28
SLOTS = 10
SETUP_GAP = 30
LINE_GAP = 260
RF_LATENCY = 2
LATENCY_LIMIT = 24 * SLOTS
FMT_RF = 0
FMT_IQ = 1
SUM_SAT_BIT = 2


class Line:
    """One firing's line on every beam, with its profile and outcome."""

    def __init__(self, name, beams, fmt, decim, start, count, increment, half, data):
        self.name = name
        self.beams = beams
        self.fmt = fmt
        self.decim = decim
        self.start = start
        self.count = count
        self.increment = increment
        self.half = list(half)
        self.data = data
        self.flags = [0] * len(data)
        self.sat_cycles = set()
        self.reset_after = None
        self.firing = 0
        self.frame = 0
        self.index = 0
        self.bank = 0
        self.profile = 0
        self.first_cycle = 0
        self.last_cycle = 0
        self.input_cycles = []
        self.end_cycle = 0
        self.accuracy = False
        self.probe = None


def to_u16(value):
    return value & 0xFFFF


def half_words(half):
    return [to_u16(half[2 * k]) | to_u16(half[2 * k + 1]) << 16 for k in range(8)]


class Stimulus:
    """Writes the command file and counts the cycles that each command takes."""

    def __init__(self, rng):
        self.rng = rng
        self.lines_out = []
        self.now = 0
        self.sum_pulses = 0

    def cycle(self, text):
        self.lines_out.append(text)
        self.now += 1

    def idle(self, count, line=None):
        # Spread the summation's own saturation pulses through the gaps
        while count > 0:
            if line is not None and self.rng.random() < 0.04:
                self.cycle("p")
                self.sum_pulses += 1
                count -= 1
                continue
            run = min(count, self.rng.randint(1, 6)) if line is not None else count
            self.lines_out.append(f"i {run}")
            self.now += run
            count -= run

    def reset(self, cycles):
        self.lines_out.append(f"r {cycles}")
        self.now += cycles

    def play(self, line, num_beams):
        self.lines_out.append(
            f"t {line.firing} {line.frame} {line.index} {line.bank} {line.profile} {line.count}")
        line.first_cycle = self.now + 1
        self.cycle("f")

        # Load the profile words that the demodulator reads, among others
        words = {
            0: 0x0010C080,
            WORD_DEPTH: line.start | line.count << 16,
            WORD_MODE: 40 | line.fmt << 16 | line.decim << 18,
            WORD_NCO: line.increment,
            WORD_GAIN: 0x10001000,
        }
        for k, word in enumerate(half_words(line.half)):
            words[WORD_FIR + k] = word
        order = list(words)
        self.rng.shuffle(order)
        for word in order:
            self.cycle(f"l {LOAD_RX_BASE + word} {words[word]:08x}")
        self.cycle("d")
        self.idle(SETUP_GAP)

        mask = sum(1 << b for b in range(line.beams))
        samples = line.count if line.reset_after is None else line.reset_after
        for n in range(samples):
            first = int(n == 0)
            last = int(n == line.count - 1)
            flags = line.flags[0] if last else 0
            sat = int(self.rng.random() < 0.05 and line.reset_after is None)
            self.sum_pulses += sat
            values = [line.data[b][n] if b < line.beams else 0 for b in range(4)]
            self.cycle(f"s {mask} {first} {last} {flags} {sat} " + " ".join(str(v) for v in values))
            line.input_cycles.append(self.now)
            self.idle(SLOTS - 1, None if line.reset_after is not None else line)
        line.last_cycle = line.input_cycles[-1] if line.input_cycles else self.now
        if line.reset_after is not None:
            self.reset(3)
        else:
            self.idle(LINE_GAP, line)
        line.end_cycle = self.now

    def write(self, path):
        self.lines_out.append("e")
        path.write_text("\n".join(self.lines_out) + "\n")


def random_half(rng, scale):
    return [rng.randint(-scale, scale) for _ in range(16)]


def lowpass_half(cutoff, gain=2.0):
    taps = signal.firwin(32, cutoff)
    taps = taps * gain * 32768.0 / taps.sum()
    return [int(round(v)) for v in taps[:16]]


def tone(rng, count, frequency, amplitude, width):
    depth = np.arange(count)
    centre = count / 2
    envelope = np.exp(-0.5 * ((depth - centre) / width) ** 2)
    phase = rng.uniform(0, 2 * np.pi)
    values = amplitude * envelope * np.cos(2 * np.pi * frequency * depth + phase)
    return [int(round(v)) for v in values]


def build_lines(rng, num_beams):
    lines = []

    def add(line):
        line.firing = len(lines) + 1
        line.frame = 1000 * line.firing
        line.index = (7 * line.firing) & 0xFFFF
        line.bank = line.firing & 1
        line.profile = line.firing % 16
        lines.append(line)
        return line

    def beams_data(count, make):
        return [make(b) for b in range(num_beams)]

    # RF bypass
    for count in (1, 37):
        line = add(Line(f"rf_bypass_{count}", num_beams, FMT_RF, rng.randint(0, 3), 11, count,
                        rng.getrandbits(32), random_half(rng, 9000),
                        beams_data(count, lambda b: [rng.randint(-32768, 32767) for _ in range(count)])))
        line.flags = [0x1F] * num_beams

    # Impulse and step per decimation, NCO at zero phase
    for decim in range(4):
        count = 70
        impulse = add(Line(f"impulse_d{1 << decim}", num_beams, FMT_IQ, decim, 0, count, 0,
                           random_half(rng, 20000),
                           beams_data(count, lambda b: [16384 if n == 5 + b else 0 for n in range(count)])))
        impulse.probe = ("impulse", [5 + b for b in range(num_beams)])
        add(Line(f"step_d{1 << decim}", num_beams, FMT_IQ, decim, 0, count, 0, lowpass_half(0.2, 1.0),
                 beams_data(count, lambda b: [0 if n < 20 else 10000 - 1000 * b for n in range(count)])))

    # NCO phase at chosen depths, read through a single-tap filter
    for increment in (0x12345678, 0x40000000, 0xF0F0F0F1):
        count = 60
        start = 1234
        line = add(Line(f"nco_{increment:08x}", num_beams, FMT_IQ, 0, start, count, increment,
                        [32767] + [0] * 15, beams_data(count, lambda b: [20000] * count)))
        line.probe = ("nco", 20000)

    # Full-scale inputs into saturation
    for decim in (0, 2):
        count = 90
        line = add(Line(f"saturation_d{1 << decim}", num_beams, FMT_IQ, decim, 3, count, 0x2000_0000,
                        [6000] * 16,
                        beams_data(count, lambda b: [rng.choice((-32768, 32767)) for _ in range(count)])))
        line.flags = [0x01] * num_beams

    # Counts that are not a multiple of the decimation
    for decim, count in ((3, 1), (3, 37), (2, 2), (1, 17), (3, 15), (3, 16), (0, 1)):
        add(Line(f"count_{count}_d{1 << decim}", num_beams, FMT_IQ, decim, rng.randint(0, 500), count,
                 rng.getrandbits(32), random_half(rng, 12000),
                 beams_data(count, lambda b: [rng.randint(-20000, 20000) for _ in range(count)])))

    # Every beam count
    for beams in range(1, num_beams + 1):
        count = 45
        add(Line(f"beams_{beams}", beams, FMT_IQ, rng.randint(0, 3), 40, count, rng.getrandbits(32),
                 random_half(rng, 9000),
                 beams_data(count, lambda b: [rng.randint(-32768, 32767) for _ in range(count)])))

    # Reset in mid-line, then a new line at once
    count = 80
    line = add(Line("reset_mid_line", num_beams, FMT_IQ, 0, 9, count, 0x0800_0000, lowpass_half(0.3, 1.0),
                    beams_data(count, lambda b: [rng.randint(-8000, 8000) for _ in range(count)])))
    line.reset_after = 41
    count = 50
    add(Line("after_reset", num_beams, FMT_IQ, 1, 9, count, 0x0800_0000, lowpass_half(0.3, 1.0),
             beams_data(count, lambda b: [rng.randint(-8000, 8000) for _ in range(count)])))
    line = add(Line("reset_mid_rf", num_beams, FMT_RF, 0, 9, count, 0, [0] * 16,
                    beams_data(count, lambda b: [rng.randint(-8000, 8000) for _ in range(count)])))
    line.reset_after = 20
    add(Line("rf_after_reset", num_beams, FMT_RF, 0, 9, 12, 0, [0] * 16,
             beams_data(12, lambda b: [rng.randint(-8000, 8000) for _ in range(12)])))

    # Random lines
    for k in range(12):
        count = rng.randint(1, 300)
        decim = rng.randint(0, 3)
        beams = rng.randint(1, num_beams)
        scale = rng.choice((3000, 12000, 32767))
        line = add(Line(f"random_{k}", beams, rng.choice((FMT_IQ, FMT_IQ, FMT_RF)), decim,
                        rng.randint(0, 16383 - count), count, rng.getrandbits(32), random_half(rng, 16000),
                        beams_data(count, lambda b: [rng.randint(-scale, scale) for _ in range(count)])))
        line.flags = [rng.getrandbits(5) for _ in range(num_beams)]

    # Accuracy against float64, a pulse at the mixing frequency, off the table's phase grid
    for decim, frequency in ((0, 0.2317), (1, 0.2), (2, 0.1309), (3, 0.0713)):
        count = 600
        increment = int(round(frequency * 2**32)) % 2**32
        line = add(Line(f"accuracy_d{1 << decim}", num_beams, FMT_IQ, decim, 100, count, increment,
                        lowpass_half(0.45 / (1 << decim) + 0.05, 2.0),
                        beams_data(count, lambda b: tone(rng, count, frequency, 12000, 60))))
        line.accuracy = True

    # Longest line at the deepest start
    count = 16383
    add(Line("longest", num_beams, FMT_IQ, 3, 1, count, 0x0555_5555, lowpass_half(0.1, 2.0),
             beams_data(count, lambda b: [rng.randint(-16000, 16000) for _ in range(count)])))
    return lines


def parse_output(path):
    outputs = []
    pulses = []
    end = None
    for text in path.read_text().splitlines():
        fields = text.split()
        if fields[0] == "o":
            values = [int(v) for v in fields[1:5]] + [int(fields[5], 16)] + \
                [int(v) for v in fields[6:15]] + [int(fields[15], 16)]
            outputs.append(values)
        elif fields[0] == "s":
            pulses.append(int(fields[1]))
        elif fields[0] == "end":
            end = int(fields[1])
        else:
            raise SystemExit(f"FAIL: unparsed output line '{text}'")
    if end is None:
        raise SystemExit("FAIL: the simulation did not reach its end")
    return outputs, pulses


def signed16(value):
    return value - 65536 if value & 0x8000 else value


class Checker:
    def __init__(self):
        self.errors = 0
        self.checked = 0
        self.worst_latency = 0

    def expect(self, condition, text):
        self.checked += 1
        if not condition:
            self.errors += 1
            if self.errors <= 30:
                print(f"  MISMATCH {text}")


def check_line(line, outputs, checker):
    """Returns the number of clipped IQ samples that were published."""
    clipped_count = 0
    for beam in range(line.beams):
        got = [o for o in outputs if o[1] == beam]
        tag_base = (line.firing, line.frame, line.index, beam, line.bank, line.profile)
        where = f"{line.name} beam {beam}"

        # Outputs at most once per frame
        for a, b in zip(got, got[1:]):
            checker.expect(b[0] - a[0] >= SLOTS, f"{where}: outputs {a[0]} and {b[0]} closer than a frame")

        if line.fmt != FMT_IQ:
            samples = len(line.input_cycles)
            expected = []
            for n in range(samples):
                last = int(n == line.count - 1)
                expected.append((line.input_cycles[n] + RF_LATENCY, int(n == 0), last,
                                 to_u16(line.data[beam][n]), line.count, line.flags[0] if last else 0))
            if line.reset_after is not None:
                checker.expect(len(got) <= len(expected), f"{where}: {len(got)} RF samples after reset")
                expected = expected[:len(got)]
            checker.expect(len(got) == len(expected), f"{where}: {len(got)} RF samples, {len(expected)} expected")
            for o, e in zip(got, expected):
                checker.expect(o[0] == e[0], f"{where}: RF sample at cycle {o[0]}, expected {e[0]}")
                checker.expect((o[2], o[3], o[4]) == (e[1], e[2], e[3]),
                               f"{where}: RF sample {o[2:5]} expected {e[1:4]}")
                checker.expect(tuple(o[5:11]) == tag_base and o[11:14] == [FMT_RF, 0, e[4]],
                               f"{where}: RF tag {o[5:14]}")
                checker.expect(o[14] == e[5], f"{where}: RF flags {o[14]:#x} expected {e[5]:#x}")
            continue

        expected = model.demodulate(line.data[beam], line.start, line.increment, line.half, line.decim)
        total = len(expected)
        if line.reset_after is not None:
            checker.expect(len(got) < total, f"{where}: {len(got)} IQ samples after reset")
            expected = expected[:len(got)]
        checker.expect(len(got) == len(expected), f"{where}: {len(got)} IQ samples, {len(expected)} expected")
        any_clip = False
        for i, (o, e) in enumerate(zip(got, expected)):
            value = (signed16(o[4] & 0xFFFF), signed16(o[4] >> 16))
            any_clip = any_clip or e[2]
            clipped_count += int(e[2])
            first = int(i == 0)
            last = int(i == total - 1)
            checker.expect(value == e[:2], f"{where}: IQ sample {i} is {value}, expected {e[:2]}")
            checker.expect((o[2], o[3]) == (first, last), f"{where}: IQ sample {i} first/last {o[2:4]}")
            checker.expect(tuple(o[5:11]) == tag_base and o[11:14] == [FMT_IQ, line.decim, total],
                           f"{where}: IQ tag {o[5:14]}")
            flags = (line.flags[0] | (any_clip << SUM_SAT_BIT)) if last else 0
            checker.expect(o[14] == flags, f"{where}: IQ sample {i} flags {o[14]:#x} expected {flags:#x}")
        if line.reset_after is None and got:
            checker.worst_latency = max(checker.worst_latency, got[-1][0] - line.last_cycle)
            checker.expect(got[-1][0] - line.last_cycle <= LATENCY_LIMIT,
                           f"{where}: last IQ sample {got[-1][0] - line.last_cycle} cycles after the last input")

        # Independent checks of the impulse response and of the NCO phase
        if line.probe and line.probe[0] == "impulse" and len(got) == total:
            taps = model.full_taps(line.half)
            position = line.probe[1][beam]
            for i, o in enumerate(got):
                j = (1 << line.decim) * i + 15 - position
                tap = taps[j] if 0 <= j < 32 else 0
                checker.expect(signed16(o[4] & 0xFFFF) == (tap * 16384 + 16384) >> 15,
                               f"{where}: impulse response sample {i}")
        if line.probe and line.probe[0] == "nco" and len(got) == total:
            amplitude = line.probe[1]
            for i, o in enumerate(got[:16]):
                depth = line.start + i + 15
                angle = 2 * math.pi * ((line.increment * depth) % 2**32) / 2**32
                want_i = amplitude * math.cos(angle) * 32767 / 32768
                want_q = -amplitude * math.sin(angle) * 32767 / 32768
                got_i = signed16(o[4] & 0xFFFF)
                got_q = signed16(o[4] >> 16)
                checker.expect(abs(got_i - want_i) <= 20 and abs(got_q - want_q) <= 20,
                               f"{where}: NCO at depth {depth} gives {got_i}, {got_q}, "
                               f"expected about {want_i:.0f}, {want_q:.0f}")
    return clipped_count


def accuracy(line, outputs):
    error = 0.0
    power = 0.0
    for beam in range(line.beams):
        got = [o for o in outputs if o[1] == beam]
        reference = model.demodulate_float(line.data[beam], line.start, line.increment, line.half,
                                           line.decim)
        values = np.array([signed16(o[4] & 0xFFFF) + 1j * signed16(o[4] >> 16) for o in got])
        if len(values) != len(reference):
            return None
        error += float(np.sum(np.abs(values - reference) ** 2))
        power += float(np.sum(np.abs(reference) ** 2))
    return 10 * math.log10(error / power)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", required=True, help="Verilator testbench binary")
    parser.add_argument("--beams", type=int, required=True, help="beams of the build")
    parser.add_argument("--work", required=True, help="folder for the stimulus and the log")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()

    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)

    print(f"iqd test: building lines for {args.beams} beams, seed {args.seed}")
    lines = build_lines(rng, args.beams)
    stimulus = Stimulus(rng)
    stimulus.reset(5)
    for line in lines:
        stimulus.play(line, args.beams)
    stimulus.write(work / "stim.txt")
    print(f"iqd test: {len(lines)} lines, {stimulus.now} cycles")

    print("iqd test: running the simulation")
    result = subprocess.run([args.binary, f"+stim={work / 'stim.txt'}", f"+out={work / 'out.txt'}",
                             "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"],
                            capture_output=True, text=True, check=False)
    (work / "sim.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stdout[-3000:] + result.stderr[-3000:])
        raise SystemExit(f"FAIL: simulation exited with {result.returncode}")
    outputs, pulses = parse_output(work / "out.txt")

    checker = Checker()
    clipped = 0
    for k, line in enumerate(lines):
        window_end = lines[k + 1].first_cycle if k + 1 < len(lines) else math.inf
        mine = [o for o in outputs if line.first_cycle <= o[0] < window_end]
        errors_before = checker.errors
        clipped += check_line(line, mine, checker)
        status = "ok" if checker.errors == errors_before else "FAIL"
        print(f"iqd test: {line.name:<18} format {line.fmt} D={1 << line.decim} count {line.count:>5} "
              f"beams {line.beams}: {len(mine)} samples {status}")
        if line.accuracy:
            figure = accuracy(line, mine)
            if figure is None:
                checker.expect(False, f"{line.name}: accuracy not measured, samples missing")
            else:
                print(f"iqd accuracy: {line.name} error {figure:.1f} dB against float64")
    outside = [o for o in outputs if o[0] < lines[0].first_cycle]
    checker.expect(not outside, f"{len(outside)} samples before the first line")

    expected_pulses = stimulus.sum_pulses + clipped
    print(f"iqd test: {len(pulses)} saturation pulses, {stimulus.sum_pulses} from the summation "
          f"and {clipped} clipped IQ samples expected")
    checker.expect(len(pulses) == expected_pulses,
                   f"saturation pulses {len(pulses)}, expected {expected_pulses}")
    checker.expect(clipped > 0, "no IQ sample was clipped")
    print(f"iqd test: last IQ sample at most {checker.worst_latency} cycles "
          f"({checker.worst_latency / SLOTS:.1f} frames) after the last RF sample, limit {LATENCY_LIMIT}")

    if checker.errors:
        print(f"iqd test: FAIL, {checker.errors} of {checker.checked} checks")
        sys.exit(1)
    print(f"iqd test: PASS, {checker.checked} checks")


if __name__ == "__main__":
    main()
