#!/usr/bin/env python3
# Port check of the gate-level runs

import argparse
import re
import sys

DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
CONNECTION = re.compile(r"^\s*\.(\w+)\s*\(")


def say(message):
    print(f"check_ports: {message}", flush=True)


def netlist_ports(path, top):
    """Return {name: (direction, width)} of the top module of a netlist."""
    ports = {}
    found = False
    with open(path) as handle:
        for line in handle:
            if not found:
                found = re.match(rf"\s*module\s+\\?{re.escape(top)}\s*\(", line) is not None
                continue
            if line.strip() == "endmodule":
                return ports
            match = DECLARATION.match(line)
            if match:
                direction, msb, lsb, names = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                for name in names.split(","):
                    ports[name.strip().lstrip("\\")] = (direction, width)
    raise ValueError(f"no complete module {top} in {path}")


def trace_ports(path):
    """Return {name: (direction, width)} from the two header lines of a trace."""
    ports = {}
    with open(path) as handle:
        for kind, direction in (("INPUTS", "input"), ("OUTPUTS", "output")):
            words = handle.readline().split()
            if not words or words[0] != kind:
                raise ValueError(f"the trace has no {kind} line where one is due")
            for word in words[1:]:
                name, _, width = word.partition(":")
                if not width.isdigit():
                    raise ValueError(f"cannot read the port {word!r} of the {kind} line")
                ports[name] = (direction, int(width))
    return ports


def instance_ports(path, module, instance):
    """Return the ports connected by name in one instance of a source file."""
    ports = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"\s*{module}\s+{instance}\s*\(", line) is not None
                continue
            if line.strip().startswith(");"):
                return ports
            match = CONNECTION.match(line)
            if match:
                ports.append(match.group(1))
    raise ValueError(f"no instance {instance} of {module} in {path}")


def compare(label, expected, found):
    """Report every port of expected that found lacks or gives differently, and the reverse."""
    problems = []
    for name in sorted(set(expected) | set(found)):
        if name not in found:
            problems.append(f"{label} lacks {name}")
        elif name not in expected:
            problems.append(f"{label} has {name}, which the netlist does not")
        elif expected[name] != found[name]:
            problems.append(f"{label} gives {name} as {found[name]}, the netlist as {expected[name]}")
    return problems


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check that every port of the netlist is driven and recorded")
    parser.add_argument("netlist")
    parser.add_argument("--trace", help="trace of the RTL run, whose header must name every port but the clock")
    parser.add_argument("--top", default="szb_top_reduced")
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--replay", default="dv/gls/szb_gls_replay.sv")
    parser.add_argument("--wrapper", default="dv/gls/szb_gls_top.sv")
    args = parser.parse_args(argv)

    # Read the ports of the netlist, the trace and the two instances
    try:
        netlist = netlist_ports(args.netlist, args.top)
        trace = trace_ports(args.trace) if args.trace else None
        replay = instance_ports(args.replay, args.top, "u_dut")
        wrapper = instance_ports(args.wrapper, args.top, "u_netlist")
    except (OSError, ValueError) as error:
        say(f"FAIL: {error}")
        return 1
    if netlist.get(args.clock) != ("input", 1):
        say(f"FAIL: the netlist has no clock input {args.clock}")
        return 1

    # The trace holds every port but the clock, which the replay makes itself
    problems = []
    if trace is not None:
        problems += compare("the trace", {name: port for name, port in netlist.items() if name != args.clock}, trace)
    for label, connected in (("the replay", replay), ("the testbench wrapper", wrapper)):
        if len(set(connected)) != len(connected):
            problems.append(f"{label} connects a port twice")
        problems += compare(label, {name: True for name in netlist}, {name: True for name in connected})
    for problem in problems:
        say(problem)
    if problems:
        say(f"FAIL: {len(problems)} port problems")
        return 1

    inputs = sum(1 for direction, _ in netlist.values() if direction == "input")
    where = "in the trace with their widths and connected" if trace is not None else "connected"
    say(f"all {len(netlist)} ports of {args.top} ({inputs} inputs with the clock, {len(netlist) - inputs} outputs) "
        f"are {where} in the replay and the testbench wrapper")
    return 0


if __name__ == "__main__":
    sys.exit(main())
