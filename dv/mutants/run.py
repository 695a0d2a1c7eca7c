#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import csv
import difflib
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.csv")
BUILD = "build"


def load(path):
    with open(path) as handle:
        return list(csv.DictReader(handle))


def copy_tree(destination, revision=None):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    if revision:
        # Take a committed state, so that edits in progress in the working tree do not reach the copy
        os.makedirs(destination)
        archive = subprocess.run(["git", "-C", ROOT, "archive", revision], stdout=subprocess.PIPE, check=True)
        subprocess.run(["tar", "-x", "-C", destination], input=archive.stdout, check=True)
        return
    shutil.copytree(ROOT, destination, ignore=shutil.ignore_patterns(".git", "build", "build-*", "__pycache__"))


def follow(row, lines):
    # Map the recorded line through the file's edits since the commit that last wrote the row
    table = os.path.relpath(os.path.abspath(TABLE), ROOT)
    git = ["git", "-C", ROOT]
    found = subprocess.run(git + ["grep", "-n", "-F", "-e", row["id"] + ",", "HEAD", "--", table],
                           capture_output=True, text=True)
    numbers = [text.split(":")[2] for text in found.stdout.splitlines()
               if text.split(":", 3)[3].startswith(row["id"] + ",")]
    if found.returncode != 0 or len(numbers) != 1:
        return None
    blame = subprocess.run(git + ["blame", "--porcelain", "-L", f"{numbers[0]},{numbers[0]}", "HEAD", "--", table],
                           capture_output=True, text=True)
    if blame.returncode != 0:
        return None
    commit = blame.stdout.split()[0]
    shown = subprocess.run(git + ["show", f"{commit}:{row['file']}"], capture_output=True, text=True)
    if shown.returncode != 0:
        return None
    old = shown.stdout.splitlines()
    recorded = int(row["line"]) - 1
    if recorded >= len(old) or old[recorded].strip() != row["old"]:
        return None
    current = [text.rstrip("\n") for text in lines]
    matcher = difflib.SequenceMatcher(None, old, current, autojunk=False)
    for tag, old_start, old_end, new_start, _ in matcher.get_opcodes():
        if tag == "equal" and old_start <= recorded < old_end:
            return new_start + recorded - old_start
    return None


def locate(row, lines):
    """Index of the row's line, found by its text, or None when the text is gone or cannot be told apart."""
    recorded = int(row["line"]) - 1
    if recorded < len(lines) and lines[recorded].strip() == row["old"]:
        return recorded
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]

    # Tell several copies of the text apart by the file's history, never by distance alone
    if matches:
        mapped = follow(row, lines)
        if mapped in matches:
            return mapped
    return None


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.readlines()
    index = locate(row, lines)
    if index is None:
        return None
    if index != int(row["line"]) - 1:
        print(f"mutants: {row['id']} applied at line {index + 1} of {row['file']}, recorded at {row['line']}",
              flush=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return index + 1


def run(command, timeout=None, env=None):
    # Start a new process group, so that a time-out also stops the simulator under make
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True, env=env)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, output


def stages(make, test):
    # A test may name stages in its rules.mk (MUTANT_STAGES_<test>), each built and run on its own
    code, output = run(make + ["-s", f"print-stages-{test}"])
    names = output.split() if code == 0 else []
    return names or [test]


def holds(make, stage, path):
    # A stage that lists its sources (MUTANT_SOURCES_<stage>) and lacks the row's file cannot see the fault
    code, output = run(make + ["-s", f"print-stage-sources-{stage}"])
    sources = output.split() if code == 0 else []
    return not sources or path in sources


def prove(row, folder, tree, start):
    # A row of equivalent.csv runs its proof instead of its test, and counts only when the proof passes
    code, output = run(["bash", os.path.join(tree, "dv/mutants/prove_equiv.sh"), row["id"],
                        os.path.join(folder, "equiv")])
    status = "proved" if code == 0 else "not-proved"
    return row["id"], status, output[-1500:], "proof", time.monotonic() - start


