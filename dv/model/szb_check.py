# Top-level line checker

import dataclasses
import math
import os
from dataclasses import dataclass, field

import numpy as np

from . import szb_geometry as geometry
from .build_case import load_case
from .szb_afe_log import afe_samples
from .szb_cmp_model import FLAG_CMP_SAT, compound_samples
from .szb_dgen_model import DelayGenerator
from .szb_image import FIRST, FOCUSED, LAST, MIDDLE, SINGLE, read_image_hex
from .szb_iqd_model import FORMAT_IQ, FORMAT_RF, demodulate_float, is_iq, output_count
from .szb_rx_model import (FLAG_DELAY_RANGE, FLAG_RX_ERROR, FLAG_SUM_SAT, Firing, ReceiveInput,
                           bad_active_taps, falling_entries, gain_at, interpolator_bias,
                           load_coefficients, receive_line, window_before)
from .szb_stimulus import read_stim_hex

DONE_BIT = 1 << 31
FLAG_NAMES = {0: "RX_ERROR", 1: "DELAY_RANGE", 2: "SUM_SAT", 3: "TX_FAULT", 4: "TX_ABORTED", 5: "CMP_SAT",
              6: "CASCADE_ERROR", 7: "CASCADED"}
PREDICTED_FLAGS = FLAG_RX_ERROR | FLAG_DELAY_RANGE | FLAG_SUM_SAT | FLAG_CMP_SAT
STICKY_DELAY_RANGE = 1
MAX_REPORTED = 8
POSITION_NAMES = ("single", "first", "middle", "last")
# Taps held by the delay generator cache, about 33 bytes each
CACHED_TAPS = 1 << 24


def compound_position(entry):
    return entry.position & 3


def compound_shift(profile):
    return profile.shift



class RunFormatError(Exception):
    pass


@dataclass
class Line:
    descriptor: int
    words: list
    data: list = None

    @property
    def bytes_written(self):
        return self.words[2]

    @property
    def firing(self):
        return self.words[4]

    @property
    def start_frame(self):
        return self.words[5]

    @property
    def line_index(self):
        return self.words[6] & 0xFFFF

    @property
    def beam(self):
        return (self.words[6] >> 16) & 3

    @property
    def bank(self):
        return (self.words[6] >> 18) & 1

    @property
    def rx_profile(self):
        return (self.words[6] >> 20) & 0xFF

    @property
    def fmt(self):
        return (self.words[6] >> 28) & 3

    @property
    def decimation(self):
        return (self.words[6] >> 30) & 3

    @property
    def count(self):
        return self.words[7] & 0xFFFF

    @property
    def flags(self):
        return (self.words[7] >> 16) & 0xFF

    @property
    def group_size(self):
        return self.words[3] & 0x1F

    def samples(self):
        values = []
        for word in self.data:
            for half in (word & 0xFFFF, word >> 16):
                values.append(half - 0x10000 if half & 0x8000 else half)
        return np.array(values, dtype=np.int64)


@dataclass
class Session:
    lock_index: int = None
    lock_afe: int = None
    commits: list = field(default_factory=list)
    lines: list = field(default_factory=list)
    drops: list = field(default_factory=list)
    handbacks: list = field(default_factory=list)
    descriptors: list = field(default_factory=list)


@dataclass
class Run:
    sessions: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    ended: bool = False


def parse_run(path):
    """Records of lines.txt, split into sessions at each LOCK record (one per reset)."""
    run = Run()
    session = None
    pending = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.split()
            if not fields:
                continue
            kind = fields[0]
            try:
                if pending is not None and kind != "DATA":
                    raise RunFormatError(f"line {number}: LINE without DATA")
                if kind != "LOCK" and kind in ("COMMIT", "LINE", "HANDBACK", "DROPS") and session is None:
                    raise RunFormatError(f"line {number}: {kind} before the first LOCK")
                if kind == "LOCK":
                    session = Session(int(fields[1]), int(fields[2]))
                    run.sessions.append(session)
                elif kind == "COMMIT":
                    session.commits.append(tuple(int(value) for value in fields[1:4]))
                elif kind == "LINE":
                    if len(fields) != 10:
                        raise RunFormatError(f"line {number}: LINE needs 9 fields")
                    pending = Line(int(fields[1]), [int(value, 16) for value in fields[2:10]])
                elif kind == "DATA":
                    if pending is None:
                        raise RunFormatError(f"line {number}: DATA without LINE")
                    pending.data = [int(value, 16) for value in fields[1:]]
                    session.lines.append(pending)
                    session.descriptors.append(pending)
                    pending = None
                elif kind == "HANDBACK":
                    if len(fields) != 10:
                        raise RunFormatError(f"line {number}: HANDBACK needs 9 fields")
                    handback = Line(int(fields[1]), [int(value, 16) for value in fields[2:10]])
                    session.handbacks.append(handback)
                    session.descriptors.append(handback)
                elif kind == "DROPS":
                    session.drops.append(tuple(int(value) for value in fields[1:4]))
                elif kind == "COUNTERS":
                    for item in fields[1:]:
                        key, value = item.split("=")
                        run.counters[key] = int(value)
                elif kind == "END":
                    run.ended = True
                else:
                    raise RunFormatError(f"line {number}: unknown record {kind}")
            except (ValueError, IndexError) as error:
                raise RunFormatError(f"line {number}: {error}") from error
    if pending is not None:
        raise RunFormatError("last LINE has no DATA")
    return run


# A target counts as on a beam axis within this distance
AXIS_TOLERANCE_UM = 50.0
# Half width in samples of the window in which a target's peak is sought
PEAK_WINDOW = 24


