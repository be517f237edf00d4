#!/usr/bin/env python3
"""Expand the listed interpolator rows to the full table of the fine-delay test"""

import argparse
import pathlib
import re
import sys

PHASES = 64
TAPS = 8
STORED = PHASES // 2 + 1
UNIT = 1 << 14


def listed_rows(text):
    """Rows of a list-table whose cells are a phase and eight integers."""
    rows = []
    current = None
    for line in text.splitlines():
        stripped = line.strip()
        if stripped.startswith("* -"):
            current = [stripped[3:].strip()]
            rows.append(current)
        elif stripped.startswith("- ") and current is not None:
            current.append(stripped[2:].strip())
        elif stripped:
            current = None
    table = {}
    for row in rows:
        if len(row) == TAPS + 1 and all(re.fullmatch(r"-?\d+", cell) for cell in row):
            table[int(row[0])] = [int(cell) for cell in row[1:]]
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("document", help="coefficient page of the specification")
    parser.add_argument("output", help="memory file of 64 rows of eight taps")
    args = parser.parse_args()

    # Read rows 0 to 32 from the page
    table = listed_rows(pathlib.Path(args.document).read_text())
    if sorted(table) != list(range(STORED)):
        sys.exit(f"expand_coefficients: expected rows 0 to {STORED - 1}, found {sorted(table)}")
    values = [value for row in table.values() for value in row]
    if min(values) < -(1 << 15) or max(values) > (1 << 15) - 1:
        sys.exit("expand_coefficients: coefficient outside 16 bits")
    if table[0] != [0, 0, 0, UNIT, 0, 0, 0, 0]:
        sys.exit("expand_coefficients: row 0 is not a plain tap at q")
    if table[PHASES // 2] != table[PHASES // 2][::-1]:
        sys.exit("expand_coefficients: row 32 is not its own mirror")

    # Mirror rows 33 to 63 from rows 31 to 1
    full = [table[phase] if phase < STORED else table[PHASES - phase][::-1]
            for phase in range(PHASES)]
    lines = [f"{value & 0xFFFF:04x}" for row in full for value in row]
    pathlib.Path(args.output).write_text("\n".join(lines) + "\n")
    print(f"expand_coefficients: {STORED} listed rows, {PHASES} rows written to {args.output}")


if __name__ == "__main__":
    main()
