# AFE point-target stimulus

import math
from dataclasses import dataclass, field

import numpy as np

from .szb_image import DIVERGING, FOCUSED, PLANE, SAMPLE_RATE, Wave

SAMPLE_MIN = -8192
SAMPLE_MAX = 8191
# Cycles from 10 T_k to the first pulse of a transmit with no lead and no delay
TX_LATENCY = 8
# The AFE model knows a transmit's wave from the first pulse cycle of each
# channel within this many cycles of the transmit's first pulse
PATTERN_CYCLES = 20
FOCUSED_FALLBACK = -1


@dataclass
class WaveEntry:
    """Wave of one transmit profile for the AFE model, and the pulses that identify it.

    ident is the image index times 256 plus the transmit profile, pattern maps
    each channel that pulses within PATTERN_CYCLES of the first pulse to its
    first pulse cycle relative to the first pulse, and launch is the cycle of
    the first pulse after 10 T_k (TxLatency, the waveform lead and the
    smallest delay of a pulsing channel).
    """
    ident: int
    wave: Wave
    pattern: dict
    launch: int = TX_LATENCY


@dataclass
class Stimulus:
    channels: int
    length: int
    period: int
    phase: float = 0.0
    frequency: float = 0.25
    sigma_periods: float = 1.5
    amplitude: float = 1000.0
    speed: float = 1540.0
    origin_um: tuple = (0, 0)
    t0: float = 0.0
    targets: list = field(default_factory=list)
    element_map: list = field(default_factory=list)
    positions_um: list = field(default_factory=list)
    dc: dict = field(default_factory=dict)
    full_scale: list = field(default_factory=list)
    # First pulse cycle after 10 T_k of a transmit that no wave names
    launch: int = TX_LATENCY
    # Transmits of a run as (AFE sample indexed T_k, first owned sample), in order
    origins: list = None
    # Waves of the transmit profiles, and the wave ident of every transmit of a run
    waves: list = field(default_factory=list)
    fire_waves: list = None

    def arrivals(self, wave=None):
        """Echo arrival of every target at every element, in samples after T_k, shape (elements, targets).

        Without a wave, or with a focused one, the transmit leaves the beam origin
        at t0 (plus t_w). A plane wave reaches target P at t_w + k P . n and a
        diverging wave at t_w + k |P - v| - k |v|, and the echo then travels
        back to the element. The receive delays assume exactly these times.
        """
        k = SAMPLE_RATE / self.speed
        elements = np.array(self.positions_um, dtype=np.float64) * 1e-6
        origin = np.array(self.origin_um, dtype=np.float64) * 1e-6
        result = np.zeros((len(elements), len(self.targets)))
        kind = FOCUSED if wave is None else wave.kind
        for index, (target_x, target_z, _) in enumerate(self._targets()):
            target = np.array([target_x, target_z]) * 1e-6
            receive = np.hypot(elements[:, 0] - target[0], elements[:, 1] - target[1])
            if kind == PLANE:
                alpha = wave.angle * 2.0 * math.pi / 65536.0
                travel = k * (target[0] * math.sin(alpha) + target[1] * math.cos(alpha))
                result[:, index] = travel + wave.t_w / 256.0 + k * receive
            elif kind == DIVERGING:
                source = np.array(wave.source_um, dtype=np.float64) * 1e-6
                travel = k * (np.hypot(*(target - source)) - np.hypot(*source))
                result[:, index] = travel + wave.t_w / 256.0 + k * receive
            else:
                transmit = np.hypot(*(target - origin))
                result[:, index] = k * (transmit + receive) + self.t0
                if wave is not None:
                    result[:, index] += wave.t_w / 256.0
        return result

    def wave_arrivals(self, ident):
        """Arrivals of the transmit profile with this ident, or of the focused fallback."""
        cache = self.__dict__.setdefault("_arrival_cache", {})
        if ident not in cache:
            waves = {entry.ident: entry.wave for entry in self.waves}
            cache[ident] = self.arrivals(waves.get(ident)) if ident != FOCUSED_FALLBACK else self.arrivals()
        return cache[ident]

    def _targets(self):
        for target in self.targets:
            yield target[0], target[1], (target[2] if len(target) > 2 else 1.0)

    @property
    def sigma(self):
        return self.sigma_periods / self.frequency

    def firing_owner(self, afe_time):
        """Index of the transmit that owns each time, -1 before the first one."""
        firsts = np.array([first for _, first in self.origins], dtype=np.float64)
        return np.searchsorted(firsts, afe_time, side="right") - 1

    def firing_origin(self, afe_time):
        """AFE sample of the start frame of the transmit that owns each time, NaN before the first one."""
        starts = np.array([origin for origin, _ in self.origins], dtype=np.float64)
        index = self.firing_owner(afe_time)
        return np.where(index >= 0, starts[np.maximum(index, 0)] if len(starts) else 0.0, np.nan)

    def _echo(self, afe_time, origin, arrivals):
        total = np.zeros_like(afe_time)
        for index, (_, _, gain) in enumerate(self._targets()):
            offset = afe_time - origin - arrivals[index]
            offset = offset - self.period * np.round(offset / self.period)
            envelope = np.exp(-0.5 * (offset / self.sigma) ** 2)
            total += self.amplitude * gain * envelope * np.cos(2 * math.pi * self.frequency * offset)
        return total

    def element_signal(self, element, afe_time):
        """Analytic echo of one element at real AFE sample times, periodic in the period.

        Without origins the echoes start at the phase. With the transmits of a run, the
        echoes of each transmit are timed from the AFE sample that carries the index
        of its firing's start frame, with the arrivals of its wave, and come the phase
        later. They hold until the next one owns the time, and there are none before
        the first.
        """
        afe_time = np.asarray(afe_time, dtype=np.float64)
        if self.origins is None:
            return self._echo(afe_time, self.phase, self.arrivals()[element])
        owner = self.firing_owner(afe_time)
        origin = self.firing_origin(afe_time)
        idents = np.full(len(self.origins), FOCUSED_FALLBACK, dtype=np.int64)
        if self.fire_waves is not None:
            idents[:len(self.fire_waves)] = self.fire_waves[:len(self.origins)]
        owner_ident = np.where(owner >= 0, idents[np.maximum(owner, 0)], FOCUSED_FALLBACK)
        total = np.zeros_like(afe_time)
        for ident in np.unique(owner_ident[owner >= 0]):
            mask = (owner >= 0) & (owner_ident == ident)
            total[mask] = self._echo(afe_time[mask], origin[mask] + self.phase,
                                     self.wave_arrivals(int(ident))[element])
        return total

    def channel_element(self):
        owner = {}
        for element, channel in enumerate(self.element_map):
            if element < len(self.positions_um):
                owner[channel] = element
        return owner

    def channel_signal(self, channel, afe_time):
        element = self.channel_element().get(channel)
        afe_time = np.asarray(afe_time, dtype=np.float64)
        if element is None:
            return np.zeros_like(afe_time)
        return self.element_signal(element, afe_time)

    def quantized(self, channel, samples):
        """14-bit AFE samples of one channel at integer sample numbers."""
        samples = np.asarray(samples, dtype=np.int64)
        values = np.round(self.channel_signal(channel, samples.astype(np.float64)))
        values = np.clip(values + int(self.dc.get(channel, 0)), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
        for target_channel, sample, value in self.full_scale:
            if target_channel == channel:
                values[samples == sample] = value
        return values

    def samples(self):
        """Integer AFE samples, shape (length, channels)."""
        result = np.zeros((self.length, self.channels), dtype=np.int64)
        times = np.arange(self.length, dtype=np.float64)
        for channel in range(self.channels):
            values = np.round(self.channel_signal(channel, times)) + int(self.dc.get(channel, 0))
            result[:, channel] = np.clip(values, SAMPLE_MIN, SAMPLE_MAX)
        for channel, sample, value in self.full_scale:
            result[sample % self.length, channel] = value
        return result


def write_geometry(path, stimulus):
    """Echo geometry for the AFE model of the testbench: parameters, targets, then elements."""
    lines = [f"period {int(stimulus.period)}",
             f"frequency {float(stimulus.frequency)!r}",
             f"sigma {float(stimulus.sigma)!r}",
             f"amplitude {float(stimulus.amplitude)!r}",
             f"speed {float(stimulus.speed)!r}",
             f"origin {float(stimulus.origin_um[0])!r} {float(stimulus.origin_um[1])!r}",
             f"t0 {float(stimulus.t0)!r}",
             f"launch {int(stimulus.launch)}",
             f"phase {float(stimulus.phase)!r}"]
    for x, z, gain in stimulus._targets():
        lines.append(f"target {float(x)!r} {float(z)!r} {float(gain)!r}")
    for entry in stimulus.waves:
        wave = entry.wave
        alpha = wave.angle * 2.0 * math.pi / 65536.0
        pattern = " ".join(f"{int(channel)} {int(offset)}" for channel, offset in sorted(entry.pattern.items()))
        lines.append(f"wave {int(entry.ident)} {int(wave.kind)} {alpha!r} {float(wave.source_um[0])!r} "
                     f"{float(wave.source_um[1])!r} {wave.t_w / 256.0!r} {int(entry.launch)} "
                     f"{len(entry.pattern)} {pattern}".rstrip())
    for element, channel in enumerate(stimulus.element_map):
        if element < len(stimulus.positions_um):
            x, z = stimulus.positions_um[element]
            lines.append(f"element {element} {float(x)!r} {float(z)!r} {int(channel)}")
    for channel, value in sorted(stimulus.dc.items()):
        lines.append(f"dc {int(channel)} {int(value)}")
    for channel, sample, value in stimulus.full_scale:
        lines.append(f"full_scale {int(channel)} {int(sample)} {int(value)}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_stim_hex(path, samples):
    with open(path, "w") as handle:
        for row in samples:
            handle.write(" ".join(f"{int(value) & 0xFFFF:04x}" for value in row) + "\n")


def read_stim_hex(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if not line.strip():
                continue
            values = [int(word, 16) & 0x3FFF for word in line.split()]
            rows.append([value - 0x4000 if value & 0x2000 else value for value in values])
    return np.array(rows, dtype=np.int64)
