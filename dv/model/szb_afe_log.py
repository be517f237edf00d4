# AFE model log and echo generator comparison

import os
from dataclasses import dataclass, field

import numpy as np

from .szb_image import Wave
from .szb_stimulus import FOCUSED_FALLBACK

AFE_LOG = "afe.txt"
GROUP_WORDS = 8
FRAME_CYCLES = 10
# Both generators evaluate the same float64 expression, so their values differ
# by rounding error far below 1 LSB and the 14-bit samples by at most one step.
AGREEMENT_LSB = 1


class AfeLogError(Exception):
    pass


@dataclass
class AfeLog:
    base: int = None
    fires: list = field(default_factory=list)
    lanes: np.ndarray = None
    samples: np.ndarray = None
    words: np.ndarray = None
    skips: list = field(default_factory=list)
    waves: list = field(default_factory=list)
    references: list = field(default_factory=list)
    # Block state at each transmit: cycle of the first ready cycle after reset,
    # and index minus AFE sample of the latest alignment (None before one)
    fire_states: list = field(default_factory=list)
    ended: bool = False

    def origins(self, launches):
        """AFE sample indexed T_k and first owned sample of every transmit.

        T_k is the firing's start frame, the frame whose tenth part of the first
        pulse cycle, less the transmit's launch, is nearest. Block cycle 0 is the
        first cycle with tready high after reset. Before the first alignment the
        AFE sample numbers are taken as the indices.
        """
        result = []
        for (cycle, first), (ready, offset), launch in zip(self.fires, self.fire_states, launches):
            frame = (cycle - ready - launch + FRAME_CYCLES // 2) // FRAME_CYCLES
            result.append((frame - (offset or 0), first, frame))
        return result

    def fire_waves(self):
        """Wave ident of every transmit from its WAVE record, None where it has none."""
        by_cycle = dict(self.waves)
        return [by_cycle.get(cycle) for cycle, _ in self.fires]


def sample_value(word):
    """14-bit two's complement sample of a lane word."""
    word = np.asarray(word, dtype=np.int64) & 0x3FFF
    return np.where(word & 0x2000, word - 0x4000, word)


def read_afe_log(path):
    log = AfeLog()
    lanes, samples, words = [], [], []
    ready, offset = None, None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.split()
            if not fields:
                continue
            try:
                kind = fields[0]
                if kind == "G":
                    if len(fields) != 3 + GROUP_WORDS:
                        raise AfeLogError(f"line {number}: a group needs {GROUP_WORDS} words")
                    lanes.append(int(fields[1]))
                    samples.append(int(fields[2]))
                    words.append((int("".join(fields[3:7]), 16), int("".join(fields[7:11]), 16)))
                elif kind == "FIRE":
                    log.fires.append((int(fields[1]), int(fields[2])))
                    log.fire_states.append((log.base if ready is None else ready, offset))
                elif kind == "BASE":
                    log.base = int(fields[1])
                elif kind == "READY":
                    ready, offset = int(fields[1]), None
                elif kind == "INDEX":
                    offset = int(fields[1]) - int(fields[2])
                elif kind == "REF":
                    log.references.append((int(fields[1]), int(fields[2]), int(fields[3])))
                elif kind == "WAVE":
                    log.waves.append((int(fields[1]), int(fields[2])))
                elif kind == "SKIP":
                    log.skips.append((int(fields[1]), int(fields[2])))
                elif kind == "END":
                    log.ended = True
                else:
                    raise AfeLogError(f"line {number}: unknown record {kind}")
            except (ValueError, IndexError) as error:
                raise AfeLogError(f"line {number}: {error}") from error
    if log.base is None:
        raise AfeLogError("no BASE record")
    log.lanes = np.array(lanes, dtype=np.int64)
    log.samples = np.array(samples, dtype=np.int64)
    halves = np.array(words, dtype=np.uint64).reshape(-1, 2)
    shifts = np.array([48, 32, 16, 0], dtype=np.uint64)
    log.words = ((halves[:, :, None] >> shifts) & np.uint64(0xFFFF)).reshape(-1, GROUP_WORDS).astype(np.int64)
    return log


def sent_samples(log, channels):
    """Samples as sent, shape (length, channels), zero where no group was sent."""
    length = int(log.samples.max()) + 1 if len(log.samples) else 0
    result = np.zeros((length, channels), dtype=np.int64)
    values = sample_value(log.words)
    for word in range(GROUP_WORDS):
        channel = log.lanes * GROUP_WORDS + word
        inside = channel < channels
        result[log.samples[inside], channel[inside]] = values[inside, word]
    return result


def compare(stimulus, log, channels):
    """Largest difference of the sent samples from the Python generator, and the count above the bound."""
    worst, above, compared = 0, 0, 0
    worst_at = None
    values = sample_value(log.words)
    for lane in np.unique(log.lanes):
        rows = log.lanes == lane
        samples = log.samples[rows]
        for word in range(GROUP_WORDS):
            channel = int(lane) * GROUP_WORDS + word
            if channel >= channels:
                continue
            expected = stimulus.quantized(channel, samples)
            difference = np.abs(values[rows, word] - expected)
            compared += len(difference)
            above += int(np.count_nonzero(difference > AGREEMENT_LSB))
            if len(difference) and difference.max() > worst:
                index = int(difference.argmax())
                worst = int(difference[index])
                worst_at = (channel, int(samples[index]), int(values[rows, word][index]),
                            int(expected[index]))
    return worst, above, compared, worst_at


def check_references(log, origins, fail):
    """Compare the start frame and its AFE sample of every transmit with the testbench's REF records."""
    unaligned = sum(1 for _, offset in log.fire_states if offset is None)
    if unaligned:
        print(f"check_lines: {AFE_LOG}: {unaligned} transmits before the first alignment, "
              f"timed with AFE sample numbers as indices")
    seen = {cycle: (frame, reference) for cycle, frame, reference in log.references}
    wrong = [(cycle, seen.get(cycle), (frame, reference))
             for (cycle, _), (reference, _, frame) in zip(log.fires, origins)
             if seen.get(cycle) != (frame, reference)]
    if wrong:
        cycle, have, want = wrong[0]
        fail(f"{AFE_LOG}: {len(wrong)} transmits timed differently from the Python generator, first at "
             f"cycle {cycle}: REF {have}, Python (frame, AFE sample) {want}")
    elif origins:
        cycle, _ = log.fires[0]
        reference, _, frame = origins[0]
        print(f"check_lines: {AFE_LOG}: echo timing of {len(origins)} transmits agrees with the "
              f"testbench, first at cycle {cycle}: start frame {frame} at AFE sample {reference}")


def afe_samples(case, run_dir, fail):
    """Samples that the AFE model sent, with the stimulus set to the run's transmits."""
    path = os.path.join(run_dir, AFE_LOG)
    if not os.path.exists(path):
        print(f"check_lines: no {AFE_LOG} in the run folder, samples taken from the stimulus alone")
        return case.stimulus.samples()
    try:
        log = read_afe_log(path)
    except (OSError, AfeLogError) as error:
        fail(f"{AFE_LOG}: {error}")
        return case.stimulus.samples()
    if not log.ended:
        fail(f"{AFE_LOG} has no END record")
    channels = case.build.channels
    stimulus = case.stimulus
    stimulus.fire_waves = None
    launches = [stimulus.launch] * len(log.fires)
    if stimulus.waves:
        # Every transmit of a case with a wave table must have been identified
        idents = log.fire_waves()
        known = {entry.ident for entry in stimulus.waves}
        missing = [cycle for (cycle, _), ident in zip(log.fires, idents) if ident is None]
        unmatched = [cycle for (cycle, _), ident in zip(log.fires, idents) if ident is not None
                     and ident not in known]
        if missing:
            fail(f"{AFE_LOG}: {len(missing)} transmits without a WAVE record, first at cycle {missing[0]}")
        # A table of focused profiles only gives their launches, and a transmit
        # that matches none of them keeps the stimulus launch
        if unmatched and any(entry.wave != Wave() for entry in stimulus.waves):
            fail(f"{AFE_LOG}: {len(unmatched)} transmits match no transmit profile, first at cycle "
                 f"{unmatched[0]}")
        elif unmatched:
            print(f"check_lines: {AFE_LOG}: {len(unmatched)} transmits match no focused profile, first at "
                  f"cycle {unmatched[0]}, timed with the launch of the stimulus image")
        stimulus.fire_waves = [FOCUSED_FALLBACK if ident is None else ident for ident in idents]
        by_ident = {entry.ident: entry.launch for entry in stimulus.waves}
        launches = [by_ident.get(ident, stimulus.launch) for ident in stimulus.fire_waves]
        counts = {}
        for ident in stimulus.fire_waves:
            counts[ident] = counts.get(ident, 0) + 1
        print(f"check_lines: {AFE_LOG}: transmits per wave (image * 256 + transmit profile): "
              + ", ".join(f"{ident}: {count}" for ident, count in sorted(counts.items())))
    origins = log.origins(launches)
    stimulus.origins = [(reference, first) for reference, first, _ in origins]
    check_references(log, origins, fail)
    samples = sent_samples(log, channels)
    stimulus.length = samples.shape[0]
    print(f"check_lines: {AFE_LOG}: {len(log.samples)} groups sent, {len(log.skips)} skipped, "
          f"{len(log.fires)} transmits, {samples.shape[0]} samples")
    worst, above, compared, worst_at = compare(stimulus, log, channels)
    where = ""
    if worst_at is not None:
        where = (f", channel {worst_at[0]} sample {worst_at[1]}: sent {worst_at[2]}, "
                 f"Python {worst_at[3]}")
    print(f"check_lines: echo generators: largest difference {worst} LSB over {compared} samples "
          f"(bound {AGREEMENT_LSB}){where}")
    if above:
        fail(f"echo generators differ by more than {AGREEMENT_LSB} LSB in {above} samples{where}")
    return samples
