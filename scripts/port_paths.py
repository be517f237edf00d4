#!/usr/bin/env python3
"""Combinational paths from an input port to an output port of each unit."""

import argparse
import collections
import json
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNITS = ["szb_seq", "szb_cfg", "szb_rxin", "szb_dgen", "szb_cdly", "szb_fdly", "szb_sum",
         "szb_iqd", "szb_cmp", "szb_dma", "szb_txbf", "szb_safe"]
TOPS = ["szb_top_reduced", "szb_top"]

# Ports that are block ports too, as in syn/constraint.sdc
BLOCK_PORTS = {
    "szb_rxin": {"lane_req_i", "lane_rsp_o"},
    "szb_cfg": {"apb_req_i", "apb_rsp_o", "irq_o"},
    "szb_dma": {"axi_req_o", "axi_rsp_i"},
    "szb_safe": {"pulser_o", "hv_sel_o"},
}
UNTIMED = {"clk_i", "rst_ni"}

# Cells whose outputs start a new cycle, or that drive nothing combinationally
SEQUENTIAL = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
              "$aldffe", "$dffsr", "$dffsre", "$ff", "$memwr", "$memwr_v2", "$meminit",
              "$meminit_v2", "$scopeinfo", "$assert", "$assume", "$cover", "$check", "$print"}
LATCHES = {"$dlatch", "$adlatch", "$dlatchsr", "$sr"}


def say(message):
    print(f"port_paths: {message}", flush=True)


def flag(value):
    """A Yosys JSON parameter as an integer."""
    if isinstance(value, int):
        return value
    return int(value, 2) if value else 0


def unit_name(module):
    return module.split("$", 1)[0]


def elaborate(top, work):
    """Write one JSON netlist per unit of a top, each unit flattened inside."""
    work.mkdir(parents=True, exist_ok=True)
    listing = work / "modules.txt"
    script = work / "list.ys"
    script.write_text(f"read_slang --keep-hierarchy -D SYNTHESIS -f rtl/top/top.f --top {top}\n"
                      f"hierarchy -top {top}\n"
                      f"tee -q -o {listing} ls\n")
    subprocess.run(["yosys", "-q", "-s", str(script)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    modules = [line.strip().lstrip("\\") for line in listing.read_text().splitlines()
               if line.startswith("  ")]
    units = [module for module in modules if unit_name(module) in UNITS]
    found = sorted(unit_name(module) for module in units)
    if found != sorted(UNITS):
        raise RuntimeError(f"{top}: units found {found}, expected {sorted(UNITS)}")

    def pattern(module):
        return module.replace("[", "?").replace("]", "?")

    lines = [f"read_slang --keep-hierarchy -D SYNTHESIS -f rtl/top/top.f --top {top}",
             f"hierarchy -top {top}",
             "proc",
             "setattr -mod -set keep_hierarchy 1 " + " ".join(pattern(m) for m in units),
             "flatten",
             "opt_clean"]
    outputs = {}
    for module in units:
        path = work / f"{unit_name(module)}.json"
        outputs[unit_name(module)] = path
        lines.append(f"select {pattern(module)}")
        lines.append(f"write_json -selected {path}")
        lines.append("select -clear")
    script = work / "units.ys"
    script.write_text("\n".join(lines) + "\n")
    subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), "-s", str(script)], cwd=ROOT,
                   check=True, stdout=subprocess.DEVNULL)
    return outputs


def port_paths(path):
    """Pairs (input port, output port, output bits reached) of one unit netlist."""
    design = json.loads(path.read_text())
    modules = list(design["modules"].items())
    if len(modules) != 1:
        raise RuntimeError(f"{path}: {len(modules)} modules, expected one")
    name, module = modules[0]
    fanout = collections.defaultdict(list)
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        if kind in SEQUENTIAL:
            continue
        if kind in LATCHES:
            raise RuntimeError(f"{name}: latch {cell_name}")
        if not kind.startswith("$") or kind in ("$mem", "$mem_v2"):
            raise RuntimeError(f"{name}: cell {cell_name} of type {kind} is not handled")
        connections = cell["connections"]
        if kind in ("$memrd", "$memrd_v2"):
            if flag(cell["parameters"].get("CLK_ENABLE", 0)):
                continue
            inputs = connections["ADDR"] + connections.get("EN", [])
            outputs = connections["DATA"]
        else:
            directions = cell["port_directions"]
            inputs = [bit for port, bits in connections.items()
                      if directions[port] == "input" for bit in bits]
            outputs = [bit for port, bits in connections.items()
                       if directions[port] == "output" for bit in bits]
        outputs = [bit for bit in outputs if isinstance(bit, int)]
        for bit in set(inputs):
            if isinstance(bit, int):
                fanout[bit].append(outputs)

    output_of = collections.defaultdict(list)
    for port, info in module["ports"].items():
        if info["direction"] == "output":
            for index, bit in enumerate(info["bits"]):
                if isinstance(bit, int):
                    output_of[bit].append((port, index))

    pairs = []
    for port, info in sorted(module["ports"].items()):
        if info["direction"] != "input" or port in UNTIMED:
            continue
        seen = {bit for bit in info["bits"] if isinstance(bit, int)}
        work = list(seen)
        while work:
            for outputs in fanout.get(work.pop(), ()):
                for bit in outputs:
                    if bit not in seen:
                        seen.add(bit)
                        work.append(bit)
        reached = collections.defaultdict(set)
        for bit in seen:
            for output, index in output_of.get(bit, ()):
                reached[output].add(index)
        for output in sorted(reached):
            pairs.append((port, output, len(reached[output])))
    return pairs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-root", default="build/port_paths")
    parser.add_argument("--top", action="append", choices=TOPS, help="default: both builds")
    args = parser.parse_args()
    os.environ.setdefault("TMPDIR", "/tmp")

    total = 0
    for top in args.top or TOPS:
        say(f"elaborating {top} with its units kept")
        try:
            netlists = elaborate(top, ROOT / args.build_root / top)
        except (subprocess.CalledProcessError, RuntimeError, OSError) as error:
            say(f"FAIL: {top} did not elaborate: {error}")
            return 1
        for unit in UNITS:
            try:
                pairs = port_paths(netlists[unit])
            except (RuntimeError, OSError, KeyError, ValueError) as error:
                say(f"FAIL: {top} {unit}: {error}")
                return 1
            say(f"{top} {unit}: {len(pairs)} input-to-output paths")
            for port, output, bits in pairs:
                block = BLOCK_PORTS.get(unit, set())
                kind = "block port" if port in block or output in block else "unit ports"
                say(f"  {port} -> {output} ({bits} output bits, {kind})")
            total += len(pairs)
    if total:
        say(f"FAIL: {total} paths from an input port to an output port")
        return 1
    say("PASS: no path from an input port to an output port of any unit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
