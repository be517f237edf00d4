#!/usr/bin/env python3
# Two-pass RF case runner

import argparse
import copy
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model.build_case import load_case  # noqa: E402
from dv.model.szb_budget import Budget, report  # noqa: E402
from dv.model.szb_check import RunFormatError, parse_run  # noqa: E402
from dv.model.szb_rx_model import PHASES, TAPS, load_coefficients  # noqa: E402


def say(message):
    print(f"run_rf_case: {message}", flush=True)


def write_case(spec, path):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        json.dump(spec, handle, indent=2)
        handle.write("\n")


def run_case(case_path, build_root, timeout):
    """Run one pass with the top-level runner and return its exit code and output."""
    command = [sys.executable, os.path.join(ROOT, "dv", "tests", "run_case.py"), case_path,
               "--build-root", build_root, "--timeout", str(timeout)]
    say(" ".join(command))
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True)
    output = []
    for line in process.stdout:
        output.append(line)
        print(line.rstrip(), flush=True)
    process.wait()
    return process.returncode, output


def timing(run_dir):
    """Lock index, lock AFE sample and start frame of every firing, from lines.txt."""
    path = os.path.join(run_dir, "lines.txt")
    if not os.path.isfile(path):
        raise RunFormatError(f"{path} is missing")
    run = parse_run(path)
    if not run.ended:
        raise RunFormatError(f"{path} has no END record")
    if len(run.sessions) != 1:
        raise RunFormatError(f"{path} has {len(run.sessions)} sessions, the phase needs exactly one")
    session = run.sessions[0]
    starts = {}
    for line in session.lines:
        if starts.setdefault(line.firing, line.start_frame) != line.start_frame:
            raise RunFormatError(f"firing {line.firing} has lines with different start frames")
    if 1 not in starts:
        raise RunFormatError("firing 1 published no line")
    return session.lock_index, session.lock_afe, starts


def budget(args):
    """Error budget of each case on the model alone, without a simulation."""
    say(f"budget: coefficients from {args.coefficients or 'doc/coefficients.rst'}, "
        f"{args.taps} taps, {args.phases} phases")
    try:
        coefficients = load_coefficients(ROOT, args.coefficients, args.taps, args.phases,
                                         not args.all_rows)
    except (OSError, ValueError) as error:
        say(f"budget: {error}")
        say("FAIL")
        return 1
    results = []
    for case in args.case:
        say(f"budget: case {case}")
        results.append(Budget(case, coefficients).run(say))
    report(results, say)
    if not all(result.bit_exact for result in results):
        say("FAIL (the chained steps do not reproduce the model's output)")
        return 1
    say("PASS (budget)")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run an RF case twice, the second time with the "
                                     "echoes aligned to the firing starts")
    parser.add_argument("case", nargs="+", help="one case, or several with --budget")
    parser.add_argument("--build-root", default="build")
    parser.add_argument("--timeout", type=int, default=3600, help="simulation time limit in seconds")
    parser.add_argument("--budget", action="store_true",
                        help="print the error of every receive step on the model alone")
    parser.add_argument("--coefficients", help="coefficient page to use instead of the committed one")
    parser.add_argument("--taps", type=int, default=TAPS)
    parser.add_argument("--phases", type=int, default=PHASES)
    parser.add_argument("--all-rows", action="store_true",
                        help="the page lists every phase instead of the mirrored half")
    args = parser.parse_args(argv)
    if args.budget:
        return budget(args)
    if len(args.case) != 1:
        parser.error("give one case without --budget")
    args.case = args.case[0]

    with open(args.case) as handle:
        spec = json.load(handle)
    name = spec["name"]
    build_root = os.path.abspath(os.path.join(ROOT, args.build_root))
    case_dir = os.path.join(build_root, "rf_cases")
    say(f"case {name}, build root {build_root}")

    # Check that every firing starts a whole number of stimulus periods after the first
    case = load_case(args.case)
    period = case.stimulus.period
    pris = sorted({entry.pri for image in case.images for entry in image.entries})
    if any(pri % period for pri in pris):
        say(f"PRIs {pris} are not multiples of the stimulus period {period}")
        say("FAIL")
        return 1

    # Run pass 1 for the timing, with the RF figure not required
    first = copy.deepcopy(spec)
    first["name"] = f"{name}_pass1"
    first["model"]["required"] = [item for item in spec["model"].get("required", []) if item != "rf"]
    first_path = os.path.join(case_dir, f"{name}_pass1.json")
    write_case(first, first_path)
    say("pass 1: find the firing times")
    first_code, _ = run_case(first_path, build_root, args.timeout)
    first_dir = os.path.join(build_root, "tb_runs", first["name"])
    try:
        lock_index, lock_afe, first_starts = timing(first_dir)
    except RunFormatError as error:
        say(f"pass 1: {error}")
        say("FAIL")
        return 1
    if first_code != 0:
        say(f"pass 1 failed with exit code {first_code}, continuing for the RF figure")

    # Align the echoes of firing k with T_k
    start = first_starts[1]
    phase = (lock_afe + start - lock_index) % period
    say(f"pass 1: lock index {lock_index} at AFE sample {lock_afe}, T_1 {start}, "
        f"{len(first_starts)} firings, stimulus phase {phase} of period {period}")

    # Run pass 2 with the aligned stimulus and the case's own requirements
    second = copy.deepcopy(spec)
    second["model"].setdefault("stimulus", {})["phase"] = phase
    second_path = os.path.join(case_dir, f"{name}.json")
    write_case(second, second_path)
    say("pass 2: aligned stimulus")
    second_code, output = run_case(second_path, build_root, args.timeout)
    second_dir = os.path.join(build_root, "tb_runs", name)
    failures = []
    if first_code != 0:
        failures.append("pass 1 failed")
    if second_code != 0:
        failures.append("pass 2 failed")

    # Check that pass 2 fired at the same times
    try:
        timing_two = timing(second_dir)
        if timing_two != (lock_index, lock_afe, first_starts):
            failures.append(f"pass 2 timing differs: lock {timing_two[:2]}, firings {timing_two[2]}, "
                            f"pass 1 lock {(lock_index, lock_afe)}, firings {first_starts}")
        else:
            say(f"pass 2: same lock and start frames as pass 1 for {len(first_starts)} firings")
    except RunFormatError as error:
        failures.append(f"pass 2: {error}")

    # Check the lines of a failed simulation too, so that its RF figure is still reported
    figures = [line.strip() for line in output if "RF error" in line]
    if not figures and os.path.isfile(os.path.join(second_dir, "lines.txt")):
        say("pass 2: check the published lines although the run failed")
        command = [sys.executable, "-m", "dv.model.check_lines", second_path, second_dir]
        checked = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                 text=True)
        for line in checked.stdout.splitlines():
            print(f"  {line}", flush=True)
        figures = [line.strip() for line in checked.stdout.splitlines() if "RF error" in line]
        if checked.returncode != 0:
            failures.append("check_lines failed on pass 2")

    # Require the RF figure in the pass 2 report
    if not figures:
        failures.append("pass 2 reported no RF figure")
    for line in figures:
        say(f"pass 2: {line.split('check_lines: ', 1)[-1]}")

    for failure in failures:
        say(f"ERROR {failure}")
    say("FAIL" if failures else f"PASS ({name})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
