#!/usr/bin/env python3
"""Summary of the synthesis and timing reports of one run."""

import json
import re
import sys
from pathlib import Path

PICO = 1e12
ASYNC_CHECKS = ("recovery", "removal")


def clean(name):
    """Drop the Yosys register suffix and the pin from a path point."""
    name = re.sub(r"\$_[A-Z0-9_]+_(?=/|$)", "", name)
    return re.sub(r"/[A-Z]+$", "", name)


def read_cells(stat):
    cells, area, types = 0, 0.0, {}
    for line in stat.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0].isdigit() and fields[1] != "-":
            if fields[2] == "cells":
                cells = int(fields[0])
            else:
                types[fields[2]] = int(fields[0])
        match = re.search(r"Chip area for (?:top )?module .*: ([0-9.]+)", line)
        if match:
            area = float(match.group(1))
    return cells, area, types


def read_summary(path):
    summary = {"stage": "", "corners": {}, "async": {}, "focus": [], "macros": {}, "parts": {}}
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "stage":
            summary["stage"] = fields[1]
        elif fields[0] == "corner" and fields[2] in ASYNC_CHECKS:
            summary["async"].setdefault(fields[1], {})[fields[2]] = None if fields[3] == "none" else float(fields[4])
        elif fields[0] == "corner":
            summary["corners"].setdefault(fields[1], {})[fields[2]] = (float(fields[4]), float(fields[6]))
        elif fields[0] == "focus":
            summary["focus"].append((fields[1], fields[2]))
        elif fields[0] == "macro":
            summary["macros"][fields[1]] = int(fields[2])
        elif fields[0] == "part":
            summary["parts"][fields[1]] = int(fields[2])
        elif fields[0] in ("instances", "registers", "latches"):
            summary[fields[0]] = int(fields[1])
    return summary


def read_paths(path):
    """Start, end, cells on the path and slack of each check in a JSON path report."""
    if not path.exists() or path.stat().st_size == 0:
        return []
    rows = []
    for check in json.loads(path.read_text()).get("checks", []):
        points = check.get("source_path", [])
        instances = []
        for point in points:
            if point["instance"] and point["instance"] not in instances:
                instances.append(point["instance"])
        # Count the cells between the launching and the capturing register
        depth = len(instances)
        if points and points[0]["instance"]:
            depth -= 1
        if points and points[-1]["instance"]:
            depth -= 1
        rows.append((clean(check["startpoint"]), clean(check["endpoint"]), depth,
                     check["slack"] * PICO))
    return rows


