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
BUILD_TIMEOUT = 7200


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


def case_build(command):
    """Top-level testbench (reduced or full) that a case command runs, or None."""
    match = re.search(r"(\S+\.json)", command)
    if not match or "build/test" not in command:
        return None
    try:
        case = json.loads((ROOT / match.group(1)).read_text())
    except (OSError, ValueError):
        return None
    # A two-chip case runs on the two-chip testbench of its build
    if "cascade" in case:
        return f"casc_{case.get('build')}"
    return case.get("build")


def start_order(test):
    """Unit tests and model self-tests first, then full-build cases, because
    they take longest and would otherwise leave the other jobs idle at the end
    of the run. The unit tests need no testbench, so they also keep the cores
    busy while the testbenches build."""
    build = case_build(test[1])
    if build is None:
        return 0
    return 1 if build == "full" else 2


def build_command(build, jobs):
    testbench = "single"
    if build.startswith("casc_"):
        testbench = "casc"
        build = build.removeprefix("casc_")
    folder = f"tb_casc_{build}" if testbench == "casc" else f"tb_{build}"
    return f"make -C dv/tb TB={testbench} BUILD={build} OUT={ROOT / 'build' / 'test' / folder} BUILD_JOBS={jobs}"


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
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="compile jobs of each top-level testbench build")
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

    # Build the top-level testbenches in the same pool, the full one first
    # because it takes longest, and hold each case until its testbench is built
    needs = {name: case_build(command) for name, command in tests}
    builds = sorted(set(needs.values()) - {None}, key=lambda build: build != "full")
    jobs = [(f"tb_{build}", build_command(build, args.build_jobs), None, True) for build in builds]
    jobs += [(name, command, needs[name], False) for name, command in sorted(tests, key=start_order)]
    if builds:
        print(f"test: running {len(tests)} tests with {args.jobs} jobs, building the "
              f"{' and '.join(builds)} testbench{'es' if len(builds) > 1 else ''} among them",
              flush=True)
    else:
        print(f"test: running {len(tests)} tests with {args.jobs} jobs", flush=True)
    passed, failed, xfailed, xpassed = [], [], [], []
    built, build_failed = set(), set()
    cpu_total = 0.0
    started = time.monotonic()

    def record(name, code, seconds, cpu, log_path):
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
            for line in log_path.read_text().splitlines()[-15:]:
                print(f"    {line}")

    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while jobs or running:
            # Start the first jobs whose testbench is ready
            for job in list(jobs):
                if len(running) >= args.jobs:
                    break
                name, command, build, is_build = job
                if build in build_failed:
                    jobs.remove(job)
                    log_path = log_dir / f"{name}.log"
                    log_path.write_text(f"not run: the {build} testbench did not build\n")
                    record(name, 1, 0.0, 0.0, log_path)
                elif build is None or build in built:
                    jobs.remove(job)
                    # A build gets the two hours of a whole CI run, not the time-out of a test
                    timeout = BUILD_TIMEOUT if is_build else args.timeout
                    future = pool.submit(run_one, name, command, log_dir, timeout, coverage)
                    running[future] = is_build
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                is_build = running.pop(future)
                name, code, seconds, cpu, log_path = future.result()
                cpu_total += cpu
                if not is_build:
                    record(name, code, seconds, cpu, log_path)
                    continue
                build = name.removeprefix("tb_")
                (built if code == 0 else build_failed).add(build)
                print(f"test: {build} testbench {'built' if code == 0 else 'FAILED to build'} "
                      f"({seconds:.0f} s, {cpu:.0f} s CPU, log {log_path.relative_to(ROOT)})",
                      flush=True)
                if code != 0:
                    for line in log_path.read_text().splitlines()[-15:]:
                        print(f"    {line}")

    for name in sorted(xfailed):
        print(f"test: known failure {name}: {known[name]}")
    for name in sorted(xpassed):
        print(f"test: {name} passes but is listed as a known failure")
    if xfailed and not failed:
        print(f"test: every failure is a listed known issue ({len(xfailed)})")
    print(f"test: {time.monotonic() - started:.0f} s, {cpu_total:.0f} s CPU in all")
    print(f"{len(passed) + len(xpassed)} passed, {len(failed) + len(xfailed)} failed")
    return 1 if failed or build_failed else 0


if __name__ == "__main__":
    sys.exit(main())
