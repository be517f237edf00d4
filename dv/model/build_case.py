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
from .szb_image import (BUILDS, MAGIC, Beam, Entry, Image, RxProfile, TxProfile, angle_units,
                        crc32_words, encode_image, fnumber_units, gain_curve, hann_window,
                        linear_positions, list_words, rect_window, speed_units, write_image_hex,
                        write_list_hex)
from .szb_iqd_model import FORMAT_IQ, FORMAT_RF, design_fir
from .szb_ring_bounds import ring_range_fails
from .szb_stimulus import Stimulus, write_geometry
from .szb_tx_model import Limits, duty_walk, validator_codes

SETUP_FRAMES = 128
PRI_MARGIN = 160
RING_LAST = 1023
WINDOW_BEFORE = 3
WINDOW_AFTER = 4
MARKER_PERIOD = 64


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
    corruptions: list = field(default_factory=list)
    probe_id: int = 1
    stimulus: Stimulus = None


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
    positions = linear_positions(count, pitch)
    if "positions_um" in spec:
        positions = [tuple(position) for position in spec["positions_um"]]
    positions = positions + [(0, 0)] * (build.channels - len(positions))
    return positions, count


def element_list(spec, count):
    if spec in (None, "all"):
        return list(range(count))
    if isinstance(spec, dict):
        return list(range(spec["from"], spec["to"] + 1))
    return list(spec)


# Transmit profile from the case description
def make_tx_profile(spec, elements):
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
    return profile


# Receive profile from the case description
def make_rx_profile(spec, positions, elements, build, beams_used):
    profile = RxProfile()
    profile.speed = speed_units(spec.get("speed", 1540))
    profile.fnumber = fnumber_units(spec.get("fnumber", 1.0))
    profile.start = spec.get("start", 0)
    profile.count = spec.get("count", 256)
    profile.fmt = {"rf": FORMAT_RF, "iq": FORMAT_IQ}.get(spec.get("format", 0), spec.get("format", 0))
    profile.decimation = spec.get("decimation", 0)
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
        if t0 == "auto":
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
                                       spec.get("latency_margin", 2))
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


def auto_latency(profile, positions, elements, build, beams_used, mode, margin):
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


def expected_code(image, build, probe_id, limits=None, duty_used=0):
    """Lowest validator code among the checks that this model evaluates."""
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
            if not ring_check(profile, image.positions_um, build.channels, build, beams_used):
                codes.append(10)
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
    if image.probe_id != probe_id:
        codes.append(12)
    codes += validator_codes(image, build.channels, limits or Limits(), duty_used)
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
    element_map = probe_map(build, probe)
    mask = element_list(probe.get("mask", "all"), build.channels)
    probe_id = probe.get("probe_id", 1)
    case.probe_id = probe_id

    for image_spec in model["images"]:
        list_spec = image_spec["list"]
        beams_by_profile = {}
        for item in list_spec:
            rx = item.get("rx", 0)
            beams_by_profile[rx] = max(beams_by_profile.get(rx, 1), item.get("beams", 1))
        image_map, image_mask, image_probe_id = image_probe(image_spec, build, element_map, mask,
                                                            probe_id)
        image = Image(build=build, probe_id=image_probe_id, element_map=image_map,
                      mask=image_mask, positions_um=positions)
        image.window = hann_window() if image_spec.get("window", "hann") == "hann" else rect_window()
        for index, rx_spec in enumerate(image_spec["rx_profiles"]):
            image.rx_profiles.append(make_rx_profile(rx_spec, positions, elements, build,
                                                     beams_by_profile.get(index, 1)))
        transmit_specs = image_spec.get("tx_profiles", 1)
        if isinstance(transmit_specs, int):
            transmit_specs = [{}] * transmit_specs
        for transmit_spec in transmit_specs:
            image.tx_profiles.append(make_tx_profile(transmit_spec, elements))
        for item in list_spec:
            profile = image.rx_profiles[item.get("rx", 0)]
            pri = item.get("pri", "auto")
            if pri == "auto":
                pri = profile.latency + profile.start + profile.count + PRI_MARGIN
                step = item.get("pri_round", MARKER_PERIOD)
                pri = -(-pri // step) * step
            elif pri == "min":
                pri = profile.latency + profile.start + profile.count + PRI_MARGIN
            for _ in range(item.get("repeat", 1)):
                image.entries.append(Entry(tx=item.get("tx", 0), rx=item.get("rx", 0),
                                           line=item.get("line", 0), pri=int(pri),
                                           beams=item.get("beams", 1)))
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

    case.stimulus = make_stimulus(case, positions, elements)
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
    return Stimulus(
        channels=case.build.channels, length=length, period=period,
        phase=spec.get("phase", 0.0), frequency=spec.get("frequency", 0.25),
        sigma_periods=spec.get("sigma_periods", 1.5), amplitude=spec.get("amplitude", 1000.0),
        speed=profile.speed / 32.0, origin_um=beam.origin_um, t0=beam.t0 / 256.0,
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
        table = table_code(case.words[index], image.entries, case.corruptions[index])
        code = lowest_code(table, expected_code(image, case.build, case.probe_id, limits))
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
            live_code = lowest_code(table, expected_code(image, case.build, case.probe_id, limits,
                                                         limits.duty_max))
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
