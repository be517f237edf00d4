#!/usr/bin/env python3
# Two-chip case runner

import argparse
import fcntl
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from run_case import ROOT, read_plusargs, say, step  # noqa: E402


def log_ends(path):
    """A log is complete when its last record is END."""
    if not os.path.isfile(path):
        say(f"{path} missing")
        return False
    with open(path, "rb") as handle:
        handle.seek(max(0, os.path.getsize(path) - 64))
        tail = handle.read().split()
    if len(tail) < 1 or b"END" not in tail[-2:]:
        say(f"{path} does not end with END")
        return False
    return True


def check_sim_log(run_dir, chips):
    with open(os.path.join(run_dir, "sim.log")) as handle:
        verdicts = [line.strip() for line in handle if line.strip() in ("PASS", "FAIL")]
    if verdicts != ["PASS"]:
        say(f"simulation verdict {verdicts or 'missing'}")
        return False
    paths = [os.path.join(run_dir, "casc.txt")]
    for chip in chips:
        paths += [os.path.join(run_dir, chip, name)
                  for name in ("lines.txt", "afe.txt", "commits.txt", "pulser.txt")]
    return all([log_ends(path) for path in paths])


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run one two-chip case end to end")
    parser.add_argument("case")
    parser.add_argument("--build-root", default="build")
    parser.add_argument("--timeout", type=int, default=3600, help="simulation time limit in seconds")
    args = parser.parse_args(argv)

    case_path = os.path.abspath(args.case)
    with open(case_path) as handle:
        case = json.load(handle)
    name = case["name"]
    build = case["build"]
    tb = case.get("tb", {})
    single = bool(int(tb.get("single", 0)))
    build_root = os.path.abspath(os.path.join(ROOT, args.build_root))
    run_dir = os.path.join(build_root, "tb_runs", name)
    os.makedirs(run_dir, exist_ok=True)
    say(f"case {name}, two {build} chips{' in SINGLE role' if single else ''}, run folder {run_dir}")

    # Build both chips' inputs
    if not step("casc_case", [sys.executable, "-m", "dv.model.casc_case", case_path, run_dir]):
        say("FAIL")
        return 1

    # Build the two-chip testbench, one case at a time
    out_dir = os.path.join(build_root, f"tb_casc_{build}")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, ".build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        built = step("make", ["make", "-C", "dv/tb", "TB=casc", f"BUILD={build}", f"OUT={out_dir}"])
    if not built:
        say("FAIL")
        return 1

    # Simulate
    plusargs = read_plusargs(os.path.join(run_dir, "plusargs.txt"))
    plusargs.append(f"+run_dir={run_dir}")
    if not any(arg.startswith("+seed=") for arg in plusargs):
        plusargs.append(f"+seed={int(tb.get('seed', 1))}")
    for chip in ("root", "leaf"):
        for stale in ("lines.txt", "afe.txt", "commits.txt", "pulser.txt"):
            path = os.path.join(run_dir, chip, stale)
            if os.path.exists(path):
                os.remove(path)
    if os.path.exists(os.path.join(run_dir, "casc.txt")):
        os.remove(os.path.join(run_dir, "casc.txt"))
    simulated = step("simulate", [os.path.join(out_dir, "szb_tb")] + plusargs, os.path.join(run_dir, "sim.log"),
                     timeout=args.timeout)
    if not simulated or not check_sim_log(run_dir, ("root",) if single else ("root", "leaf")):
        say("FAIL")
        return 1

    # A SINGLE-role root is checked as a block without the cascade
    if single:
        root_case = os.path.join(run_dir, "root", "case.json")
        root_dir = os.path.join(run_dir, "root")
        checks = [("check_lines", [sys.executable, "-m", "dv.model.check_lines", root_case, root_dir]),
                  ("check_commit", [sys.executable, "-m", "dv.model.check_commit", root_case, root_dir])]
    else:
        checks = [("check_casc", [sys.executable, "-m", "dv.model.check_casc", case_path, run_dir])]

    # Delay error of each chip's own delay generator, where the case requires the delay target
    if not single and "delay" in case.get("model", {}).get("required", []):
        checks.append(("casc_delay", [sys.executable, "-m", "dv.model.casc_delay", case_path, run_dir]))

    # Each chip's pulser outputs against the model, with the firings of the root's lines
    checks.append(("check_casc_pulser", [sys.executable, "-m", "dv.model.check_casc_pulser", run_dir,
                                         "--chips", "root" if single else "root,leaf",
                                         "--skips", str(int(tb.get("lockstep_skips", 0)))]))
    for label, command in checks:
        if not step(label, command):
            say("FAIL")
            return 1
    say(f"PASS ({name})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
