#!/usr/bin/env python3
"""Run the test list and report one line per test."""

import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def read_list(path):
    tests = []
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, command = [part.strip() for part in line.split("|", 1)]
        tests.append((name, command))
    return tests


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, reason = [part.strip() for part in line.split("|", 1)]
        known[name] = reason
    return known


def start_order(test):
    """Unit tests and full-build cases first, because they take longest and
    would otherwise leave the other jobs idle at the end of the run."""
    match = re.search(r"(\S+\.json)", test[1])
    if not match:
        return 0
    try:
        build = json.loads((ROOT / match.group(1)).read_text()).get("build")
    except (OSError, ValueError):
        return 0
    return 0 if build == "full" else 1


def run_one(name, command, log_dir, timeout, coverage=None):
    log_path = log_dir / f"{name}.log"
    # Unit builds go to build/test/<name>, and Verilator makes only the last level
    (ROOT / "build" / "test" / name.removesuffix("_unit")).mkdir(parents=True, exist_ok=True)
    env = None
    if coverage is not None:
        # Put the coverage wrapper of verilator first, and name the data files after the test
        env = dict(os.environ, SZB_COVERAGE_TEST=name,
                   PATH=f"{coverage / 'bin'}{os.pathsep}{os.environ['PATH']}")
    start = time.monotonic()
    with log_path.open("w") as log:
        # Start each test in its own process group, so a time-out stops the simulation too
        process = subprocess.Popen(command, shell=True, cwd=ROOT, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        code, cpu = wait_with_usage(process, timeout)
        if code is None:
            log.write(f"\nTIMEOUT after {timeout} s\n")
            code = -1
    return name, code, time.monotonic() - start, cpu, log_path


def wait_with_usage(process, timeout):
    """Exit code (None on timeout) and CPU seconds of the process and what it waited for."""
    deadline = time.monotonic() + timeout
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if not timed_out and time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            timed_out = True
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    code = None if timed_out else process.returncode
    return code, usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--log-dir", default="build/test_logs")
    parser.add_argument("--coverage", metavar="DIR",
                        help="run every test with the coverage wrapper that scripts/coverage.py --prepare "
                             "wrote to DIR, and list the verdicts in DIR/tests.txt")
    parser.add_argument("filter", nargs="*")
    args = parser.parse_args()

    tests = read_list(ROOT / args.list)
    known = read_known(ROOT / args.known)
    if args.filter:
        tests = [t for t in tests if any(f in t[0] for f in args.filter)]
    if not tests:
        print("test: no test selected")
        return 1
    log_dir = ROOT / args.log_dir
    log_dir.mkdir(parents=True, exist_ok=True)

    coverage = None
    if args.coverage:
        coverage = (ROOT / args.coverage).resolve()
        if not (coverage / "bin" / "verilator").exists():
            print(f"test: no coverage wrapper in {args.coverage}, run scripts/coverage.py --prepare")
            return 1
        print(f"test: measuring coverage into {args.coverage}", flush=True)

    print(f"test: running {len(tests)} tests with {args.jobs} jobs", flush=True)
    passed, failed, xfailed, xpassed = [], [], [], []
    cpu_total = 0.0
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, name, command, log_dir, args.timeout, coverage)
                   for name, command in sorted(tests, key=start_order)]
        for future in concurrent.futures.as_completed(futures):
            name, code, seconds, cpu, log_path = future.result()
            cpu_total += cpu
            if code == 0 and name in known:
                xpassed.append(name)
                verdict = "PASS (listed as a known failure)"
            elif code == 0:
                passed.append(name)
                verdict = "PASS"
            elif name in known:
                xfailed.append(name)
                verdict = f"FAIL, known issue: {known[name]}"
            else:
                failed.append(name)
                verdict = "FAIL"
            if coverage is not None:
                with (coverage / "tests.txt").open("a") as stamp:
                    stamp.write(f"{name} {'PASS' if code == 0 else 'FAIL'}\n")
            print(f"test: {name}: {verdict} ({seconds:.0f} s, {cpu:.0f} s CPU, "
                  f"log {log_path.relative_to(ROOT)})", flush=True)
            if code != 0 and name not in known:
                tail = log_path.read_text().splitlines()[-15:]
                for line in tail:
                    print(f"    {line}")

    for name in sorted(xfailed):
        print(f"test: known failure {name}: {known[name]}")
    for name in sorted(xpassed):
        print(f"test: {name} passes but is listed as a known failure")
    if xfailed and not failed:
        print(f"test: every failure is a listed known issue ({len(xfailed)})")
    print(f"test: {time.monotonic() - started:.0f} s, {cpu_total:.0f} s CPU in all")
    print(f"{len(passed) + len(xpassed)} passed, {len(failed) + len(xfailed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
