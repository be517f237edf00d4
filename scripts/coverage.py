#!/usr/bin/env python3
# Line, branch, toggle and covergroup coverage of the test list

import argparse
import concurrent.futures
import fcntl
import fnmatch
import functools
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT))

from dv.run_tests import read_known, read_list, wait_with_usage  # noqa: E402

UNITS = ["rxin", "cdly", "dgen", "fdly", "sum", "iqd", "txbf", "safe", "seq", "cfg", "valid",
         "dma", "prim", "top"]
TARGET = 90.0
LINE_FLAGS = ["--coverage-line", "--coverage-user"]
TOGGLE_FLAGS = ["--coverage-toggle"]
# The full top-level testbench counts covergroups only, because its line
# instrumentation does not build within the time of a CI run
FULL_FLAGS = ["--coverage-user"]

# Verilator on the path of every test, so that the test list runs unchanged.
# It adds the coverage flags to each build and puts a launcher in place of the
# executable that names a data file of its own for every run.
SHIM = r'''#!/usr/bin/env python3
import os, subprocess, sys
real, data, flags, full_flags = {real!r}, {data!r}, {flags!r}, {full_flags!r}
args = sys.argv[1:]
if "--lint-only" in args or not {{"--binary", "--exe"}} & set(args):
    os.execv(real, [real] + args)
def value(names, default):
    for index, arg in enumerate(args[:-1]):
        if arg in names:
            return args[index + 1]
    return default
top = value(("--top-module", "--top"), None)
if top == "szb_tb_top" and "+define+SZB_REDUCED" not in args:
    flags = full_flags
code = subprocess.call([real] + flags + args)
if code:
    sys.exit(code)
if top is None:
    sys.exit("coverage: verilator call without a top module, executable unknown")
exe = os.path.abspath(os.path.join(value(("--Mdir", "-Mdir"), "obj_dir"), value(("-o",), "V" + top)))
with open(exe, "rb") as handle:
    wrapped = handle.read(2) == b"#!"
if not wrapped:
    os.replace(exe, exe + ".real")
    label = os.path.relpath(exe, data).replace(os.sep, "_").replace(".", "")
    with open(exe, "w") as handle:
        handle.write('#!/bin/sh\nexec "%s.real" "+verilator+coverage+file+%s/${{SZB_COVERAGE_TEST:-other}}.%s.$$.dat" "$@"\n'
                     % (exe, data, label))
    os.chmod(exe, 0o755)
'''


def say(message):
    print(f"coverage: {message}", flush=True)


def write_shim(out, toggle=False, full_lines=False):
    real = None
    for folder in os.environ["PATH"].split(os.pathsep):
        candidate = pathlib.Path(folder) / "verilator"
        if candidate.is_file() and os.access(candidate, os.X_OK) and candidate.parent != out / "bin":
            real = str(candidate)
            break
    if real is None:
        raise SystemExit("coverage: verilator is not on the path")
    (out / "bin").mkdir(parents=True, exist_ok=True)
    (out / "data").mkdir(parents=True, exist_ok=True)
    # Count no line or toggle of testbench code, which keeps its covergroups
    config = out / "bin" / "testbench.vlt"
    config.write_text('`verilator_config\ncoverage_off -file "*dv/*"\ncoverage_off -file "tb_*"\n')
    shim = out / "bin" / "verilator"
    flags = LINE_FLAGS + (TOGGLE_FLAGS if toggle else [])
    full_flags = flags if full_lines else FULL_FLAGS
    shim.write_text(SHIM.format(real=real, data=str(out / "data"), flags=flags + [str(config)],
                                full_flags=full_flags + [str(config)]))
    shim.chmod(0o755)


