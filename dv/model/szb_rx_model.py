# Bit-exact receive path model

import os
import re
from dataclasses import dataclass, field

import numpy as np

from .szb_iqd_model import demodulate, interleave, is_iq

SAMPLE_MIN = -8192
SAMPLE_MAX = 8191
BEAM_SUM_MIN = -(1 << 19)
BEAM_SUM_MAX = (1 << 19) - 1
RF_MIN = -(1 << 15)
RF_MAX = (1 << 15) - 1
RING_DEPTH = 1024
MARKER_PERIOD = 64
PHASES = 64
TAPS = 8
STEP_MAX = 2

FLAG_RX_ERROR = 1
FLAG_DELAY_RANGE = 2
FLAG_SUM_SAT = 4


# Coefficient table
def table_rows(text, taps):
    """Rows of list-tables in the text whose cells are a phase and the given number of integers."""
    rows = []
    current = None
    for line in text.splitlines():
        stripped = line.strip()
        if stripped.startswith("* -"):
            current = [stripped[3:].strip()]
            rows.append(current)
        elif stripped.startswith("- ") and current is not None:
            current.append(stripped[2:].strip())
        elif stripped and not stripped.startswith("-"):
            current = None
    return [[int(cell) for cell in row] for row in rows
            if len(row) == taps + 1 and all(re.fullmatch(r"-?\d+", cell) for cell in row)]


def parse_coefficients(text, taps=TAPS, phases=PHASES, mirrored=True):
    """Full fine-delay table, shape (phases, taps).

    A mirrored table lists rows 0 to phases / 2, and row ph above that is row phases - ph reversed.
    """
    stored = phases // 2 + 1 if mirrored else phases
    table = {}
    for row in table_rows(text, taps):
        phase = row[0]
        if not 0 <= phase < phases:
            raise ValueError(f"coefficient table lists phase {phase}, outside 0 to {phases - 1}")
        if phase in table:
            raise ValueError(f"coefficient table lists phase {phase} twice")
        table[phase] = row[1:]
    missing = [phase for phase in range(stored) if phase not in table]
    if missing:
        raise ValueError(f"coefficient table incomplete: {len(table)} rows of {taps} taps, "
                         f"phases {missing} missing")
    result = np.zeros((phases, taps), dtype=np.int64)
    for phase in range(phases):
        if phase < stored:
            result[phase] = table[phase]
        else:
            result[phase] = result[phases - phase][::-1]
            if phase in table and list(table[phase]) != result[phase].tolist():
                raise ValueError(f"coefficient row {phase} is not the mirror of row {phases - phase}")
    if result.min() < -32768 or result.max() > 32767:
        raise ValueError("coefficient out of 16-bit range")
    return result


def window_before(taps):
    """Samples of the window before the effective position q."""
    return taps // 2 - 1


def interpolator_bias(coefficients, frequency):
    """Mean response error over the phases at a frequency in cycles per sample, in dB."""
    phases, taps = np.shape(coefficients)
    offsets = np.arange(taps)[None, :] - window_before(taps) - np.arange(phases)[:, None] / phases
    response = (np.asarray(coefficients, dtype=np.float64) / 16384.0
                * np.exp(-2j * np.pi * frequency * offsets)).sum(axis=1)
    return 20 * np.log10(max(abs(response.mean() - 1), 1e-12))


def load_coefficients(repo_root, path=None, taps=TAPS, phases=PHASES, mirrored=True):
    path = path or os.path.join(repo_root, "doc", "coefficients.rst")
    with open(path) as handle:
        return parse_coefficients(handle.read(), taps, phases, mirrored)


# Fixed-point helpers
def sat(values, low, high):
    values = np.asarray(values, dtype=np.int64)
    return np.clip(values, low, high), (values < low) | (values > high)


def dc_remove(samples, track, shift, initial):
    """DC removal of AFE samples (rows are consecutive indices from the lock), shape (n, channels)."""
    samples = np.asarray(samples, dtype=np.int64)
    estimate = np.asarray(initial, dtype=np.int64) << 16
    if not track:
        return np.clip(samples - (estimate >> 16), SAMPLE_MIN, SAMPLE_MAX)
    result = np.empty_like(samples)
    for row in range(samples.shape[0]):
        x = samples[row]
        result[row] = np.clip(x - (estimate >> 16), SAMPLE_MIN, SAMPLE_MAX)
        estimate = estimate + (((x << 16) - estimate) >> shift)
    return result


def fine_delay(coefficients, window, phase, weight):
    """Interpolate, round and apodize. window (..., taps) oldest first."""
    acc = np.einsum("...j,...j->...", coefficients[phase], window)
    y = (acc + (1 << 13)) >> 14
    overflow = (y < -32768) | (y > 32767)
    v = y * weight
    return (v + (1 << 15)) >> 16, overflow


def gain_at(gain, depth):
    gain = np.asarray(gain, dtype=np.int64)
    depth = np.asarray(depth, dtype=np.int64)
    index = depth >> 8
    fraction = depth & 255
    following = gain[np.minimum(index + 1, 63)]
    return gain[index] + (((following - gain[index]) * fraction) >> 8)