def read_runs(logs):
    """Wall time in seconds and peak memory in MB of each flow step."""
    runs = []
    for log in sorted(logs.glob("*.log")):
        match = None
        for line in log.read_text(errors="replace").splitlines():
            found = re.search(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec.*Peak memory: ([0-9]+)KB", line)
            if found:
                match = found
        if match:
            seconds = 0.0
            for part in match.group(1).split(":"):
                seconds = seconds * 60 + float(part)
            runs.append((log.stem, seconds, int(match.group(2)) / 1024))
    return runs


def print_paths(title, rows):
    print(f"  {title}")
    if not rows:
        print("    none")
    for start, end, depth, slack in rows:
        print(f"    {slack:9.1f} ps  depth {depth:3d}  {start} -> {end}")


def print_blocks(reports, depth=1):
    """Cells, slack and worst path of each block timed on its own, and of the blocks inside it."""
    runs = reports / "block_runs.txt"
    if not runs.exists():
        return
    indent = "  " * depth
    print(f"{indent}blocks, each timed on its own at WC")
    for line in runs.read_text().splitlines():
        block, count, run = line.split()
        block_reports = Path(run) / "reports" / "asap7" / Path(run).name / "base"
        if not (block_reports / "lk_timing.txt").exists():
            print(f"{indent}  {block}: no timing report")
            continue
        cells, area, _ = read_cells(block_reports / "synth_stat.txt")
        summary = read_summary(block_reports / "lk_timing.txt")
        setup = summary["corners"].get("WC", {}).get("setup", (float("nan"), 0.0))
        macros = ", ".join(f"{number} x {name}" for name, number in summary["macros"].items()) or "none"
        print(f"{indent}  {block} ({count} instances): cells {cells}, area {area:.0f} um2, "
              f"setup WNS {setup[0]:.1f} ps, macros {macros}")
        paths = read_paths(block_reports / "lk_paths_WC.json")
        if paths:
            start, end, path_depth, slack = paths[0]
            print(f"{indent}    worst {slack:.1f} ps, depth {path_depth}, {start} -> {end}")
        print_blocks(block_reports, depth + 1)


def main():
    reports = Path(sys.argv[1])
    summary = read_summary(reports / "lk_timing.txt")
    corners, focus = summary["corners"], summary["focus"]
    print(f"report: {reports}")

    # Take the cells from the synthesis statistics, or from the floorplan when netlists were joined
    stat = reports / "synth_stat.txt"
    if stat.exists():
        cells, area, _ = read_cells(stat)
        print(f"  cells {cells} after synthesis, area {area:.0f} um2")
    parts = reports / "synth_parts.txt"
    if parts.exists():
        for line in parts.read_text().splitlines():
            part, cells = line.split()
            print(f"  cells {cells} after synthesis of {part}")
    print(f"  instances {summary.get('instances', 0)} in the floorplan, "
          f"registers {summary.get('registers', 0)}, latches {summary.get('latches', 0)}")
    macros = summary["macros"]
    print("  macros " + (", ".join(f"{count} x {name}" for name, count in macros.items()) or "none"))
    # List one copy of each generated instance
    for part, count in summary["parts"].items():
        if not re.search(r"\[[1-9][0-9]*\]", part):
            print(f"    {count:9d} cells in {part}")
    print(f"  timing after {summary['stage']}, in ps")
    print("    corner   setup WNS    setup TNS   hold WNS     hold TNS")
    for corner, checks in corners.items():
        setup, hold = checks["setup"], checks["hold"]
        print(f"    {corner:6s} {setup[0]:11.1f} {setup[1]:12.1f} {hold[0]:10.1f} {hold[1]:12.1f}")
    print("    corner  recovery WNS  removal WNS")
    for corner in corners:
        found = summary["async"].get(corner, {})
        if set(found) != set(ASYNC_CHECKS):
            print(f"report: no recovery or removal slack at {corner}")
            return 1
        print(f"    {corner:6s} " + " ".join(
            f"{'none' if found[check] is None else f'{found[check]:.1f}':>12s}" for check in ASYNC_CHECKS))
    for corner in corners:
        print_paths(f"worst setup paths at {corner}", read_paths(reports / f"lk_paths_{corner}.json"))
    for corner in corners:
        print_paths(f"worst hold paths at {corner}", read_paths(reports / f"lk_hold_{corner}.json"))
    print_paths("worst paths between registers at WC", read_paths(reports / "lk_internal_WC.json"))
    for name, count in focus:
        if count == "none":
            print(f"  focus {name}: no instances")
            continue
        print_paths(f"focus {name}, worst path in at WC", read_paths(reports / f"lk_focus_{name}_to.json"))
        print_paths(f"focus {name}, worst path in from a register at WC",
                    read_paths(reports / f"lk_focus_{name}_reg.json"))
        print_paths(f"focus {name}, worst path out at WC",
                    read_paths(reports / f"lk_focus_{name}_from.json"))
    print_blocks(reports)
    logs = Path(str(reports).replace("/reports/", "/logs/", 1))
    runs = read_runs(logs) if logs.is_dir() else []
    if runs:
        print("  flow steps, wall time and peak memory")
        for step, seconds, memory in runs:
            print(f"    {step:28s} {seconds:8.0f} s {memory:9.0f} MB")
    failing = [corner for corner, checks in corners.items() if checks["setup"][0] < 0]
    print("  setup " + (f"FAILS at {', '.join(failing)}" if failing else "met at every corner"))
    failing = [corner for corner, found in summary["async"].items()
               if found["recovery"] is not None and found["recovery"] < 0]
    print("  recovery " + (f"FAILS at {', '.join(failing)}" if failing else "met at every corner"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
