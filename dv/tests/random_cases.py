#!/usr/bin/env python3
# Random top-level cases

import argparse
import json
import math
import os
import random
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model.build_case import (PRI_MARGIN, expected_code, load_case, make_rx_profile,  # noqa: E402
                                 probe_map, probe_positions)
from dv.model.szb_image import BUILDS, SAMPLE_RATE  # noqa: E402
from dv.model.szb_ring_bounds import latency_window  # noqa: E402
from dv.model.szb_tx_model import Limits, duty_walk, pulse_cycles  # noqa: E402

CASES_DIR = os.path.join(ROOT, "dv", "tests", "cases")
GENERATOR = "dv/tests/random_cases.py"

# Theme, build and seed of every committed case
CASES = [
    ("linear", "reduced", 1101),
    ("phased_iq", "reduced", 2203),
    ("doppler", "reduced", 3307),
    ("stall", "reduced", 4409),
    ("backpressure", "reduced", 5501),
    ("swap", "reduced", 6607),
    ("full", "full", 7703),
]

SPEED_MIN = 44800
SPEED_MAX = 52800
ANGLE_MAX = 8192
DEPTH_LIMIT = 16384
OUTPUT_BUFFER = {"reduced": 8192, "full": 16384}
CYCLE_BUDGET = {"reduced": 900_000, "full": 300_000}
RUN_START = {"fetch": 9_000, "apb": 23_000}
VALIDATE_CYCLES = 10_000
SETUP_FRAMES = 128
AFE_AFTER_CONTROL = 4000
DRAW_LIMIT = 200


def say(message):
    print(f"random_cases: {message}", flush=True)


class Rejected(Exception):
    pass


# Probe
def draw_probe(rng, build, theme):
    if theme == "phased_iq":
        kind = "phased"
    elif theme == "linear":
        kind = "linear"
    else:
        kind = rng.choice(["linear", "phased"])
    if kind == "phased":
        pitch = rng.randrange(100, 151 if build.channels > 16 else 251, 10)
    else:
        pitch = rng.randrange(200, 301 if build.channels > 16 else 401, 10)
    mapping = rng.choice(["identity", "reverse", "lanes", "shuffle"])
    if mapping == "shuffle":
        mapping = list(range(build.channels))
        rng.shuffle(mapping)
    return {"kind": kind, "elements": build.channels, "pitch_um": pitch,
            "probe_id": rng.randrange(1, 256), "map": mapping}


def element_x(probe, element):
    centre = (probe["elements"] - 1) / 2
    return int(round((element - centre) * probe["pitch_um"]))


def draw_span(rng, elements, least, dead):
    if rng.random() < 0.4:
        span = list(range(elements))
        spec = "all"
    else:
        width = rng.randint(max(1, int(least * elements)), elements)
        first = rng.randint(0, elements - width)
        span = list(range(first, first + width))
        spec = {"from": first, "to": first + width - 1}

    # Leave out the dead elements, whose channels are masked
    members = [element for element in span if element not in dead]
    if not members:
        raise Rejected("a span holds only dead elements")
    return (spec if members == span else members), members