def run_one(name, command, out, timeout):
    log_path = out / "logs" / f"{name}.log"
    (out / name.removesuffix("_unit")).mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, SZB_COVERAGE_TEST=name,
               PATH=f"{out / 'bin'}{os.pathsep}{os.environ['PATH']}")
    start = time.monotonic()
    with log_path.open("w") as log:
        # A test runs in its own process group, so a time-out stops its simulation too
        process = subprocess.Popen(command, shell=True, cwd=ROOT, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        code, cpu = wait_with_usage(process, timeout)
        if code is None:
            log.write(f"\nTIMEOUT after {timeout} s\n")
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
    return name, code, time.monotonic() - start, cpu


def build_tb(build, out, jobs, big_lock):
    """Build one top-level testbench under the runner's lock, so cases only run it."""
    tb_out = out / f"tb_{build}"
    tb_out.mkdir(parents=True, exist_ok=True)
    with open(tb_out / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        command = f"make -C dv/tb BUILD={build} OUT={tb_out} BUILD_JOBS={jobs}"
        # Queue the full build behind other large jobs of the machine when asked to
        if build == "full" and big_lock:
            say(f"tb_full: waiting for {big_lock}")
            command = f"flock {big_lock} {command}"
        return run_one(f"tb_{build}", command, out, 7200)


def run_tests(args, out):
    tests = read_list(ROOT / args.list)
    known = read_known(ROOT / args.known)
    if args.filter:
        tests = [t for t in tests if any(f in t[0] for f in args.filter)]
    simulated = [(name, command.replace("build/test", str(out.relative_to(ROOT))))
                 for name, command in tests if "build/test" in command]
    for name, command in tests:
        if "build/test" not in command:
            say(f"{name}: skipped, it builds no RTL")
    if not simulated:
        raise SystemExit("coverage: no test selected")
    # Replace the data of the selected tests and keep that of the others
    (out / "logs").mkdir(parents=True, exist_ok=True)
    for name, _ in simulated:
        for stale in (out / "data").glob(f"{name}.*.dat"):
            stale.unlink()
    write_shim(out, args.toggle, args.full_lines)

    # Build the testbenches first, in parallel with the unit tests
    builds = sorted({json_build(command) for _, command in simulated if "run_" in command} - {None})
    say(f"{len(simulated)} tests, testbenches {', '.join(builds) or 'none'}, {args.jobs} jobs")
    failed = []
    cpu_total = 0.0
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(build_tb, build, out, args.build_jobs, args.big_lock)
                   for build in builds]
        futures += [pool.submit(run_one, name, command, out, args.timeout)
                    for name, command in simulated]
        for future in concurrent.futures.as_completed(futures):
            name, code, seconds, cpu = future.result()
            cpu_total += cpu
            verdict = "PASS" if code == 0 else f"FAIL (exit {code})"
            if code != 0 and name in known:
                verdict += f", known issue: {known[name]}"
            elif code != 0:
                failed.append(name)
            say(f"{name}: {verdict} ({seconds:.0f} s, {cpu:.0f} s CPU, log "
                f"{(out / 'logs' / (name + '.log')).relative_to(ROOT)})")
    say(f"builds and tests took {time.monotonic() - started:.0f} s, {cpu_total:.0f} s CPU in all")
    return [name for name, _ in simulated], failed


def tests_of_make_test(args, out):
    """Tests of the list that make test ran with coverage, and those that failed there."""
    stamp = out / "tests.txt"
    if not stamp.exists():
        raise SystemExit(f"coverage: {stamp.relative_to(ROOT)} is missing, run make test COVERAGE=1 first")
    ran = {}
    for line in stamp.read_text().splitlines():
        name, _, verdict = line.partition(" ")
        ran[name] = verdict
    tests = read_list(ROOT / args.list)
    if args.filter:
        tests = [t for t in tests if any(f in t[0] for f in args.filter)]
    known = read_known(ROOT / args.known)
    names, failed = [], []
    for name, command in tests:
        if "build/test" not in command:
            say(f"{name}: not measured, it builds no RTL")
            continue
        names.append(name)
        if name not in ran:
            say(f"{name}: not run by make test")
            failed.append(name)
        elif ran[name] != "PASS" and name not in known:
            say(f"{name}: failed in make test")
            failed.append(name)
    say(f"reporting the data of make test for {len(names)} tests")
    return names, failed


def json_build(command):
    match = re.search(r"(\S+\.json)", command)
    if not match:
        return None
    text = (ROOT / match.group(1)).read_text()
    found = re.search(r'"build"\s*:\s*"(\w+)"', text)
    return found.group(1) if found else None


def parse_dat(path):
    """Points of a coverage file as (fields, count); any other line fails."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("# SystemC::Coverage") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise SystemExit(f"coverage: {path}:{number}: unparsed line: {line[:80]}")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        points.append((fields, int(match.group(2))))
    return points


@functools.lru_cache(maxsize=None)
def unit_of(path):
    """RTL unit of a source path as Verilator recorded it, or None outside rtl/."""
    name = pathlib.Path(path).name
    for candidate in [ROOT / path, *ROOT.glob(f"rtl/*/{name}")]:
        try:
            relative = candidate.resolve().relative_to(ROOT)
        except ValueError:
            continue
        if candidate.is_file() and relative.parts[0] == "rtl":
            return relative.parts[1], str(relative)
    return None


def read_rules(path):
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        # The pattern may hold a bar, the reason may not
        parts = line.split("|", 2)
        parts = [part.strip() for part in parts[:2] + parts[2:][0].rsplit("|", 1)] if len(parts) == 3 else parts
        if len(parts) != 4 or parts[0] not in ("region", "line", "bin", "unit"):
            raise SystemExit(f"coverage: {path}:{number}: not kind | where | match | reason")
        rules.append(dict(kind=parts[0], where=parts[1], match=parts[2], reason=parts[3],
                          used=0, number=number))
    return rules


def excluded_lines(source, rules):
    """Lines of one source file excluded by the rules, with the rule of each."""
    lines = (ROOT / source).read_text().splitlines()
    result = {}
    for rule in rules:
        if rule["kind"] not in ("region", "line") or not fnmatch.fnmatch(source, rule["where"]):
            continue
        pattern = re.compile(rule["match"])
        depth = 0
        for number, text in enumerate(lines, 1):
            if rule["kind"] == "line":
                if pattern.search(text):
                    result.setdefault(number, rule)
                continue
            # A region runs from its opening directive to the matching else or endif
            directive = re.match(r"\s*`(ifdef|ifndef|else|elsif|endif)\b", text)
            if depth == 0 and pattern.search(text):
                depth = 1
            elif depth and directive:
                if directive.group(1) in ("ifdef", "ifndef"):
                    depth += 1
                elif directive.group(1) == "endif" or depth == 1:
                    depth -= 1
            if depth:
                result.setdefault(number, rule)
    return result


def span(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "0")).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def coverage_tool(option, target, sources):
    subprocess.run(["verilator_coverage", option, str(target)] + [str(f) for f in sources],
                   check=True, stdout=subprocess.DEVNULL)


def merge(files, merged, jobs):
    """Merge the data files in parallel groups, then merge the groups."""
    groups = [files[index::jobs] for index in range(min(jobs, len(files)))]
    if len(groups) < 2:
        coverage_tool("--write", merged, files)
        return
    parts = [merged.with_name(f"merged_part{index}.dat") for index in range(len(groups))]
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(groups)) as pool:
        for future in [pool.submit(coverage_tool, "--write", part, group)
                       for part, group in zip(parts, groups)]:
            future.result()
    coverage_tool("--write", merged, parts)
    for part in parts:
        part.unlink()


def report(args, out, names):
    rules = read_rules(ROOT / args.exclusions)
    files = sorted((out / "data").glob("*.dat"))
    known = read_known(ROOT / args.known)
    missing = [name for name in names if not any(f.name.startswith(name + ".") for f in files)]
    for name in missing:
        listed = ", listed as a known failure" if name in known else ""
        say(f"{name}: no coverage data file (the test failed or never ran a simulation){listed}")
    # A listed known failure may stop before it writes its data, as make test allows it to fail
    missing = [name for name in missing if name not in known]
    if not files:
        raise SystemExit("coverage: no coverage data")

    # Merge with verilator_coverage and read the merged file back
    merged = out / "merged.dat"
    started = time.monotonic()
    merge(files, merged, args.jobs)
    coverage_tool("--write-info", out / "merged.info", [merged])
    say(f"merged {len(files)} data files into {merged.relative_to(ROOT)} "
        f"({time.monotonic() - started:.0f} s)")

    # Sum every point over instances and builds, by source position
    code, bins, skipped = {}, {}, {}
    excluded_by = {}
    for fields, count in parse_dat(merged):
        kind = fields.get("t", "")
        if kind == "covergroup":
            key = fields["h"]
            bins[key] = bins.get(key, 0) + count
            continue
        if kind not in ("line", "branch", "toggle"):
            skipped[kind] = skipped.get(kind, 0) + 1
            continue
        located = unit_of(fields.get("f", ""))
        if located is None:
            continue
        unit, source = located
        if source not in excluded_by:
            excluded_by[source] = excluded_lines(source, rules)
        key = (unit, source, kind, fields.get("l"), fields.get("n"), fields.get("o"))
        entry = code.setdefault(key, [0, span(fields) if kind == "line" else {int(fields["l"])}])
        entry[0] += count
    for kind, number in skipped.items():
        say(f"{number} points of type {kind or 'none'} not counted")

    # Count lines, branches and toggles per unit
    table = {unit: {"line": {}, "branch": [0, 0], "toggle": [0, 0]} for unit in UNITS}
    missed = {}
    for (unit, source, kind, line, column, comment), (count, lines) in code.items():
        table.setdefault(unit, {"line": {}, "branch": [0, 0], "toggle": [0, 0]})
        exclusions = excluded_by[source]
        kept = [number for number in lines if number not in exclusions]
        for number in lines - set(kept):
            exclusions[number]["used"] += 1
        if not kept:
            continue
        if kind == "line":
            for number in kept:
                seen = table[unit]["line"].get((source, number), True)
                table[unit]["line"][(source, number)] = seen and count > 0
        else:
            table[unit][kind][1] += 1
            table[unit][kind][0] += count > 0
        if count == 0 and kind != "toggle":
            missed.setdefault(unit, []).append(f"{source}:{line} {kind} {comment}")

    unit_reasons = {rule["where"]: rule for rule in rules if rule["kind"] == "unit"}
    say(f"per-unit coverage, target {TARGET:.0f}% of lines and branches, exclusions applied")
    print(f"{'unit':8} {'lines':>16} {'branches':>16} {'toggles':>18}  status")
    below = []
    for unit, counts in table.items():
        hit = sum(counts["line"].values())
        total = len(counts["line"])
        row = [(hit, total), tuple(counts["branch"]), tuple(counts["toggle"])]
        cells = [f"{h}/{t} {100 * h / t:5.1f}%" if t else "no points" for h, t in row]
        low = [t != 0 and 100 * h / t < TARGET for h, t in row[:2]]
        status = "below target" if any(low) else "met" if row[0][1] else "not measured"
        if any(low):
            below.append(unit)
            if unit in unit_reasons:
                unit_reasons[unit]["used"] += 1
                status += f": {unit_reasons[unit]['reason']}"
        print(f"{unit:8} {cells[0]:>16} {cells[1]:>16} {cells[2]:>18}  {status}")

    if args.missed:
        for unit in sorted(missed):
            for entry in sorted(missed[unit]):
                print(f"  not hit: {entry}")

    # Covergroup bins, not-hit bins with their reason
    bin_rules = [rule for rule in rules if rule["kind"] == "bin"]
    unexplained = 0
    say(f"covergroup bins: {sum(1 for c in bins.values() if c)} of {len(bins)} hit")
    for key in sorted(bins):
        reason = ""
        if bins[key] == 0:
            rule = next((r for r in bin_rules if fnmatch.fnmatchcase(key, r["where"])), None)
            if rule:
                rule["used"] += 1
                reason = f"  not hit: {rule['reason']}"
            else:
                unexplained += 1
                reason = "  not hit, no reason listed"
        if args.bins or bins[key] == 0:
            print(f"  {key:60} {bins[key]:>9}{reason}")
    for rule in rules:
        if rule["used"] == 0 and rule["kind"] != "unit":
            say(f"exclusion rule of line {rule['number']} matched nothing: {rule['where']} "
                f"{rule['match']}")
    return missing, below, unexplained


def main():
    parser = argparse.ArgumentParser(description="Coverage of the test list")
    parser.add_argument("filter", nargs="*", help="run only tests whose name contains one of these")
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--exclusions", default="dv/tests/coverage_exclusions.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=14400)
    parser.add_argument("--big-lock", default=os.environ.get("COVERAGE_BIG_LOCK"),
                        help="lock file held around the build of the full testbench")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of the last run")
    parser.add_argument("--prepare", action="store_true",
                        help="write the verilator wrapper and clear the data, for make test COVERAGE=1")
    parser.add_argument("--from-test", action="store_true",
                        help="report the data of make test COVERAGE=1, checking that every test left some")
    parser.add_argument("--toggle", action="store_true", help="count toggles too")
    parser.add_argument("--full-lines", action="store_true",
                        help="count lines and branches of the full top-level testbench too")
    parser.add_argument("--bins", action="store_true", help="print every covergroup bin")
    parser.add_argument("--missed", action="store_true", help="print every line and branch not hit")
    args = parser.parse_args()
    out = (ROOT / args.out).resolve()
    started = time.monotonic()

    if args.prepare:
        shutil.rmtree(out / "data", ignore_errors=True)
        (out / "tests.txt").unlink(missing_ok=True)
        write_shim(out, args.toggle, args.full_lines)
        say(f"wrapper written to {(out / 'bin').relative_to(ROOT)}, data cleared")
        return 0
    if args.from_test:
        names, failed = tests_of_make_test(args, out)
    elif args.report_only:
        names = sorted({f.name.split(".")[0] for f in (out / "data").glob("*.dat")})
        failed = []
    else:
        names, failed = run_tests(args, out)
    missing, below, unexplained = report(args, out, names)
    say(f"done in {time.monotonic() - started:.0f} s: {len(failed)} tests failed, "
        f"{len(missing)} without data, {len(below)} units below target without a reason, "
        f"{unexplained} bins not hit without a reason")
    return 1 if failed or missing or below or unexplained else 0


if __name__ == "__main__":
    sys.exit(main())
