#!/usr/bin/env python3
"""Run the SymbiYosys proofs in dv/formal and report each task's result."""

import argparse
import concurrent.futures
import configparser
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT))

from dv.run_tests import wait_with_usage  # noqa: E402

FORMAL = ROOT / "dv" / "formal"
SOLVERS = ("bitwuzla", "boolector", "yices", "z3", "cvc4", "cvc5", "mathsat")
SOLVER_BINARIES = {"yices": "yices-smt2"}


def read_tasks(path):
    """Return the tasks that a .sby file lists, or [None] for a file without tasks."""
    tasks = []
    section = None
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            section = match.group(1)
        elif section == "tasks" and line:
            tasks += line.split(":", 1)[0].split()
    return tasks or [None]


def applies(prefix, task):
    """Tell whether a line's task prefix selects the task."""
    names = prefix.split()
    if any(name.startswith("~") for name in names):
        return task is None or f"~{task}" not in names
    return task in names


def read_sby(path, task=None):
    """Return the options and engine lines of one .sby file, as one task sees them."""
    options = {}
    engines = []
    section = None
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            section = match.group(1)
            continue
        prefix = re.match(r"([~\w ]+):\s*(.*)", line)
        if prefix and section in ("options", "engines"):
            if not applies(prefix.group(1), task):
                continue
            line = prefix.group(2)
        if section == "options":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "engines":
            engines.append(line)
    return options, engines


def describe(options, engines):
    """Name the method and depth that the task states."""
    mode = options.get("mode", "bmc")
    depth = options.get("depth", "20")
    engine = engines[0] if engines else ""
    if mode == "prove" and engine.startswith("abc pdr"):
        return "abc pdr", "unbounded"
    if mode == "prove":
        return f"k-induction ({engine})", f"unbounded, k={depth}"
    if mode == "cover" and "skip" in options:
        return f"cover ({engine})", f"reached in cycles {options['skip']} to {int(depth) - 1}"
    if mode == "cover":
        return f"cover ({engine})", f"reached within {depth} cycles"
    return f"{mode} ({engine})", f"bounded, {depth} cycles"


def needed_tools(engines):
    """List the executables that the engines call."""
    tools = {"sby", "yosys", "yosys-smtbmc", "yosys-abc"}
    for engine in engines:
        for word in engine.split():
            if word in SOLVERS:
                tools.add(SOLVER_BINARIES.get(word, word))
    return tools


def run_task(name, task, build_root, timeout):
    """Run one task and return its result row."""
    sby = FORMAL / f"{name}.sby"
    options, engines = read_sby(sby, task)
    method, depth = describe(options, engines)
    label = name if task is None else f"{name}/{task}"
    workdir = build_root / (name if task is None else f"{name}_{task}")
    workdir.parent.mkdir(parents=True, exist_ok=True)
    print(f"formal: {label} started ({method}, {depth})", flush=True)

    start = time.monotonic()
    command = ["sby", "-f", "-d", str(workdir), sby.name] + ([task] if task else [])
    log = build_root / f"{workdir.name}.log"
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=FORMAL, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        code, cpu = wait_with_usage(process, timeout)
    seconds = time.monotonic() - start

    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if code is None:
        status = "TIMEOUT"
    elif code != 0 and status == "PASS":
        status = "ERROR"
    return {"name": label, "status": status, "method": method, "depth": depth,
            "seconds": seconds, "cpu": cpu, "log": log}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*",
                        help="files to run, or file/task for one task (default: every dv/formal/*.sby)")
    parser.add_argument("--build-root", default="build/formal",
                        help="folder that gets one work folder per task")
    parser.add_argument("--jobs", type=int, default=1, help="tasks run at once")
    parser.add_argument("--timeout", type=float, default=900, help="seconds allowed per task")
    args = parser.parse_args()

    available = sorted(path.stem for path in FORMAL.glob("*.sby"))
    requested = args.names or available
    names = [name.split("/", 1)[0] for name in requested]
    unknown = [name for name in names if name not in available]
    if unknown:
        print(f"formal: no task named {', '.join(unknown)} in {FORMAL}")
        print("formal: FAIL")
        return 1
    if not names:
        print("formal: no task found")
        print("formal: FAIL")
        return 1

    # Check every tool before the first run
    # Take every task of a file, or the one named as file/task
    jobs = []
    for entry in requested:
        name, _, task = entry.partition("/")
        tasks = read_tasks(FORMAL / f"{name}.sby") if name in available else []
        if task and task not in tasks:
            print(f"formal: {name}.sby has no task {task}")
            print("formal: FAIL")
            return 1
        jobs += [(name, each) for each in tasks if not task or each == task]
    tools = set()
    for name, task in jobs:
        tools |= needed_tools(read_sby(FORMAL / f"{name}.sby", task)[1])
    missing = sorted(tool for tool in tools if shutil.which(tool) is None)
    if missing:
        print(f"formal: required tool {', '.join(missing)} is missing")
        print("formal: FAIL")
        return 1

    build_root = pathlib.Path(args.build_root).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    print(f"formal: {len(jobs)} task(s), {args.jobs} at a time, work in {build_root}", flush=True)

    rows = []
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, name, task, build_root, args.timeout)
                   for name, task in jobs]
        for future in concurrent.futures.as_completed(futures):
            row = future.result()
            rows.append(row)
            print(f"formal: {row['name']} {row['status']} in {row['seconds']:.1f} s", flush=True)
            # A task stopped at its time-out takes its solvers' time with it
            if row["status"] != "TIMEOUT":
                print(f"formal: {row['name']} used {row['cpu']:.1f} s CPU", flush=True)
            if row["status"] != "PASS":
                print(f"formal: last lines of {row['log']}")
                lines = row["log"].read_text(errors="replace").splitlines()
                for line in lines[-15:]:
                    print(f"  {line}")

    # Report in task order
    order = [name if task is None else f"{name}/{task}" for name, task in jobs]
    rows.sort(key=lambda row: order.index(row["name"]))
    print(f"{'task':<20} {'result':<8} {'method':<32} {'depth':<28} {'time':>8}")
    for row in rows:
        print(f"{row['name']:<20} {row['status']:<8} {row['method']:<32} {row['depth']:<28} "
              f"{row['seconds']:>6.1f} s")
    timed_out = sum(row["status"] == "TIMEOUT" for row in rows)
    print(f"formal: {time.monotonic() - started:.0f} s, "
          f"{sum(row['cpu'] for row in rows if row['status'] != 'TIMEOUT'):.0f} s CPU in all"
          + (f", not counting {timed_out} task(s) stopped at the time-out" if timed_out else ""))
    passed = sum(row["status"] == "PASS" for row in rows)
    failed = len(rows) - passed
    print(f"formal: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
