# Beamforming error budget

import math
from dataclasses import dataclass

import numpy as np

from . import szb_geometry as geometry
from .build_case import load_case
from .szb_dgen_model import SEGMENT, DelayGenerator, to_int16
from .szb_iqd_model import is_iq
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
    profile: int = 0
    beam_figures: dict = None
    regions: dict = None
    estimates: dict = None
    delay_spread: dict = None
    ties: str = "up"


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

    def __init__(self, case_path, coefficients, profile=None, ties="up", beam=None):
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
        self.entry = self.select_entry(profile)
        self.profile = self.image.rx_profiles[self.entry.rx]
        self.beams = min(self.entry.beams, self.case.build.beams)
        if beam is not None and not 0 <= beam < self.beams:
            raise ValueError(f"{self.case.name}: the firing has no beam {beam}")
        self.chosen = list(range(self.beams)) if beam is None else [beam]
        self.elements = self.case.build.channels
        self.receive = ReceiveInput(samples=stimulus.samples(), lock_index=0, lock_afe=0, periodic=True,
                                    firings=[Firing(1, self.start, 1, self.image)])
        generator = DelayGenerator(self.image, self.profile, self.entry.beams, self.elements,
                                   slots=self.case.build.beams)
        self.generator = generator
        self.delay, self.phase, self.weight, self.fine, self.active = generator.taps(self.phase_bits)
        self.ties = ties
        if ties == "even":
            self.round_ties_to_even()
        elif ties != "up":
            raise ValueError(f"unknown rounding of ties {ties}")
        self.depth = geometry.depths(self.profile)
        self.gain = gain_at(self.profile.gain, self.depth)
        self.unmasked = set(self.image.mask)
        # The float64 steps take the positions of the echoes, the generated delays those of the image
        self.positions = self.case.positions_um or self.image.positions_um

    def round_ties_to_even(self):
        """Round the delay to the phase step with ties to even instead of up (not the specification).

        The specification rounds E, which has 12 fraction bits, half up to the phase step.
        This variant lets the budget show what an unbiased rounding of ties would give.
        """
        count = self.profile.count
        offset = np.arange(count, dtype=np.int64)
        segment = offset // SEGMENT
        step = offset % SEGMENT
        shift = 12 - self.phase_bits
        half = 1 << (shift - 1)
        for beam in range(self.delay.shape[1]):
            points = self.generator.exact_points(beam)
            slope = points[:, 1:] - points[:, :-1]
            value = 16 * points[:, segment] + step[None, :] * slope[:, segment]
            low = value & ((1 << shift) - 1)
            quantized = value >> shift
            quantized = quantized + ((low > half) | ((low == half) & (quantized & 1 == 1)))
            self.delay[:, beam, :] = to_int16(quantized >> self.phase_bits)
            self.phase[:, beam, :] = quantized & (self.phases - 1)

    def select_entry(self, profile):
        """List entry of the given receive profile, or of the first RF profile, or the first entry."""
        entries = self.image.entries
        if profile is not None:
            for entry in entries:
                if entry.rx == profile:
                    return entry
            raise ValueError(f"{self.case.name}: no list entry uses receive profile {profile}")
        for entry in entries:
            if not is_iq(self.image.rx_profiles[entry.rx]):
                return entry
        return entries[0]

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
        points = geometry.delay(self.profile, self.positions, self.profile.beams[beam], starts,
                                self.elements)
        offset = self.depth - self.profile.start
        segment = offset // SEGMENT
        step = (offset % SEGMENT) / SEGMENT
        return points[:, segment] + step[None, :] * (points[:, segment + 1] - points[:, segment])

    # Beam outputs after each step
    def linear_outputs(self, beam, weights, targets=None):
        """Weighted sums after the linear steps, float, before gain, in ADC units."""
        settings = self.profile.beams[beam]
        exact = geometry.delay(self.profile, self.positions, settings, self.depth, self.elements)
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

    def slope(self, element, index, targets=None):
        """Time derivative of the analytic echo, by a central difference."""
        step = 1e-3
        index = np.asarray(index, dtype=np.float64)
        return (self.analytic(element, index + step, targets)
                - self.analytic(element, index - step, targets)) / (2.0 * step)

    def response(self, phase):
        """Response of the table rows at the echo frequency relative to the ideal delay, and its slope.

        Returns H - 1 and dH / d omega for each phase given.
        """
        omega = 2.0 * math.pi * self.case.stimulus.frequency
        lags = (np.arange(self.taps) - self.before)[None, :] - np.arange(self.phases)[:, None] / self.phases
        terms = self.coefficients.astype(np.float64) / 16384.0 * np.exp(1j * omega * lags)
        return terms.sum(axis=-1)[phase] - 1.0, (1j * lags * terms).sum(axis=-1)[phase]

    def complex_echo(self, element, index):
        """Complex echo of an element whose real part is the analytic echo, zero on a masked channel."""
        stimulus = self.case.stimulus
        index = np.asarray(index, dtype=np.float64)
        total = np.zeros(index.shape, dtype=np.complex128)
        if self.image.element_map[element] not in self.unmasked:
            return total
        arrivals = stimulus.arrivals()[element]
        for number, (_, _, gain) in enumerate(stimulus._targets()):
            offset = index - stimulus.phase - arrivals[number]
            offset = offset - stimulus.period * np.round(offset / stimulus.period)
            total += stimulus.amplitude * gain * np.exp(-0.5 * (offset / stimulus.sigma) ** 2
                                                        + 2j * math.pi * stimulus.frequency * offset)
        return total

    def estimates(self, beam, weights):
        """Error of each step from a first-order or statistical model, independent of the chained steps.

        The delay steps take the echo's slope times the delay change, and the interpolator
        response the error of each row and its slope over frequency at the echo frequency,
        applied to the complex echo. A rounding step takes a uniform error of one step
        (variance 1/12) where its input exceeds one step, and the input's own square below
        that, because a rounded zero has no error. Elements that see the same echo with the
        same delay and weight (mirrored about the beam origin) round alike, so their errors
        add in amplitude. Returns error power per depth in ADC units before gain.
        """
        settings = self.profile.beams[beam]
        exact = geometry.delay(self.profile, self.positions, settings, self.depth, self.elements)
        chord = self.chord(beam)
        generated = self.fine[:, beam, :] / 256.0
        rounded = self.delay[:, beam, :] + self.phase[:, beam, :] / self.phases
        omega = 2.0 * math.pi * self.case.stimulus.frequency
        linear = {name: np.zeros(len(self.depth)) for name in ("chord", "points", "phase", "response",
                                                                 "delay_phase")}
        noise = {name: np.zeros(len(self.depth)) for name in ("adc", "interp_round", "apodization")}
        for element in range(self.elements):
            weight = weights[element] / 65536.0
            if not weight.any():
                continue
            for name, before, after in (("chord", exact, chord), ("points", chord, generated),
                                        ("phase", generated, rounded), ("delay_phase", chord, rounded)):
                linear[name] += weight * self.slope(element, self.start + before[element]) \
                    * (after[element] - before[element])
            time = self.start + rounded[element]
            error, slope = self.response(self.phase[element, beam])
            echo = self.complex_echo(element, time)
            step = 1e-3
            change = (self.complex_echo(element, time + step) - self.complex_echo(element, time - step)) \
                / (2.0 * step)
            linear["response"] += weight * np.real(error * echo - 1j * slope * (change - 1j * omega * echo))

        # Take the echoes one at a time, and round alike the elements that see the same echo
        # with the same delay and weight
        arrivals = self.case.stimulus.arrivals()
        for number, target in enumerate(self.case.stimulus.targets):
            groups = {}
            for element in range(self.elements):
                if not weights[element].any() or self.image.element_map[element] not in self.unmasked:
                    continue
                key = (self.fine[element, beam].tobytes(), weights[element].tobytes(),
                       round(float(arrivals[element, number]), 9))
                groups.setdefault(key, []).append(element)
            for members in groups.values():
                element = members[0]
                weight = weights[element] / 65536.0
                rows = self.coefficients[self.phase[element, beam]].astype(np.float64) / 16384.0
                taps = self.start + self.delay[element, beam][:, None] + np.arange(self.taps)[None, :] \
                    - self.before
                inputs = self.analytic(element, taps.ravel(), [target]).reshape(taps.shape)
                value = np.abs(self.analytic(element, self.start + rounded[element], [target]))
                alike = len(members) ** 2
                quantized = rows ** 2 * np.minimum(inputs ** 2, 1.0 / 12.0)
                noise["adc"] += alike * weight ** 2 * quantized.sum(axis=-1)
                noise["interp_round"] += alike * weight ** 2 * np.minimum(value ** 2, 1.0 / 12.0)
                noise["apodization"] += alike * np.minimum((weight * value) ** 2, 1.0 / 12.0)
        result = {name: value ** 2 for name, value in linear.items()}
        result.update(noise)
        return result

    def line_position(self, target, settings):
        """Depth at which a target's echo reaches a beam's line, transmitted from the stimulus origin."""
        stimulus = self.case.stimulus
        k = geometry.scale(self.profile) * 1e-6
        point = np.array(target[:2], dtype=np.float64)
        transmit = np.hypot(*(point - np.array(stimulus.origin_um, dtype=np.float64)))
        receive = np.hypot(*(point - np.array(settings.origin_um, dtype=np.float64)))
        return k * (transmit + receive) + stimulus.t0 - settings.t0 / 256.0

    def regions(self, beam):
        """Per depth: 0 near an echo of a target on the beam's axis, 1 near another echo, 2 elsewhere."""
        settings = self.profile.beams[beam]
        reach = 4.0 * self.case.stimulus.sigma
        region = np.full(len(self.depth), 2)
        for side in (1, 0):
            for target in self.case.stimulus.targets:
                if on_axis(target, settings) == (side == 0):
                    near = np.abs(self.depth - self.line_position(target, settings)) <= reach
                    region[near] = side
        return region

    def delay_spread(self, beam, weights):
        """Weighted mean delay error over the aperture at the beam's on-axis echoes, in samples.

        Returns the mean and the rms of the weighted mean over those depths, with the rms that
        independent roundings would give and the rms when elements with equal delays (mirrored
        about the origin of an unsteered beam) round alike.
        """
        settings = self.profile.beams[beam]
        sigma = self.case.stimulus.sigma
        near = np.zeros(len(self.depth), dtype=bool)
        for target in self.case.stimulus.targets:
            if on_axis(target, settings):
                near |= np.abs(self.depth - self.line_position(target, settings)) <= sigma
        weights = weights.astype(np.float64)
        total = weights.sum(axis=0)
        near &= total > 0
        if not near.any():
            return None
        exact = geometry.delay(self.profile, self.positions, settings, self.depth, self.elements)
        rounded = self.delay[:, beam, :] + self.phase[:, beam, :] / self.phases
        mean = (weights * (rounded - exact)).sum(axis=0)[near] / total[near]
        step = (1.0 / self.phases) / math.sqrt(12.0)
        independent = step * np.sqrt((weights ** 2).sum(axis=0)[near]) / total[near]
        _, alike = np.unique(self.fine[:, beam, :], axis=0, return_inverse=True)
        alike = np.ravel(alike)
        grouped = np.zeros(int(near.sum()))
        for group in np.unique(alike):
            grouped += weights[alike == group][:, near].sum(axis=0) ** 2
        mirrored = step * np.sqrt(grouped) / total[near]
        return {"mean": float(mean.mean()), "rms": float(np.sqrt(np.mean(mean ** 2))),
                "independent": float(np.sqrt(np.mean(independent ** 2))),
                "mirrored": float(np.sqrt(np.mean(mirrored ** 2)))}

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
        combined = {"delay_phase": 0.0, "linear": 0.0}
        beam_figures = {}
        regions = {"signal": np.zeros(3), "total": np.zeros(3), "delay_phase": np.zeros(3)}
        estimates = {}
        spreads = []
        for beam in self.chosen:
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
            combined["linear"] += float(np.sum((scaled["response"] - reference) ** 2))
            total += float(np.sum((scaled["output"] - reference) ** 2))
            line_error = float(np.sum((results[beam].rf - reference) ** 2))
            model_total += line_error
            beam_figures[beam] = db_below(float(np.sum(reference ** 2)), line_error)
            bit_exact &= bool((results[beam].rf == outputs["output"]).all())

            # Split the error by depth, near the echoes on and off the beam's axis
            region = self.regions(beam)
            for index in range(3):
                chosen = region == index
                regions["signal"][index] += float(np.sum(reference[chosen] ** 2))
                regions["total"][index] += float(np.sum((results[beam].rf - reference)[chosen] ** 2))
                delay_error = (scaled["phase"] - scaled["chord"])[chosen]
                regions["delay_phase"][index] += float(np.sum(delay_error ** 2))

            # Estimate every step independently
            for name, power in self.estimates(beam, weights).items():
                estimates[name] = estimates.get(name, 0.0) + float(np.sum(power * scale ** 2))
            estimates["output"] = estimates.get("output", 0.0) + float(np.sum(np.minimum(reference ** 2,
                                                                                        1.0 / 12.0)))
            spread = self.delay_spread(beam, weights)
            if spread is not None:
                spreads.append(spread)

            # Split the linear steps by the targets on and off the beam's axis
            settings = self.profile.beams[beam]
            targets = list(self.case.stimulus.targets)
            centred = [t for t in targets if on_axis(t, settings)]
            say(f"budget: {self.case.name} beam {beam}: {len(centred)} of {len(targets)} targets on its axis")
            for side, chosen in (("on", centred), ("off", [t for t in targets if not on_axis(t, settings)])):
                part = self.linear_outputs(beam, weights, chosen)
                axis[side] += float(np.sum(((part["response"] - part["ideal"]) * scale) ** 2))
        delay_spread = None
        if spreads:
            delay_spread = {key: float(np.sqrt(np.mean([spread[key] ** 2 for spread in spreads])))
                            for key in ("rms", "independent", "mirrored")}
            delay_spread["mean"] = float(np.mean([spread["mean"] for spread in spreads]))
        return BudgetResult(name=self.case.name, signal=signal, errors=errors, total_float=total,
                            total_model=model_total, bit_exact=bit_exact, axis=axis,
                            combined=combined, lines=len(self.chosen),
                            frequency=self.case.stimulus.frequency,
                            bias=interpolator_bias(self.coefficients, self.case.stimulus.frequency),
                            profile=self.entry.rx, beam_figures=beam_figures, regions=regions,
                            estimates=estimates, delay_spread=delay_spread, ties=self.ties)