@dataclass
class Firing:
    number: int
    start: int
    bank: int
    image: object = None


@dataclass
class ReceiveInput:
    """AFE samples as the block sees them, with the lock mapping and the firing history."""
    samples: np.ndarray
    lock_index: int
    lock_afe: int
    track: bool = False
    shift: int = 0
    dc_initial: list = None
    zeroed: list = field(default_factory=list)
    firings: list = field(default_factory=list)
    first_firing_known: bool = True
    periodic: bool = False

    def __post_init__(self):
        self.channels = self.samples.shape[1]
        self.firings = sorted(self.firings, key=lambda firing: firing.start)
        self._starts = [firing.start for firing in self.firings]
        self._cleaned = None

    def _afe(self, index):
        return self.lock_afe + (np.asarray(index, dtype=np.int64) - self.lock_index)

    def _raw(self, afe):
        length = self.samples.shape[0]
        raw = self.samples[afe % length]
        if not self.periodic:
            raw = np.where(((afe >= 0) & (afe < length))[:, None], raw, 0)
        return raw

    def cleaned(self, last_index):
        """DC-removed channel samples from the lock index to last_index."""
        count = int(last_index - self.lock_index + 1)
        if self._cleaned is None or self._cleaned.shape[0] < count:
            afe = self._afe(np.arange(self.lock_index, self.lock_index + max(count, 1)))
            raw = self._raw(afe)
            initial = self.dc_initial if self.dc_initial is not None else [0] * self.channels
            self._cleaned = dc_remove(raw, self.track, self.shift, initial)
        return self._cleaned

    def _zeroed_indices(self, index):
        """Per lane, the indices zeroed by a resynchronization or a filler, from AFE sample ranges."""
        for lane, first_afe, last_afe in self.zeroed:
            first = self.lock_index + first_afe - self.lock_afe
            last = self.lock_index + last_afe - self.lock_afe
            yield lane, (index >= first) & (index <= last)

    def error(self, index):
        """Error bit of the vectors, set before lock and in the first marker period after it."""
        index = np.asarray(index, dtype=np.int64)
        flag = index < self.lock_index + MARKER_PERIOD
        for _, hit in self._zeroed_indices(index):
            flag = flag | hit
        return flag

    def elements(self, first_index, last_index, elements):
        """Element samples for global indices first..last, shape (elements, n)."""
        indices = np.arange(first_index, last_index + 1, dtype=np.int64)
        result = np.zeros((elements, len(indices)), dtype=np.int64)
        valid = indices >= self.lock_index
        if not valid.any():
            return result
        cleaned = self.cleaned(last_index)
        position = np.searchsorted(np.array(self._starts, dtype=np.int64), indices, side="right") - 1
        usable = valid
        if not self.first_firing_known and self.firings:
            position = np.maximum(position, 0)
        usable &= position >= 0
        for firing_index in np.unique(position[usable]):
            columns = np.nonzero(usable & (position == firing_index))[0]
            image = self.firings[firing_index].image
            channel_values = cleaned[indices[columns] - self.lock_index].copy()
            for lane, hit in self._zeroed_indices(indices[columns]):
                channel_values[hit, 8 * lane:8 * lane + 8] = 0
            unmasked = np.zeros(self.channels, dtype=bool)
            unmasked[[c for c in image.mask if c < self.channels]] = True
            channel_values[:, ~unmasked] = 0
            mapping = np.array(image.element_map[:elements], dtype=np.int64)
            result[:, columns] = channel_values[:, mapping].T
        return result


@dataclass
class LineResult:
    rf: np.ndarray
    flags: int
    beam_sum_saturations: int
    rf_saturations: int
    delay_range_taps: int
    interp_overflows: int
    positions: np.ndarray = None
    good: np.ndarray = None
    data: np.ndarray = None
    iq: tuple = None
    iq_saturations: int = 0


def effective_positions(delays, latency, depths, taps=TAPS, fall=STEP_MAX):
    """Coarse-delay effective positions and good flags, arrays (elements, beams, depths).

    fall is how far q may drop from one depth to the next. The specification
    allows two samples; 0 gives the earlier rule, under which q never fell.
    """
    q = np.empty_like(delays)
    newest = latency + np.asarray(depths, dtype=np.int64)
    low = newest - (RING_DEPTH - 1) + window_before(taps)
    high = newest - 1 - (taps - 1 - window_before(taps))
    for column in range(delays.shape[-1]):
        request = delays[..., column]
        if column == 0:
            value = request
        else:
            previous = q[..., column - 1]
            value = np.clip(request, previous - fall, previous + STEP_MAX)
        q[..., column] = np.clip(value, low[column], high[column])
    return q, q == delays


def bad_active_taps(delays, weights, latency, depths, taps=TAPS, fall=STEP_MAX):
    """Taps that are not good and have a nonzero weight, arrays (elements, beams, depths)."""
    _, good = effective_positions(delays, latency, depths, taps, fall)
    return ~good & (np.asarray(weights) != 0)


