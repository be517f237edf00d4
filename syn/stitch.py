#!/usr/bin/env python3
"""Szolnok-BF netlist stitching of units synthesized one by one"""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\\S+|\w+)", re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("netlists", nargs="+", type=Path)
    args = parser.parse_args()

    texts = []
    defined = set()
    for path in args.netlists:
        if not path.is_file():
            print(f"[stitch] FAIL: no netlist at {path}")
            return 1
        text = path.read_text()
        names = MODULE.findall(text)
        for name in names:
            if name in defined:
                print(f"[stitch] FAIL: module {name} defined twice, again in {path}")
                return 1
            defined.add(name)
        texts.append((path, text))

    # Drop the parameters that a black box instance carries, because the
    # netlist reader takes none and the unit netlist is already elaborated
    plain = {name for name in defined if not name.startswith("\\")}
    instance = re.compile(r"^(\s*)(" + "|".join(sorted(map(re.escape, plain))) +
                          r") #\(\n(?:\1  \..*\n)*?\1\) ", re.M)
    out = []
    dropped = 0
    for path, text in texts:
        text, count = instance.subn(r"\1\2 ", text)
        dropped += count
        out.append(f"// {path.name} of {path.parent}\n{text}")
    args.out.write_text("\n".join(out))
    print(f"[stitch] {len(texts)} netlists, {len(defined)} modules, parameters dropped from "
          f"{dropped} unit instances, written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
