# Test case builder

import argparse
import json
import math
import os
import sys
from dataclasses import dataclass, field

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import szb_geometry as geometry
from .szb_dgen_model import DelayGenerator
from .szb_image import (BUILDS, DIVERGING, FIRST, FOCUSED, LAST, MAGIC, MIDDLE, PLANE, SAMPLE_RATE,
                        SINGLE, Beam, Entry, Image, RxProfile, TxProfile, Wave, angle_units,
                        crc32_words, encode_image, fnumber_units, gain_curve, hann_window,
                        linear_positions, list_words, rect_window, speed_units, write_image_hex,
                        write_list_hex)
from .szb_iqd_model import FORMAT_IQ, FORMAT_RF, design_fir
from .szb_group_rules import compound_codes, ring_fails, wave_ring_values
from .szb_ring_bounds import ring_range_fails
from .szb_stimulus import PATTERN_CYCLES, Stimulus, WaveEntry, write_geometry
from .szb_tx_model import (TX_LATENCY, Limits, channel_plan, duty_walk, played_segments,
                           validator_codes)

SETUP_FRAMES = 128
PRI_MARGIN = 160
RING_LAST = 1023
WINDOW_BEFORE = 3
WINDOW_AFTER = 4
MARKER_PERIOD = 64
MAX_WAVES = 32
WAVE_KINDS = {"focused": FOCUSED, "plane": PLANE, "diverging": DIVERGING}
POSITIONS = {"single": SINGLE, "first": FIRST, "middle": MIDDLE, "last": LAST}


@dataclass
class Case:
    name: str
    build: object
    model: dict
    tb: dict
    images: list = field(default_factory=list)
    words: list = field(default_factory=list)
    tags: list = field(default_factory=list)
    expect_codes: list = field(default_factory=list)
    live_duty: list = field(default_factory=list)
    groups: list = field(default_factory=list)
    corruptions: list = field(default_factory=list)
    probe_id: int = 1
    stimulus: Stimulus = None
    # Element positions of the echoes and of the float64 reference
    positions_um: list = None