def falling_entries(delays, weights):
    """(element, beam) taps whose delay falls while their weight is 0 and that get a weight later.

    The arrays are (elements, beams, depths). A tap counts when its weight is 0
    at the first depth, nonzero at a later one, and its delay drops from one
    depth to the next somewhere before the first depth with a weight.
    """
    active = np.asarray(weights) != 0
    entered = active.any(axis=-1) & ~active[..., 0]
    entry = np.argmax(active, axis=-1)
    drop = np.zeros(active.shape, dtype=bool)
    drop[..., 1:] = np.diff(np.asarray(delays), axis=-1) < 0
    before = np.arange(active.shape[-1]) < entry[..., None]
    return entered & (drop & before).any(axis=-1)


@dataclass
class TreeSums:
    """Exact adder-tree sums of one firing's line on one chip, before saturation and gain."""
    sums: np.ndarray
    depth: np.ndarray
    positions: np.ndarray
    good: np.ndarray
    weights: np.ndarray
    overflow: np.ndarray
    rx_error: bool


def tree_sums(receive, profile, start_frame, taps, coefficients):
    """Exact beam sums of every depth sample, shape (beams, count), with what the flags need."""
    delays, phases, weights = taps
    elements = delays.shape[0]
    length = coefficients.shape[1]
    before = window_before(length)
    depth = np.arange(profile.start, profile.start + profile.count, dtype=np.int64)
    q, good = effective_positions(delays, profile.latency, depth, length)

    # Gather windows from the element samples
    first = start_frame + int(q.min()) - before
    last = start_frame + int(q.max()) + length - 1 - before
    samples = receive.elements(first, last, elements)
    offset = q + start_frame - before - first
    element_index = np.arange(elements)[:, None]

    # Interpolate and apodize one beam at a time, to keep long lines small
    contribution = np.zeros(q.shape, dtype=np.int64)
    overflow = np.zeros(q.shape, dtype=bool)
    for slot in range(q.shape[1]):
        window = np.stack([samples[element_index, offset[:, slot, :] + j] for j in range(length)],
                          axis=-1)
        contribution[:, slot, :], overflow[:, slot, :] = fine_delay(
            coefficients, window, phases[:, slot, :], weights[:, slot, :])
    contribution = np.where(good, contribution, 0)
    span = np.arange(start_frame, start_frame + profile.latency + profile.start + profile.count)
    return TreeSums(sums=contribution.sum(axis=0), depth=depth, positions=q, good=good,
                    weights=weights, overflow=overflow, rx_error=bool(receive.error(span).any()))


def tree_flags(tree, beam):
    """Flags that a chip's own tree gives a beam line, RX_ERROR and DELAY_RANGE."""
    flags = FLAG_RX_ERROR if tree.rx_error else 0
    if ((~tree.good[:, beam, :]) & (tree.weights[:, beam, :] != 0)).any():
        flags |= FLAG_DELAY_RANGE
    return flags


def finish_lines(tree, profile, beams, total=None, extra_flags=None):
    """Saturate, apply the gain and demodulate the beam sums of a tree.

    total replaces the tree's own sums (a cascade root adds the leaf's), and
    extra_flags per beam are ORed into the line flags.
    """
    beam_sum = tree.sums if total is None else total
    beam_sum, sum_saturated = sat(beam_sum, BEAM_SUM_MIN, BEAM_SUM_MAX)
    gain = gain_at(profile.gain, tree.depth)
    rf, rf_saturated = sat((beam_sum * gain[None, :] + (1 << 11)) >> 12, RF_MIN, RF_MAX)
    results = []
    for beam in range(beams):
        flags = tree_flags(tree, beam)
        if extra_flags is not None:
            flags |= extra_flags[beam]
        bad_active = (~tree.good[:, beam, :]) & (tree.weights[:, beam, :] != 0)
        if sum_saturated[beam].any() or rf_saturated[beam].any():
            flags |= FLAG_SUM_SAT
        result = LineResult(
            rf=rf[beam], flags=flags,
            beam_sum_saturations=int(sum_saturated[beam].sum()),
            rf_saturations=int(rf_saturated[beam].sum()),
            delay_range_taps=int(bad_active.sum()),
            interp_overflows=int((tree.overflow[:, beam, :] & tree.good[:, beam, :]).sum()),
            positions=tree.positions[:, beam, :].astype(np.int32), good=tree.good[:, beam, :],
            data=rf[beam])

        # Demodulate an IQ line
        if is_iq(profile):
            i_values, q_values, clipped = demodulate(rf[beam], profile)
            result.iq = (i_values, q_values)
            result.iq_saturations = clipped
            result.data = interleave(i_values, q_values)
            if clipped:
                result.flags |= FLAG_SUM_SAT
        results.append(result)
    return results


def receive_line(receive, image, profile, start_frame, taps, coefficients, beams):
    """Expected RF lines of one firing for beams 0..beams-1."""
    tree = tree_sums(receive, profile, start_frame, taps, coefficients)
    return finish_lines(tree, profile, beams)
