# Beamforming error budget

import math
from dataclasses import dataclass

import numpy as np

from . import szb_geometry as geometry
from .build_case import load_case
from .szb_dgen_model import SEGMENT, DelayGenerator
from .szb_rx_model import (BEAM_SUM_MAX, BEAM_SUM_MIN, RF_MAX, RF_MIN, Firing, ReceiveInput, gain_at,
                           interpolator_bias, receive_line, window_before)

# Steps of the receive path in signal order, each with its label in the report
STEPS = [
    ("chord", "delay generation, 16-sample chord"),
    ("points", "delay generation, fixed-point arithmetic"),
    ("phase", "phase rounding"),
    ("response", "interpolator response"),
    ("adc", "ADC quantization"),
    ("dc", "DC removal"),
    ("interp_round", "interpolator output rounding"),
    ("apodization", "apodization product rounding"),
    ("output", "gain, saturation and output rounding"),
]
AXIS_TOLERANCE_UM = 100.0


@dataclass
class BudgetResult:
    name: str
    signal: float
    errors: dict
    total_float: float
    total_model: float
    bit_exact: bool
    axis: dict
    combined: dict
    lines: int
    frequency: float = 0.0
    bias: float = 0.0


def db_below(signal, error):
    if error <= 0.0:
        return math.inf
    return 10.0 * math.log10(signal / error)


def on_axis(target, settings):
    """Whether a target lies on the beam's axis (perpendicular distance in micrometres)."""
    theta = settings.angle * 2.0 * math.pi / 65536.0
    dx = target[0] - settings.origin_um[0]
    dz = target[1] - settings.origin_um[1]
    return abs(dx * math.cos(theta) - dz * math.sin(theta)) <= AXIS_TOLERANCE_UM