# Probe description
def probe_map(build, spec):
    elements = build.channels
    kind = spec.get("map", "identity")
    if isinstance(kind, list):
        return list(kind)
    if kind == "reverse":
        return list(reversed(range(elements)))
    if kind == "lanes":
        # Interleave so that neighbouring elements sit on different lanes
        lanes = build.lanes
        return [(e % lanes) * 8 + e // lanes for e in range(elements)]
    return list(range(elements))


def probe_positions(build, spec):
    count = spec.get("elements", build.channels)
    pitch = spec.get("pitch_um", 300)
    positions = linear_positions(count, pitch, spec.get("position_rounding", "even"))
    if "positions_um" in spec and "position_rounding" in spec:
        raise ValueError("position_rounding rounds the positions on the pitch and cannot take positions_um")
    if "positions_um" in spec:
        positions = [tuple(position) for position in spec["positions_um"]]
    positions = positions + [(0, 0)] * (build.channels - len(positions))
    return positions, count


def echo_positions(build, spec, positions):
    """Element positions that the echoes and the float64 reference use.

    With "exact_positions" the elements sit exactly on the pitch, while the image
    holds the positions rounded to whole micrometres, as the block is programmed.
    """
    if not spec.get("exact_positions", False):
        return list(positions)
    if "positions_um" in spec:
        raise ValueError("exact_positions places the elements on the pitch and cannot take positions_um")
    count = spec.get("elements", build.channels)
    pitch = spec.get("pitch_um", 300)
    centre = (count - 1) / 2
    exact = [((e - centre) * pitch, 0.0) for e in range(count)]
    return exact + [(0.0, 0.0)] * (build.channels - count)


def element_list(spec, count):
    if spec in (None, "all"):
        return list(range(count))
    if isinstance(spec, dict):
        return list(range(spec["from"], spec["to"] + 1))
    return list(spec)


# Transmit profile from the case description
def make_wave(spec):
    """Wave of a transmit profile from its "wave" key."""
    wave_spec = spec.get("wave")
    if wave_spec is None:
        return Wave(t_w=int(round(float(spec.get("t_w", 0)) * 256)))
    kind = wave_spec.get("kind", "focused")
    kind = WAVE_KINDS[kind] if isinstance(kind, str) else int(kind)
    source = tuple(int(value) for value in wave_spec.get("source_um", (0, 0)))
    # The image holds each coordinate in 16 bits, and a wrapped value would differ from the model's
    if any(not -32768 <= value <= 32767 for value in source):
        raise ValueError(f"virtual source {source} um does not fit the signed 16-bit fields of the image")
    return Wave(kind=kind, angle=angle_units(wave_spec.get("angle_deg", 0.0)), source_um=source)


def waveform_lead(profile):
    """Cycles of the waveform before its first pulse."""
    lead = 0
    for duration, code in played_segments(profile):
        if code in (1, 2):
            return lead
        lead += duration
    return lead


def wave_travel(wave, positions, speed):
    """Time in samples at which a plane or diverging wave that passes the origin at 0 reaches each element."""
    k = SAMPLE_RATE / (speed / 32.0)
    points = np.array(positions, dtype=np.float64) * 1e-6
    if wave.kind == PLANE:
        alpha = wave.angle * 2.0 * math.pi / 65536.0
        return k * (points[:, 0] * math.sin(alpha) + points[:, 1] * math.cos(alpha))
    source = np.array(wave.source_um, dtype=np.float64) * 1e-6
    return k * (np.hypot(points[:, 0] - source[0], points[:, 1] - source[1]) - np.hypot(*source))


def launch_wave(profile, positions, elements, speed, t_w="auto"):
    """Element delays that launch a plane or diverging wave, and t_w to match.

    The earliest enabled element fires TxLatency plus the waveform lead after
    10 T_k, so with t_w "auto" the wave passes the origin at
    t_w = (TxLatency + lead) / 10 - min travel.
    """
    wave = profile.wave
    if wave.kind not in (PLANE, DIVERGING):
        raise ValueError("delays \"wave\" needs a plane or diverging wave")
    travel = wave_travel(wave, positions[:elements], speed)
    enabled = [e for e in profile.enable if e < elements]
    earliest = min(travel[e] for e in enabled)
    delays = [0] * len(profile.delays)
    for element in enabled:
        delay = int(round(10.0 * (travel[element] - earliest)))
        if delay > 0x3FFF:
            raise ValueError(f"element {element}: wave delay {delay} cycles above 14 bits")
        delays[element] = delay
    profile.delays = delays
    if t_w == "auto":
        t_w = (TX_LATENCY + waveform_lead(profile)) / 10.0 - earliest
    wave.t_w = int(round(float(t_w) * 256))


def make_tx_profile(spec, elements, positions=None, speed=1540 * 32):
    """Transmit profile of the case: enables, delays, waveform, HV level and wave.

    "wave" gives the kind ("focused", "plane" or "diverging"), "angle_deg" and
    "source_um"; "t_w" is in samples, or "auto" with delays "wave", which
    computes the element delays that launch the wave at the sound speed speed.
    """
    profile = TxProfile()
    profile.enable = element_list(spec.get("enable", "all"), elements)
    delays = spec.get("delays", "zero")
    if isinstance(delays, dict):
        # Linear steering: offset + step * element, folded into the 14-bit range
        profile.delays = [(delays.get("offset", 0) + delays.get("step", 0) * e) % 16384
                          for e in range(len(profile.delays))]
    elif isinstance(delays, list):
        profile.delays = list(delays) + [0] * (len(profile.delays) - len(delays))
    segments = spec.get("segments")
    if isinstance(segments, dict):
        segments = segments["pattern"] * segments.get("repeat", 1)
    if segments is not None:
        profile.segments = [tuple(segment) for segment in segments]
    profile.hv_level = spec.get("hv", 0)
    profile.wave = make_wave(spec)
    if delays == "wave":
        launch_wave(profile, positions, elements, speed_units(spec["speed"]) if "speed" in spec else speed,
                    spec.get("t_w", "auto"))
    return profile


# Receive profile from the case description
def make_rx_profile(spec, positions, elements, build, beams_used, waves=()):
    """Receive profile of the case; waves are those of the transmit profiles paired with it."""
    profile = RxProfile()
    profile.speed = speed_units(spec.get("speed", 1540))
    profile.fnumber = fnumber_units(spec.get("fnumber", 1.0))
    profile.start = spec.get("start", 0)
    profile.count = spec.get("count", 256)
    profile.fmt = {"rf": FORMAT_RF, "iq": FORMAT_IQ}.get(spec.get("format", 0), spec.get("format", 0))
    profile.decimation = spec.get("decimation", 0)
    profile.shift = spec.get("shift", 0)
    if "nco_frequency" in spec:
        profile.nco = int(round(spec["nco_frequency"] * 2 ** 32)) & 0xFFFFFFFF
    fir = spec.get("fir")
    if isinstance(fir, dict):
        profile.fir = design_fir(fir["cutoff"])
    elif fir is not None:
        profile.fir = [int(value) for value in fir]
    beams = spec.get("beams", [{}])
    profile.beams = []
    profile.aperture = element_list(spec.get("aperture", "all"), elements)
    for beam in beams[:4]:
        settings = Beam(origin_um=tuple(beam.get("origin_um", (0, 0))),
                        angle=angle_units(beam.get("angle_deg", 0.0)))
        t0 = beam.get("t0", 0.0)
        if t0 == "auto" and any(wave.kind != FOCUSED for wave in waves):
            # A wave is timed by t_w alone, and t0 would move the line off its targets
            t0 = 0.0
        elif t0 == "auto":
            # Offset the nearest element's lead so that delays start near zero
            t0 = max(lead_term(profile, positions, settings, e) for e in profile.aperture if e < elements)
            t0 = math.ceil(t0 * 256) / 256
        settings.t0 = int(round(t0 * 256))
        profile.beams.append(settings)
    while len(profile.beams) < 4:
        profile.beams.append(Beam(origin_um=profile.beams[-1].origin_um,
                                  angle=profile.beams[-1].angle, t0=profile.beams[-1].t0))
    gain = spec.get("gain", 1.0)
    profile.gain = gain_curve(*gain) if isinstance(gain, list) else gain_curve(gain)
    latency = spec.get("latency", "auto")
    profile.latency = 0
    if latency in ("auto", "max", "over"):
        profile.latency = auto_latency(profile, positions, elements, build, beams_used, latency,
                                       spec.get("latency_margin", 2), waves)
    else:
        profile.latency = int(latency)
    return profile


def delay_spread(profile, positions, elements, build, beams_used):
    """Largest and smallest delta(m) - m over active taps, and the lead bound term."""
    image = Image(build=build, positions_um=positions, window=rect_window())
    generator = DelayGenerator(image, profile, beams_used, elements, slots=build.beams)
    _, _, _, _, active = generator.taps()
    depth = geometry.depths(profile)
    highest, lowest, lead = -math.inf, math.inf, -math.inf
    enabled = [e for e in profile.aperture if e < elements]
    for beam in range(beams_used):
        settings = profile.beams[beam]
        exact = geometry.delay(profile, positions, settings, depth, elements) - depth[None, :]
        mask = active[:, beam, :]
        if mask.any():
            highest = max(highest, float(exact[mask].max()))
            lowest = min(lowest, float(exact[mask].min()))
        for e in enabled:
            lead = max(lead, lead_term(profile, positions, settings, e) - settings.t0 / 256.0)
    return highest, lowest, lead


def lead_term(profile, positions, settings, element):
    """k (e - o) . u in samples."""
    k = geometry.scale(profile)
    origin, sin_theta, cos_theta = geometry.beam_vectors(settings)
    x, z = np.array(positions[element], dtype=np.float64) * 1e-6
    return k * ((x - origin[0]) * sin_theta + (z - origin[1]) * cos_theta)


def wave_latency(profile, positions, elements, build, beams_used, mode, margin, waves):
    """Latency from the exact ring bounds with the transmit terms of the paired waves."""
    newest, oldest = -math.inf, -math.inf
    for wave in waves:
        for _, _, old, new in wave_ring_values(positions, profile, min(beams_used, build.beams),
                                               elements, wave, latency=0):
            oldest = max(oldest, old)
            if new is not None:
                newest = max(newest, new)
    if mode == "max":
        return int(math.floor(RING_LAST - oldest))
    if mode == "over":
        return int(math.floor(RING_LAST - oldest)) + 1
    return int(math.ceil(newest)) + margin


def auto_latency(profile, positions, elements, build, beams_used, mode, margin, waves=()):
    """Line latency: inside both ring bounds with a margin, at the oldest bound, or one past it.

    A profile paired only with focused waves with t_w = 0 keeps the rule of the
    exact delays; any other wave takes the exact ring bounds of its pair.
    """
    if any(wave.kind != FOCUSED or wave.t_w != 0 for wave in waves):
        return wave_latency(profile, positions, elements, build, beams_used, mode, margin, waves)
    highest, lowest, lead = delay_spread(profile, positions, elements, build, beams_used)
    if mode == "max":
        return int(math.floor(RING_LAST - WINDOW_BEFORE - lead))
    if mode == "over":
        # One sample past the exact rule, so both forms of the check reject it
        return int(math.floor(RING_LAST - WINDOW_BEFORE + lowest)) + 1
    return int(math.ceil(highest + WINDOW_AFTER + 1)) + margin


def ring_check(profile, positions, elements, build, beams_used):
    """RING_RANGE rule of the validator, in its fixed-point arithmetic.

    The newest-sample bound is taken at the entry range of each element, which can
    lie up to a segment before its first active depth, so the exact delays of the
    active taps alone can pass a profile that the validator rejects.
    """
    return not ring_range_fails(positions, profile, min(beams_used, build.beams), elements)


def transmit_launch(image, profile, channels):
    """Cycle of a transmit's first pulse after 10 T_k, or TxLatency when it has none."""
    plan = channel_plan(image, profile, channels)
    if not plan:
        return TX_LATENCY
    return TX_LATENCY + waveform_lead(profile) + min(plan.values())


def transmit_pattern(image, profile, channels):
    """First pulse cycle of each channel within PATTERN_CYCLES of a transmit's first pulse."""
    plan = channel_plan(image, profile, channels)
    if not plan or not any(code in (1, 2) for _, code in played_segments(profile)):
        return {}
    first = min(plan.values())
    return {channel: delay - first for channel, delay in plan.items() if delay - first < PATTERN_CYCLES}


def wave_table(case):
    """Waves of the used transmit profiles of every image, for the AFE model.

    Empty when every used profile is focused with t_w = 0 and has the same
    launch, so that the AFE model times every echo from the beam origin with
    that launch. Two profiles whose first pulses look alike must have the same
    wave, because the AFE model tells them apart by those pulses alone.
    """
    used = [(index, tx) for index, image in enumerate(case.images)
            for tx in sorted({entry.tx for entry in image.entries}) if tx < len(image.tx_profiles)]
    launches = {transmit_launch(case.images[index], case.images[index].tx_profiles[tx], case.build.channels)
                for index, tx in used}
    focused = all(case.images[index].tx_profiles[tx].wave == Wave() for index, tx in used) \
        and not case.model.get("waves")
    if focused and len(launches) <= 1:
        return []
    table = []
    for index, tx in used:
        image = case.images[index]
        profile = image.tx_profiles[tx]
        pattern = transmit_pattern(image, profile, case.build.channels)
        if not pattern:
            continue
        launch = transmit_launch(image, profile, case.build.channels)
        twin = [entry for entry in table if entry.pattern == pattern]
        if focused and twin and twin[0].launch != launch:
            # Focused profiles that pulse alike keep the launch of the stimulus image
            print(f"build_case: image {index} transmit profile {tx} pulses like ident {twin[0].ident} "
                  f"with another launch, every transmit is timed with the stimulus launch")
            return []
        if twin and (twin[0].wave != profile.wave or twin[0].launch != launch):
            raise ValueError(f"image {index} transmit profile {tx} pulses like ident {twin[0].ident} "
                             f"in its first {PATTERN_CYCLES} cycles but has another wave or launch")
        if not twin:
            table.append(WaveEntry(256 * index + tx, profile.wave, pattern, launch))
    if len(table) > MAX_WAVES:
        raise ValueError(f"{len(table)} distinct transmit waves, the AFE model holds {MAX_WAVES}")
    return table


def list_items(list_spec):
    """List items with every compound group expanded into its entries."""
    for item in list_spec:
        group = item.get("compound")
        if group is None:
            yield item
            continue
        transmits = group["tx"]
        receives = group.get("rx", 0)
        receives = receives if isinstance(receives, list) else [receives]
        lines = group.get("lines", list(range(len(receives))))
        for _ in range(item.get("repeat", 1)):
            for rx, line in zip(receives, lines):
                for number, tx in enumerate(transmits):
                    position = FIRST if number == 0 else LAST if number == len(transmits) - 1 else MIDDLE
                    entry = {key: value for key, value in group.items() if key not in ("tx", "rx", "lines")}
                    entry.update(tx=tx, rx=rx, line=line, position=position)
                    yield entry


def expected_code(image, build, probe_id, limits=None, duty_used=0, group=False):
    """Lowest validator code among the checks that this model evaluates.

    group is the GROUP bit of the commit command, which sets the old firings
    that the DUTY check across the swap counts.
    """
    codes = []
    used_rx = {entry.rx for entry in image.entries}
    used_tx = {entry.tx for entry in image.entries}
    if not image.entries or len(image.entries) > 4096 \
            or not 0 < len(image.rx_profiles) <= build.rx_profiles \
            or not 0 < len(image.tx_profiles) <= build.tx_profiles \
            or any(entry.rx >= len(image.rx_profiles) or entry.tx >= len(image.tx_profiles)
                   or not 1 <= entry.beams <= build.beams for entry in image.entries) \
            or any(not 1 <= p.count or p.start + p.count > 16384 or p.latency + p.start < 2
                   for index, p in enumerate(image.rx_profiles) if index in used_rx):
        codes.append(5)
    if sorted(image.element_map[:build.channels]) != list(range(build.channels)):
        codes.append(6)
    mask = set(image.mask)
    for index in used_rx:
        if index < len(image.rx_profiles):
            profile = image.rx_profiles[index]
            if any(image.element_map[e] not in mask for e in profile.aperture if e < build.channels):
                codes.append(7)
            if not 44800 <= profile.speed <= 52800:
                codes.append(8)
            if profile.fnumber < 16:
                codes.append(9)
            beams_used = max(entry.beams for entry in image.entries if entry.rx == index)
            if profile.fmt > FORMAT_IQ or any(abs(beam.angle) > 8192 for beam in profile.beams[:beams_used]):
                codes.append(13)
    for index in used_tx:
        if index < len(image.tx_profiles):
            if any(image.element_map[e] not in mask for e in image.tx_profiles[index].enable
                   if e < build.channels):
                codes.append(7)
    for entry in image.entries:
        if entry.rx < len(image.rx_profiles):
            profile = image.rx_profiles[entry.rx]
            if entry.pri < profile.latency + profile.start + profile.count + PRI_MARGIN:
                codes.append(11)
    if ring_fails(image, build):
        codes.append(10)
    if image.probe_id != probe_id:
        codes.append(12)
    codes += validator_codes(image, build.channels, limits or Limits(), duty_used, group)
    codes += compound_codes(image, build)
    return min(codes) if codes else 0


# Faults of the table that a host can commit
FETCH_ERROR = 1
BAD_MAGIC = 2
BAD_IMAGE_CRC = 3
BAD_LIST_CRC = 4
CORRUPTIONS = ("fetch", "magic", "image_crc", "list_crc")


def image_probe(image_spec, build, element_map, mask, probe_id):
    """Element map, channel mask and probe ID of one image, where it gives its own."""
    if "map" in image_spec:
        element_map = probe_map(build, {"map": image_spec["map"]})
    if "mask" in image_spec:
        mask = element_list(image_spec["mask"], build.channels)
    return list(element_map), list(mask), image_spec.get("probe_id", probe_id)


def corrupt_words(words, kind):
    """Image words with the magic word or one of the checksums spoiled."""
    if kind not in CORRUPTIONS:
        raise ValueError(f"unknown corruption {kind}, expected one of {', '.join(CORRUPTIONS)}")
    words = words.copy()
    index = {"magic": 0, "image_crc": 4, "list_crc": 5}.get(kind)
    if index is not None:
        words[index] ^= 0x0000_0100
    return words


def table_code(words, entries, corruption):
    """Lowest code of the commit checks on the table words, 0 when they pass.

    A fetch that gets an error response ends with FETCH_ERROR before any check.
    Otherwise the magic word and both checksums are checked as the bank image
    specification defines them.
    """
    if corruption == "fetch":
        return FETCH_ERROR
    image_crc = [int(word) for word in words]
    image_crc[4] = image_crc[5] = 0
    if int(words[0]) != MAGIC:
        return BAD_MAGIC
    if int(words[4]) != crc32_words(image_crc):
        return BAD_IMAGE_CRC
    if int(words[5]) != crc32_words(list_words(entries)):
        return BAD_LIST_CRC
    return 0


def lowest_code(*codes):
    failing = [code for code in codes if code]
    return min(failing) if failing else 0


# Whole case
def load_case(path):
    with open(path) as handle:
        spec = json.load(handle)
    build = BUILDS[spec["build"]]
    case = Case(name=spec["name"], build=build, model=spec["model"], tb=spec.get("tb", {}))
    model = case.model
    probe = model.get("probe", {})
    positions, elements = probe_positions(build, probe)
    case.positions_um = echo_positions(build, probe, positions)
    element_map = probe_map(build, probe)
    mask = element_list(probe.get("mask", "all"), build.channels)
    probe_id = probe.get("probe_id", 1)
    case.probe_id = probe_id

    for image_spec in model["images"]:
        list_spec = list(list_items(image_spec["list"]))
        beams_by_profile = {}
        transmits_by_profile = {}
        for item in list_spec:
            rx = item.get("rx", 0)
            beams_by_profile[rx] = max(beams_by_profile.get(rx, 1), item.get("beams", 1))
            transmits_by_profile.setdefault(rx, set()).update(item.get("group", [item.get("tx", 0)]))
        image_map, image_mask, image_probe_id = image_probe(image_spec, build, element_map, mask,
                                                            probe_id)
        image = Image(build=build, probe_id=image_probe_id, element_map=image_map,
                      mask=image_mask, positions_um=positions)
        image.window = hann_window() if image_spec.get("window", "hann") == "hann" else rect_window()
        transmit_specs = image_spec.get("tx_profiles", 1)
        if isinstance(transmit_specs, int):
            transmit_specs = [{}] * transmit_specs
        speed = speed_units(image_spec["rx_profiles"][0].get("speed", 1540)) if image_spec["rx_profiles"] \
            else speed_units(1540)
        for transmit_spec in transmit_specs:
            image.tx_profiles.append(make_tx_profile(transmit_spec, elements, positions, speed))
        for index, rx_spec in enumerate(image_spec["rx_profiles"]):
            waves = [image.tx_profiles[tx].wave for tx in sorted(transmits_by_profile.get(index, ()))
                     if tx < len(image.tx_profiles)]
            image.rx_profiles.append(make_rx_profile(rx_spec, positions, elements, build,
                                                     beams_by_profile.get(index, 1), waves))
        for item in list_spec:
            profile = image.rx_profiles[item.get("rx", 0)]
            pri = item.get("pri", "auto")
            if pri == "auto":
                pri = profile.latency + profile.start + profile.count + PRI_MARGIN
                step = item.get("pri_round", MARKER_PERIOD)
                pri = -(-pri // step) * step
            elif pri == "min":
                pri = profile.latency + profile.start + profile.count + PRI_MARGIN
            # A group names the transmit profile of each firing, first to last
            group = item.get("group")
            if group is not None:
                order = [FIRST] + [MIDDLE] * (len(group) - 2) + [LAST]
                firings = list(zip(group, order))
            else:
                position = item.get("position", SINGLE)
                position = POSITIONS[position] if isinstance(position, str) else int(position)
                firings = [(item.get("tx", 0), position)]
            for _ in range(item.get("repeat", 1)):
                for transmit, position in firings:
                    image.entries.append(Entry(tx=transmit, rx=item.get("rx", 0),
                                               line=item.get("line", 0), pri=int(pri),
                                               beams=item.get("beams", 1), position=position))
        case.images.append(image)
        corruption = image_spec.get("corrupt")
        words = encode_image(image)
        if corruption is not None:
            words = corrupt_words(words, corruption)
        case.corruptions.append(corruption)
        case.words.append(words)
        case.tags.append(image_spec.get("tag", len(case.tags) + 1))
        code = image_spec.get("expect_code", 0)
        case.expect_codes.append(code)
        case.live_duty.append(image_spec.get("duty_used") == "live")
        case.groups.append(bool(image_spec.get("group", False)))

    case.stimulus = make_stimulus(case, case.positions_um, elements)
    case.stimulus.waves = wave_table(case)
    return case


def make_stimulus(case, positions, elements):
    spec = case.model.get("stimulus", {})
    image = case.images[spec.get("image", 0)]
    profile = image.rx_profiles[spec.get("profile", 0)]
    beam = profile.beams[spec.get("beam", 0)]
    period = spec.get("period", "pri")
    if period == "pri":
        period = image.entries[0].pri
    length = spec.get("length", "auto")
    step = period * MARKER_PERIOD // math.gcd(period, MARKER_PERIOD)
    if length == "auto":
        # Cover loading, validation and every firing that the testbench waits for
        firings = spec.get("firings") or \
            -(-int(case.tb.get("lines", 4)) // max(1, int(case.tb.get("beams_per_firing", 1))))
        longest = max(entry.pri for item in case.images for entry in item.entries)
        needed = 12000 + case.build.used_words + (firings + 4 * len(case.images)) * longest
        length = -(-needed // step) * step
    if length % period or length % MARKER_PERIOD:
        raise ValueError("stimulus length must be a multiple of the period and of 64")
    targets = spec.get("targets", [[beam.origin_um[0], 20000]])
    # Transmits that no wave names are timed by the first entry's transmit profile
    launch = TX_LATENCY
    if image.entries and image.entries[0].tx < len(image.tx_profiles):
        launch = transmit_launch(image, image.tx_profiles[image.entries[0].tx], case.build.channels)
    return Stimulus(
        channels=case.build.channels, length=length, period=period,
        phase=spec.get("phase", 0.0), frequency=spec.get("frequency", 0.25),
        sigma_periods=spec.get("sigma_periods", 1.5), amplitude=spec.get("amplitude", 1000.0),
        speed=profile.speed / 32.0, origin_um=beam.origin_um, t0=beam.t0 / 256.0, launch=launch,
        targets=[tuple(target) for target in targets],
        element_map=image.element_map, positions_um=positions[:elements],
        dc={int(channel): value for channel, value in spec.get("dc", {}).items()},
        full_scale=[tuple(item) for item in spec.get("full_scale", [])])


def write_case(case, out_dir):
    os.makedirs(out_dir, exist_ok=True)
    plusargs = [f"+{key}={value}" for key, value in case.tb.items()]
    for index, (image, words) in enumerate(zip(case.images, case.words)):
        image_path = os.path.abspath(os.path.join(out_dir, f"image{index}.hex"))
        list_path = os.path.abspath(os.path.join(out_dir, f"list{index}.hex"))
        write_image_hex(image_path, words)
        write_list_hex(list_path, image.entries)
        plusargs += [f"+image{index}={image_path}", f"+list{index}={list_path}",
                     f"+tag{index}={case.tags[index]}", f"+expect_code{index}={case.expect_codes[index]}"]
        if case.groups[index]:
            plusargs.append(f"+group{index}=1")
    geometry_path = os.path.abspath(os.path.join(out_dir, "afe_geometry.txt"))
    write_geometry(geometry_path, case.stimulus)
    plusargs += [f"+afe_geometry={geometry_path}", f"+images={len(case.images)}"]
    # The host memory answers the table fetch of such an image with an error
    plusargs += [f"+fetch_error_image={index}" for index, kind in enumerate(case.corruptions)
                 if kind == "fetch"]
    # Echoes follow the transmits, so a case transmits unless it says otherwise
    if "tx_enable" not in case.tb:
        plusargs.append("+tx_enable=1")
    with open(os.path.join(out_dir, "plusargs.txt"), "w") as handle:
        handle.write("\n".join(plusargs) + "\n")
    return plusargs


def describe(case):
    for index, image in enumerate(case.images):
        limits = Limits.from_tb(case.tb)
        # The block checks every image against the probe ID on its port, that of the case
        # or, for the image committed after a probe change, the new one
        port = case.probe_id
        if "probe_new" in case.tb and int(case.tb.get("resume_image", -2)) == index:
            port = int(str(case.tb["probe_new"]), 16)
        table = table_code(case.words[index], image.entries, case.corruptions[index])
        code = lowest_code(table, expected_code(image, case.build, port, limits,
                                                group=case.groups[index]))
        if case.corruptions[index] == "fetch":
            print(f"build_case: image {index} is fetched with an error response, code {table}")
        elif case.corruptions[index]:
            print(f"build_case: image {index} has a corrupted {case.corruptions[index]}, code {table} "
                  f"from the table checks")
        print(f"build_case: image {index} tag {case.tags[index]}: {len(image.rx_profiles)} receive "
              f"profiles, {len(image.entries)} entries, model validator code {code}, "
              f"expected {case.expect_codes[index]}")
        live_code = None
        if case.live_duty[index]:
            # A commit written while running is checked on the live duty estimate,
            # which only the run gives, so check_pulser decides its code
            live_code = lowest_code(table, expected_code(image, case.build, port, limits,
                                                         limits.duty_max, group=case.groups[index]))
            print(f"build_case:   committed on the live duty estimate: code {code} with none, "
                  f"{live_code} with a full one, decided from the run")
        for number, profile in enumerate(image.rx_profiles):
            print(f"build_case:   profile {number}: speed {profile.speed / 32:.2f} m/s, "
                  f"F# {profile.fnumber / 16:.3f}, start {profile.start}, count {profile.count}, "
                  f"L {profile.latency}")
        if image.entries and all(entry.tx < len(image.tx_profiles) for entry in image.entries):
            limits = Limits.from_tb(case.tb)
            walk = duty_walk(image, limits)
            print(f"build_case:   duty walk {walk.walk}, swap bound {walk.swap} with no live estimate, "
                  f"duty_max {limits.duty_max}")
        yield case.expect_codes[index] in (code, live_code)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the images, lists and stimulus of a case")
    parser.add_argument("case")
    parser.add_argument("out_dir")
    args = parser.parse_args(argv)
    print(f"build_case: loading {args.case}")
    case = load_case(args.case)
    consistent = all(list(describe(case)))
    print(f"build_case: writing {args.out_dir}")
    write_case(case, args.out_dir)
    if not consistent:
        print("build_case: FAIL (an image does not give its expected validator code)")
        return 1
    print(f"build_case: PASS ({case.name}, {len(case.images)} images, "
          f"{len(case.stimulus.targets)} targets)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
