#!/usr/bin/env python3
"""Szolnok-BF memory estimate of the layout of one part, in whole GB"""

import argparse
import math
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from extract_unit import INSTANCE  # noqa: E402

# Peak of detailed routing with two threads: a fixed part, a part per
# thousand um^2 of core and a part per thousand cells of the cut netlist. The
# fixed part leaves about a GB for the hold buffers, which can nearly double
# the cells of a small part.
BASE_GB = 2.5
CORE_GB_PER_KUM2 = 0.3
CELL_GB_PER_K = 0.25
CELL_UM2 = 0.16


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path, help="netlist of the part")
    parser.add_argument("--utilization", required=True, type=float, help="core utilization in %%")
    parser.add_argument("--config", type=Path, help="floorplan of the part, if it has one")
    args = parser.parse_args()

    cells = len(INSTANCE.findall(args.netlist.read_text()))
    core_um2 = cells * CELL_UM2 * 100 / args.utilization
    # A part's own floorplan may give its core, its utilization and, where its
    # repairs add many cells, its least share
    least = 3
    config = args.config.read_text() if args.config and args.config.is_file() else ""
    match = re.search(r"^export CORE_AREA\s*=\s*([\d.]+)\s+([\d.]+)\s+([\d.]+)\s+([\d.]+)", config, re.M)
    if match:
        x0, y0, x1, y1 = (float(value) for value in match.groups())
        core_um2 = (x1 - x0) * (y1 - y0)
    match = re.search(r"^override CORE_UTILIZATION\s*=\s*([\d.]+)", config, re.M)
    if match:
        core_um2 = cells * CELL_UM2 * 100 / float(match.group(1))
    match = re.search(r"^export SZB_LAYOUT_MEMORY_GB\s*=\s*(\d+)", config, re.M)
    if match:
        least = max(least, int(match.group(1)))
    estimate = BASE_GB + CORE_GB_PER_KUM2 * core_um2 / 1000 + CELL_GB_PER_K * cells / 1000
    print(max(least, math.ceil(estimate)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
