#!/usr/bin/env python3
"""Szolnok-BF netlist of one unit, cut from the synthesized top"""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)
INSTANCE = re.compile(r"^\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(", re.M)


def split_modules(text):
    """Text of every module, by name."""
    modules = {}
    starts = list(MODULE.finditer(text))
    for match in starts:
        end = text.index("endmodule", match.start()) + len("endmodule")
        modules[match.group(1)] = text[match.start():end]
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--unit", required=True, help="unit name, such as szb_safe")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    if not args.netlist.is_file():
        print(f"[extract] FAIL: no netlist at {args.netlist}")
        return 1
    modules = split_modules(args.netlist.read_text())

    # Find the one instance of the unit
    tops = [name for name in modules if name.lstrip("\\").split("$")[0] == args.unit]
    if len(tops) != 1:
        print(f"[extract] FAIL: {args.unit} kept as a module {len(tops)} times in {args.netlist}")
        return 1

    # Collect the modules below it
    keep = []
    pending = [tops[0]]
    while pending:
        name = pending.pop()
        if name in keep:
            continue
        keep.append(name)
        for match in INSTANCE.finditer(modules[name]):
            if match.group(1) in modules:
                pending.append(match.group(1))

    # Give the unit its own name
    text = modules[tops[0]].replace(tops[0] + " ", args.unit + " ", 1)
    parts = [text] + [modules[name] for name in keep[1:]]
    args.out.write_text("\n\n".join(parts) + "\n")
    print(f"[extract] {args.unit}: {len(keep)} modules from {args.netlist.name} to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
