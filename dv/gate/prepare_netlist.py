#!/usr/bin/env python3
"""Netlist preparation for gate-level simulation"""

import argparse
import collections
import re
import sys

MODULE = re.compile(r"^\s*(?:module|primitive)\s+([A-Za-z_][A-Za-z_0-9$]*)", re.M)
INSTANCE = re.compile(r"^\s+([A-Za-z_][A-Za-z_0-9$]*)\s+(?:\\\S+|[A-Za-z_][A-Za-z_0-9$]*)\s*\($")


def main():
    parser = argparse.ArgumentParser(description="Rename a synthesized netlist's top and check that every cell has a model")
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("name")
    parser.add_argument("output", help="the renamed copy, or - to check the models only")
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()

    # Read the cell models
    defined = set()
    for path in args.models:
        with open(path, errors="replace") as handle:
            defined.update(MODULE.findall(handle.read()))

    with open(args.netlist) as handle:
        lines = handle.read().split("\n")

    # Rename the top and count its instances by master
    header = re.compile(r"^module\s+" + re.escape(args.top) + r"\(")
    modules = []
    renamed = 0
    masters = collections.Counter()
    for number, line in enumerate(lines):
        if line.startswith("module "):
            modules.append(line.split()[1].split("(")[0])
            if header.match(line):
                lines[number] = header.sub("module " + args.name + "(", line)
                renamed += 1
            continue
        match = INSTANCE.match(line)
        if match:
            masters[match.group(1)] += 1

    if renamed != 1:
        sys.exit(f"netlist: {args.netlist} holds {renamed} modules named {args.top}, expected one")
    others = [module for module in modules if module != args.top]
    if others:
        sys.exit(f"netlist: {args.netlist} holds further modules ({', '.join(others)}), expected a flat netlist")

    # Refuse a master without a model, which a simulator would otherwise report late or not at all
    missing = sorted(master for master in masters if master not in defined)
    if missing:
        sys.exit(f"netlist: no model for {', '.join(missing)}")

    # Report the flops and macros
    sequential = sum(count for master, count in masters.items() if master.startswith(("DFF", "DHL", "DLL", "ICG", "SDF")))
    macros = sum(count for master, count in masters.items() if master.startswith("fake"))
    print(f"netlist: {args.name} from {args.netlist}: {sum(masters.values())} instances, "
          f"{sequential} flops and latches, {macros} macros, {len(masters)} masters")

    if args.output != "-":
        with open(args.output, "w") as handle:
            handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
