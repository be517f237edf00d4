#!/usr/bin/env python3
# Transmit case runner

import argparse
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def say(message):
    print(f"run_tx_case: {message}", flush=True)


def run(command):
    say(" ".join(command))
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True)
    for line in process.stdout:
        print(line.rstrip(), flush=True)
    process.wait()
    return process.returncode


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run a top-level case and check its pulser trace")
    parser.add_argument("case")
    parser.add_argument("--build-root", default="build")
    parser.add_argument("--timeout", type=int, default=3600, help="simulation time limit in seconds")
    args = parser.parse_args(argv)
    with open(args.case) as handle:
        name = json.load(handle)["name"]
    run_dir = os.path.join(os.path.abspath(os.path.join(ROOT, args.build_root)), "tb_runs", name)

    # Run the case end to end, then check the trace even when the lines fail
    lines_code = run([sys.executable, os.path.join(ROOT, "dv", "tests", "run_case.py"), args.case,
                      "--build-root", args.build_root, "--timeout", str(args.timeout)])
    trace_path = os.path.join(run_dir, "pulser.txt")
    if not os.path.isfile(trace_path):
        say(f"{trace_path} missing")
        say("FAIL")
        return 1
    pulser_code = run([sys.executable, "-m", "dv.model.check_pulser", args.case, run_dir])
    if lines_code or pulser_code:
        say(f"FAIL ({name}: run_case exit {lines_code}, check_pulser exit {pulser_code})")
        return 1
    say(f"PASS ({name})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
