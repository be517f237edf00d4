#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL from reset, with SymbiYosys."""

import argparse
import json
import os
import pathlib
import signal
import subprocess
import sys

from prove import ROOT, HERE, make_gate, read_row


def cone_check(spec, row):
    """Commands that keep only the outputs that the changed net can reach.

    The net is the one that the mutated line drives. Every output outside its
    forward cone has the same logic in both designs, so it is compared only
    after a check that the cone reaches no other output.
    """
    net = spec.get("changed")
    outputs = spec.get("outputs")
    if not net and not outputs:
        return []
    if not net or not outputs:
        raise SystemExit("seq: changed and outputs go together in a proof set-up")
    if net.rsplit(".", 1)[-1] not in row["new"]:
        raise SystemExit(f"seq: the mutated line does not drive {net}")
    # Join the outputs into one selection, since %d takes only the top of the stack
    kept = " ".join(f"o:{name}" for name in outputs) + " %u" * (len(outputs) - 1)
    return [f"select -assert-min 1 w:{net}",
            f"select -assert-none w:{net} %co* o:* %i {kept} %d",
            f"select -assert-count {len(outputs)} {kept}",
            f"delete -port o:* {kept} %d", "opt_clean"]


def cut_nets(spec):
    """Commands that replace the drivers of large RAMs by inputs that both designs share.

    A set-up names the read data of each RAM to cut (``cut``) and the nets that
    drive the RAM (``expose``). The read data becomes an input of the miter, and
    the nets that drive the RAM become compared outputs, so the proof also shows
    that both RAMs see the same requests and therefore return the same data.
    """
    cut = spec.get("cut", [])
    exposed = spec.get("expose", [])
    if bool(cut) != bool(exposed):
        raise SystemExit("seq: cut and expose go together in a proof set-up")
    script = [f"select -assert-min 1 w:{net}" for net in cut + exposed]
    script += [f"expose -cut -sep _ w:{net}" for net in cut]
    script += [f"expose w:{net}" for net in exposed]
    # Leave the cut block's own outputs uncompared, so that the block leaves the miter. Both
    # copies see the same inputs from the same reset, which the exposed nets show.
    if spec.get("drop_cut_outputs"):
        script += [f"delete -port w:{net}" for net in cut]
    return script + ["opt_clean"] if script else []


def build_miter(spec, row, gate, work):
    """Elaborate both designs and join their outputs in one miter."""
    top = spec["top"]
    params = " ".join(spec.get("params", []))
    script = []
    for side, tree in (("gold", ROOT), ("gate", gate)):
        files = " ".join(str(tree / name) for name in spec["files"])
        script += [f"read_slang -D SYNTHESIS --top {top} {params} {files}",
                   f"hierarchy -top {top}", "proc", "flatten", "opt_clean"]
        script += cone_check(spec, row)
        script += cut_nets(spec)
        # Turn small arrays into flops, so that both copies of them merge
        if spec.get("map_memories"):
            script += ["memory -nomap", "memory_map", "opt_clean"]
        # Give undefined constants one value, the same in both designs
        if spec.get("undef_zero"):
            script += ["setundef -zero"]
        script += [f"rename {top} {side}", f"design -stash {side}"]
    # Compare the outputs without an x mask, because the gate mapping below
    # folds a compare with x to a constant and would hide every difference
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "miter -equiv -flatten -make_outputs gold gate miter",
               "hierarchy -top miter", "opt_clean"]

    # Merge the logic that both designs share, which leaves only the cone of the mutant
    # Map to single-bit gates first, so that shift registers merge bit by bit
    # and the hold paths of array writes become enables
    script += ["opt_dff", "techmap", "opt -fast", "opt_dff"] + ["opt_merge -share_all"] * 4
    script += ["opt_clean", "tee -o " + str(work / "miter_stat.txt") + " stat"]
    script += [
               f"write_rtlil {work / 'miter.il'}", f"write_json {work / 'miter.json'}"]
    (work / "miter.ys").write_text("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", str(work / "miter.log"), "-s", str(work / "miter.ys")],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"seq: building the miter failed, see {work / 'miter.log'}")


def write_wrapper(spec, work):
    """Hold reset low in the first cycle and assert that the outputs never differ.

    The spec may add lines, such as an assumption that the inputs follow the interface.
    """
    ports = json.loads((work / "miter.json").read_text())["modules"]["miter"]["ports"]
    inputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "input"]
    clock = f"in_{spec.get('clock', 'clk_i')}"
    reset = f"in_{spec.get('reset', 'rst_ni')}"
    text = ["module seq_top ("]
    text += [f"    input logic [{width - 1}:0] {name}," for name, width in inputs]
    text += ["    output logic trigger", ");", "  logic started = 1'b0;",
             "  always_ff @(posedge " + clock + ") started <= 1'b1;", ""]
    text += [f"  {line}" for line in spec.get("wrapper", [])]
    text += ["",
             "  miter u_miter ("]
    connections = []
    for name, _ in inputs:
        value = f"(started ? {name} : 1'b0)" if name == reset else name
        connections.append(f"      .{name}({value})")
    connections.append("      .trigger(trigger)")
    text += [",\n".join(connections), "  );", "",
             "  always_comb assert (!started || !trigger);", "endmodule", ""]
    (work / "seq_top.sv").write_text("\n".join(text))


