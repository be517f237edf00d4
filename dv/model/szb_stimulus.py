# AFE point-target stimulus

import math
from dataclasses import dataclass, field

import numpy as np

from .szb_image import SAMPLE_RATE

SAMPLE_MIN = -8192
SAMPLE_MAX = 8191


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
    # Transmits of a run as (origin in AFE samples, first owned sample), in order
    origins: list = None

    def arrivals(self):
        """Echo arrival of every target at every element, in samples, shape (elements, targets)."""
        k = SAMPLE_RATE / self.speed
        elements = np.array(self.positions_um, dtype=np.float64) * 1e-6
        origin = np.array(self.origin_um, dtype=np.float64) * 1e-6
        result = np.zeros((len(elements), len(self.targets)))
        for index, (target_x, target_z, _) in enumerate(self._targets()):
            target = np.array([target_x, target_z]) * 1e-6
            transmit = np.hypot(*(target - origin))
            receive = np.hypot(elements[:, 0] - target[0], elements[:, 1] - target[1])
            result[:, index] = k * (transmit + receive) + self.t0
        return result

    def _targets(self):
        for target in self.targets:
            yield target[0], target[1], (target[2] if len(target) > 2 else 1.0)

    @property
    def sigma(self):
        return self.sigma_periods / self.frequency

    def firing_origin(self, afe_time):
        """Origin of the transmit that owns each time, NaN before the first one."""
        firsts = np.array([first for _, first in self.origins], dtype=np.float64)
        starts = np.array([origin for origin, _ in self.origins], dtype=np.float64)
        index = np.searchsorted(firsts, afe_time, side="right") - 1
        return np.where(index >= 0, starts[np.maximum(index, 0)] if len(starts) else 0.0, np.nan)

    def element_signal(self, element, afe_time):
        """Analytic echo of one element at real AFE sample times, periodic in the period.

        Without origins the echoes start at the phase. With the transmits of a run, the
        echoes of each transmit start at its origin and hold until the next one owns the
        time, and there are none before the first.
        """
        afe_time = np.asarray(afe_time, dtype=np.float64)
        sigma = self.sigma
        total = np.zeros_like(afe_time)
        arrivals = self.arrivals()
        origin = self.phase if self.origins is None else self.firing_origin(afe_time)
        for index, (_, _, gain) in enumerate(self._targets()):
            offset = afe_time - origin - arrivals[element, index]
            offset = offset - self.period * np.round(offset / self.period)
            envelope = np.exp(-0.5 * (offset / sigma) ** 2)
            total += self.amplitude * gain * envelope * np.cos(2 * math.pi * self.frequency * offset)
        if self.origins is not None:
            total = np.where(np.isnan(origin), 0.0, total)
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
             f"t0 {float(stimulus.t0)!r}"]
    for x, z, gain in stimulus._targets():
        lines.append(f"target {float(x)!r} {float(z)!r} {float(gain)!r}")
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
