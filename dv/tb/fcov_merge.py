#!/usr/bin/env python3
"""Merge the functional coverage bins of every top-level test result in a build folder."""

import glob
import os
import sys


def read_bins(path):
    bins = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 2 or not fields[1].isdigit():
                raise ValueError(f"{path}:{number}: expected 'bin count', got {line.strip()!r}")
            bins[fields[0]] = int(fields[1])
    if not bins:
        raise ValueError(f"{path}: no bins")
    return bins


def main():
    if len(sys.argv) != 2:
        print("usage: fcov_merge.py BUILD_DIR")
        return 2
    build = sys.argv[1]

    # Every result with a status must have its coverage file
    results = sorted(glob.glob(os.path.join(build, "tb_*", "results", "*.status")))
    if not results:
        print(f"FAIL: no test results under {build}/tb_*/results")
        return 1
    print(f"fcov: merging {len(results)} results from {build}")
    merged = {}
    order = []
    problems = []
    for status in results:
        path = status[: -len(".status")] + ".fcov"
        try:
            bins = read_bins(path)
        except (OSError, ValueError) as error:
            problems.append(str(error))
            continue
        for name, count in bins.items():
            if name not in merged:
                merged[name] = 0
                order.append(name)
            merged[name] += count

    # Print every bin, then the ones that no test hit
    width = max((len(name) for name in order), default=0)
    for name in order:
        print(f"{name:<{width}} {merged[name]}")
    missed = [name for name in order if merged[name] == 0]
    print(f"fcov: {len(order) - len(missed)} of {len(order)} bins hit, {len(missed)} missed")
    for name in missed:
        print(f"missed: {name}")
    for problem in problems:
        print(f"FAIL: missing or unreadable coverage file: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
