#!/usr/bin/env python3
"""Szolnok-BF synthesis summary"""

import argparse
import re
import sys
from pathlib import Path

FLOP = re.compile(r"DFF|SDF|DHL|DLL")
MACRO = re.compile(r"fakeram|fakeregfile")
CELL_LINE = re.compile(r"^\s+(\d+)\s+([-+\d.eE]+)\s+(\S+)\s*$")
MODULE_LINE = re.compile(r"^=== (.+) ===$")
COUNT_LINES = {"wires", "ports", "cells", "memories", "processes", "submodules"}


class ReportError(Exception):
    pass


def module_name(name):
    """Module name without the escape and the elaboration suffix."""
    return name.lstrip("\\").split("$")[0]


def read_stat(path):
    """Cell counts per module, from the stat report of the synthesis step."""
    if not path.is_file():
        raise ReportError(f"no synthesis statistics at {path}")
    modules = {}
    declared = {}
    current = None
    for line in path.read_text().splitlines():
        match = MODULE_LINE.match(line.strip())
        if match:
            current = match.group(1).lstrip("\\")
            if current == "design hierarchy":
                current = None
            else:
                modules[current] = {}
            continue
        if current is None:
            continue
        match = CELL_LINE.match(line)
        if match and match.group(3) == "cells":
            declared[current] = int(match.group(1))
        elif match and match.group(3) not in COUNT_LINES:
            cell = match.group(3).lstrip("\\")
            modules[current][cell] = modules[current].get(cell, 0) + int(match.group(1))
    if not modules:
        raise ReportError(f"no module section in {path}")

    # Check every cell line was read. A module that holds only submodules has
    # no cells line.
    for name, cells in modules.items():
        local = sum(count for cell, count in cells.items() if cell not in modules)
        if declared.get(name, 0) != local:
            raise ReportError(f"{name}: read {local} cells of {declared.get(name, 0)} in {path}")
    return modules


def totals(modules, name, memo):
    """Leaf cells, flops and macros of one module with everything below it."""
    if name in memo:
        return memo[name]
    cells = flops = macros = 0
    for cell, count in modules[name].items():
        if cell in modules:
            sub = totals(modules, cell, memo)
            cells += count * sub[0]
            flops += count * sub[1]
            macros += count * sub[2]
        elif MACRO.search(cell):
            macros += count
            cells += count
        else:
            cells += count
            if FLOP.search(cell):
                flops += count
    memo[name] = (cells, flops, macros)
    return memo[name]


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"no timing summary at {path}")
    text = path.read_text()
    worst = re.search(r"worst slack max\s+(-?[\d.]+)", text)
    tns = re.search(r"tns max\s+(-?[\d.]+)", text)
    if not worst or not tns:
        raise ReportError(f"worst slack or total negative slack missing in {path}")
    return float(worst.group(1)), float(tns.group(1))


def read_paths(path):
    """Start point, end point and slack of every reported path."""
    if not path.is_file():
        raise ReportError(f"no path report at {path}")
    paths = []
    block = []
    for line in path.read_text().splitlines():
        block.append(line)
        match = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
        if not match:
            continue
        text = "\n".join(block)
        start = re.search(r"Startpoint: (\S+)", text)
        end = re.search(r"Endpoint: (\S+)", text)
        arrival = re.search(r"^\s*(-?[\d.]+)\s+data arrival time", text, re.M)
        if not start or not end or not arrival:
            raise ReportError(f"unparsed path in {path} ending with: {line.strip()}")
        paths.append((float(match.group(1)), float(arrival.group(1)), start.group(1),
                      end.group(1)))
        block = []
    if not paths:
        raise ReportError(f"no path in {path}")
    return paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--stat", required=True, type=Path, action="append",
                        help="statistics of the top, or of each stitched netlist")
    parser.add_argument("--sta", required=True, type=Path, help="folder of the timing reports")
    args = parser.parse_args()

    try:
        modules = {}
        for stat in args.stat:
            for name, cells in read_stat(stat).items():
                if name in modules:
                    raise ReportError(f"module {name} in two netlists")
                modules[name] = cells
        tops = [name for name in modules if module_name(name) == args.top]
        if len(tops) != 1:
            raise ReportError(f"top {args.top} found {len(tops)} times in the statistics")
        top = tops[0]
        worst, tns = read_summary(args.sta / "sta_summary.txt")
        paths = read_paths(args.sta / "sta_paths.txt")
    except ReportError as error:
        print(f"[synth] FAIL: {error}")
        return 1

    # Sum each unit below the top
    memo = {}
    units = {}
    for cell, count in modules[top].items():
        if cell in modules:
            cells, flops, macros = totals(modules, cell, memo)
            unit = units.setdefault(module_name(cell), [0, 0, 0, 0])
            unit[0] += count
            unit[1] += count * cells
            unit[2] += count * flops
            unit[3] += count * macros
    all_cells, all_flops, all_macros = totals(modules, top, memo)
    glue = [all_cells - sum(u[1] for u in units.values()),
            all_flops - sum(u[2] for u in units.values()),
            all_macros - sum(u[3] for u in units.values())]

    print(f"[synth] {args.top}: cells, flops and macros per unit")
    print(f"  {'unit':<24} {'instances':>9} {'cells':>10} {'flops':>9} {'macros':>7}")
    for name, (count, cells, flops, macros) in sorted(units.items()):
        print(f"  {name:<24} {count:>9} {cells:>10} {flops:>9} {macros:>7}")
    if units:
        print(f"  {'(top level logic)':<24} {'':>9} {glue[0]:>10} {glue[1]:>9} {glue[2]:>7}")
    print(f"  {'total':<24} {'':>9} {all_cells:>10} {all_flops:>9} {all_macros:>7}")

    print(f"[synth] worst setup slack {worst:.1f} ps, total negative slack {tns:.1f} ps "
          "(slow corner, 2,350 ps clock, data pins only, before placement)")
    print(f"[synth] {len(paths)} worst paths")
    print(f"  {'slack ps':>9} {'arrival ps':>10}  start point -> end point")
    for slack, arrival, start, end in sorted(paths)[:10]:
        print(f"  {slack:>9.1f} {arrival:>10.1f}  {start} -> {end}")

    if worst < 0:
        print(f"[synth] FAIL: {args.top} misses 425 MHz by {-worst:.1f} ps")
        return 2
    print(f"[synth] PASS: {args.top} meets 425 MHz before placement")
    return 0


if __name__ == "__main__":
    sys.exit(main())
