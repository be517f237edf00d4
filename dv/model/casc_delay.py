# Delay error and aperture of each chip of a two-chip case

import argparse
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import szb_geometry as geometry
from .build_case import load_case
from .szb_dgen_model import DelayGenerator

CHIPS = ("root", "leaf")


def say(message):
    print(f"casc_delay: {message}", flush=True)


def chip_figures(case):
    """Worst delay error on an active tap and the fewest active elements at the last depth, per profile.

    The delays are those of the fixed-point delay generator model, which the
    published lines follow bit for bit, against float64 geometry.
    """
    figures = {}
    channels = case.build.channels
    for image_index, image in enumerate(case.images):
        for entry in image.entries:
            profile = image.rx_profiles[entry.rx]
            wave = image.tx_profiles[entry.tx].wave if entry.tx < len(image.tx_profiles) else None
            generator = DelayGenerator(image, profile, entry.beams, channels, slots=case.build.beams, wave=wave)
            _, _, _, fine, active = generator.taps()
            depth = geometry.depths(profile)
            stats = figures.setdefault((image_index, entry.rx), {"delay": 0.0, "deepest": channels, "whole": 0})
            for beam in range(min(entry.beams, case.build.beams)):
                exact = geometry.delay(profile, image.positions_um, profile.beams[beam], depth, channels,
                                       wave=wave)
                taps = active[:, beam, :]
                if taps.any():
                    error = np.abs(fine[:, beam, :] / 256.0 - exact)
                    stats["delay"] = max(stats["delay"], float(error[taps].max()))
                stats["deepest"] = min(stats["deepest"], int(taps[:, -1].sum()))

                # First depth from which every element stays active
                whole = taps.all(axis=0)
                first = len(whole) - int(np.argmin(whole[::-1])) if not whole.all() else 0
                stats["whole"] = max(stats["whole"], int(depth[first]) if first < len(depth) else -1)
    return figures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Delay error and aperture of both chips of a two-chip case")
    parser.add_argument("case")
    parser.add_argument("run_dir")
    args = parser.parse_args(argv)
    import json
    with open(args.case) as handle:
        spec = json.load(handle)
    target = spec["model"].get("targets", {}).get("delay", 1.0 / 16)
    failed = False
    for chip in CHIPS:
        case = load_case(os.path.join(args.run_dir, chip, "case.json"))
        for (image_index, profile_index), stats in sorted(chip_figures(case).items()):
            verdict = "ok" if stats["delay"] <= target else "MISS"
            say(f"{chip}: image {image_index} profile {profile_index}: worst delay error {stats['delay']:.4f} "
                f"samples (target {target}) {verdict}, {stats['deepest']} of {case.build.channels} elements "
                f"active at the last depth of every beam, all of them from depth sample {stats['whole']}")
            failed |= verdict != "ok"
    say("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
