#!/usr/bin/env python3
"""Draw and run one-line RTL mutants against the tests that should catch them."""

import argparse
import concurrent.futures
import csv
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
TESTS = ROOT / "dv" / "mutants" / "tests.list"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status"]
KINDS = ("control", "data", "proof")

# A proof task reports one of these per task, see scripts/formal.py
FORMAL_RESULT = re.compile(r"^formal: (\S+) ([A-Z]+) in [0-9.]+ s$")
PROOF_SETUP = re.compile(r"dv/mutants/eqy/(mutant|seq)_(\d+)\.(eqy|json)")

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


def changed_lines(since):
    """Lines of rtl/ added or changed since a revision, as (file, line) pairs."""
    diff = subprocess.run(["git", "diff", "--unified=0", since, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed = set()
    current = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            current = text[6:] if text.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and current:
            first = int(hunk.group(1))
            count = int(hunk.group(2)) if hunk.group(2) is not None else 1
            changed.update((current, number) for number in range(first, first + count))
    return changed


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
        if args.changed_since:
            changed = changed_lines(args.changed_since)
            pool = [c for c in pool if (c[0], c[1]) in changed]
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


def check_rows(rows):
    """Refuse a table whose kinds or proof rows the runner cannot judge."""
    for row in rows:
        if row["kind"] not in KINDS:
            raise SystemExit(f"mutants: {row['id']} has kind {row['kind']}, not one of "
                             f"{', '.join(KINDS)}")
        if row["kind"] == "proof" and not row["test"].startswith("formal_"):
            raise SystemExit(f"mutants: {row['id']} is a proof row, but {row['test']} is no "
                             "formal task")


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


def formal_verdict(log):
    """Judge a formal task from its per-task results: a failed proof is a kill.

    FAIL is a trace from reset or an unreached cover. UNKNOWN, an induction
    step that fails with no trace from reset, shows no reachable fault, so
    like an error or a time-out it judges nothing.
    """
    results = [match.group(2) for match in map(FORMAL_RESULT.match, log.splitlines()) if match]
    if "FAIL" in results:
        return "killed"
    if results and all(result == "PASS" for result in results):
        return "survived"
    return "not judged"


def run_proof(row, timeout):
    """Repeat the equivalence proof that the row's status names, on a copy."""
    match = PROOF_SETUP.search(row["status"])
    if not match or match.group(2) != row["id"]:
        return "no proof named", 0.0, ""
    script = "prove.py" if match.group(1) == "mutant" else "seq_prove.py"
    setup = ROOT / match.group(0)
    with tempfile.TemporaryDirectory(prefix=f"szb_proof_{row['id']}_") as tmp:
        work = pathlib.Path(tmp)
        copy_tree(work)
        command = ["python3", f"dv/mutants/eqy/{script}", "--id", row["id"],
                   "--build", str(work / "build" / "mut" / "eqy")]
        code, cpu, log = run_measured(command, work, timeout)
        if code is None:
            return "timeout", cpu, log
        if code != 0:
            return "not proved", cpu, log

        # A miter from reset must also catch its control change, or it proves nothing
        if script == "seq_prove.py" and "control" in json.loads(setup.read_text()):
            code, control_cpu, control_log = run_measured(command + ["--control"], work, timeout)
            cpu += control_cpu
            log += control_log
            if code is None:
                return "timeout", cpu, log
            if code != 0:
                return "vacuous proof", cpu, log
    return "proved", cpu, log


def run_row(row, timeout):
    with tempfile.TemporaryDirectory(prefix=f"szb_mutant_{row['id']}_") as tmp:
        work = pathlib.Path(tmp)
        copy_tree(work)
        path = work / row["file"]
        lines = path.read_text().splitlines(keepends=True) if path.exists() else []
        number = locate(row, lines)
        if number is None:
            return "line gone", 0.0, ""
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        path.write_text("".join(lines))

        # A mutant that does not build is no kill
        code, lint_cpu, log = run_measured(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
                                            "-Wno-style", "-f", "rtl/top/top.f",
                                            "--top-module", "szb_top_reduced"], work, None)
        if code != 0:
            return "does not build", lint_cpu, log

        # Same folder rule as the test runner, since Verilator makes only the last level
        (work / "build" / "mut" / row["test"].removesuffix("_unit")).mkdir(parents=True,
                                                                         exist_ok=True)
        # Ask the unit builds for one file per class, so that the compiler cache
        # returns every file that the change left alone
        code, test_cpu, log = run_measured(test_command(row["test"]), work, timeout,
                                           dict(os.environ, SZB_UNIT_SPLIT="1"))
        cpu = lint_cpu + test_cpu
        if code is None:
            return "timeout", cpu, log
        if row["test"].startswith("formal_"):
            return formal_verdict(log), cpu, log
        return ("killed" if code != 0 else "survived"), cpu, log


def run_measured(command, cwd, timeout, env=None):
    """Exit code (None on timeout), CPU seconds and output of a command and its children."""
    with tempfile.TemporaryFile("w+", errors="replace") as output:
        process = subprocess.Popen(command, shell=isinstance(command, str), cwd=cwd, env=env,
                                   stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        deadline = None if timeout is None else time.monotonic() + timeout
        timed_out = False
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if deadline is not None and not timed_out and time.monotonic() > deadline:
                # Stop the whole group, since a proof leaves solvers running
                os.killpg(process.pid, signal.SIGKILL)
                timed_out = True
            time.sleep(0.2)
        process.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        log = output.read()
    code = None if timed_out else process.returncode
    return code, usage.ru_utime + usage.ru_stime, log


def judge(row, args):
    """Run a row's test, or repeat its proof if the row is proved equivalent."""
    if row["status"].startswith("equivalent"):
        return run_proof(row, args.proof_timeout)
    return run_row(row, args.timeout)


def start_order(row):
    """Rank of a row in the start order, longest kind first."""
    if row["status"].startswith("equivalent"):
        return 0
    return 1 if row["test"].startswith("formal_") else 2


def build_key(row):
    """Test whose build a row shares with other rows, or None for a proof."""
    if row["status"].startswith("equivalent") or row["test"].startswith("formal_"):
        return None
    return row["test"]


def run(args):
    rows = read_table_rows()
    check_rows(rows)
    selected = [r for r in rows if (not args.unit or r["unit"] in args.unit)
                and (not args.id or r["id"] in args.id)]
    if not selected:
        print("mutants: no mutant selected")
        return 1
    counts = {"killed": 0, "proved": 0, "survived": 0, "not proved": 0, "not judged": 0}
    active = []
    for row in selected:
        if row["status"].startswith("waived"):
            print(f"mutants: {row['id']} not run, {row['status']}")
        else:
            active.append(row)
    # Start the longest jobs first: the repeated proofs, then the rows judged
    # by a formal task, then the rows that rebuild a unit test
    active.sort(key=start_order)
    print(f"mutants: running {len(active)} with {args.jobs} jobs, proofs repeated", flush=True)
    started = time.monotonic()
    cpu_total = 0.0
    # Hold the other rows of a test until its first row has built the test
    # once, so that they find its unchanged files in the compiler cache rather
    # than compiling them side by side
    leaders = {}
    for row in active:
        key = build_key(row)
        if key is not None:
            leaders.setdefault(key, row["id"])
    warmed = set()
    waiting = list(active)
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while waiting or running:
            for row in list(waiting):
                if len(running) >= args.jobs:
                    break
                key = build_key(row)
                if key is None or key in warmed or leaders[key] == row["id"]:
                    waiting.remove(row)
                    running[pool.submit(judge, row, args)] = row
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                row = running.pop(future)
                verdict, cpu, log = future.result()
                if build_key(row) is not None:
                    warmed.add(build_key(row))
                cpu_total += cpu
                print(f"mutants: {row['id']} {row['kind']} {row['file']}:{row['line']} ({row['test']}) "
                      f"-> {verdict} ({cpu:.0f} s CPU)", flush=True)
                if verdict in counts and verdict != "not judged":
                    counts[verdict] += 1
                else:
                    # A tool error, a time-out or a missing proof is neither a kill nor a survivor
                    counts["not judged"] += 1
                if verdict not in ("killed", "proved"):
                    for line in log.splitlines()[-12:]:
                        print(f"mutants:   {line}")
    waived = len(selected) - len(active)
    print(f"mutants: {time.monotonic() - started:.0f} s, {cpu_total:.0f} s CPU in all")
    print(f"mutants: {len(selected)} rows, {counts['killed']} killed, {counts['proved']} proved "
          f"equivalent, {waived} waived, {counts['survived']} survived, {counts['not proved']} "
          f"not proved, {counts['not judged']} could not be judged")
    failed = counts["survived"] + counts["not proved"] + counts["not judged"]
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", action="append", required=True,
                             help="unit:count:test, for example cdly:3:cdly_unit")
    draw_parser.add_argument("--seed", default="20261220")
    draw_parser.add_argument("--changed-since", default=None,
                             help="draw only lines added or changed since this revision")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--unit", action="append")
    run_parser.add_argument("--id", action="append")
    run_parser.add_argument("--timeout", type=int, default=900,
                            help="seconds allowed for a row's test")
    run_parser.add_argument("--proof-timeout", type=int, default=1800,
                            help="seconds allowed for a row's proof, and again for its control")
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