class Budget:
    """Error of every step of the receive path against the float64 delay-and-sum, for one case.

    The line of firing 1 is computed at a start frame that is a whole number of stimulus periods,
    so the echoes are aligned with the firing as in the second pass of the RF runner.
    """

    def __init__(self, case_path, coefficients):
        self.case = load_case(case_path)
        self.coefficients = np.asarray(coefficients, dtype=np.int64)
        self.phases, self.taps = self.coefficients.shape
        self.phase_bits = int(round(math.log2(self.phases)))
        if 1 << self.phase_bits != self.phases:
            raise ValueError(f"{self.phases} phases is not a power of two")
        self.before = window_before(self.taps)
        stimulus = self.case.stimulus
        self.start = 4 * stimulus.period
        self.image = self.case.images[0]
        self.entry = self.image.entries[0]
        self.profile = self.image.rx_profiles[self.entry.rx]
        self.beams = min(self.entry.beams, self.case.build.beams)
        self.elements = self.case.build.channels
        self.receive = ReceiveInput(samples=stimulus.samples(), lock_index=0, lock_afe=0, periodic=True,
                                    firings=[Firing(1, self.start, 1, self.image)])
        generator = DelayGenerator(self.image, self.profile, self.entry.beams, self.elements,
                                   slots=self.case.build.beams)
        self.generator = generator
        self.delay, self.phase, self.weight, self.fine, self.active = generator.taps(self.phase_bits)
        self.depth = geometry.depths(self.profile)
        self.gain = gain_at(self.profile.gain, self.depth)
        self.unmasked = set(self.image.mask)

    # Element signals
    def analytic(self, element, index, targets=None):
        """Analytic echo of an element at global sample times (real), zero on a masked channel."""
        channel = self.image.element_map[element]
        index = np.asarray(index, dtype=np.float64)
        if channel not in self.unmasked:
            return np.zeros_like(index)
        stimulus = self.case.stimulus
        if targets is None:
            return stimulus.element_signal(element, index)
        saved = stimulus.targets
        try:
            stimulus.targets = targets
            return stimulus.element_signal(element, index) if targets else np.zeros_like(index)
        finally:
            stimulus.targets = saved

    def chord(self, beam):
        """Float64 delay interpolated linearly between exact delays at the segment starts."""
        starts = self.generator.segment_starts()
        points = geometry.delay(self.profile, self.image.positions_um, self.profile.beams[beam], starts,
                                self.elements)
        offset = self.depth - self.profile.start
        segment = offset // SEGMENT
        step = (offset % SEGMENT) / SEGMENT
        return points[:, segment] + step[None, :] * (points[:, segment + 1] - points[:, segment])

    # Beam outputs after each step
    def linear_outputs(self, beam, weights, targets=None):
        """Weighted sums after the linear steps, float, before gain, in ADC units."""
        settings = self.profile.beams[beam]
        exact = geometry.delay(self.profile, self.image.positions_um, settings, self.depth, self.elements)
        chord = self.chord(beam)
        generated = self.fine[:, beam, :] / 256.0
        position = self.delay[:, beam, :]
        rounded = position + self.phase[:, beam, :] / self.phases
        outputs = {name: np.zeros(len(self.depth)) for name in ("ideal", "chord", "points", "phase",
                                                                 "response")}
        for element in range(self.elements):
            weight = weights[element] / 65536.0
            if not weight.any():
                continue
            outputs["ideal"] += weight * self.analytic(element, self.start + exact[element], targets)
            outputs["chord"] += weight * self.analytic(element, self.start + chord[element], targets)
            outputs["points"] += weight * self.analytic(element, self.start + generated[element], targets)
            outputs["phase"] += weight * self.analytic(element, self.start + rounded[element], targets)
            first = self.start + int(position[element].min()) - self.before
            last = self.start + int(position[element].max()) + self.taps - self.before
            samples = self.analytic(element, np.arange(first, last), targets)
            window = self.window(samples, position[element] + self.start - self.before - first)
            response = (self.coefficients[self.phase[element, beam]] * window).sum(axis=-1) / 16384.0
            outputs["response"] += weight * response
        return outputs

    def window(self, samples, offset):
        return np.stack([samples[offset + j] for j in range(self.taps)], axis=-1)

    def integer_outputs(self, beam, weights):
        """Sums after ADC quantization, DC removal and the fixed-point roundings."""
        position = self.delay[:, beam, :]
        raw = self.case.stimulus.samples()
        first = self.start + int(position.min()) - self.before
        last = self.start + int(position.max()) + self.taps - self.before
        cleaned = self.receive.elements(first, last, self.elements)
        outputs = {name: np.zeros(len(self.depth)) for name in ("adc", "dc", "interp_round")}
        contributions = np.zeros(len(self.depth), dtype=np.int64)
        indices = np.arange(first, last + 1)
        period = raw.shape[0]
        for element in range(self.elements):
            weight = weights[element]
            if not weight.any():
                continue
            channel = self.image.element_map[element]
            quantized = raw[indices % period, channel] if channel in self.unmasked \
                else np.zeros(len(indices), dtype=np.int64)
            offset = position[element] + self.start - self.before - first
            row = self.coefficients[self.phase[element, beam]]
            accumulated_raw = (row * self.window(quantized, offset)).sum(axis=-1)
            accumulated = (row * self.window(cleaned[element], offset)).sum(axis=-1)
            rounded = (accumulated + (1 << 13)) >> 14
            outputs["adc"] += weight / 65536.0 * accumulated_raw / 16384.0
            outputs["dc"] += weight / 65536.0 * accumulated / 16384.0
            outputs["interp_round"] += weight / 65536.0 * rounded
            contributions += (rounded * weight + (1 << 15)) >> 16
        outputs["apodization"] = contributions.astype(np.float64)
        beam_sum = np.clip(contributions, BEAM_SUM_MIN, BEAM_SUM_MAX)
        outputs["output"] = np.clip((beam_sum * self.gain + (1 << 11)) >> 12, RF_MIN, RF_MAX)
        return outputs

    def run(self, say=print):
        results = receive_line(self.receive, self.image, self.profile, self.start,
                               (self.delay, self.phase, self.weight), self.coefficients, self.beams)
        scale = self.gain / 4096.0
        signal = 0.0
        errors = {name: 0.0 for name, _ in STEPS}
        total = model_total = 0.0
        bit_exact = True
        axis = {"on": 0.0, "off": 0.0}
        combined = {"delay_phase": 0.0}
        for beam in range(self.beams):
            say(f"budget: {self.case.name} beam {beam}")
            weights = self.weight[:, beam, :] * results[beam].good
            outputs = self.linear_outputs(beam, weights)
            outputs.update(self.integer_outputs(beam, weights))
            scaled = {name: value * scale for name, value in outputs.items() if name != "output"}
            scaled["output"] = outputs["output"].astype(np.float64)
            reference = scaled["ideal"]
            signal += float(np.sum(reference ** 2))
            previous = reference
            for name, _ in STEPS:
                errors[name] += float(np.sum((scaled[name] - previous) ** 2))
                previous = scaled[name]
            combined["delay_phase"] += float(np.sum((scaled["phase"] - scaled["chord"]) ** 2))
            total += float(np.sum((scaled["output"] - reference) ** 2))
            model_total += float(np.sum((results[beam].rf - reference) ** 2))
            bit_exact &= bool((results[beam].rf == outputs["output"]).all())

            # Split the linear steps by the targets on and off the beam's axis
            settings = self.profile.beams[beam]
            targets = list(self.case.stimulus.targets)
            centred = [t for t in targets if on_axis(t, settings)]
            say(f"budget: {self.case.name} beam {beam}: {len(centred)} of {len(targets)} targets on its axis")
            for side, chosen in (("on", centred), ("off", [t for t in targets if not on_axis(t, settings)])):
                part = self.linear_outputs(beam, weights, chosen)
                axis[side] += float(np.sum(((part["response"] - part["ideal"]) * scale) ** 2))
        return BudgetResult(name=self.case.name, signal=signal, errors=errors, total_float=total,
                            total_model=model_total, bit_exact=bit_exact, axis=axis,
                            combined=combined, lines=self.beams,
                            frequency=self.case.stimulus.frequency,
                            bias=interpolator_bias(self.coefficients, self.case.stimulus.frequency))


def report(results, say=print):
    """Table of dB below signal, one row per step and one column per case."""
    names = [result.name for result in results]
    width = max(len(label) for _, label in STEPS) + 2
    say("budget: " + "step".ljust(width) + "".join(name.rjust(20) for name in names))

    def row(label, values):
        cells = "".join((f"{value:.1f}" if math.isfinite(value) else "exact").rjust(20) for value in values)
        say("budget: " + label.ljust(width) + cells)

    for name, label in STEPS:
        row(label, [db_below(r.signal, r.errors[name]) for r in results])
    row("fixed-point arithmetic and phase rounding together",
        [db_below(r.signal, r.combined["delay_phase"]) for r in results])
    row("linear steps, on-axis targets", [db_below(r.signal, r.axis["on"]) for r in results])
    row("linear steps, off-axis targets", [db_below(r.signal, r.axis["off"]) for r in results])
    row("total, steps chained", [db_below(r.signal, r.total_float) for r in results])
    row("total, fixed-point model", [db_below(r.signal, r.total_model) for r in results])
    for r in results:
        say(f"budget: {r.name}: interpolator response averaged over the phases at {r.frequency:g} f_s "
            f"is {r.bias:.1f} dB, the same on every channel")
    say("budget: chained steps bit-exact with the model: "
        + ", ".join(f"{r.name} {'yes' if r.bit_exact else 'NO'}" for r in results))
