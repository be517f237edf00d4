#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy."""

import argparse
import csv
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = pathlib.Path(__file__).resolve().parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"


def read_row(mutant_id):
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t"):
        if row["id"] == mutant_id:
            return row
    raise SystemExit(f"eqy: mutant {mutant_id} is not in the table")


def make_gate(row, gate):
    """Copy the RTL and apply the row, exactly as the mutant runner does."""
    if gate.exists():
        shutil.rmtree(gate)
    shutil.copytree(ROOT / "rtl", gate / "rtl")
    path = gate / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number < 1 or number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Follow a line that moved, as the mutant runner does
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            raise SystemExit(f"eqy: line {number} of {row['file']} no longer matches the table")
        number = matches[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True)
    parser.add_argument("--spec", help="take the proof set-up of another mutant, as a control")
    parser.add_argument("--build", default=str(ROOT / "build" / "eqy"))
    args = parser.parse_args()

    row = read_row(args.id)
    work = pathlib.Path(args.build) / f"mutant_{args.id}"
    work.mkdir(parents=True, exist_ok=True)
    gate = work / "gate"
    print(f"eqy: mutant {args.id}, {row['file']}:{row['line']}", flush=True)
    make_gate(row, gate)

    # Prove every configuration written for this mutant
    source = args.spec or args.id
    configs = sorted(HERE.glob(f"mutant_{source}.eqy")) + sorted(HERE.glob(f"mutant_{source}_*.eqy"))
    if not configs:
        raise SystemExit(f"eqy: no proof written for mutant {args.id}")
    command = f"--id {args.id}" + (f" --spec {args.spec}" if args.spec else "")
    summary = [f"Result of dv/mutants/eqy/prove.py {command}, written by that script",
               f"mutant {args.id}: {row['file']}:{row['line']}",
               f"old: {row['old']}", f"new: {row['new']}"]
    passed = True
    for config_path in configs:
        name = config_path.stem
        config = config_path.read_text().replace("{gold}", str(ROOT)).replace("{gate}", str(gate))
        (work / f"{name}.eqy").write_text(config)
        print(f"eqy: running {name}", flush=True)
        result = subprocess.run(["eqy", "-f", "-j", "2", "-d", str(work / name),
                                 str(work / f"{name}.eqy")], capture_output=True, text=True)
        log = result.stdout + result.stderr
        (work / f"{name}.log").write_text(log)
        lines = log.splitlines()
        proved = result.returncode == 0 and any("DONE (PASS" in line for line in lines)
        status = [line.split("] ", 1)[-1] for line in lines
                  if "DONE" in line or "ERROR" in line or "Failed" in line
                  or "Successfully proved" in line or "partitions" in line]
        summary.append(f"{name}: eqy exit code {result.returncode}, "
                       f"{'proved' if proved else 'not proved'}")
        summary += [f"  {line}" for line in status[-8:]]
        passed = passed and proved

    # Keep a short record in the build folder
    summary.append("PASS: equivalent" if passed else "FAIL: not proved equivalent")
    name = f"mutant_{args.id}" + (f"_control_{args.spec}" if args.spec else "")
    (work / f"{name}.result").write_text("\n".join(summary) + "\n")
    print("\n".join(summary[1:]))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