def envelope(line):
    """Magnitude of the analytic signal of a real line."""
    count = len(line)
    spectrum = np.fft.fft(np.asarray(line, dtype=np.float64))
    weights = np.zeros(count)
    weights[0] = 1.0
    weights[1:(count + 1) // 2] = 2.0
    if count % 2 == 0:
        weights[count // 2] = 1.0
    return np.abs(np.fft.ifft(spectrum * weights))


def axis_peaks(line, depth, profile, settings, targets):
    """Depth of the envelope peak of every target on the beam axis, less its round trip 2 k R.

    The peak is the largest envelope sample within PEAK_WINDOW of 2 k R, refined by
    a parabola through it and its neighbours.
    """
    k = geometry.scale(profile)
    origin, sin_theta, cos_theta = geometry.beam_vectors(settings)
    values = envelope(line)
    result = []
    for target in targets:
        point = np.array(target[:2], dtype=np.float64) * 1e-6 - origin
        along = point[0] * sin_theta + point[1] * cos_theta
        across = abs(point[0] * cos_theta - point[1] * sin_theta)
        if along <= 0 or across * 1e6 > AXIS_TOLERANCE_UM:
            continue
        round_trip = 2.0 * k * math.hypot(*point)
        window = np.nonzero(np.abs(depth - round_trip) <= PEAK_WINDOW)[0]
        if len(window) < 3 or window[0] == 0 or window[-1] == len(depth) - 1:
            continue
        index = int(window[np.argmax(values[window])])
        left, middle, right = values[index - 1], values[index], values[index + 1]
        bend = left - 2.0 * middle + right
        shift = 0.5 * (left - right) / bend if bend < 0 else 0.0
        result.append(float(depth[index] + shift - round_trip))
    return result


def rounding_floor(samples):
    """Energy of the output rounding over a number of samples (variance 1/12 each).

    A line or profile whose float64 energy is not above it holds no measurable echo.
    """
    return samples / 12.0


class Checker:
    # Flags that the model gives; the others come from the transmit path
    predicted_flags = PREDICTED_FLAGS

    def __init__(self, case_path, run_dir, repo_root):
        self.case = load_case(case_path)
        self.run_dir = run_dir
        self.coefficients = load_coefficients(repo_root)
        self.errors = []
        self.misses = []
        self.required = set(self.case.model.get("required", []))
        self.targets = self.case.model.get("targets", {})
        self.generators = {}
        self.iq_stats = {}

    def fail(self, message):
        self.errors.append(message)
        print(f"check_lines: ERROR {message}")

    # Inputs of the run
    def compare_inputs(self):
        for index, words in enumerate(self.case.words):
            path = os.path.join(self.run_dir, f"image{index}.hex")
            if os.path.exists(path):
                seen = read_image_hex(path)
                if len(seen) != len(words) or (seen != words).any():
                    self.fail(f"{path} differs from the image built from the case")
        path = os.path.join(self.run_dir, "stim.hex")
        if os.path.exists(path):
            seen = read_stim_hex(path)
            if seen.shape != self.samples.shape or (seen != self.samples).any():
                self.fail(f"{path} differs from the stimulus built from the case")

    def banks(self, session):
        """Bank and image of every passed commit in commit order, from the COMMIT records."""
        bank_image = []
        images = list(range(len(self.case.images)))
        if not session.commits:
            self.fail("no COMMIT record in the session")
            return bank_image
        used = set()
        for tag, code, bank_after in session.commits:
            matches = [i for i in images if self.case.tags[i] == tag and i not in used]
            if not matches:
                self.fail(f"COMMIT tag {tag} is not a tag of the case")
                continue
            index = matches[0]
            used.add(index)
            expected = self.case.expect_codes[index]
            print(f"check_lines: commit tag {tag} (image {index}) code {code}, "
                  f"expected {expected}, active bank {bank_after}")
            if code != expected:
                self.fail(f"commit tag {tag}: code {code}, expected {expected}")
            if code == 0:
                # Reset leaves bank 0 active, so passes fill bank 1, then 0, and so on
                due = 1 - bank_image[-1][0] if bank_image else 1
                if bank_after != due:
                    self.fail(f"commit tag {tag}: active bank {bank_after} after the swap, expected {due}")
                bank_image.append((bank_after, index))
        return bank_image

    def generator(self, image_index, profile_index, beams, transmit=None):
        key = (image_index, profile_index, beams, transmit)
        if key not in self.generators:
            image = self.case.images[image_index]
            profile = image.rx_profiles[profile_index]
            wave = image.tx_profiles[transmit].wave if transmit is not None else None
            generator = DelayGenerator(image, profile, beams, self.case.build.channels,
                                       slots=self.case.build.beams, wave=wave)
            taps = generator.taps()

            # Drop the oldest entries once the cache is full, because a long
            # group of distinct waves would otherwise hold gigabytes
            held = taps[0].size
            for old_key in list(self.generators):
                if held + sum(entry[1][0].size for entry in self.generators.values()) <= CACHED_TAPS:
                    break
                del self.generators[old_key]
            self.generators[key] = (generator, taps)
        return self.generators[key]

    @staticmethod
    def transmit_of(record):
        return record["entry"].tx

    def exact_delay(self, record, profile, settings, depth, echoes=False):
        """Float64 delay of every element, with the transmit wave of the firing's profile.

        The delay targets take the positions that the image programs. With echoes set,
        the delay takes the positions that the echoes come from, as the float64
        delay-and-sum does.
        """
        image = self.case.images[record["image"]]
        positions = self.case.positions_um if echoes and self.case.positions_um else image.positions_um
        return geometry.delay(profile, positions, settings, depth, self.case.build.channels,
                              wave=image.tx_profiles[record["entry"].tx].wave)

    # Firing reconstruction
    def firings(self, session, bank_image):
        # A buffer handed back names its dropped line, which places the firing as a line does
        by_number = {}
        for line in session.lines:
            by_number.setdefault(line.firing, []).append(line)
        for line in session.handbacks:
            by_number.setdefault(line.firing, [])
        if not by_number:
            return {}
        handbacks = {}
        for line in session.handbacks:
            handbacks.setdefault(line.firing, []).append(line)
        records = {}
        for number, lines in sorted(by_number.items()):
            named = lines + handbacks.get(number, [])
            first = named[0]
            for line in named[1:]:
                if (line.start_frame, line.bank, line.line_index, line.rx_profile) != \
                        (first.start_frame, first.bank, first.line_index, first.rx_profile):
                    self.fail(f"firing {number}: lines disagree on frame, bank, line or profile")
            records[number] = {"start": first.start_frame, "bank": first.bank, "lines": lines,
                               "handbacks": handbacks.get(number, [])}

        # Walk the list from the first firing
        numbers = sorted(records)
        first_number = numbers[0]
        record = records[first_number]
        swap = self.next_swap(bank_image, 0, record["bank"])
        if swap is None:
            self.fail(f"firing {first_number}: bank {record['bank']} holds no committed image")
            return records
        entries = self.case.images[bank_image[swap][1]].entries
        position = 0
        if first_number != 1:
            candidates = [i for i, entry in enumerate(entries)
                          if entry.line == record["lines"][0].line_index
                          and entry.rx == record["lines"][0].rx_profile]
            # Firing 1 plays entry 0, so prefer the entry that the list reaches
            reached = (first_number - 1) % len(entries)
            position = reached if reached in candidates else (candidates[0] if candidates else 0)
            print(f"check_lines: first firing seen is {first_number}, taken as entry {position}")
            if position == reached and first_number <= len(entries):
                frame = record["start"]
                for step in range(first_number - 1, 0, -1):
                    frame = (frame - entries[step - 1].pri) & 0xFFFFFFFF
                    records[step] = {"start": frame, "bank": record["bank"], "lines": [], "inferred": True}
                    self.place(records, step, bank_image[swap][1], step - 1, frame, record["bank"])
        self.place(records, first_number, bank_image[swap][1], position, record["start"], record["bank"])

        for previous_number, number in zip(numbers, numbers[1:]):
            previous = records[previous_number]
            record = records[number]
            old_image, old_position = previous["image"], previous["position"]
            old_entries = self.case.images[old_image].entries
            if record["bank"] == previous["bank"]:
                options = [(None, swap)]
            else:
                next_swap = self.next_swap(bank_image, swap + 1, record["bank"])
                if next_swap is None:
                    self.fail(f"firing {number}: bank {record['bank']} holds no committed image")
                    return records
                options = [(at, next_swap) for at in range(previous_number + 1, number + 1)]

            # Take the first swap point that explains the start frame and the entry
            chosen = None
            for at, option_swap in options:
                plan = self.walk(previous_number, number, previous, at,
                                 bank_image[option_swap][1] if at is not None else None, record["bank"])
                if chosen is None:
                    chosen = (plan, option_swap, None)
                if plan[-1][3] == record["start"] and self.entry_explains(plan[-1], record):
                    chosen = (plan, option_swap, None)
                    break
            else:
                restarted = self.restart_plan(previous_number, number, previous, record, bank_image, swap)
                if restarted is not None:
                    chosen = restarted
            plan, swap, restart = chosen
            for step, image_index, position, frame, bank in plan[:-1]:
                records[step] = {"start": frame, "bank": bank, "lines": [], "inferred": True}
                self.place(records, step, image_index, position, frame, bank)
            _, image_index, position, frame, _ = plan[-1]
            if restart is not None:
                # A RUN after a stop plays the active list from entry 0
                print(f"check_lines: firing {restart} taken as the first firing after a stop and RUN, "
                      f"at entry 0, firing {number} at entry {position}")
                records[restart]["restart"] = True
            elif record["start"] != frame:
                self.fail(f"firing {number}: start frame {record['start']}, expected {frame} "
                          f"from the list's PRIs")
            self.place(records, number, image_index, position, record["start"], record["bank"])
        return records

    def walk(self, previous_number, number, previous, at, new_image, new_bank):
        """Firings after a known one along the list, with a swap to a new image at firing at."""
        plan = []
        frame = previous["start"]
        image_index, position, bank = previous["image"], previous["position"], previous["bank"]
        for step in range(previous_number + 1, number + 1):
            frame = (frame + self.case.images[image_index].entries[position].pri) & 0xFFFFFFFF
            if at is not None and step == at:
                image_index, position, bank = new_image, 0, new_bank
            else:
                position = (position + 1) % len(self.case.images[image_index].entries)
            plan.append((step, image_index, position, frame, bank))
        return plan

    def entry_explains(self, step, record):
        entry = self.case.images[step[1]].entries[step[2]]
        named = record["lines"] + record.get("handbacks", [])
        if named and compound_position(entry) in (FIRST, MIDDLE):
            return False
        return all(line.line_index == entry.line and line.rx_profile == entry.rx for line in named)

    def restart_plan(self, previous_number, number, previous, record, bank_image, swap):
        """Latest firing after which a stop and RUN explain a firing's start frame and entry.

        The firings from the RUN on are timed back from the published one, and
        a swap while stopped takes effect at the RUN.
        """
        if not self.stops_allowed():
            return None
        new_image = previous["image"]
        new_swap = swap
        if record["bank"] != previous["bank"]:
            new_swap = self.next_swap(bank_image, swap + 1, record["bank"])
            if new_swap is None:
                return None
            new_image = bank_image[new_swap][1]
        entries = self.case.images[new_image].entries
        old = self.walk(previous_number, number, previous, None, None, None)
        for restart in range(number, previous_number, -1):
            position = (number - restart) % len(entries)
            if (number - restart) >= len(entries) or not self.entry_explains((number, new_image, position), record):
                continue
            frames = [record["start"]]
            for back in range(position - 1, -1, -1):
                frames.insert(0, (frames[0] - entries[back].pri) & 0xFFFFFFFF)
            before = old[restart - previous_number - 2] if restart - 1 > previous_number else \
                (previous_number, previous["image"], previous["position"], previous["start"], previous["bank"])
            listed = (before[3] + self.case.images[before[1]].entries[before[2]].pri) & 0xFFFFFFFF
            if (frames[0] - before[3]) & 0xFFFFFFFF <= (listed - before[3]) & 0xFFFFFFFF:
                continue
            plan = old[:restart - previous_number - 1]
            plan += [(restart + i, new_image, i, frames[i], record["bank"]) for i in range(position + 1)]
            return plan, new_swap, restart
        return None

    def stops_allowed(self):
        """Whether the case stops the sequencer and runs it again."""
        tb = self.case.tb
        return "stop_after_lines" in tb or "resume_image" in tb

    def next_swap(self, bank_image, first, bank):
        for index in range(first, len(bank_image)):
            if bank_image[index][0] == bank:
                return index
        return None

    def place(self, records, number, image_index, position, start, bank):
        record = records[number]
        entry = self.case.images[image_index].entries[position]
        record.update(image=image_index, entry=entry, position=position, start=start, bank=bank)
        for line in record["lines"] + record.get("handbacks", []):
            if line.line_index != entry.line or line.rx_profile != entry.rx:
                self.fail(f"firing {number}: line {line.line_index} profile {line.rx_profile}, "
                          f"expected entry {position} with line {entry.line} profile {entry.rx}")
            if line.beam >= entry.beams:
                self.fail(f"firing {number}: beam {line.beam} at or above beam count {entry.beams}")

    def restarts_allowed(self):
        return any(key in self.case.tb for key in ("error_descriptor", "error_high", "halt_recover", "hold_restart"))

    def lane_faults(self):
        """AFE sample ranges that a lane fault zeroes, per lane."""
        zeroed = []
        for fault in self.case.model.get("lane_faults", []):
            if fault["kind"] != "drop" or fault["sample"] % 64 == 0:
                raise ValueError(f"lane fault {fault} is not modelled")

            # The lane queues a filler group in place of the lost one
            zeroed.append((fault["lane"], fault["sample"], fault["sample"]))
        return zeroed

    def rx_control(self):
        """DC tracking mode and shift, from the model section or the testbench's RX_CTRL value."""
        control = self.case.model.get("rx")
        if control is not None:
            return bool(control.get("track", False)), int(control.get("shift", 0))
        value = int(str(self.case.tb.get("rx_ctrl", "0")), 16)
        return bool(value & 1), (value >> 4) & 15

    def profile_of(self, record):
        return self.case.images[record["image"]].rx_profiles[record["entry"].rx]

    # Expected lines of one firing
    def expected(self, receive, record):
        image = self.case.images[record["image"]]
        entry = record["entry"]
        profile = image.rx_profiles[entry.rx]
        _, (delay, phase, weight, _, _) = self.generator(record["image"], entry.rx, entry.beams,
                                                         self.transmit_of(record))
        return receive_line(receive, image, profile, record["start"], (delay, phase, weight),
                            self.coefficients, min(entry.beams, self.case.build.beams))

    def check_line(self, line, record, result, group_size=1):
        image = self.case.images[record["image"]]
        profile = image.rx_profiles[record["entry"].rx]
        label = f"descriptor {line.descriptor} (firing {line.firing}, beam {line.beam})"
        count = output_count(profile)
        iq = is_iq(profile)
        expected_bytes = -(-count * (4 if iq else 2) // 16) * 16
        expected_format = FORMAT_IQ if iq else FORMAT_RF
        header_ok = True
        checks = [
            (line.words[3] == group_size, f"word 3 is {line.words[3]:#x}, expected group size {group_size}"),
            (line.words[7] & DONE_BIT, "DONE is clear"),
            (line.count == count, f"count {line.count}, expected {count}"),
            (line.bytes_written == expected_bytes, f"bytes {line.bytes_written}, expected {expected_bytes}"),
            (line.fmt == expected_format, f"format {line.fmt}, expected {expected_format}"),
            (line.decimation == profile.decimation, f"decimation {line.decimation}"),
            ((line.words[7] >> 24) & 0x7F == 0, "reserved bits 30:24 of word 7 set"),
            (len(line.data) == line.bytes_written // 4, f"{len(line.data)} DATA words"),
        ]
        for passed, message in checks:
            if not passed:
                self.fail(f"{label}: {message}")
                header_ok = False
        if not header_ok:
            return False

        # Data, bit-exact
        seen = line.samples()
        expected = result.data
        data_ok = True
        mismatch = np.nonzero(seen[:len(expected)] != expected)[0]
        if len(mismatch):
            data_ok = False
            if iq:
                shown = ", ".join(f"sample {i // 2} {'IQ'[i % 2]}: expected {expected[i]} seen {seen[i]}"
                                  for i in mismatch[:MAX_REPORTED])
            else:
                shown = ", ".join(f"depth {profile.start + i}: expected {expected[i]} seen {seen[i]}"
                                  for i in mismatch[:MAX_REPORTED])
            self.fail(f"{label}: {len(mismatch)} of {len(expected)} values differ ({shown})")
        if iq:
            self.iq_accuracy(record, seen[:len(expected)], result, profile)
        if (seen[len(expected):] != 0).any():
            self.fail(f"{label}: padding is not zero")
            data_ok = False

        # Flags
        seen_flags = line.flags
        expected_flags = result.flags
        if seen_flags & self.predicted_flags != expected_flags:
            self.fail(f"{label}: flags {self.flag_text(seen_flags)}, expected "
                      f"{self.flag_text(expected_flags)}")
            data_ok = False
        forbidden = [name for bit, name in FLAG_NAMES.items()
                     if name in self.case.model.get("forbid_flags", []) and seen_flags >> bit & 1]
        if forbidden:
            self.fail(f"{label}: flags {'+'.join(forbidden)}, which the case forbids")
            data_ok = False
        if seen_flags & ~self.predicted_flags and not self.case.model.get("transmit_flags", False):
            self.fail(f"{label}: unexpected flags {self.flag_text(seen_flags & ~self.predicted_flags)}")
            data_ok = False
        return data_ok

    def check_handbacks(self, session, records, results, receive):
        """Descriptors of buffers handed back, against the model's dropped lines."""
        if not session.handbacks:
            return
        matched = 0
        for line in session.handbacks:
            record = records.get(line.firing)
            label = f"hand-back {line.descriptor} (firing {line.firing}, beam {line.beam})"
            if record is None or not record.get("known"):
                self.fail(f"{label}: firing not placed on the list")
                continue
            if any(other.beam == line.beam for other in record["lines"]):
                self.fail(f"{label}: the same line was also published")
            if sum(other.beam == line.beam for other in record["handbacks"]) > 1:
                self.fail(f"{label}: the line was handed back twice")
            if line.firing not in results:
                results[line.firing] = self.expected(receive, record)
            profile = self.profile_of(record)
            count = output_count(profile)
            expected_format = FORMAT_IQ if is_iq(profile) else FORMAT_RF
            checks = [
                (line.words[0] & 0xF == 0, f"buffer address bits 3:0 are {line.words[0] & 0xF:#x}"),
                (line.words[2] == 0, f"bytes written {line.words[2]}"),
                (line.words[3] == 0, f"word 3 is {line.words[3]:#x}, expected 0"),
                (line.words[7] & DONE_BIT, "DONE is clear"),
                (line.count == count, f"count {line.count}, expected {count}"),
                (line.fmt == expected_format, f"format {line.fmt}, expected {expected_format}"),
                (line.decimation == profile.decimation, f"decimation {line.decimation}"),
                ((line.words[6] >> 19) & 1 == 0, "reserved bit 19 of word 6 set"),
                ((line.words[7] >> 24) & 0x7F == 0, "reserved bits 30:24 of word 7 set"),
            ]
            failed = [message for passed, message in checks if not passed]
            for message in failed:
                self.fail(f"{label}: {message}")

            # The flags of a line dropped at its start can only be those known by then
            expected_flags = results[line.firing][line.beam].flags if line.beam < len(results[line.firing]) else 0
            seen_flags = line.flags & self.predicted_flags
            if seen_flags & ~expected_flags:
                self.fail(f"{label}: flags {self.flag_text(seen_flags)}, the model's line has "
                          f"{self.flag_text(expected_flags)}")
                failed.append("flags")
            elif seen_flags != expected_flags:
                print(f"check_lines: note: {label} carries {self.flag_text(seen_flags)}, the whole line "
                      f"would carry {self.flag_text(expected_flags)}")
            if line.flags & ~self.predicted_flags and not self.case.model.get("transmit_flags", False):
                self.fail(f"{label}: unexpected flags {self.flag_text(line.flags & ~self.predicted_flags)}")
                failed.append("flags")
            matched += not failed
        print(f"check_lines: {matched} of {len(session.handbacks)} hand-backs match the model's dropped lines")

    def iq_accuracy(self, record, seen, result, profile):
        """Error of the published IQ samples against the float64 demodulation of the model's RF."""
        reference = demodulate_float(result.rf, profile)
        published = seen[0::2] + 1j * seen[1::2]
        key = (record["image"], record["entry"].rx)
        stats = self.iq_stats.setdefault(key, [0.0, 0.0, 0])
        stats[0] += float(np.sum(np.abs(reference) ** 2))
        stats[1] += float(np.sum(np.abs(published - reference) ** 2))
        stats[2] += 1

    @staticmethod
    def flag_text(flags):
        names = [name for bit, name in FLAG_NAMES.items() if flags >> bit & 1]
        return "+".join(names) if names else "none"

    # Compounding
    def extend_to(self, records, last):
        """Infer the firings after the last published line up to FIRING_COUNT along the list."""
        if not records:
            return
        number = max(records)
        record = records[number]
        if "image" not in record or last <= number or last - number > 4096:
            return
        entries = self.case.images[record["image"]].entries
        position, frame = record["position"], record["start"]
        for step in range(number + 1, last + 1):
            frame = (frame + entries[position].pri) & 0xFFFFFFFF
            position = (position + 1) % len(entries)
            records[step] = {"start": frame, "bank": record["bank"], "lines": [], "inferred": True,
                             "known": True}
            self.place(records, step, record["image"], position, frame, record["bank"])
        print(f"check_lines: firings {number + 1} to {last} published no line, inferred from the list "
              f"up to FIRING_COUNT")

    def compound_walk(self, records, stopped):
        """Whole groups by their last firing, and the cuts and discards that DROP_COMPOUND counts.

        A group is cut at the boundary of the firing that does not continue it: a
        single or first entry, a swap, a gap in the firings or a RUN after a stop.
        The case ends with STOP, which cuts a group still open.
        """
        groups, cuts, discards = {}, [], []
        open_group = None
        previous = None
        for number in sorted(records):
            record = records[number]
            if "entry" not in record:
                previous = None
                continue
            entry = record["entry"]
            position = compound_position(entry)
            broken = previous is None or previous != number - 1 or record.get("restart") \
                or records[previous]["bank"] != record["bank"] \
                or records[previous].get("image") != record.get("image")
            if open_group is not None and (broken or position in (SINGLE, FIRST)):
                cuts.append((number, open_group["beams"], "cut"))
                open_group = None
            if position == FIRST:
                open_group = {"firings": [number], "beams": entry.beams}
            elif position in (MIDDLE, LAST):
                if open_group is None:
                    discards.append((number, entry.beams, "discard"))
                else:
                    open_group["firings"].append(number)
                    if position == LAST:
                        groups[number] = open_group["firings"]
                        open_group = None
            previous = number
        if open_group is not None and stopped and records:
            cuts.append((max(records) + 1, open_group["beams"], "stop"))
        for number, beams, reason in cuts:
            print(f"check_lines: compound group cut at the boundary of firing {number} ({reason}), "
                  f"{beams} counted")
        return {"groups": groups, "cuts": cuts, "discards": discards}

    @staticmethod
    def publishes(record, number, walk):
        position = compound_position(record["entry"])
        return position == SINGLE or (position == LAST and number in walk["groups"])

    def compound(self, records, group, results):
        """Expected compound lines of a group, one per beam, on the last firing's result."""
        last = records[group[-1]]
        profile = self.case.images[last["image"]].rx_profiles[last["entry"].rx]
        shift = compound_shift(profile)
        lines = []
        for beam, result in enumerate(results[group[-1]]):
            data, clipped = compound_samples([results[member][beam].data for member in group], shift,
                                             is_iq(profile))
            flags = 0
            for member in group:
                flags |= results[member][beam].flags
            if clipped.any():
                flags |= FLAG_CMP_SAT
            if is_iq(profile):
                rf = sum(results[member][beam].rf.astype(np.float64) for member in group) / 2.0 ** shift
            else:
                rf = data
            lines.append(dataclasses.replace(result, data=data, flags=flags, rf=rf))
            lines[-1].cmp_saturations = int(clipped.sum())
        return lines

    def check_compound_counts(self, session, records, walk, results, counters, receive):
        """DROP_COMPOUND and CMP_SAT_COUNT at the end, and DROP_COMPOUND after each line."""
        events = walk["cuts"] + walk["discards"]
        if not events and not walk["groups"] and not session.drops:
            return
        expected_drops = sum(beams for _, beams, _ in events)
        print(f"check_lines: {len(walk['groups'])} whole compound groups, {len(walk['cuts'])} cut and "
              f"{len(walk['discards'])} lines discarded, DROP_COMPOUND due {expected_drops}")

        # Compound drops as the host read them after each line
        by_descriptor = {line.descriptor: line for line in session.lines}
        for descriptor, value, cycle in session.drops:
            line = by_descriptor.get(descriptor)
            if line is None:
                self.fail(f"DROPS record of descriptor {descriptor} with no line")
                continue
            due = sum(beams for number, beams, _ in events if number <= line.firing)
            if value < due:
                self.fail(f"DROP_COMPOUND read {value} after descriptor {descriptor} (firing {line.firing}, "
                          f"cycle {cycle}), the cuts up to that firing give {due}")
            if value > expected_drops:
                self.fail(f"DROP_COMPOUND read {value} after descriptor {descriptor}, above the "
                          f"{expected_drops} of the whole session")
        if session.drops:
            print(f"check_lines: DROP_COMPOUND checked after {len(session.drops)} lines")

        # A case that is meant to cut a group in its run, or to cut none, must do so
        wanted = self.case.model.get("compound", {}).get("cuts")
        running_cuts = [cut for cut in walk["cuts"] if cut[2] != "stop"]
        if wanted == "required" and not running_cuts:
            self.fail("the case needs a group cut while running, the firings show none")
        if wanted == "none" and running_cuts:
            self.fail(f"the case expects no group cut while running, the firings show {len(running_cuts)}")
        if counters is None:
            return
        if "compound" not in counters or "cmp_sat" not in counters:
            self.fail("COUNTERS record lacks compound or cmp_sat")
            return
        if counters["compound"] != expected_drops:
            self.fail(f"DROP_COMPOUND {counters['compound']} at the end, the model gives {expected_drops}")

        # Saturated compound samples of every whole group, published or dropped
        saturated = 0
        for number, group in walk["groups"].items():
            if all(records[member].get("known") for member in group):
                for member in group:
                    if member not in results:
                        results[member] = self.expected(receive, records[member])
                saturated += sum(line.cmp_saturations for line in self.compound(records, group, results))
        unknown = [number for number, group in walk["groups"].items()
                   if any(results.get(member) is None for member in group)]
        if unknown:
            self.fail(f"compound groups ending at firings {unknown[:MAX_REPORTED]} were not modelled, "
                      f"CMP_SAT_COUNT cannot be predicted")
        elif counters["cmp_sat"] != saturated:
            self.fail(f"CMP_SAT_COUNT {counters['cmp_sat']} at the end, the model gives {saturated}")
        print(f"check_lines: DROP_COMPOUND {counters['compound']} (model {expected_drops}), "
              f"CMP_SAT_COUNT {counters['cmp_sat']} (model {saturated})")

    # Figures of merit
    def figures(self, receive, records, results, members):
        stimulus = self.case.stimulus
        per_profile = {}
        for number, group in sorted(members.items()):
            record = records[number]
            image = self.case.images[record["image"]]
            entry = record["entry"]
            profile = image.rx_profiles[entry.rx]
            depth = geometry.depths(profile)
            gain = gain_at(profile.gain, depth).astype(np.float64) / 4096.0
            key = (record["image"], entry.rx)
            stats = per_profile.setdefault(key, {"signal": 0.0, "error": 0.0, "lines": 0,
                                                 "delay": 0.0, "points": 0.0, "channels": []})
            mapping = image.element_map
            unmasked = set(image.mask)

            def signal(element, index):
                channel = mapping[element]
                if channel not in unmasked:
                    return np.zeros_like(index)
                afe = receive.lock_afe + (index - receive.lock_index)
                value = stimulus.channel_signal(channel, afe)
                if not receive.periodic:
                    value = np.where((afe >= 0) & (afe <= stimulus.length - 1), value, 0.0)
                return value

            # Float64 delay-and-sum of every firing of the group, summed
            scale = 2.0 ** -compound_shift(profile) if len(group) > 1 else 1.0
            beams = len(results[number])
            reference = [0.0] * beams
            for member in group:
                member_record = records[member]
                generator, (delay, phase, weight, fine, active) = self.generator(
                    member_record["image"], entry.rx, entry.beams, self.transmit_of(member_record))
                for beam, result in enumerate(results[member]):
                    settings = profile.beams[beam]
                    exact = self.exact_delay(member_record, profile, settings, depth)
                    error = np.abs(fine[:, beam, :] / 256.0 - exact)
                    if active[:, beam, :].any():
                        stats["delay"] = max(stats["delay"], float(error[active[:, beam, :]].max()))
                    points = generator.exact_points(beam)[:, :-1]
                    starts = generator.segment_starts()[:-1]
                    exact_points = self.exact_delay(member_record, profile, settings, starts)
                    stats["points"] = max(stats["points"], float(np.abs(points / 256.0 - exact_points).max()))
                    taps = weight[:, beam, :] * result.good
                    echo_delay = self.exact_delay(member_record, profile, settings, depth, echoes=True)
                    reference[beam] = reference[beam] + scale * geometry.delay_and_sum(
                        signal, taps, echo_delay, member_record["start"]) * gain
                    oldest = result.positions - window_before(self.coefficients.shape[1])
                    distance = profile.latency + depth[None, :] - oldest
                    used = result.good & (weight[:, beam, :] != 0)
                    stats["ring_all"] = max(stats.get("ring_all", 0), int(distance.max()))
                    if used.any():
                        stats["ring_active"] = max(stats.get("ring_active", 0), int(distance[used].max()))
                    last = weight[:, beam, -1].astype(np.float64)
                    if last.any() and member == number:
                        stats["channels"].append(last.sum() ** 2 / np.sum(last ** 2))
            published = self.compound(records, group, results) if len(group) > 1 else results[number]
            stats["iq"] = is_iq(profile)
            for beam in range(beams):
                # Time the peaks only where the echoes follow the beam's own round trip
                if self.round_trip_holds(group, records, profile, profile.beams[beam]):
                    stats.setdefault("peaks", []).extend(
                        axis_peaks(published[beam].rf, depth, profile, profile.beams[beam], stimulus.targets))
                    stats.setdefault("reference_peaks", []).extend(
                        axis_peaks(reference[beam], depth, profile, profile.beams[beam], stimulus.targets))

                # Take the RF error over every line of the profile
                line_signal = float(np.sum(reference[beam] ** 2))
                line_error = float(np.sum((published[beam].rf - reference[beam]) ** 2))
                stats["signal"] += line_signal
                stats["error"] += line_error
                stats["lines"] += 1
                stats["floor"] = stats.get("floor", 0.0) + rounding_floor(len(reference[beam]))
                if line_signal > rounding_floor(len(reference[beam])):
                    ratio = 10 * math.log10(line_signal / max(line_error, 1e-30))
                    if "lowest" not in stats or ratio < stats["lowest"][0]:
                        stats["lowest"] = (ratio, beam, number)
                if stats["iq"]:
                    # Compare the IQ samples with the float64 demodulation of the float64 line
                    ideal = demodulate_float(reference[beam], profile)
                    samples = published[beam].data[0::2] + 1j * published[beam].data[1::2]
                    stats["iq_signal"] = stats.get("iq_signal", 0.0) + float(np.sum(np.abs(ideal) ** 2))
                    stats["iq_floor"] = stats.get("iq_floor", 0.0) + 2 * rounding_floor(len(ideal))
                    stats["iq_error"] = stats.get("iq_error", 0.0) + float(np.sum(np.abs(samples - ideal) ** 2))
        return per_profile

    def round_trip_holds(self, group, records, profile, settings):
        """True when the echoes of a beam's targets peak at 2 k R of its lines.

        The beam's sound speed must be that of the echoes. A focused transmit leaves
        the stimulus beam's origin at its t0, so a beam that it serves must share
        both, and a plane or diverging wave needs t0 = 0.
        """
        stimulus = self.case.stimulus
        if profile.speed / 32.0 != stimulus.speed:
            return False
        for member in group:
            record = records[member]
            wave = self.case.images[record["image"]].tx_profiles[record["entry"].tx].wave
            if stimulus.waves and wave.kind != FOCUSED:
                if settings.t0 != 0:
                    return False
            elif tuple(settings.origin_um) != tuple(stimulus.origin_um) or settings.t0 / 256.0 != stimulus.t0:
                return False
        return True

    def report_figures(self, per_profile):
        delay_target = self.targets.get("delay", 1.0 / 16)
        rf_target = self.targets.get("rf_db", 48.0)
        frequency = self.case.stimulus.frequency
        print(f"check_lines: interpolator mean error at {frequency:.3f} f_s is "
              f"{interpolator_bias(self.coefficients, frequency):.1f} dB, the same on every channel")
        for (image_index, profile_index), stats in sorted(per_profile.items()):
            label = f"image {image_index} profile {profile_index}"
            verdict = "ok" if stats["delay"] <= delay_target else "MISS"
            print(f"check_lines: {label}: worst delay error {stats['delay']:.4f} samples "
                  f"(target {delay_target:.4f}) {verdict}")
            if verdict == "MISS":
                self.misses.append(("delay", label))
            verdict = "ok" if stats["points"] < 1 / 256 else "MISS"
            print(f"check_lines: {label}: worst exact point error {stats['points'] * 256:.3f}/256 sample "
                  f"(target below 1/256) {verdict}")
            if verdict == "MISS":
                self.misses.append(("points", label))
            print(f"check_lines: {label}: largest ring distance {stats.get('ring_active', 0)} on an active "
                  f"tap, {stats.get('ring_all', 0)} on any tap")
            peaks, ideal = stats.get("peaks", []), stats.get("reference_peaks", [])
            if peaks:
                print(f"check_lines: {label}: {len(peaks)} on-axis target peaks at 2kR {np.mean(peaks):+.3f} "
                      f"samples on average, {min(peaks):+.3f} to {max(peaks):+.3f}, and at "
                      f"{np.mean(ideal):+.3f} in the float64 delay-and-sum")
            if stats.get("iq"):
                self.report_iq((image_index, profile_index), label)
                if stats.get("iq_signal", 0.0) > stats.get("iq_floor", 0.0):
                    ratio = 10 * math.log10(stats["iq_signal"] / max(stats["iq_error"], 1e-30))
                    print(f"check_lines: {label}: IQ error {ratio:.1f} dB below the float64 demodulation of "
                          f"the float64 delay-and-sum over {stats['lines']} lines")
                continue
            if stats["lines"] == 0 or stats["signal"] <= stats["floor"]:
                print(f"check_lines: {label}: no echo energy above the output rounding in the lines, "
                      f"RF error not measured MISS")
                self.misses.append(("rf", label))
                continue
            ratio = 10 * math.log10(stats["signal"] / max(stats["error"], 1e-30))
            channels = float(np.mean(stats["channels"])) if stats["channels"] else 0.0
            verdict = "ok" if ratio >= rf_target else "MISS"
            print(f"check_lines: {label}: RF error {ratio:.1f} dB below signal (target {rf_target:.1f}) "
                  f"over {stats['lines']} lines, effective channels {channels:.1f} {verdict}")
            if "lowest" in stats:
                lowest, beam, number = stats["lowest"]
                print(f"check_lines: {label}: lowest RF error of one line {lowest:.1f} dB below its signal "
                      f"(beam {beam} of firing {number}, lines with echo energy above the output rounding)")
            else:
                print(f"check_lines: {label}: no single line has echo energy above the output rounding")
            if verdict == "MISS":
                self.misses.append(("rf", label))

    def report_iq(self, key, label):
        """IQ figure in place of the RF figure, which IQ lines do not carry."""
        if key not in self.iq_stats or self.iq_stats[key][0] <= 0:
            print(f"check_lines: {label}: no IQ line with echo energy, IQ error not measured MISS")
            self.misses.append(("iq", label))
            return
        reference, error, lines = self.iq_stats[key]
        ratio = 10 * math.log10(reference / max(error, 1e-30))
        print(f"check_lines: {label}: IQ error {ratio:.1f} dB below the float64 demodulation of the "
              f"model's RF over {lines} lines (RF error not measured on IQ lines)")

    # Whole run
    def run(self):
        self.samples = afe_samples(self.case, self.run_dir, self.fail)
        path = os.path.join(self.run_dir, "lines.txt")
        print(f"check_lines: case {self.case.name}, reading {path}")
        if not os.path.exists(path):
            self.fail(f"{path} is missing")
            return self.finish()
        try:
            run = parse_run(path)
        except RunFormatError as error:
            self.fail(f"lines.txt: {error}")
            return self.finish()
        if not run.ended:
            self.fail("lines.txt has no END record")
        if not run.sessions:
            self.fail("lines.txt has no LOCK record")
            return self.finish()
        self.compare_inputs()
        if "falling_delay" in self.case.model:
            self.check_falling_delay()
        for index, session in enumerate(run.sessions):
            last = index == len(run.sessions) - 1
            print(f"check_lines: session {index}: lock index {session.lock_index} at AFE sample "
                  f"{session.lock_afe}, {len(session.lines)} lines, {len(session.commits)} commits")
            self.check_session(session, run.counters if last else None)
        return self.finish()

    def check_session(self, session, counters):
        bank_image = self.banks(session)
        records = self.firings(session, bank_image)
        if counters is not None and "firing" in counters:
            self.extend_to(records, counters["firing"])
        for record in records.values():
            record["known"] = "image" in record and record["start"] is not None
        zeroed = self.lane_faults()
        track, shift = self.rx_control()
        receive = ReceiveInput(
            samples=self.samples, lock_index=session.lock_index, lock_afe=session.lock_afe,
            track=track, shift=shift,
            dc_initial=self.case.model.get("rx", {}).get("dc"),
            zeroed=zeroed, periodic=bool(self.case.model.get("stimulus", {}).get("periodic", False)),
            firings=[Firing(number, record["start"], record["bank"], self.case.images[record["image"]])
                     for number, record in records.items() if record["known"]],
            first_firing_known=1 in records)

        # Descriptor order, which a DMA restart after a halt sets back to 0
        restarts = self.restarts_allowed()
        expected_number = 0
        for line in session.descriptors or session.lines:
            if line.descriptor == 0 and expected_number != 0 and restarts:
                print(f"check_lines: descriptor numbering restarts after {expected_number}")
                expected_number = 0
            if line.descriptor != expected_number & 0xFFFF:
                self.fail(f"descriptor {line.descriptor} published where {expected_number} was due")
            expected_number = line.descriptor + 1

        # Compound groups, cuts and the lines that the list publishes
        walk = self.compound_walk(records, counters is not None)

        # Expected data per firing, and per compound group at its last firing
        results = {}
        members = {}
        checked = passed = 0
        for number, record in sorted(records.items()):
            if not record["known"] or not record["lines"]:
                continue
            position = compound_position(record["entry"])
            if position in (FIRST, MIDDLE):
                self.fail(f"firing {number}: {len(record['lines'])} lines published from a "
                          f"{POSITION_NAMES[position]} entry of a compound group")
                continue
            if position == LAST and number not in walk["groups"]:
                self.fail(f"firing {number}: compound line published, but its group was cut or is "
                          f"incomplete")
                continue
            group = walk["groups"].get(number, [number])
            for member in group:
                if member not in results and records[member]["known"]:
                    results[member] = self.expected(receive, records[member])
            if any(member not in results for member in group):
                self.fail(f"firing {number}: a firing of its group is unknown")
                continue
            members[number] = group
            published = self.compound(records, group, results) if len(group) > 1 else results[number]
            for line in record["lines"]:
                checked += 1
                if line.beam < len(published) and self.check_line(line, record, published[line.beam],
                                                                  len(group)):
                    passed += 1
            for beam, result in enumerate(results[number]):
                if result.interp_overflows:
                    self.fail(f"firing {number} beam {beam}: model interpolator overflow "
                              f"({result.interp_overflows} taps), the specification says none can occur")
        print(f"check_lines: {passed} of {checked} lines match the model")
        self.check_handbacks(session, records, results, receive)
        self.check_compound_counts(session, records, walk, results, counters, receive)
        if self.case.model.get("identical_lines"):
            self.check_identical(session)
        last_afe = max((receive.lock_afe + record["start"] - receive.lock_index
                        + self.profile_of(record).latency + self.profile_of(record).start
                        + self.profile_of(record).count
                        for record in records.values() if record["known"]), default=0)
        if last_afe >= self.case.stimulus.length and not receive.periodic:
            print(f"check_lines: note: lines reach AFE sample {last_afe}, past the "
                  f"{self.case.stimulus.length} stimulus samples, which the AFE model sends as zero")

        if counters is not None:
            self.check_completeness(session, records, counters, walk)
            self.check_sticky(counters, results)
        self.report_figures(self.figures(receive, records, results, members))

    def check_sticky(self, counters, results):
        """STICKY.DELAY_RANGE against the model's lines of the last session."""
        forbidden = "DELAY_RANGE" in self.case.model.get("forbid_flags", [])
        if "sticky" not in counters:
            if forbidden:
                self.fail("COUNTERS record has no sticky value, so STICKY.DELAY_RANGE cannot be checked")
            return
        sticky = counters["sticky"]
        flagged = sorted(number for number, lines in results.items()
                         if any(result.flags & FLAG_DELAY_RANGE for result in lines))
        print(f"check_lines: STICKY {sticky:#x} at the end, {len(flagged)} firings with DELAY_RANGE "
              f"in the model")
        if flagged and not sticky & STICKY_DELAY_RANGE:
            self.fail(f"STICKY.DELAY_RANGE clear, but the model flags DELAY_RANGE in firings "
                      f"{flagged[:MAX_REPORTED]}")
        if forbidden and sticky & STICKY_DELAY_RANGE:
            self.fail("STICKY.DELAY_RANGE set, which the case forbids")

    # Falling delays before the aperture entry
    def check_falling_delay(self):
        """Taps whose delay falls before they enter the aperture, from the model alone.

        For every pair of transmit and receive profile that a list names, this
        counts the (element, beam) taps whose delay falls while their weight is 0
        and which get a weight inside the line, and those of them that an echo
        of the stimulus reaches after their entry. It also counts the active
        taps that would not be good if q could not fall, as before the rule
        allowed it. The case fails unless all three counts are above zero.
        """
        settings = self.case.model["falling_delay"]
        minimum = int(settings.get("min_taps", 1))
        stimulus = self.case.stimulus
        falling = echoed = old_bad = new_bad = 0
        pairs = sorted({(index, entry.rx, entry.tx, entry.beams)
                        for index, image in enumerate(self.case.images)
                        if self.case.expect_codes[index] == 0 for entry in image.entries})
        for image_index, rx, tx, beams in pairs:
            image = self.case.images[image_index]
            profile = image.rx_profiles[rx]
            beams = min(beams, self.case.build.beams)
            _, (delay, _, weight, fine, _) = self.generator(image_index, rx, beams, tx)
            delay, weight, fine = delay[:, :beams], weight[:, :beams], fine[:, :beams]
            depth = geometry.depths(profile)
            taps = falling_entries(delay, weight)
            before = int(bad_active_taps(delay, weight, profile.latency, depth, fall=0).sum())
            after = int(bad_active_taps(delay, weight, profile.latency, depth).sum())

            # An echo reaches a tap when its arrival lies within one envelope width of the delay
            arrivals = stimulus.arrivals(image.tx_profiles[tx].wave)
            reached = 0
            for element, beam in zip(*np.nonzero(taps)):
                entry = int(np.argmax(weight[element, beam] != 0))
                position = fine[element, beam, entry:] / 256.0
                gap = np.abs(position[:, None] - arrivals[element][None, :])
                reached += bool((gap <= stimulus.sigma).any())
            print(f"check_lines: image {image_index} receive profile {rx} with transmit profile {tx}: "
                  f"{int(taps.sum())} taps fall before they enter the aperture ({reached} of them "
                  f"reached by an echo after entry), {before} active taps not good without the fall, "
                  f"{after} with it")
            falling += int(taps.sum())
            echoed += reached
            old_bad += before
            new_bad += after
        print(f"check_lines: falling delay: {falling} taps fall before their aperture entry, {echoed} "
              f"carry an echo after it, {old_bad} active taps would not be good if q could not fall, "
              f"{new_bad} are not good")
        if falling < minimum:
            self.fail(f"falling delay: {falling} taps fall before their aperture entry, the case needs "
                      f"{minimum}")
        if not echoed:
            self.fail("falling delay: no echo reaches a falling tap after its aperture entry")
        if not old_bad:
            self.fail("falling delay: every active tap would be good without the fall, so the case "
                      "does not tell the two rules apart")

    def check_identical(self, session):
        """Lines of one line index, profile, bank and beam carry the same data in every firing."""
        groups = {}
        for line in session.lines:
            groups.setdefault((line.line_index, line.rx_profile, line.bank, line.beam), []).append(line)
        compared = [lines for lines in groups.values() if len(lines) > 1]
        if not compared:
            self.fail("identical_lines: no line index and beam was published in two firings")
            return
        for lines in compared:
            first = lines[0]
            for line in lines[1:]:
                if line.data != first.data:
                    self.fail(f"firing {line.firing} beam {line.beam}: data differ from firing "
                              f"{first.firing}, the target is still")
        print(f"check_lines: {sum(len(lines) for lines in compared)} lines of {len(compared)} line "
              f"and beam pairs compared across firings for identical data")

    def check_completeness(self, session, records, counters, walk):
        policy = self.case.model.get("lines", {})
        missing = []
        for number, record in sorted(records.items()):
            if "entry" not in record or not self.publishes(record, number, walk):
                continue
            seen = {line.beam for line in record["lines"]}
            for beam in range(record["entry"].beams):
                if beam not in seen:
                    missing.append((number, beam))
            if len(seen) != len(record["lines"]):
                self.fail(f"firing {number}: a beam line is published twice")
        needed = ["nobuf", "overflow", "bresp", "halted", "size", "published"]
        if any(name not in counters for name in needed):
            self.fail(f"COUNTERS record lacks {[name for name in needed if name not in counters]}")
            return
        dropped = sum(counters[name] for name in needed[:-1])
        print(f"check_lines: {len(missing)} expected lines missing between firings "
              f"{min(records)} and {max(records)}, {dropped} dropped by the counters")

        # A line written back into a slot that the host had given again is published but not logged
        unseen = counters.get("unseen", 0)
        if not len(session.lines) <= counters["published"] <= len(session.lines) + unseen:
            self.fail(f"published counter {counters['published']}, {len(session.lines)} LINE records"
                      + (f" and {unseen} written back unseen" if unseen else ""))

        # Every line dropped for its buffer's size hands the buffer back
        if counters["size"] != len(session.handbacks):
            self.fail(f"DROP_SIZE {counters['size']}, {len(session.handbacks)} buffers handed back")
        handed = {(line.firing, line.beam) for line in session.handbacks}
        print(f"check_lines: {len(session.handbacks)} buffers handed back, DROP_SIZE {counters['size']}")
        uncounted = 0
        if self.restarts_allowed():
            # A line whose descriptor write-back fails is neither published nor counted
            uncounted = 1
            print("check_lines: note: one line lost to a descriptor error may be uncounted")
        if len(missing) > dropped + uncounted + unseen:
            self.fail(f"{len(missing)} lines missing but only {dropped} counted as dropped: {missing[:MAX_REPORTED]}")
        drops = policy.get("drops", "none")
        if drops == "none" and (missing or dropped):
            self.fail(f"the case expects no drop, {len(missing)} missing, {dropped} counted")
        if drops == "size":
            # Only lines that found a small buffer are missing, and each was handed back
            others = {name: counters[name] for name in ("nobuf", "overflow", "bresp", "halted") if counters[name]}
            if others:
                self.fail(f"the case allows size drops only, counters give {others}")
            unexplained = [key for key in missing if key not in handed]
            if unexplained:
                self.fail(f"{len(unexplained)} lines neither published nor handed back: "
                          f"{unexplained[:MAX_REPORTED]}")
            if not handed:
                self.fail("the case expects buffers handed back, none were")
        if drops == "required" and not dropped:
            self.fail("the case expects dropped lines, none were counted")
        minimum = policy.get("min_lines", 1)
        if len(session.lines) < minimum:
            self.fail(f"{len(session.lines)} lines published, the case needs {minimum}")

    def finish(self):
        for figure, label in self.misses:
            if figure in self.required:
                self.fail(f"required figure {figure} missed for {label}")
        if self.errors:
            print(f"check_lines: FAIL ({len(self.errors)} errors)")
            return 1
        print("check_lines: PASS")
        return 0