def run_sby(work, timeout):
    """Output and exit code of one sby run, -1 when it is stopped at its time limit.

    The run leaves its solvers in a session of their own, so that a time-out stops
    them too rather than leaving them to load the machine.
    """
    process = subprocess.Popen(["sby", "-f", "-d", str(work / "run"), str(work / "seq.sby")],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        return output, process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return f"timeout after {timeout} s", -1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True)
    parser.add_argument("--spec", help="take the proof set-up of another mutant, as a control")
    parser.add_argument("--control", action="store_true",
                        help="apply the set-up's control change instead, which must fail")
    parser.add_argument("--build", default=str(ROOT / "build" / "eqy"))
    args = parser.parse_args()

    row = read_row(args.id)
    spec = json.loads((HERE / f"seq_{args.spec or args.id}.json").read_text())
    if args.control:
        if "control" not in spec:
            raise SystemExit(f"seq: the set-up of mutant {args.id} has no control")
        row = dict(row, line="0", **spec["control"])
    work = pathlib.Path(args.build) / (f"seq_{args.id}" + ("_control" if args.control else ""))
    work.mkdir(parents=True, exist_ok=True)
    gate = work / "gate"
    print(f"seq: mutant {args.id}, {row['file']}:{row['line']}", flush=True)
    make_gate(row, gate)

    print("seq: building the miter", flush=True)
    build_miter(spec, row, gate, work)
    write_wrapper(spec, work)

    # Prove from reset with property directed reachability
    sby = ["[options]", "mode prove", "", "[engines]", spec.get("engine", "abc pdr"), "",
           "[script]", "read_rtlil miter.il", "read_verilog -formal -sv seq_top.sv",
           "prep -top seq_top", "async2sync"]
    if spec.get("undef_zero"):
        sby += ["memory_map", "opt_clean", "techmap", "opt -fast", "setundef -zero"]
    # Start the registers without a reset at zero in both designs, so that the copies of a
    # RAM hold the same contents, as the one RAM of a chip does
    if spec.get("init_zero"):
        sby += ["setundef -zero -init"]
    sby += ["", "[files]",
           str(work / "miter.il"), str(work / "seq_top.sv"), ""]
    (work / "seq.sby").write_text("\n".join(sby))
    # Start a proof again after its time limit where the set-up allows, because abc pdr
    # takes very different times on one miter from run to run
    timeout = int(spec.get("timeout", 1200))
    attempts = int(spec.get("attempts", 1))
    for attempt in range(1, attempts + 1):
        print(f"seq: running sby with {spec.get('engine', 'abc pdr')}, attempt {attempt} of "
              f"{attempts}, {timeout} s", flush=True)
        log, code = run_sby(work, timeout)
        if code != -1:
            break
    (work / "sby.log").write_text(log)
    lines = [line.split("] ", 1)[-1] for line in log.splitlines()
             if "DONE" in line or "summary" in line or "ERROR" in line or "timeout" in line]
    passed = code == 0 and any("DONE (PASS" in line for line in log.splitlines())

    # Keep a short record in the build folder
    command = f"--id {args.id}" + (f" --spec {args.spec}" if args.spec else "") + \
        (" --control" if args.control else "")
    summary = [f"Result of dv/mutants/eqy/seq_prove.py {command}, written by that script",
               f"mutant {args.id}: {row['file']}:{row['line']}",
               f"old: {row['old']}", f"new: {row['new']}",
               f"top {spec['top']} {' '.join(spec.get('params', []))}, reset held low in the first cycle"
               + (", undefined constants set to zero" if spec.get("undef_zero") else "")
               + (", registers without a reset start at zero" if spec.get("init_zero") else ""),
               f"sby exit code {code}"]
    if spec.get("outputs"):
        summary.insert(5, f"outputs compared: {', '.join(spec['outputs'])}, the only ones that "
                          f"{spec['changed']} reaches")
    if spec.get("cut"):
        summary.insert(5, f"cut to shared inputs: {', '.join(spec['cut'])}, with "
                          f"{', '.join(spec['expose'])} compared")
    summary += [f"  {line}" for line in lines[-8:]]
    if args.control:
        # The control passes only on a trace, never on a time-out or a tool error
        caught = code != -1 and any("DONE (FAIL" in line for line in log.splitlines())
        summary.append("PASS: the control change is caught" if caught
                       else "FAIL: the control change is not caught")
    else:
        summary.append("PASS: equivalent from reset" if passed else "FAIL: not proved equivalent")
    name = f"seq_{args.id}" + (f"_control_{args.spec}" if args.spec else "") + \
        ("_control" if args.control else "")
    (work / f"{name}.result").write_text("\n".join(summary) + "\n")
    print("\n".join(summary[1:]))
    if args.control:
        return 0 if caught else 1
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
