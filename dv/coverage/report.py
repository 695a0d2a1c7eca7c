#!/usr/bin/env python3
"""Merge the coverage files of the test runs and print line and branch coverage per unit."""
import argparse
import collections
import csv
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# Line points that choose between arms; every other line point is a plain block
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def fail(message):
    print(f"coverage: FAIL: {message}")
    print("0 passed, 1 failed")
    sys.exit(1)


def check_file(path):
    # A file is readable when it opens, starts with the coverage header and holds only counter lines
    try:
        with open(path, encoding="latin-1") as handle:
            header = handle.readline()
            if not header.startswith("# SystemC::Coverage"):
                return "no coverage header"
            counters = 0
            for number, text in enumerate(handle, 2):
                if text.startswith("#") or not text.strip():
                    continue
                if not re.match(r"^C '.*' \d+$", text.rstrip("\n")):
                    return f"line {number} is not a counter"
                counters += 1
    except OSError as error:
        return str(error)
    return None if counters else "no counters"


def check_runs(folder, files, expected):
    # Every start marker needs a file of its run, and every expected file must be there and readable
    problems = []
    names = {os.path.basename(path) for path in files}
    for marker in sorted(glob.glob(os.path.join(folder, "run-*.started"))):
        run = os.path.basename(marker)[len("run-"):-len(".started")]
        if not any(f"-{run}-" in name for name in names):
            with open(marker, errors="replace") as handle:
                command = handle.read().strip() or "command line unknown"
            problems.append(f"run {run} wrote no coverage file ({command})")
    for pair in expected:
        log, _, name = pair.partition("=")
        if os.path.exists(log) and name not in names:
            problems.append(f"{name} is missing, though {log} shows that its bench ran")
    for path in files:
        problem = check_file(path)
        if problem:
            problems.append(f"{os.path.basename(path)} is unreadable: {problem}")
    return problems


def parse_key(key):
    fields = {}
    for part in key.split("\001")[1:]:
        name, _, value = part.partition("\002")
        fields[name] = value
    return fields


