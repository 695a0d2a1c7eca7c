#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def load(path):
    with open(path) as handle:
        return list(csv.DictReader(handle))


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=shutil.ignore_patterns(".git", "build", "build-*", "__pycache__"))


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that moved, when its text is still there exactly once
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run_one(row, work, timeout):
    tree = os.path.join(work, row["id"], "src")
    build = os.path.join(work, row["id"], "build")
    copy_tree(tree)
    if not apply(row, tree):
        return row["id"], "line-gone", ""
    make = ["make", "--no-print-directory", "-C", tree, f"BUILD={build}"]
    built = subprocess.run(make + [row["test"] + "-build"], capture_output=True, text=True)
    if built.returncode != 0:
        return row["id"], "build-error", built.stdout[-2000:] + built.stderr[-2000:]
    try:
        result = subprocess.run(make + [row["test"]], capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "survived-timeout", ""
    status = "killed" if result.returncode != 0 else "survived"
    return row["id"], status, result.stdout[-1500:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.csv"))
    parser.add_argument("--units", default=os.path.join(ROOT, "dv/mutants/ci_units.txt"))
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv/mutants/waivers.csv"))
    parser.add_argument("--equivalent", default=os.path.join(ROOT, "dv/mutants/equivalent.csv"))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    units = {line.split("#")[0].strip() for line in open(args.units)} - {""}
    waived = {row["id"] for row in load(args.waivers)} if os.path.exists(args.waivers) else set()
    proved = {row["id"] for row in load(args.equivalent)} if os.path.exists(args.equivalent) else set()
    rows = [row for row in load(args.table) if row["unit"] in units]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    print(f"mutants: {len(rows)} rows for units {' '.join(sorted(units))}", flush=True)

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, row, os.path.abspath(args.work), args.timeout) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            ident, status, tail = job.result()
            note = ""
            if status != "killed" and ident in proved:
                note = " (proved equivalent, see equivalent.csv)"
            elif status != "killed" and ident in waived:
                note = " (waived)"
            print(f"mutants: {ident} {status}{note}", flush=True)
            if status != "killed" and not note:
                failures += 1
                if tail:
                    print(tail)
    killed = len(rows) - failures
    print(f"mutants: {killed} killed, proved equivalent or waived, {failures} not killed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
