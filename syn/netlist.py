#!/usr/bin/env python3
"""Block instances in a Yosys netlist."""

import re
import sys
from pathlib import Path

NUMBER = re.compile(r"(?:(\d+)')?(s?)([bdh])?([0-9a-fA-F_xXzZ]+)")


def value(text):
    """Integer value of a Verilog number as Yosys writes it."""
    match = NUMBER.fullmatch(text.strip())
    if not match:
        raise ValueError(f"netlist: cannot read parameter value {text}")
    width, signed, base, digits = match.groups()
    number = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16, None: 10}[base])
    if signed and width and number >> (int(width) - 1):
        number -= 1 << int(width)
    return number


def instance_pattern(blocks):
    names = "|".join(re.escape(block) for block in blocks)
    return re.compile(r"^(\s*)(" + names + r")\s+#\((.*?)\)\s*(\\\S+\s|\w+)\s*\(", re.M | re.S)


def parameters(text):
    return {name: value(setting) for name, setting in re.findall(r"\.(\w+)\(([^()]*)\)", text)}


def declared(rtl, block):
    """Names in the parameter list of a block's module header."""
    for source in rtl.rglob(f"{block}.sv"):
        header = re.search(r"^\s*module\s+" + re.escape(block) + r"\b(.*?)\)\s*\(", source.read_text(),
                           re.M | re.S)
        if header:
            return set(re.findall(r"\bparameter\b[^=;]*?(\w+)\s*=", header.group(1)))
    return set()


def instances(netlist, blocks):
    """Print each block once with its instance count and the parameters of its first instance."""
    text = netlist.read_text()

    # Keep the overridable parameters, because Yosys also lists local ones
    rtl = netlist.parents[4] / "rtl"
    found = {}
    for match in instance_pattern(blocks).finditer(text):
        keep = declared(rtl, match.group(2))
        found.setdefault(match.group(2), []).append(
            {name: number for name, number in parameters(match.group(3)).items() if name in keep})
    # Blocks without parameters
    for block in blocks:
        count = len(re.findall(r"^\s*" + re.escape(block) + r"\s+(?:\\\S+\s|\w+)\s*\(", text, re.M))
        if count:
            found.setdefault(block, []).extend([{}] * count)
    for block in blocks:
        settings = found.get(block)
        if not settings:
            continue
        first = settings[0]
        others = sum(1 for setting in settings if setting != first)
        if others:
            print(f"netlist: {block} has {others} instances whose parameters differ from the first",
                  file=sys.stderr)
        print(block, len(settings), " ".join(f"{name}={number}" for name, number in first.items()))


def strip(netlist, blocks):
    """Print the netlist with the parameter lists of the block instances removed."""
    text = netlist.read_text()
    sys.stdout.write(instance_pattern(blocks).sub(lambda match: f"{match.group(1)}{match.group(2)} "
                                                  f"{match.group(4)} (", text))


def main():
    command, netlist, blocks = sys.argv[1], Path(sys.argv[2]), sys.argv[3:]
    if command == "instances":
        instances(netlist, blocks)
    elif command == "strip":
        strip(netlist, blocks)
    else:
        sys.exit(f"netlist: unknown command {command}")


if __name__ == "__main__":
    main()
