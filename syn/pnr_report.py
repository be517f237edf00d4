#!/usr/bin/env python3
"""Szolnok-BF layout summary"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?[\d.]+(?:[eE][-+]?\d+)?)"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"no report at {path}")
    return path.read_text()


def find(pattern, text, what, path, last=False):
    matches = re.findall(pattern, text, re.M)
    if not matches:
        raise ReportError(f"{what} missing in {path}")
    return matches[-1] if last else matches[0]


def read_corner(path):
    """Slack, total negative slack, area and power of one corner."""
    text = read_text(path)
    setup, hold = text.split("\nhold\n", 1) if "\nhold\n" in text else (text, "")
    if not hold:
        raise ReportError(f"hold section missing in {path}")
    power = find(rf"^Total\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}", text, "power", path)
    area = find(rf"^Design area {NUMBER} um\^2 {NUMBER}% utilization", text, "design area",
                path)
    reset = re.search(r"^reset pins (\d+) untimed (\d+)$", text, re.M)
    if not reset:
        raise ReportError(f"reset section missing in {path}")
    recovery = find(r"^recovery slack (\S+)$", text, "recovery slack", path)
    removal = find(r"^removal slack (\S+)$", text, "removal slack", path)
    return {
        "reset_pins": int(reset.group(1)),
        "reset_untimed": int(reset.group(2)),
        "recovery_ws": None if recovery == "none" else float(recovery),
        "removal_ws": None if removal == "none" else float(removal),
        "setup_ws": float(find(rf"worst slack max\s+{NUMBER}", setup, "setup slack", path)),
        "setup_tns": float(find(rf"tns max\s+{NUMBER}", setup, "setup TNS", path)),
        "hold_ws": float(find(rf"worst slack min\s+{NUMBER}", hold, "hold slack", path)),
        "hold_tns": float(find(rf"tns min\s+{NUMBER}", hold, "hold TNS", path)),
        "core_um2": float(find(rf"^core area {NUMBER} um\^2", text, "core area", path)),
        "cell_um2": float(area[0]),
        "utilization": float(area[1]),
        "power_w": float(power[3]),
        "cells": int(find(r"^cells (\d+)", text, "cell count", path)),
    }


def text_of(slack):
    return "-" if slack is None else f"{slack:+.1f}"


def read_route(path):
    """Routed wire length and the violations left after the last iteration."""
    text = read_text(path)
    wire = find(rf"Total wire length\s*=\s*{NUMBER}\s*um", text, "routed wire length", path,
                last=True)
    drc = find(r"Number of violations\s*=\s*(\d+)", text, "DRC count", path, last=True)
    return float(wire), int(drc)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path, help="work folder of the flow")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--nickname", default="szolnok_bf")
    args = parser.parse_args()

    logs = args.work / "logs" / args.platform / args.nickname / "base"
    results = args.work / "results" / args.platform / args.nickname / "base"
    try:
        for name in ("6_final.odb", "6_final.spef"):
            if not (results / name).is_file():
                raise ReportError(f"no {name} in {results}, so the layout did not finish")
        corners = {c: read_corner(args.work / "corners" / f"corner_{c}.txt") for c in CORNERS}
        wire_um, drc = read_route(logs / "5_2_route.log")
    except (ReportError, ValueError) as error:
        print(f"[pnr] FAIL: {error}")
        return 1

    print("[pnr] routed design, extracted parasitics, propagated clock")
    print(f"  {'corner':<7} {'setup WS ps':>11} {'setup TNS ps':>12} {'hold WS ps':>10} "
          f"{'hold TNS ps':>11} {'power mW':>9}")
    for name, c in corners.items():
        print(f"  {name:<7} {c['setup_ws']:>11.1f} {c['setup_tns']:>12.1f} {c['hold_ws']:>10.1f} "
              f"{c['hold_tns']:>11.1f} {c['power_w'] * 1e3:>9.2f}")
    for name, c in corners.items():
        print(f"  {name:<7} reset pins {c['reset_pins']}, untimed {c['reset_untimed']}, "
              f"recovery WS {text_of(c['recovery_ws'])} ps, removal WS {text_of(c['removal_ws'])} ps")
    wc = corners["WC"]
    print(f"[pnr] core area {wc['core_um2']:.0f} um^2, cell area {wc['cell_um2']:.0f} um^2, "
          f"utilization {wc['utilization']:.0f} %")
    print(f"[pnr] routed wire length {wire_um:.0f} um, {drc} DRC violations, "
          f"{wc['cells']} cells without fill and tap cells")

    failures = []
    for name, c in corners.items():
        if c["setup_ws"] < 0:
            failures.append(f"setup misses by {-c['setup_ws']:.1f} ps at {name}")
        if c["hold_ws"] < 0:
            failures.append(f"hold misses by {-c['hold_ws']:.1f} ps at {name}")
        if c["reset_untimed"]:
            failures.append(f"{c['reset_untimed']} reset pins untimed at {name}")
        if c["reset_pins"] and (c["recovery_ws"] is None or c["removal_ws"] is None):
            failures.append(f"recovery or removal not reported at {name}")
        for check in ("recovery", "removal"):
            slack = c[f"{check}_ws"]
            if slack is not None and slack < 0:
                failures.append(f"{check} misses by {-slack:.1f} ps at {name}")
    if drc:
        failures.append(f"{drc} DRC violations")
    bc = corners["BC"]
    figures = (f"setup WC {wc['setup_ws']:+.1f} / BC {bc['setup_ws']:+.1f} ps, "
               f"hold WC {wc['hold_ws']:+.1f} / BC {bc['hold_ws']:+.1f} ps, "
               f"recovery WC {text_of(wc['recovery_ws'])} / BC {text_of(bc['recovery_ws'])} ps, "
               f"removal WC {text_of(wc['removal_ws'])} / BC {text_of(bc['removal_ws'])} ps, {drc} DRC, "
               f"{wc['cells']} cells, {wc['cell_um2']:.0f} of {wc['core_um2']:.0f} um^2, "
               f"{wire_um:.0f} um wire, {wc['power_w'] * 1e3:.2f} mW at WC")
    if failures:
        print(f"[pnr] FAIL: {', '.join(failures)}; {figures}")
        return 2
    print(f"[pnr] PASS: {figures}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