def line_span(spec, first):
    lines = set()
    for part in filter(None, spec.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def rtl_path(path):
    # Benches name the RTL relative to the repository; a copy or an absolute path keeps its rtl/ tail
    index = path.find("rtl/")
    return path[index:] if index >= 0 else None


def load_points(merged):
    # Sum each point over the instances of its module
    points = collections.defaultdict(int)
    spans = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(merged, encoding="latin-1") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = parse_key(match.group(1))
            path = rtl_path(fields.get("f", ""))
            if not path or fields.get("t") not in ("line", "branch"):
                continue
            line = int(fields.get("l", "0"))
            key = (path, line, fields.get("n", ""), fields.get("t"), fields.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = line_span(fields.get("S", ""), line)
    return points, spans


def load_exclusions(path):
    # Each row names one source line by its text; every point that starts there leaves the totals. A row
    # without text names a file that holds no coverage point at all, such as a module of wiring only.
    excluded = {}
    pointless = {}
    problems = []
    with open(path) as handle:
        rows = [row for row in csv.DictReader(handle) if row["file"] and not row["file"].startswith("#")]
    for row in rows:
        source = os.path.join(ROOT, row["file"])
        if not row.get("reason", "").strip():
            problems.append(f"{row['file']}: exclusion of '{row['text']}' gives no reason")
            continue
        if not os.path.exists(source):
            problems.append(f"{row['file']}: file of an exclusion is gone")
            continue
        if not row["text"].strip():
            pointless[row["file"]] = row["reason"]
            continue
        with open(source) as handle:
            matches = [number for number, text in enumerate(handle, 1) if text.strip() == row["text"].strip()]
        if len(matches) != 1:
            problems.append(f"{row['file']}: '{row['text']}' occurs {len(matches)} times, not once")
            continue
        excluded[(row["file"], matches[0])] = row["reason"]
    return excluded, pointless, problems


def load_units(path):
    with open(path) as handle:
        return [(row["pattern"], row["unit"]) for row in csv.DictReader(handle)]


def unit_of(path, units):
    for pattern, unit in units:
        if fnmatch.fnmatch(path, pattern):
            return unit
    return "other"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--expect", action="append", default=[],
                        help="LOG=FILE: FILE must be in the run folder when LOG exists")
    args = parser.parse_args()

    # Check every run's file, then merge them with verilator_coverage
    files = sorted(glob.glob(os.path.join(args.runs, "*.dat")))
    if not files:
        fail(f"no coverage files in {args.runs}; run the tests first")
    run_problems = check_runs(args.runs, files, args.expect)
    if run_problems:
        for problem in run_problems:
            print(f"coverage: FAIL: {problem}")
        print("0 passed, 1 failed")
        sys.exit(1)
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    print(f"coverage: merging {len(files)} files", flush=True)
    result = subprocess.run(["verilator_coverage", "--write", merged] + files, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        fail(f"verilator_coverage did not merge: {result.stderr.strip()[-500:]}")

    points, spans = load_points(merged)
    if not points:
        fail("the merged file holds no RTL points")
    excluded, pointless, problems = load_exclusions(args.exclusions)
    units = load_units(args.units)

    # Drop excluded points, with the source lines that they cover
    used = set()
    dropped_lines = set()
    for key in list(points):
        path, line = key[0], key[1]
        if (path, line) in excluded:
            used.add((path, line))
            dropped_lines.update((path, covered) for covered in spans[key])
            del points[key]
    for path, line in sorted(set(excluded) - used):
        problems.append(f"{path}:{line}: excluded line carries no coverage point")

    # A line counts as hit when every point on it was hit
    line_hit = {}
    for key, count in points.items():
        if key[3] != "line":
            continue
        for covered in spans[key]:
            if (key[0], covered) in dropped_lines:
                continue
            line_hit[(key[0], covered)] = line_hit.get((key[0], covered), True) and count > 0
    branches = {key: count for key, count in points.items()
                if key[3] == "branch" or key[4] in BRANCH_COMMENTS}

    # Sum per unit
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), hit in line_hit.items():
        row = table[unit_of(path, units)]
        row[0] += hit
        row[1] += 1
    for key, count in branches.items():
        row = table[unit_of(key[0], units)]
        row[2] += count > 0
        row[3] += 1
    total = [sum(row[k] for row in table.values()) for k in range(4)]

    # Sources that no bench built, from the full build's file list
    sources = []
    with open(os.path.join(ROOT, "rtl/lk_hbmc_src.f")) as handle:
        sources = [text.strip() for text in handle if text.strip().startswith("rtl/")]
    seen = {key[0] for key in points} | {path for path, _ in dropped_lines}
    missing = [path for path in sources if path.endswith(".sv") and not path.endswith("_pkg.sv")
               and path not in seen and path not in pointless]
    for path in sorted(pointless):
        if path in seen:
            problems.append(f"{path} is listed as holding no coverage point, but it holds some")

    lines = ["| Unit | Lines hit / lines | Lines | Branches hit / branches | Branches |",
             "| --- | --- | --- | --- | --- |"]
    for unit in sorted(table):
        row = table[unit]
        lines.append(f"| {unit} | {row[0]} / {row[1]} | {percent(row[0], row[1]):.1f}% | "
                     f"{row[2]} / {row[3]} | {percent(row[2], row[3]):.1f}% |")
    lines.append(f"| all RTL | {total[0]} / {total[1]} | {percent(total[0], total[1]):.1f}% | "
                 f"{total[2]} / {total[3]} | {percent(total[2], total[3]):.1f}% |")
    with open(os.path.join(args.out, "table.md"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # List what is left uncovered, with its source text, to choose between a test and an exclusion
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        texts = {}
        for (path, line), hit in sorted(line_hit.items()):
            if hit:
                continue
            if path not in texts:
                with open(os.path.join(ROOT, path), errors="replace") as source:
                    texts[path] = source.read().splitlines()
            text = texts[path][line - 1].strip() if line <= len(texts[path]) else ""
            handle.write(f"{unit_of(path, units)} {path}:{line}: {text}\n")
        for key, count in sorted(branches.items()):
            if count == 0:
                handle.write(f"{unit_of(key[0], units)} {key[0]}:{key[1]}: branch {key[4]} never taken\n")

    print(f"{'unit':<10} {'lines hit':>10} {'lines':>7} {'%':>6}   {'branches hit':>12} {'branches':>8} {'%':>6}")
    for unit in sorted(table):
        row = table[unit]
        mark = "" if percent(row[0], row[1]) >= args.target else "  below target"
        print(f"{unit:<10} {row[0]:>10} {row[1]:>7} {percent(row[0], row[1]):>6.1f}   {row[2]:>12} {row[3]:>8} "
              f"{percent(row[2], row[3]):>6.1f}{mark}")
    print(f"{'all RTL':<10} {total[0]:>10} {total[1]:>7} {percent(total[0], total[1]):>6.1f}   {total[2]:>12} "
          f"{total[3]:>8} {percent(total[2], total[3]):>6.1f}")
    print(f"coverage: {len(excluded)} line exclusions applied and {len(pointless)} files without points, list in "
          f"{args.exclusions}")
    print(f"coverage: table in {args.out}/table.md, uncovered lines in {args.out}/uncovered.txt")

    # Fail below the target for the whole RTL, on a source that no bench built, or on a bad exclusion
    failures = list(problems)
    failures += [f"{path} was built by no bench with coverage" for path in missing]
    if percent(total[0], total[1]) < args.target:
        failures.append(f"line coverage {percent(total[0], total[1]):.1f}% is below {args.target:.0f}%")
    if percent(total[2], total[3]) < args.target:
        failures.append(f"branch coverage {percent(total[2], total[3]):.1f}% is below {args.target:.0f}%")
    for text in failures:
        print(f"coverage: FAIL: {text}")
    print(f"{0 if failures else 1} passed, {1 if failures else 0} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
