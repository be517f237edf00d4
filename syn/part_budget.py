#!/usr/bin/env python3
"""Szolnok-BF port budget of a part laid out inside its unit"""

import argparse
import os
from collections import namedtuple
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from extract_unit import INSTANCE, PORT, base_name, split_modules  # noqa: E402

UNTIMED = {"clk_i"}
EDGES = ("rise", "fall")
Pin = namedtuple("Pin", "direction arrival required from_port port_only constant")


def ports_with_range(module_text):
    """Direction and bit indices, least significant first, of every port."""
    ports = {}
    for match in PORT.finditer(module_text):
        if match.group(2) is None:
            bits = [None]
        else:
            msb, lsb = int(match.group(2)), int(match.group(3))
            step = 1 if msb >= lsb else -1
            bits = list(range(lsb, msb + step, step))
        ports[match.group(4).lstrip("\\")] = (match.group(1), bits)
    return ports


def bit_name(name, bit):
    return name if bit is None else f"{name}[{bit}]"


def children(modules, module):
    """Instance name and module of every kept module instantiated in a module."""
    return [(match.group(2).lstrip("\\"), match.group(1))
            for match in INSTANCE.finditer(modules[module]) if match.group(1) in modules]


def instances(modules, module, path=""):
    """Path and module of every kept module instance below a module."""
    found = []
    for name, child in children(modules, module):
        child_path = f"{path}/{name}" if path else name
        found.append((child_path, child))
        found.extend(instances(modules, child, child_path))
    return found


def enclosing_unit(modules, part_module):
    """Module of the unit of the reduced top that holds a module."""
    top = next((m for m in modules if base_name(m) == "szb_top"), None)
    if top is None:
        raise ValueError("szb_top not kept as a module")
    path = part_module.split("$", 1)[-1] + "."
    for _, unit in children(modules, top):
        if path.startswith(unit.split("$", 1)[-1] + "."):
            return unit
    raise ValueError(f"{part_module} is in no unit of szb_top")


