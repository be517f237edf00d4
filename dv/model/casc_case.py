# Two-chip case builder

import argparse
import copy
import json
import os
import sys

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .build_case import MARKER_PERIOD, PRI_MARGIN, describe, load_case, write_case
from .szb_casc_model import LEAD_MAX, LEAD_MIN, lead_inside, leaf_swap_bound, split_elements
from .szb_image import BUILDS, linear_positions
from .szb_tx_model import Limits

CHIPS = ("root", "leaf")


def say(message):
    print(f"casc_case: {message}", flush=True)


def whole_positions(probe, elements):
    if "positions_um" in probe:
        positions = [tuple(position) for position in probe["positions_um"]]
        if len(positions) != elements:
            raise ValueError(f"positions_um gives {len(positions)} elements, the probe has {elements}")
        return positions
    return linear_positions(elements, probe.get("pitch_um", 300), probe.get("position_rounding", "even"))


def chip_elements(spec):
    """Whole-array element numbers of the root and the leaf, in their own element order."""
    build = BUILDS[spec["build"]]
    elements = spec["model"]["probe"].get("elements", 2 * build.channels)
    if elements != 2 * build.channels:
        raise ValueError(f"a two-chip case has {2 * build.channels} elements, not {elements}")
    root, leaf = split_elements(elements, spec.get("cascade", {}).get("root_first", True))
    return {"root": root, "leaf": leaf}


def own_elements(selection, held):
    """A selection of whole-array elements as element numbers of one chip."""
    if selection in (None, "all"):
        return "all"
    if isinstance(selection, dict):
        selection = list(range(selection["from"], selection["to"] + 1))
    return [held.index(element) for element in selection if element in held]


def chip_spec(spec, chip, held, latencies=None, pris=None, length=None):
    """Single-chip case of one chip: its own elements at their places in the whole array."""
    model = copy.deepcopy(spec["model"])
    model.pop("cascade", None)
    probe = model["probe"]
    positions = whole_positions(probe, probe.get("elements", 2 * len(held)))
    probe.pop("pitch_um", None)
    probe["elements"] = len(held)
    probe["positions_um"] = [list(positions[element]) for element in held]
    for image_index, image in enumerate(model["images"]):
        for transmit in image.get("tx_profiles", []) if isinstance(image.get("tx_profiles"), list) else []:
            transmit["enable"] = own_elements(transmit.get("enable", "all"), held)
        for profile_index, profile in enumerate(image["rx_profiles"]):
            if any(beam.get("t0") == "auto" for beam in profile.get("beams", [])):
                raise ValueError("a two-chip case gives every t0, because each chip would take its own")
            profile["aperture"] = own_elements(profile.get("aperture", "all"), held)
            if latencies is not None:
                profile["latency"] = latencies[chip][image_index][profile_index]
        if pris is not None:
            items = image["list"]
            for item_index, item in enumerate(items):
                target = item["compound"] if "compound" in item else item
                target["pri"] = pris[image_index][item_index]
                target.pop("pri_round", None)
    if length is not None:
        model.setdefault("stimulus", {})["length"] = length
    tb = dict(spec.get("tb", {}))
    tb.update(spec.get(f"{chip}_tb", {}))
    return {"name": f"{spec['name']}_{chip}", "build": spec["build"], "model": model, "tb": tb}


def write_json(path, value):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        json.dump(value, handle, indent=1)


def load_chip(spec, chip, held, out_dir, **settings):
    path = os.path.join(out_dir, chip, "case.json")
    write_json(path, chip_spec(spec, chip, held, **settings))
    return load_case(path), path


