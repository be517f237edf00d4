#!/usr/bin/env python3
# Top-level case runner

import argparse
import fcntl
import json
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def say(message):
    print(f"run_case: {message}", flush=True)


def step(name, command, log_path=None, timeout=None):
    """Run one step, echo its output and return whether it passed."""
    say(f"{name}: {' '.join(command)}")
    started = time.time()
    log = open(log_path, "w") if log_path else None
    try:
        process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)
        for line in process.stdout:
            if log:
                log.write(line)
            print(f"  {line.rstrip()}", flush=True)
        process.wait(timeout=timeout)
    except FileNotFoundError as error:
        say(f"{name}: cannot start ({error})")
        return False
    except subprocess.TimeoutExpired:
        process.kill()
        say(f"{name}: timed out after {timeout} s")
        return False
    finally:
        if log:
            log.close()
    elapsed = time.time() - started
    if process.returncode != 0:
        say(f"{name}: failed with exit code {process.returncode} ({elapsed:.0f} s)")
        return False
    say(f"{name}: done ({elapsed:.0f} s)")
    return True


def read_plusargs(path):
    with open(path) as handle:
        return [line.strip() for line in handle if line.strip()]


def check_sim_log(log_path, lines_path):
    """The simulation passes only with a final PASS line and a closed line log."""
    with open(log_path) as handle:
        verdicts = [line.strip() for line in handle if line.strip() in ("PASS", "FAIL")]
    if verdicts != ["PASS"]:
        say(f"simulation verdict {verdicts or 'missing'}")
        return False
    if not os.path.isfile(lines_path):
        say(f"{lines_path} missing")
        return False
    with open(lines_path) as handle:
        records = [line.split()[0] for line in handle if line.strip()]
    if not records or records[-1] != "END":
        say("lines.txt does not end with END")
        return False
    say(f"lines.txt: {records.count('LINE')} lines, {records.count('COMMIT')} commits, "
        f"{records.count('LOCK')} locks")

    # The line check takes the samples from the AFE model's log
    afe_path = os.path.join(os.path.dirname(lines_path), "afe.txt")
    if not os.path.isfile(afe_path):
        say(f"{afe_path} missing")
        return False
    with open(afe_path, "rb") as handle:
        handle.seek(max(0, os.path.getsize(afe_path) - 64))
        tail = handle.read().split()
    if not tail or tail[-1] != b"END":
        say("afe.txt does not end with END")
        return False
    return True


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run one top-level case end to end")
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
    build_root = os.path.abspath(os.path.join(ROOT, args.build_root))
    run_dir = os.path.join(build_root, "tb_runs", name)
    os.makedirs(run_dir, exist_ok=True)
    say(f"case {name}, {build} build, run folder {run_dir}")

    # Build the case inputs
    if not step("build_case", [sys.executable, "-m", "dv.model.build_case", case_path, run_dir]):
        say("FAIL")
        return 1

    # Build the testbench
    # Cases that run side by side share the testbench, so only one may build it
    out_dir = os.path.join(build_root, f"tb_{build}")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, ".build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        built = step("make", ["make", "-C", "dv/tb", f"BUILD={build}", f"OUT={out_dir}"])
    if not built:
        say("FAIL")
        return 1

    # Simulate
    plusargs = read_plusargs(os.path.join(run_dir, "plusargs.txt"))
    plusargs.append(f"+run_dir={run_dir}")
    seed = int(tb.get("seed", 1))
    if not any(arg.startswith("+seed=") for arg in plusargs):
        plusargs.append(f"+seed={seed}")
    if int(tb.get("random_init", 0)):
        plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    lines_path = os.path.join(run_dir, "lines.txt")
    for stale in (lines_path, os.path.join(run_dir, "afe.txt"), os.path.join(run_dir, "commits.txt")):
        if os.path.exists(stale):
            os.remove(stale)
    log_path = os.path.join(run_dir, "sim.log")
    simulated = step("simulate", [os.path.join(out_dir, "szb_tb")] + plusargs, log_path,
                     timeout=args.timeout)
    if not simulated or not check_sim_log(log_path, lines_path):
        say("FAIL")
        return 1

    # Check the lines against the model
    if not step("check_lines", [sys.executable, "-m", "dv.model.check_lines", case_path, run_dir]):
        say("FAIL")
        return 1

    # Time every commit written while running against the commit target
    if not step("check_commit", [sys.executable, "-m", "dv.model.check_commit", case_path, run_dir]):
        say("FAIL")
        return 1
    say(f"PASS ({name})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
