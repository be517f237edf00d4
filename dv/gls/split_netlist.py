#!/usr/bin/env python3
# Reduced netlist cut into units

import argparse
import os
import re
import sys


def say(message):
    print(f"split_netlist: {message}", flush=True)


def read_modules(path):
    """Return the modules of a netlist as (name, lines), in file order."""
    modules = []
    current = None
    with open(path) as handle:
        for line in handle:
            if current is None:
                match = re.match(r"module\s+(\\\S+|[A-Za-z_][\w$]*)", line)
                if match:
                    current = (match.group(1).lstrip("\\"), [line])
                continue
            current[1].append(line)
            if line.strip() == "endmodule":
                modules.append(current)
                current = None
    if current is not None:
        raise ValueError(f"module {current[0]} has no endmodule")
    return modules


def main(argv=None):
    parser = argparse.ArgumentParser(description="Cut a netlist into one file per unit")
    parser.add_argument("netlist")
    parser.add_argument("out_dir")
    parser.add_argument("--top", default="szb_top_reduced")
    parser.add_argument("--block", default="szb_top", help="module whose instances are the units")
    parser.add_argument("--nested", nargs="*", default=[], help="modules inside a unit cut apart")
    args = parser.parse_args(argv)

    modules = read_modules(args.netlist)
    say(f"{len(modules)} modules in {args.netlist}")

    # The frontend names a module by its unit and instance path, joined by "$"
    def base(name):
        return name.split("$")[0]

    def path(name):
        return name.split("$", 1)[1] if "$" in name else name

    names = [name for name, _ in modules]
    if args.top not in names:
        say(f"FAIL: no module {args.top}")
        return 1
    blocks = [name for name in names if base(name) == args.block]
    if len(blocks) != 1:
        say(f"FAIL: {len(blocks)} modules of {args.block}, one expected")
        return 1
    block_path = path(blocks[0])

    # Take the units below the block and the nested ones, each renamed plainly
    units = [name for name in names if name not in blocks and path(name).rsplit(".", 1)[0] == block_path]
    units += [name for name in names if base(name) in args.nested and name not in units]
    plain = {name: f"gls_{base(name)}" for name in units}
    if len(set(plain.values())) != len(units):
        say("FAIL: two units of the same kind, which would share a name")
        return 1

    # Give every module to the unit with the longest path above it
    owner = {}
    for name in names:
        above = [unit for unit in units if path(name) == path(unit) or path(name).startswith(path(unit) + ".")]
        owner[name] = max(above, key=lambda unit: len(path(unit))) if above else None

    # Rename the units where they are defined and instantiated
    pattern = re.compile("|".join(re.escape("\\" + name) + r"(?=\s)" for name in units))

    def rename(line):
        return pattern.sub(lambda match: plain[match.group(0)[1:]], line) if "\\szb_" in line else line

    os.makedirs(args.out_dir, exist_ok=True)
    files = {unit: open(os.path.join(args.out_dir, f"{plain[unit]}.v"), "w") for unit in units}
    files[None] = open(os.path.join(args.out_dir, f"{args.top}.v"), "w")
    counts = {unit: 0 for unit in files}
    for name, lines in modules:
        handle = files[owner[name]]
        for line in lines:
            handle.write(rename(line))
        counts[owner[name]] += 1
    for handle in files.values():
        handle.close()

    # Write the ports of each unit alone, for the files that instantiate it
    for unit in units:
        lines = next(lines for name, lines in modules if name == unit)
        with open(os.path.join(args.out_dir, f"{plain[unit]}.ports.v"), "w") as handle:
            header = next(index for index, line in enumerate(lines) if line.rstrip().endswith(");"))
            for line in lines[:header + 1]:
                handle.write(rename(line))

            # Take the declarations of the header's ports only, not those of
            # the functions inside the module
            names = set(re.findall(r"\\\S+|[\w$]+", "".join(lines[:header + 1]).split("(", 1)[1]))
            for line in lines[header + 1:]:
                match = re.match(r"\s*(?:input|output|inout)\b.*?(\\\S+|[\w$]+)\s*;", line)
                if match and match.group(1) in names:
                    handle.write(line)
            handle.write("endmodule\n")

    # List the nested units first, so that each is built ahead of its unit
    order = [unit for unit in units if base(unit) in args.nested]
    order += [unit for unit in units if unit not in order]
    with open(os.path.join(args.out_dir, "units.txt"), "w") as handle:
        for unit in order:
            handle.write(plain[unit] + "\n")
    for unit in order:
        say(f"{plain[unit]}: {counts[unit]} modules from {unit}")
    say(f"{args.top}: {counts[None]} modules")
    return 0


if __name__ == "__main__":
    sys.exit(main())