def auto_pri(item, profile):
    pri = item.get("pri", "auto")
    if pri in ("auto", "min"):
        value = profile.latency + profile.start + profile.count + PRI_MARGIN
        if pri == "auto":
            step = item.get("pri_round", MARKER_PERIOD)
            value = -(-value // step) * step
        return value
    return int(pri)


def split_case(spec, out_dir):
    """Write both chips' cases, with the leaf's latency and the root's larger by the lead."""
    cascade = spec.get("cascade", {})
    lead = int(cascade.get("lead", LEAD_MIN + 1))
    held = chip_elements(spec)

    # Take each profile's latency inside the ring bounds of both halves
    first = {chip: load_chip(spec, chip, held[chip], out_dir)[0] for chip in CHIPS}
    latencies = {"root": [], "leaf": []}
    for index, image in enumerate(first["root"].images):
        leaf_row, root_row = [], []
        for number, profile in enumerate(image.rx_profiles):
            leaf = max(profile.latency, first["leaf"].images[index].rx_profiles[number].latency)
            leaf = int(cascade.get("leaf_latency", leaf))
            root = int(cascade.get("root_latency", leaf + lead))
            leaf_row.append(leaf)
            root_row.append(root)
            if not lead_inside(root - leaf):
                say(f"image {index} profile {number}: lead {root - leaf} frames is outside "
                    f"{LEAD_MIN} to {LEAD_MAX}, the root misses the leaf's samples")
        latencies["leaf"].append(leaf_row)
        latencies["root"].append(root_row)

    # Both lists must be equal, so the PRIs follow the root's larger latency
    pris = []
    for index, image_spec in enumerate(spec["model"]["images"]):
        profiles = first["root"].images[index].rx_profiles
        row = []
        for item in image_spec["list"]:
            target = item["compound"] if "compound" in item else item
            rx = target.get("rx", 0)
            rx = rx[0] if isinstance(rx, list) else rx
            profile = copy.copy(profiles[rx])
            profile.latency = latencies["root"][index][rx]
            row.append(auto_pri(target, profile))
        pris.append(row)
    root_case, _ = load_chip(spec, "root", held["root"], out_dir, latencies=latencies, pris=pris)
    length = root_case.stimulus.length
    cases = {}
    for chip in CHIPS:
        cases[chip] = load_chip(spec, chip, held[chip], out_dir, latencies=latencies, pris=pris,
                                length=length)
    for index, (root_image, leaf_image) in enumerate(zip(cases["root"][0].images, cases["leaf"][0].images)):
        if [entry.words() for entry in root_image.entries] != [entry.words() for entry in leaf_image.entries]:
            raise ValueError(f"image {index}: the two chips' lists differ")
    if cases["root"][0].tags != cases["leaf"][0].tags:
        raise ValueError("the two chips' commit tags differ")
    return cases, held, latencies


def check_leaf_swaps(spec, leaf):
    """A leaf commit written while the pair runs passes only if its swap holds at every boundary."""
    consistent = True
    limits = Limits.from_tb(leaf.tb)
    for index in spec.get("cascade", {}).get("leaf_running_commits", []):
        old, new = leaf.images[index - 1], leaf.images[index]
        bound = leaf_swap_bound(old, new, limits)
        code = leaf.expect_codes[index]
        say(f"leaf image {index}: duty bound {bound} across a swap at any boundary after image {index - 1}, "
            f"duty_max {limits.duty_max}, expected code {code}")
        if (bound <= limits.duty_max) != (code == 0):
            say(f"leaf image {index}: the expected code {code} does not follow from the bound")
            consistent = False
    return consistent


def plusargs(spec, out_dir, chip_args):
    """Plusargs of the two-chip testbench: shared settings, link settings, then each chip's own."""
    result = [f"+{key}={value}" for key, value in spec.get("tb", {}).items()]
    result += [f"+link_{key}={value}" for key, value in spec.get("link", {}).items()]
    for chip in CHIPS:
        result.append(f"+{chip}_dir={os.path.abspath(os.path.join(out_dir, chip))}")
        for arg in chip_args[chip]:
            key = arg[1:].split("=", 1)[0]
            if key in spec.get("tb", {}) and key not in spec.get(f"{chip}_tb", {}):
                continue
            result.append(f"+{chip}_{arg[1:]}")
    return result


def build(case_path, out_dir):
    with open(case_path) as handle:
        spec = json.load(handle)
    say(f"case {spec['name']}: {spec['build']} build, two chips")
    cases, held, latencies = split_case(spec, out_dir)
    consistent = True
    chip_args = {}
    for chip in CHIPS:
        case, _ = cases[chip]
        say(f"{chip}: whole-array elements {held[chip][0]} to {held[chip][-1]}, latencies "
            f"{latencies[chip]}")
        consistent &= all(list(describe(case)))
        chip_args[chip] = write_case(case, os.path.join(out_dir, chip))
    consistent &= check_leaf_swaps(spec, cases["leaf"][0])
    args = plusargs(spec, out_dir, chip_args)
    with open(os.path.join(out_dir, "plusargs.txt"), "w") as handle:
        handle.write("\n".join(args) + "\n")
    return consistent


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write both chips' images, lists and stimulus of a two-chip case")
    parser.add_argument("case")
    parser.add_argument("out_dir")
    args = parser.parse_args(argv)
    if not build(args.case, args.out_dir):
        say("FAIL (an image does not give its expected validator code)")
        return 1
    say("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