def read_pins(path):
    """Arrival and required time of each transition, port marks and constant
    mark at every pin, from the STA."""
    pins = {}
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 9:
            raise ValueError(f"unparsed line in {path}: {line}")
        times = [None if field == "-" else float(field) for field in fields[2:6]]
        pins[fields[0]] = Pin(fields[1], dict(zip(EDGES, times[:2])), dict(zip(EDGES, times[2:])),
                              fields[6] == "1", fields[7] == "1", fields[8] in ("0", "1"))
    return pins


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path, help="netlist the part was cut from")
    parser.add_argument("--part", required=True, type=Path, help="netlist of the part")
    parser.add_argument("--module", required=True, help="module the part was cut from")
    parser.add_argument("--cut", default="", help="modules cut from the part")
    parser.add_argument("--within", default="", help="part of the instance path of the module")
    parser.add_argument("--libs", required=True, help="slow-corner liberty files")
    parser.add_argument("--sdc", required=True, type=Path)
    parser.add_argument("--work", required=True, type=Path, help="folder for the unit and its timing")
    parser.add_argument("--out", required=True, type=Path, help="budget file to write")
    args = parser.parse_args()
    cut_bases = set(args.cut.replace(",", " ").split())
    root = Path(__file__).resolve().parent

    # Find the part's module and the unit around it, as the cut did
    modules = split_modules(args.netlist.read_text())
    tops = sorted(m for m in modules if base_name(m) == args.module and args.within in m)
    if not tops:
        print(f"[budget] FAIL: {args.module} not kept as a module in {args.netlist}")
        return 1
    try:
        unit = enclosing_unit(modules, tops[0])
    except ValueError as error:
        print(f"[budget] FAIL: {error}")
        return 1
    unit_name = base_name(unit)
    print(f"[budget] {args.part.name}: {args.module} inside {unit_name}")

    # Cut the whole unit and time it at the slow corner
    args.work.mkdir(parents=True, exist_ok=True)
    unit_netlist = args.work / f"{unit_name}.v"
    pins_file = args.work / f"{unit_name}_pins.txt"
    log = args.work / f"{unit_name}_sta.log"
    step = subprocess.run([sys.executable, str(root / "extract_unit.py"), "--netlist", str(args.netlist),
                           "--unit", unit_name, "--within", unit.split("$", 1)[-1],
                           "--out", str(unit_netlist)], capture_output=True, text=True)
    print(step.stdout, end="")
    if step.returncode != 0:
        print(f"[budget] FAIL: {unit_name} not cut from {args.netlist}")
        return 1
    print(f"[budget] timing {unit_name} whole at the slow corner (log {log})")
    environment = dict(os.environ, DESIGN_NAME=unit_name, SZB_BUDGET_LIBS=args.libs,
                       SZB_BUDGET_NETLIST=str(unit_netlist), SZB_BUDGET_SDC=str(args.sdc),
                       SZB_BUDGET_OUT=str(pins_file))
    environment.pop("SZB_PART_BUDGET", None)
    pins_file.unlink(missing_ok=True)
    with log.open("w") as stream:
        step = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(root / "part_budget.tcl")],
                              env=environment, stdout=stream, stderr=subprocess.STDOUT)
    text = log.read_text()
    if step.returncode != 0 or "[budget] done" not in text or not pins_file.is_file():
        print("\n".join(text.splitlines()[-10:]))
        print(f"[budget] FAIL: timing of {unit_name} stopped")
        return 1
    print(next(line for line in text.splitlines() if "timed, worst slack" in line))
    timing = read_pins(pins_file)

    # Place every instance of the part's module and of the modules cut from it
    # A module kept under another parameter set, such as the square roots of
    # the validator, has other pins and takes no part in the budget.
    unit_instances = [("", unit)] + instances(modules, unit)

    def paths_like(module):
        ports = ports_with_range(modules[module])
        return [path for path, other in unit_instances
                if base_name(other) == base_name(module) and ports_with_range(modules[other]) == ports]

    own_paths = paths_like(tops[0]) if tops[0] != unit else [""]
    if not own_paths:
        print(f"[budget] FAIL: no instance of {args.module} inside {unit_name}")
        return 1

    # Match each port of the part to the pins of the unit that it stands for,
    # by module and pin, so that every instance of a module shares one budget.
    # A cut port is named after the instance and pin of the module cut off.
    cut_pins = {}
    for name, child in children(modules, tops[0]):
        if base_name(child) in cut_bases:
            label = re.sub(r"\W+", "_", name).strip("_")
            for pin, (_, bits) in ports_with_range(modules[child]).items():
                cut_pins[f"cut_{label}_{pin}"] = (name, child, pin, bits)
    part_text = split_modules(args.part.read_text())
    part_top = next(iter(part_text.values()))
    lines = []
    negative = []
    budgeted = 0
    defaults = 0
    constants = 0
    unloaded = 0
    unit_ports = 0
    for port, (direction, bits) in ports_with_range(part_top).items():
        if port in UNTIMED:
            continue
        if port in cut_pins:
            child_name, child, pin, pin_bits = cut_pins[port]
            if len(pin_bits) != len(bits):
                print(f"[budget] FAIL: {port} has {len(bits)} bits, {pin} of {child_name} {len(pin_bits)}")
                return 1
            owner = base_name(child)
            paths = paths_like(child)
        elif port.startswith("cut_"):
            print(f"[budget] FAIL: {port} matches no pin of a module cut from {args.module}")
            return 1
        elif tops[0] == unit:
            unit_ports += len(bits)
            continue
        else:
            owner, pin, pin_bits = args.module, port, bits
            paths = own_paths
        if not paths:
            print(f"[budget] FAIL: no instance of {owner} inside {unit_name} for {port}")
            return 1
        for bit, pin_bit in zip(bits, pin_bits):
            entries = []
            for path in paths:
                name = f"{path}/{bit_name(pin, pin_bit)}"
                if name not in timing:
                    print(f"[budget] FAIL: {bit_name(port, bit)} stands for {name}, not a pin of {unit_name}")
                    return 1
                entries.append(timing[name])
            # Let a part take an input that is constant in the whole unit as
            # early as its hold budget, because the value never changes
            if all(entry.constant for entry in entries):
                constants += 1
                if direction == "input":
                    lines.append(f"set_input_delay -clock clk -max $unit_input_min "
                                 f"[get_ports {{{bit_name(port, bit)}}}]")
                continue

            # Let an output that nothing in the whole unit reads take the
            # whole cycle, because no path of the unit ends there
            if direction == "output" and all(entry.required[edge] is None
                                             for entry in entries for edge in EDGES):
                unloaded += 1
                lines.append(f"set_output_delay -clock clk -max 0 [get_ports {{{bit_name(port, bit)}}}]")
                continue

            # Split the slack of each transition. A pin wired straight to a
            # port of the unit takes the port's own budget.
            times = {}
            for edge in EDGES:
                timed = [entry for entry in entries
                         if entry.arrival[edge] is not None and entry.required[edge] is not None]
                if not timed:
                    continue
                arrival = max(entry.arrival[edge] for entry in timed)
                required = min(entry.required[edge] for entry in timed)
                if timed[0].direction == "input" and all(entry.from_port for entry in timed):
                    times[edge] = arrival
                elif timed[0].direction == "output" and all(entry.port_only for entry in timed):
                    times[edge] = required
                else:
                    times[edge] = (arrival + required) / 2
                if required < arrival:
                    negative.append((bit_name(port, bit), f"{owner}/{bit_name(pin, pin_bit)}", edge,
                                     required - arrival))
            if not times:
                defaults += 1
                continue
            budgeted += 1
            target = f"[get_ports {{{bit_name(port, bit)}}}]"
            for edge, time in times.items():
                edge_option = "" if len(times) == 2 and f"{times['rise']:.1f}" == f"{times['fall']:.1f}" \
                    else f" -{edge}"
                if direction == "input":
                    lines.append(f"set_input_delay -clock clk -max{edge_option} {time:.1f} {target}")
                else:
                    lines.append(f"set_output_delay -clock clk -max{edge_option} "
                                 f"[expr {{$clock_period - {time:.1f}}}] {target}")
                if not edge_option:
                    break

    # Write the budget, read by the constraints after their own budgets
    header = [f"# Budget of {args.part.stem} inside {unit_name}, made by syn/part_budget.py",
              f"# from {args.netlist.name} timed at the slow corner with an ideal clock"]
    args.out.write_text("\n".join(header + lines) + "\n")
    print(f"[budget] {budgeted} port bits budgeted, {constants} constant in {unit_name}, "
          f"{unloaded} outputs read by nothing, {defaults} with no timed path keep the default, "
          f"{unit_ports} are ports of {unit_name}")
    for port, pin, edge, slack in negative:
        print(f"[budget] negative slack in the whole unit: {port} ({pin}, {edge}) {slack:.1f} ps")
    print(f"[budget] {len({item[0] for item in negative})} port bits with negative slack in the whole unit, "
          f"budget in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