# Receive profile, latency left for later
def draw_rx(rng, build, probe, beams, fmt, frequency, depth_max):
    aperture_spec, aperture = draw_span(rng, probe["elements"], 0.3, probe["dead"])
    speed = rng.randint(SPEED_MIN, SPEED_MAX)
    start = rng.choice([0, rng.randint(1, 64), rng.randint(64, 700), rng.randint(700, 4000)])
    middle = min(2000, depth_max)
    count = rng.choice([rng.randint(1, 600), rng.randint(600, middle), rng.randint(middle, depth_max)])
    profile = {
        "speed": speed / 32,
        "fnumber": rng.randint(16, 48) / 16,
        "start": start,
        "count": min(count, DEPTH_LIMIT - start),
        "gain": [round(rng.uniform(0.1, 1.0), 3), round(rng.uniform(0.1, 1.0), 3)],
        "aperture": aperture_spec,
        "format": fmt,
    }
    if fmt == "iq":
        profile["decimation"] = rng.randint(0, 3)
        profile["nco_frequency"] = round(frequency + rng.uniform(-0.02, 0.02), 4)
        profile["fir"] = {"cutoff": round(rng.uniform(0.04, 0.2), 3)}

    # Steer within the probe's range, up to 45 degrees for a phased array
    steer = ANGLE_MAX if probe["kind"] == "phased" else ANGLE_MAX * 4 // 9
    lowest, highest = element_x(probe, aperture[0]), element_x(probe, aperture[-1])
    profile["beams"] = []
    for _ in range(beams):
        if probe["kind"] == "phased":
            origin = [rng.choice([0, rng.randint(lowest // 4, highest // 4)]), 0]
        else:
            origin = [rng.randint(lowest, highest), 0]
        angle = rng.choice([0, steer, -steer] + [rng.randint(-steer, steer)] * 3)
        t0 = rng.choice([0.0, "auto", rng.randint(-16 * 256, 16 * 256) / 256])
        profile["beams"].append({"origin_um": origin, "angle_deg": angle * 360 / 65536, "t0": t0})
    return profile


# Transmit profile
def draw_tx(rng, elements, hv_max, dead):
    enable_spec, _ = draw_span(rng, elements, 0.25, dead)
    ramp = rng.choice(["zero", "ramp", "random"])
    if ramp == "zero":
        delays = [0] * elements
    elif ramp == "ramp":
        steepest = min(12, 400 // (elements - 1))
        step = rng.randint(-steepest, steepest)
        delays = [step * e - min(0, step * (elements - 1)) for e in range(elements)]
    else:
        spread = rng.randint(1, 300)
        delays = [rng.randint(0, spread) for _ in range(elements)]
    segments = []
    for index in range(rng.randint(1, 6)):
        level = rng.randint(1, 2) if index == 0 else rng.randint(0, 2)
        segments.append([rng.randint(8, 40), level])
    return {"delays": delays, "enable": enable_spec, "segments": segments,
            "hv": rng.randint(0, hv_max)}


# Firing list
def draw_list(rng, build, profiles, doppler):
    bmode = [index for index, (_, beams, kind) in enumerate(profiles) if kind == "bmode"]
    entries = []
    lines = sorted(rng.sample(range(256), rng.randint(2, 4)))
    for line in lines:
        rx = rng.choice(bmode)
        entries.append({"rx": rx, "line": line, "beams": rng.randint(1, profiles[rx][1]),
                        "extra": rng.choice([0, rng.randint(1, 300)])})
    if doppler is not None:
        ensemble = {"rx": doppler, "line": rng.randrange(256), "beams": rng.randint(1, profiles[doppler][1]),
                    "extra": rng.choice([0, rng.randint(1, 200)]), "repeat": rng.randint(3, 6)}
        entries.insert(rng.randint(1, len(entries)), ensemble)
    return entries


# Latency of every receive profile within the validator's ring bounds
def place_latency(rng, build, probe_fields, rx_spec, beams_used):
    positions, elements = probe_positions(build, probe_fields)
    profile = make_rx_profile(dict(rx_spec, latency=0), positions, elements, build, beams_used)
    window = latency_window(positions, profile, min(beams_used, build.beams), build.channels)
    if window is None:
        raise Rejected("no latency fits the ring")
    smallest, largest = window

    # Take either bound exactly now and then, as the validator must pass both
    choice = rng.random()
    if choice < 0.15:
        return smallest
    if choice < 0.25:
        return largest
    return rng.randint(smallest, min(largest, smallest + rng.choice([40, 200, 1024])))


def draw_image(rng, build, probe, tag, theme, frequency, hv_max):
    depth_max = 8000 if build.name == "reduced" else 2500
    formats = ["rf", "iq"]
    profiles = []
    if theme == "phased_iq":
        profiles.append(("iq", build.beams, "bmode"))
    else:
        for _ in range(rng.randint(1, 2)):
            profiles.append((rng.choice(formats), rng.randint(1, build.beams), "bmode"))
    doppler = None
    if theme == "doppler" or (theme != "stall" and rng.random() < 0.3):
        doppler = len(profiles)
        profiles.append(("iq", rng.randint(1, build.beams), "doppler"))
    rx_specs = [draw_rx(rng, build, probe, beams, fmt, frequency,
                        depth_max if kind == "bmode" else 1000)
                for fmt, beams, kind in profiles]
    tx_specs = [draw_tx(rng, probe["elements"], hv_max, probe["dead"]) for _ in range(rng.randint(1, 2))]
    items = draw_list(rng, build, profiles, doppler)

    # Fix each profile's latency for the largest beam count that names it
    for index, spec in enumerate(rx_specs):
        named = [item["beams"] for item in items if item["rx"] == index]
        if named:
            spec["latency"] = place_latency(rng, build, probe_spec(probe), spec, max(named))
    listed = []
    for item in items:
        spec = rx_specs[item["rx"]]
        pri = spec["latency"] + spec["start"] + spec["count"] + PRI_MARGIN + item["extra"]
        entry = {"rx": item["rx"], "tx": rng.randrange(len(tx_specs)), "line": item["line"],
                 "beams": item["beams"], "pri": pri}
        if "repeat" in item:
            entry["repeat"] = item["repeat"]
        listed.append(entry)
    return {"tag": tag, "window": rng.choice(["hann", "rect"]), "rx_profiles": rx_specs,
            "tx_profiles": tx_specs, "list": listed}


def probe_spec(probe):
    return {key: probe[key] for key in ("kind", "elements", "pitch_um", "probe_id", "map", "mask") if key in probe}


def used_elements(images, elements):
    used = set()
    for image in images:
        for spec in image["rx_profiles"] + image["tx_profiles"]:
            span = spec.get("aperture", spec.get("enable"))
            if isinstance(span, dict):
                used.update(range(span["from"], span["to"] + 1))
            elif isinstance(span, list):
                used.update(span)
            else:
                used.update(range(elements))
    return used


# Stimulus with targets on the beams of the drawn profiles
def draw_stimulus(rng, build, images, frequency):
    # Arrivals follow the sound speed of the first profile, as in the AFE model
    samples_per_um = SAMPLE_RATE / images[0]["rx_profiles"][0]["speed"] * 1e-6
    targets = []
    for _ in range(rng.randint(1, 4)):
        rx = rng.choice(rng.choice(images)["rx_profiles"])
        beam = rng.choice(rx["beams"])
        theta = math.radians(beam["angle_deg"])
        depth = rng.randint(rx["start"], rx["start"] + rx["count"] - 1)
        reach = depth / 2 / samples_per_um
        lateral = rng.randint(-1000, 1000)
        x = beam["origin_um"][0] + reach * math.sin(theta) + lateral * math.cos(theta)
        z = beam["origin_um"][1] + reach * math.cos(theta)
        targets.append([int(round(x)), max(1000, int(round(z)))])
    stimulus = {"frequency": round(frequency, 4), "sigma_periods": round(rng.uniform(1.0, 2.5), 2),
                "amplitude": rng.randint(200, 1500) if build.channels <= 16 else rng.randint(100, 600),
                "targets": targets}
    if rng.random() < 0.4:
        channels = rng.sample(range(build.channels), rng.randint(1, 4))
        stimulus["dc"] = {str(channel): rng.randint(-2000, 2000) for channel in sorted(channels)}
    return stimulus


# Safety limits that the drawn lists pass with room to spare
def draw_limits(rng, images_built):
    bursts = [pulse_cycles(profile) for image in images_built for profile in image.tx_profiles]
    hv_levels = [profile.hv_level for image in images_built for profile in image.tx_profiles]
    limits = Limits(burst_max=rng.randint(max(bursts), 3 * max(bursts)),
                    duty_block_log2=rng.randint(8, 14), duty_blocks=rng.randint(1, 8),
                    hv_max=rng.randint(max(hv_levels), 3))
    walks = [duty_walk(image, limits) for image in images_built]
    needed = max(max(walk.walk for walk in walks), walks[0].swap)
    for walk in walks[1:]:
        needed = max(needed, walk.swap + max(item.walk for item in walks))
    limits.duty_max = min(0xFFFFFF, int(needed * rng.uniform(1.3, 3.0)))
    return limits


def draw_case(rng, theme, build_name, seed):
    build = BUILDS[build_name]
    probe = draw_probe(rng, build, theme)
    probe["dead"] = []
    if rng.random() < 0.6:
        probe["dead"] = sorted(rng.sample(range(build.channels), rng.randint(1, max(1, build.channels // 8))))
    frequency = rng.uniform(0.08, 0.25)
    hv_max = rng.randint(1, 3)
    swap = theme in ("swap", "stall") or rng.random() < 0.6
    images = [draw_image(rng, build, probe, 1, theme, frequency, hv_max)]
    if swap:
        images.append(draw_image(rng, build, probe, 2, theme, frequency, hv_max))

    # Mask the channels of the dead elements and some that nothing uses
    used = used_elements(images, build.channels)
    mapping = probe_map(build, probe_spec(probe))
    masked = {mapping[element] for element in probe["dead"]}
    spare = [mapping[element] for element in range(build.channels) if element not in used]
    if spare and rng.random() < 0.5:
        masked.update(rng.sample(spare, rng.randint(0, len(spare))))
    channels = [channel for channel in range(build.channels) if channel not in masked]
    probe["mask"] = channels if len(channels) < build.channels else "all"

    model = {"probe": probe_spec(probe), "images": images,
             "stimulus": draw_stimulus(rng, build, images, frequency),
             "targets": {"delay": 0.0625, "rf_db": 48.0}, "required": ["delay"]}
    tb = {"load": rng.choice(["fetch", "apb"]), "seed": seed}
    return build, model, tb, swap


# Host, lanes and timing
def line_bytes(profile):
    if profile.fmt == 0:
        return -(-profile.count * 2 // 16) * 16
    return -(-profile.count // (1 << profile.decimation) * 4 // 16) * 16


def timeline(entries, first_cycle, firings):
    """Start cycle and entry of each firing of a list played from entry 0."""
    starts = []
    cycle = first_cycle
    for number in range(firings):
        entry = entries[number % len(entries)]
        starts.append((cycle, entry))
        cycle += 10 * entry.pri
    return starts, cycle


def draw_tb(rng, build, theme, model, tb, built, swap):
    entries = [entry for image in built.images for entry in image.entries]
    beam_counts = {entry.beams for entry in entries}
    sizes = [line_bytes(profile) for image in built.images for profile in image.rx_profiles]
    run_start = RUN_START[tb["load"]]

    # Firings before the second commit, or all of them, then the firings after it
    before = rng.randint(2, 6) if swap else rng.randint(5, 12)
    after = rng.randint(4, 8) if swap else 0
    played, commit_cycle = timeline(built.images[0].entries, run_start + 10 * SETUP_FRAMES, before)
    lines = sum(entry.beams for _, entry in played)
    cycles = commit_cycle
    if swap:
        # Place the commit anywhere in the PRI of the last firing before it
        low = played[-1][0]
        tb["commit2_cycle"] = rng.randint(low, commit_cycle - 1)
        second = built.images[1].entries
        _, end = timeline(second, commit_cycle + VALIDATE_CYCLES, after)
        lines += after * min(entry.beams for entry in second)
        cycles = end + 10 * max(entry.pri for entry in entries)
    tb["lines"] = lines
    tb["ring_log2"] = rng.randint(4, 5)
    tb["buf_bytes"] = max(sizes) + 16 * rng.randint(0, 32)
    # The testbench jitters by plus or minus its setting, so 2 spans the 4 cycles allowed
    tb["lane_jitter"] = rng.randint(0, 2)
    tb["lane_skew"] = rng.randint(0, 20)
    tb["afe_start"] = rng.randint(0, 3000)
    if len(beam_counts) == 1:
        tb["check_total"] = 1
        tb["beams_per_firing"] = beam_counts.pop()

    # Back-pressure on every AXI4 channel
    if theme == "backpressure" or rng.random() < 0.4:
        for name in ("aw_ready_pct", "w_ready_pct", "ar_ready_pct", "b_valid_pct", "r_valid_pct"):
            tb[name] = rng.randint(25, 100)
        tb["b_latency_min"] = rng.randint(1, 20)
        tb["b_latency_max"] = tb["b_latency_min"] + rng.randint(0, 80)
        tb["r_latency_min"] = rng.randint(1, 20)
        tb["r_latency_max"] = tb["r_latency_min"] + rng.randint(0, 80)

    # DC tracking or a frozen estimate
    if "dc" in model["stimulus"]:
        tb["rx_ctrl"] = f"{rng.randint(6, 14):x}{rng.randint(0, 1)}"

        # Start the AFEs after the tracking mode is set, which the model assumes from the lock on
        if tb["rx_ctrl"].endswith("1"):
            tb["afe_start"] += AFE_AFTER_CONTROL

    # Safety limits with room for the lists
    limits = draw_limits(rng, built.images)
    tb["safe_burst_max"] = f"{limits.burst_max:x}"
    tb["safe_duty_block_log2"] = f"{limits.duty_block_log2:x}"
    tb["safe_duty_blocks"] = f"{limits.duty_blocks:x}"
    tb["safe_duty_max"] = f"{limits.duty_max:x}"
    tb["safe_hv_max"] = f"{limits.hv_max:x}"

    # A write stall long enough to overflow the output buffer whatever its split
    policy = {"drops": "none", "min_lines": lines}
    if theme == "stall":
        first = built.images[0].entries
        profiles = built.images[0].rx_profiles
        firing_bytes = min(entry.beams * line_bytes(profiles[entry.rx]) for entry in first)
        longest = 10 * max(entry.pri for entry in first)
        stall = longest * (2 * OUTPUT_BUFFER[build.name] // firing_bytes + 2)
        tb["stall_after_lines"] = rng.randint(1, sum(entry.beams for _, entry in played))

        # Write the second commit while the stall holds, where its first firings are dropped
        published = 0
        for start, entry in played:
            published += entry.beams
            if published >= tb["stall_after_lines"]:
                break
        profile = profiles[entry.rx]
        stall_start = start + 10 * (profile.latency + profile.start + profile.count)
        tb["commit2_cycle"] = stall_start + rng.randint(0, stall // 2)
        tb["stall_length"] = stall

        # Count the lines that the buffer can still publish after the stall as old lines
        smallest = min(line_bytes(profiles[entry.rx]) for entry in first)
        lines = tb["stall_after_lines"] + OUTPUT_BUFFER[build.name] // smallest + 1 \
            + after * min(entry.beams for entry in built.images[1].entries)
        tb["lines"] = lines
        policy["min_lines"] = lines
        tb["expect_overflow"] = 1
        tb["expect_drops"] = 1
        policy["drops"] = "required"
        cycles += stall + 2 * longest
    tb["max_cycles"] = int(2 * cycles)
    model["lines"] = policy
    return cycles


def build_spec(theme, build_name, seed):
    rng = random.Random(seed)
    reasons = {}
    for attempt in range(1, DRAW_LIMIT + 1):
        try:
            build, model, tb, swap = draw_case(rng, theme, build_name, seed)
            spec = {"generator": f"written by {GENERATOR} from seed {seed}, rerun it to change this file",
                    "name": f"random_{theme}_{seed}", "build": build_name, "model": model, "tb": tb}
            built = load_spec(spec)
            cycles = draw_tb(rng, build, theme, model, tb, built, swap)
            if cycles > CYCLE_BUDGET[build_name]:
                raise Rejected(f"above the cycle budget ({cycles:.0f} cycles)")
            built = load_spec(spec)
            limits = Limits.from_tb(tb)
            for index, image in enumerate(built.images):
                code = expected_code(image, built.build, image.probe_id, limits)
                if code != 0:
                    raise Rejected(f"validator code {code} from the model")
            for reason, times in sorted(reasons.items()):
                say(f"{spec['name']}: {times} earlier draws rejected, {reason}")
            return spec, attempt, cycles
        except Rejected as rejected:
            reason = str(rejected).split(" (")[0]
            reasons[reason] = reasons.get(reason, 0) + 1
    raise RuntimeError(f"seed {seed}: no legal case in {DRAW_LIMIT} draws")


def load_spec(spec):
    with tempfile.NamedTemporaryFile("w", suffix=".json", delete=False) as handle:
        json.dump(spec, handle)
        path = handle.name
    try:
        return load_case(path)
    finally:
        os.remove(path)


def describe(spec, attempt, cycles):
    model, tb = spec["model"], spec["tb"]
    probe = model["probe"]
    say(f"{spec['name']}: draw {attempt}, about {cycles:.0f} cycles, {spec['build']} build, "
        f"pitch {probe['pitch_um']} um, {len(model['images'])} images, lines {tb['lines']}")
    for image in model["images"]:
        for index, rx in enumerate(image["rx_profiles"]):
            angles = ", ".join(f"{beam['angle_deg']:.2f}" for beam in rx["beams"])
            say(f"  image tag {image['tag']} profile {index}: {rx['format']} speed {rx['speed']} "
                f"F# {rx['fnumber']} start {rx['start']} count {rx['count']} L {rx.get('latency')} "
                f"angles {angles}")
        say(f"  image tag {image['tag']} list: "
            + ", ".join(f"rx{item['rx']} x{item['beams']} pri {item['pri']}"
                        + (f" x{item['repeat']}" if "repeat" in item else "") for item in image["list"]))


def text_of(spec):
    return json.dumps(spec, indent=2) + "\n"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the random top-level cases from their seeds")
    parser.add_argument("--check", action="store_true", help="compare the committed files instead of writing")
    parser.add_argument("--only", help="theme of the one case to write")
    parser.add_argument("--draw", action="append", default=[], metavar="THEME:BUILD:SEED",
                        help="draw this case instead of the committed list")
    parser.add_argument("--out", default=CASES_DIR, help="folder for the case files")
    args = parser.parse_args(argv)
    cases = CASES
    if args.draw:
        cases = [(theme, build_name, int(seed)) for theme, build_name, seed
                 in (item.split(":") for item in args.draw)]
    differ = 0
    for theme, build_name, seed in cases:
        if args.only and args.only != theme:
            continue
        spec, attempt, cycles = build_spec(theme, build_name, seed)
        describe(spec, attempt, cycles)
        path = os.path.join(args.out, f"{spec['name']}.json")
        if args.check:
            current = open(path).read() if os.path.exists(path) else None
            if current != text_of(spec):
                say(f"{path} differs from the generator's output")
                differ += 1
            continue
        os.makedirs(args.out, exist_ok=True)
        with open(path, "w") as handle:
            handle.write(text_of(spec))
        say(f"wrote {path}")
    if args.check:
        say("FAIL" if differ else "PASS")
    return 1 if differ else 0


if __name__ == "__main__":
    sys.exit(main())