def run_one(row, work, timeout, keep, revision, proved, coverage):
    start = time.monotonic()
    folder = os.path.join(work, row["id"])
    tree = os.path.join(folder, "src")
    build = os.path.join(tree, BUILD)
    copy_tree(tree, revision)
    if row["id"] in proved:
        result = prove(row, folder, tree, start)
        if result[1] == "proved" and not keep:
            shutil.rmtree(folder, ignore_errors=True)
        return result
    if apply(row, tree) is None:
        return row["id"], "line-gone", f"{row['old']} is gone from {row['file']} or found more than once", "", \
            time.monotonic() - start
    make = ["make", "--no-print-directory", "-C", tree, f"BUILD={build}", f"COVERAGE={coverage}",
            "MUTANT_AFTER_TESTS=0"]

    # Stop at the first stage whose test fails, because the row is then killed whatever the rest would show.
    # Each bench also stops at its own first failed check (LK_STOP_ON_FAIL=1), which a normal run never sets.
    stop = dict(os.environ, LK_STOP_ON_FAIL="1")
    status, tail, stage, ran = "survived", "", "", 0
    for stage in stages(make, row["test"]):
        if not holds(make, stage, row["file"]):
            print(f"mutants: {row['id']} skips {stage}, which does not build {row['file']}", flush=True)
            continue
        ran += 1
        code, output = run(make + [stage + "-build"])
        if code != 0:
            status, tail = "build-error", output[-3000:]
            break
        code, output = run(make + [stage], timeout, stop)
        if code is None:
            status, tail = "survived-timeout", ""
            break
        tail = output[-1500:]
        if code != 0:
            status = "killed"
            break
    if ran == 0:
        status, tail = "survived", f"no stage of {row['test']} builds {row['file']}"

    # Remove the copy of a killed row to save disk, and keep the others for a look
    if status == "killed" and not keep:
        shutil.rmtree(folder, ignore_errors=True)
    return row["id"], status, tail, stage, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.csv"))
    parser.add_argument("--units", default="all", help="a file of unit names, or all for every unit of the table")
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv/mutants/waivers.csv"))
    parser.add_argument("--equivalent", default=os.path.join(ROOT, "dv/mutants/equivalent.csv"))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--coverage", default="1", help="the COVERAGE setting of the copies' builds")
    parser.add_argument("--build", help="the tree's build folder, whose place a copy's build folder takes")
    parser.add_argument("--list", action="store_true", help="print the ids of the rows that would run")
    parser.add_argument("--list-tests", action="store_true",
                        help="print each row that would run its test, as id:test")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed rows")
    parser.add_argument("--revision", help="copy this commit instead of the working tree")
    args = parser.parse_args()
    global TABLE, BUILD
    TABLE = args.table
    if args.build and not os.path.relpath(os.path.abspath(args.build), ROOT).startswith(".."):
        BUILD = os.path.relpath(os.path.abspath(args.build), ROOT)

    if args.units == "all":
        units = {row["unit"] for row in load(args.table)}
    else:
        units = {line.split("#")[0].strip() for line in open(args.units)} - {""}
    waived = {row["id"] for row in load(args.waivers)} if os.path.exists(args.waivers) else set()
    proved = {row["id"] for row in load(args.equivalent)} if os.path.exists(args.equivalent) else set()
    if len(waived) > 2:
        sys.exit(f"mutants: {len(waived)} rows waived, at most two may be")
    rows = [row for row in load(args.table) if row["unit"] in units]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if args.list:
        print(" ".join(row["id"] for row in rows))
        return
    if args.list_tests:
        print(" ".join(f"{row['id']}:{row['test']}" for row in rows if row["id"] not in proved))
        return
    print(f"mutants: {len(rows)} rows for units {' '.join(sorted(units))}", flush=True)

    # Share one compiler cache between the copies and the benches of the tree. A copy builds in its own
    # tree's build folder with the tree's coverage setting, so that its compile commands, with paths taken
    # relative to the common base folder, match those of the tree's benches, and only the files that the
    # fault changes are compiled again.
    work = os.path.abspath(args.work)
    if shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(work), "ccache"))
        os.environ["CCACHE_BASEDIR"] = os.path.commonpath([ROOT, work])
        os.environ["CCACHE_NOHASHDIR"] = "1"

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, row, work, args.timeout, args.keep, args.revision, proved, args.coverage)
                for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            ident, status, tail, stage, seconds = job.result()
            note = ""
            if status == "proved":
                note = " (equivalent, see equivalent.csv)"
            elif status != "killed" and ident in waived:
                note = " (waived, see waivers.csv)"
            print(f"mutants: {ident} {status}{note} at {stage or 'copy'} in {seconds:.0f} s", flush=True)
            if status != "killed" and not note:
                failures += 1
                if tail:
                    print(tail)
    killed = len(rows) - failures
    print(f"mutants: {killed} killed, proved equivalent or waived, {failures} not killed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
