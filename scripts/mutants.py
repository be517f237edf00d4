#!/usr/bin/env python3
"""Draw and run one-line RTL mutants against the tests that should catch them."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
TESTS = ROOT / "dv" / "mutants" / "tests.list"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("&&", "||"),
    ("||", "&&"),
    ("==", "!="),
    ("!=", "=="),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("+ 1'b1", "- 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    (" & ", " | "),
    (" | ", " & "),
    ("'0", "'1"),
]

CONTROL_WORDS = re.compile(r"if \(|state|valid|ready|_en\b|req|ack|done|busy|full|empty|last|first")


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is one fault applied to a copy of the RTL, "
                     "never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def read_table_rows():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def candidate_lines(unit):
    """Logic lines of a unit's RTL that one operator can change."""
    out = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        in_assertions = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if stripped.startswith("`endif"):
                in_assertions = False
            if in_assertions or not stripped or stripped.startswith("//"):
                continue
            if re.match(r"(logic|localparam|parameter|input|output|typedef|import|module)\b",
                        stripped):
                continue
            for old, new in OPERATORS:
                if old in text:
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    rel = path.relative_to(ROOT).as_posix()
                    out.append((rel, number, old, new, kind))
                    break
    return out


def shuffled(items, seed):
    """Shuffle with shuf and a fixed random source, so the draw can be repeated."""
    text = "\n".join(f"{i}" for i in range(len(items)))
    source = tempfile.NamedTemporaryFile("wb", delete=False)
    source.write((str(seed) * 4096).encode())
    source.close()
    try:
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input=text,
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source.name)
    return [items[int(i)] for i in result.stdout.split()]


def draw(args):
    rows = read_table_rows()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for unit_spec in args.unit:
        unit, count, test = unit_spec.split(":")
        count = int(count)
        pool = [c for c in candidate_lines(unit) if (c[0], str(c[1])) not in taken]
        pool = shuffled(pool, args.seed)
        control = [c for c in pool if c[4] == "control"]
        data = [c for c in pool if c[4] == "data"]
        picked = control[:(count + 1) // 2] + data[:count // 2]
        if len(picked) < count:
            rest = [c for c in pool if c not in picked]
            picked += rest[:count - len(picked)]
        for rel, number, old, new, kind in picked:
            line_text = (ROOT / rel).read_text().splitlines()[number - 1]
            new_text = line_text.replace(old, new, 1)
            rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": rel,
                         "line": str(number), "old": line_text.strip(),
                         "new": new_text.strip(), "test": test, "status": "drawn"})
            print(f"mutants: drew {next_id} {rel}:{number} {kind}")
            next_id += 1
    write_table(rows)


def test_command(name):
    for raw in TESTS.read_text().splitlines():
        line = raw.strip()
        if line and not line.startswith("#"):
            test, command = [part.strip() for part in line.split("|", 1)]
            if test == name:
                return command
    raise SystemExit(f"mutants: test {name} is not in {TESTS.relative_to(ROOT)}")


def copy_tree(destination):
    files = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                           cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
    for rel in files:
        source = ROOT / rel
        if not source.is_file():
            continue
        target = destination / rel
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, target)


def locate(row, lines):
    """Line number of the row's text: its own line, or the one line it moved to."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def relocate(args):
    rows = read_table_rows()
    gone = 0
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = locate(row, lines)
        if number is None:
            print(f"mutants: {row['id']} {row['file']}:{row['line']} line gone")
            gone += 1
        elif str(number) != row["line"]:
            print(f"mutants: {row['id']} {row['file']} moved from line {row['line']} to {number}")
            row["line"] = str(number)
    write_table(rows)
    return 1 if gone else 0


def run_row(row, timeout):
    with tempfile.TemporaryDirectory(prefix=f"szb_mutant_{row['id']}_") as tmp:
        work = pathlib.Path(tmp)
        copy_tree(work)
        path = work / row["file"]
        lines = path.read_text().splitlines(keepends=True) if path.exists() else []
        number = locate(row, lines)
        if number is None:
            return "line gone", 0.0
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        path.write_text("".join(lines))

        # A mutant that does not build is no kill
        code, lint_cpu = run_measured(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
                                       "-Wno-style", "-f", "rtl/top/top.f",
                                       "--top-module", "szb_top_reduced"], work, None)
        if code != 0:
            return "does not build", lint_cpu

        # Same folder rule as the test runner, since Verilator makes only the last level
        (work / "build" / "mut" / row["test"].removesuffix("_unit")).mkdir(parents=True,
                                                                         exist_ok=True)
        code, test_cpu = run_measured(test_command(row["test"]), work, timeout)
        if code is None:
            return "timeout", lint_cpu + test_cpu
        return ("killed" if code != 0 else "survived"), lint_cpu + test_cpu


def run_measured(command, cwd, timeout):
    """Exit code (None on timeout) and CPU seconds of a command and what it waited for."""
    process = subprocess.Popen(command, shell=isinstance(command, str), cwd=cwd,
                               stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    deadline = None if timeout is None else time.monotonic() + timeout
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if deadline is not None and not timed_out and time.monotonic() > deadline:
            process.kill()
            timed_out = True
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    code = None if timed_out else process.returncode
    return code, usage.ru_utime + usage.ru_stime


def run(args):
    rows = read_table_rows()
    selected = [r for r in rows if (not args.unit or r["unit"] in args.unit)
                and (not args.id or r["id"] in args.id)]
    if not selected:
        print("mutants: no mutant selected")
        return 1
    survivors = 0
    known = 0
    failures = 0
    active = []
    for row in selected:
        if row["status"].startswith(("waived", "equivalent")):
            print(f"mutants: {row['id']} not run, {row['status']}")
        else:
            active.append(row)
    print(f"mutants: running {len(active)} with {args.jobs} jobs", flush=True)
    started = time.monotonic()
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = pool.map(lambda row: (row, *run_row(row, args.timeout)), active)
        for row, verdict, cpu in verdicts:
            cpu_total += cpu
            print(f"mutants: {row['id']} {row['file']}:{row['line']} ({row['test']}) -> {verdict} "
                  f"({cpu:.0f} s CPU)", flush=True)
            if verdict == "survived" and row["status"].startswith("known survivor"):
                print(f"mutants: {row['id']} is a listed known survivor")
                known += 1
            elif verdict == "survived":
                survivors += 1
            elif verdict != "killed":
                failures += 1
    print(f"mutants: {time.monotonic() - started:.0f} s, {cpu_total:.0f} s CPU in all")
    print(f"mutants: {len(active)} run, {len(selected) - len(active)} proved or waived, "
          f"{survivors} survived, {known} known survivors, {failures} could not be judged")
    return 1 if survivors or failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", action="append", required=True,
                             help="unit:count:test, for example cdly:3:cdly_unit")
    draw_parser.add_argument("--seed", default="20261220")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--unit", action="append")
    run_parser.add_argument("--id", action="append")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=4)
    sub.add_parser("relocate", help="follow rows whose line moved within its file")
    args = parser.parse_args()
    if args.command == "relocate":
        return relocate(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
