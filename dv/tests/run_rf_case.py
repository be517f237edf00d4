#!/usr/bin/env python3
# RF case runner

import argparse
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model.szb_budget import Budget, report  # noqa: E402
from dv.model.szb_check import RunFormatError, parse_run  # noqa: E402
from dv.model.szb_rx_model import PHASES, TAPS, load_coefficients  # noqa: E402


def say(message):
    print(f"run_rf_case: {message}", flush=True)


def run_case(case_path, build_root, timeout):
    """Run the case with the top-level runner and return its exit code and output."""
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
        raise RunFormatError(f"{path} has {len(run.sessions)} sessions, an RF case needs exactly one")
    session = run.sessions[0]
    starts = {}
    for line in session.lines:
        if starts.setdefault(line.firing, line.start_frame) != line.start_frame:
            raise RunFormatError(f"firing {line.firing} has lines with different start frames")
    if not starts:
        raise RunFormatError("no firing published a line")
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
        try:
            results.append(Budget(case, coefficients, args.profile, args.ties, args.beam).run(say))
        except ValueError as error:
            say(f"budget: {error}")
            say("FAIL")
            return 1
    report(results, say)
    if not all(result.bit_exact for result in results):
        say("FAIL (the chained steps do not reproduce the model's output)")
        return 1
    say("PASS (budget)")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run an RF case and require its RF figure")
    parser.add_argument("case", nargs="+", help="one case, or several with --budget")
    parser.add_argument("--build-root", default="build")
    parser.add_argument("--timeout", type=int, default=3600, help="simulation time limit in seconds")
    parser.add_argument("--budget", action="store_true",
                        help="print the error of every receive step on the model alone")
    parser.add_argument("--coefficients", help="coefficient page to use instead of the committed one")
    parser.add_argument("--taps", type=int, default=TAPS)
    parser.add_argument("--phases", type=int, default=PHASES)
    parser.add_argument("--profile", type=int,
                        help="receive profile to budget (default: the first RF profile of the list)")
    parser.add_argument("--beam", type=int, help="budget the line of this beam alone")
    parser.add_argument("--ties", choices=("up", "even"), default="up",
                        help="round ties of the phase up (the specification) or to even")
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
    say(f"case {name}, build root {build_root}")

    # Run once, because the AFE model times the echoes of each firing from its transmit
    say("run: echoes of every firing timed by the pulser model")
    code, output = run_case(os.path.abspath(args.case), build_root, args.timeout)
    run_dir = os.path.join(build_root, "tb_runs", name)
    case_path = os.path.abspath(args.case)
    failures = []
    if code != 0:
        failures.append("the run failed")
    try:
        lock_index, lock_afe, starts = timing(run_dir)
        first = min(starts)
        say(f"run: lock index {lock_index} at AFE sample {lock_afe}, T_{first} {starts[first]} of the "
            f"first firing with a line, {len(starts)} firings with lines")
    except RunFormatError as error:
        failures.append(f"run: {error}")

    # Check the lines of a failed simulation too, so that its RF figure is still reported
    figures = [line.strip() for line in output if "RF error" in line]
    if not figures and os.path.isfile(os.path.join(run_dir, "lines.txt")):
        say("run: check the published lines although the run failed")
        command = [sys.executable, "-m", "dv.model.check_lines", case_path, run_dir]
        checked = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                 text=True)
        for line in checked.stdout.splitlines():
            print(f"  {line}", flush=True)
        figures = [line.strip() for line in checked.stdout.splitlines() if "RF error" in line]
        if checked.returncode != 0:
            failures.append("check_lines failed on the run")

    # Require the RF figure in the report
    if not figures:
        failures.append("the run reported no RF figure")
    for line in figures:
        say(f"run: {line.split('check_lines: ', 1)[-1]}")

    for failure in failures:
        say(f"ERROR {failure}")
    say("FAIL" if failures else f"PASS ({name})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