def report(results, say=print):
    """Table of dB below signal, one row per step and one column per case."""
    names = [result.name for result in results]
    width = 60
    say("budget: " + "step".ljust(width) + "".join(name.rjust(20) for name in names))

    def cell(value):
        if value is None:
            return "".rjust(20)
        if isinstance(value, int):
            return str(value).rjust(20)
        return (f"{value:.1f}" if math.isfinite(value) else "exact").rjust(20)

    def row(label, values):
        say("budget: " + label.ljust(width) + "".join(cell(value) for value in values))

    row("receive profile", [r.profile for r in results])
    for r in results:
        if r.ties != "up":
            say(f"budget: {r.name}: ties of the phase rounding go {r.ties}, which is not the specification")
    for name, label in STEPS:
        row(label, [db_below(r.signal, r.errors[name]) for r in results])
    row("fixed-point arithmetic and phase rounding together",
        [db_below(r.signal, r.combined["delay_phase"]) for r in results])
    row("linear steps together", [db_below(r.signal, r.combined["linear"]) for r in results])
    row("linear steps, on-axis targets", [db_below(r.signal, r.axis["on"]) for r in results])
    row("linear steps, off-axis targets", [db_below(r.signal, r.axis["off"]) for r in results])
    row("total, steps chained", [db_below(r.signal, r.total_float) for r in results])
    row("total, fixed-point model", [db_below(r.signal, r.total_model) for r in results])

    # Lines one by one
    for beam in sorted({beam for r in results for beam in r.beam_figures}):
        row(f"total, line of beam {beam} alone", [r.beam_figures.get(beam) for r in results])

    # Depths near the echoes
    for index, place in enumerate(("near on-axis echoes", "near off-axis echoes", "elsewhere")):
        row(f"signal {place}, percent", [100.0 * r.regions["signal"][index] / r.signal for r in results])
        row(f"total, samples {place}", [db_below(r.signal, r.regions["total"][index]) for r in results])
        row(f"arithmetic and phase rounding, samples {place}",
            [db_below(r.signal, r.regions["delay_phase"][index]) for r in results])

    # Independent estimates of the steps
    for name, label in STEPS + [("delay_phase", "fixed-point arithmetic and phase rounding together")]:
        if name in results[0].estimates:
            row(f"estimate, {label}", [db_below(r.signal, r.estimates[name]) for r in results])
    for r in results:
        spread = r.delay_spread
        if spread is None:
            say(f"budget: {r.name}: no on-axis echo in the lines, delay spread not measured")
            continue
        omega = 2.0 * math.pi * r.frequency
        say(f"budget: {r.name}: delay error averaged over the aperture at the on-axis echoes "
            f"{spread['mean'] * 256:+.3f}/256 sample on average, rms {spread['rms'] * 256:.3f}/256 "
            f"({db_below(1.0, (omega * spread['rms']) ** 2):.1f} dB), "
            f"{spread['independent'] * 256:.3f}/256 for independent roundings and "
            f"{spread['mirrored'] * 256:.3f}/256 where elements with equal delays round alike")
    for r in results:
        say(f"budget: {r.name}: interpolator response averaged over the phases at {r.frequency:g} f_s "
            f"is {r.bias:.1f} dB, the same on every channel")
    say("budget: chained steps bit-exact with the model: "
        + ", ".join(f"{r.name} {'yes' if r.bit_exact else 'NO'}" for r in results))
