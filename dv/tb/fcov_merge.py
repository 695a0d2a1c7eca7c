#!/usr/bin/env python3
"""Merge the functional coverage bins of every top-level test result in a build folder."""

import collections
import csv
import glob
import os
import re
import sys

CLOSEST = re.compile(r"^fcov: (\S+) never at its bound, closest (\d+) cycles past it in (\d+) spacings$")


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


def read_closest(path):
    # Closest spacing of each rule bin that the run never saw at its bound
    closest = {}
    try:
        with open(path, errors="replace") as handle:
            for line in handle:
                match = CLOSEST.match(line.strip())
                if match:
                    closest[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    except OSError:
        pass
    return closest


def read_unhit(path):
    # Bins that no test is expected to hit, each with its reason
    listed = {}
    with open(path) as handle:
        for row in csv.DictReader(handle):
            if not row["bin"] or row["bin"].startswith("#"):
                continue
            listed[row["bin"]] = (row.get("reason") or "").strip()
    return listed


def main():
    if len(sys.argv) not in (2, 3):
        print("usage: fcov_merge.py BUILD_DIR [UNHIT_LIST]")
        return 2
    build = sys.argv[1]
    listed = read_unhit(sys.argv[2]) if len(sys.argv) == 3 else {}

    # Every result with a status must have its coverage file
    results = sorted(glob.glob(os.path.join(build, "tb_*", "results", "*.status")))
    if not results:
        print(f"FAIL: no test results under {build}/tb_*/results")
        return 1
    print(f"fcov: merging {len(results)} results from {build}")
    merged = {}
    order = []
    problems = []
    closest = {}
    for status in results:
        path = status[: -len(".status")] + ".fcov"
        test = os.path.basename(status)[: -len(".status")]
        for name, (slack, spacings) in read_closest(status[: -len(".status")] + ".log").items():
            best = closest.get(name)
            if best is None or slack < best[0]:
                closest[name] = (slack, spacings, test)
        try:
            bins = read_bins(path)
        except (OSError, ValueError) as error:
            problems.append(f"missing or unreadable coverage file: {error}")
            continue
        for name, count in bins.items():
            if name not in merged:
                merged[name] = 0
                order.append(name)
            merged[name] += count

    # Print every bin, then the hits per group and the bins that no test hit
    width = max((len(name) for name in order), default=0)
    for name in order:
        print(f"{name:<{width}} {merged[name]}")
    groups = collections.OrderedDict()
    for name in order:
        row = groups.setdefault(name.split(".")[0], [0, 0])
        row[0] += merged[name] > 0
        row[1] += 1
    print(f"{'group':<16} {'hit':>5} {'bins':>5}")
    for group, (hit, total) in groups.items():
        print(f"{group:<16} {hit:>5} {total:>5}")
    missed = [name for name in order if merged[name] == 0]
    print(f"fcov: {len(order) - len(missed)} of {len(order)} bins hit, {len(missed)} missed")
    for name in missed:
        reason = listed.get(name)
        print(f"missed: {name}" + (f" (listed: {reason})" if reason else " (not listed)"))

    # Show how near each missed rule bin came to its bound
    for name in missed:
        if name in closest:
            slack, spacings, test = closest[name]
            unit = "cycle" if slack == 1 else "cycles"
            print(f"closest: {name} {slack} {unit} past its bound in {test} ({spacings} spacings in that run)")
        elif name.startswith("timing_at_bound."):
            print(f"closest: {name} no legal spacing seen in any run")

    # A listed bin needs a reason and must still exist; a bin that a test now hits is only reported
    for name, reason in listed.items():
        if name not in merged:
            problems.append(f"listed bin {name} is not declared")
        elif not reason:
            problems.append(f"listed bin {name} gives no reason")
        elif merged[name] > 0:
            print(f"fcov: listed bin {name} was hit {merged[name]} times and can leave the list")
    unlisted = [name for name in missed if name not in listed]
    if len(sys.argv) == 3 and unlisted:
        problems.append(f"{len(unlisted)} missed bins are not listed with a reason")
    for problem in problems:
        print(f"FAIL: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
