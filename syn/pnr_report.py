#!/usr/bin/env python3
"""Layout summary of routed units."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ASYNC_CHECKS = ("recovery", "removal")


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    return path.read_text(errors="replace")


def read_summary(path):
    summary = {"macros": {}, "corners": {}, "async": {}}
    for line in read_text(path).splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("die", "core"):
            summary[fields[0]] = (float(fields[1]), float(fields[2]))
        elif fields[0] in ("cells", "physical", "unrouted", "antenna"):
            summary[fields[0]] = int(fields[1])
        elif fields[0] == "utilization":
            summary["utilization"] = float(fields[1])
        elif fields[0] == "macro":
            summary["macros"][fields[1]] = int(fields[2])
        elif fields[0] == "corner" and fields[2] in ASYNC_CHECKS:
            summary["async"][(fields[1], fields[2])] = None if fields[3] == "none" else float(fields[4])
        elif fields[0] == "corner":
            summary["corners"][(fields[1], fields[2])] = (float(fields[4]), float(fields[6]))
    for key in ("die", "core", "cells", "physical", "utilization", "unrouted", "antenna"):
        if key not in summary:
            raise Missing(f"no {key} in {path}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in summary["corners"]:
                raise Missing(f"no {check} slack at {corner} in {path}")
        for check in ASYNC_CHECKS:
            if (corner, check) not in summary["async"]:
                raise Missing(f"no {check} slack at {corner} in {path}")
    return summary


def read_metric(path, key):
    metrics = json.loads(read_text(path))
    if key not in metrics:
        raise Missing(f"no {key} in {path}")
    return metrics[key]


def read_drc(path):
    """Count the violations in the router's final DRC report."""
    return sum(1 for line in read_text(path).splitlines() if line.startswith("violation type"))


def read_skew(path):
    """Skew of clk_i in ps, or None where the unit has no clocked paths."""
    text = read_text(path)
    if "No launch/capture paths found" in text:
        return None
    numbers = re.findall(r"-?[0-9]+\.[0-9]+", text.split("Clock clk_i", 1)[-1])
    if "Clock clk_i" not in text or not numbers:
        raise Missing(f"no skew of clk_i in {path}")
    return float(numbers[-1])


def read_elapsed(logs):
    """Wall time in minutes and peak memory in GB over the flow's step logs."""
    seconds, memory = 0.0, 0.0
    for log in logs.glob("[0-9]_*.log"):
        for line in log.read_text(errors="replace").splitlines():
            found = re.search(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec.*Peak memory: ([0-9]+)KB", line)
            if found:
                step = 0.0
                for part in found.group(1).split(":"):
                    step = step * 60 + float(part)
                seconds += step
                memory = max(memory, int(found.group(2)) / 1024 / 1024)
    return seconds / 60, memory


def read_rtl_state(run):
    """Commit of the copied RTL and the unit's source files that differed from it."""
    lines = read_text(run / "rtl_state.txt").splitlines()
    commit = lines[0].split()[1][:12]
    changed = [line.split()[-1] for line in lines[1:]]
    sources = read_text(run / "sources.txt")
    return commit, [name for name in changed if f"/{name}" in sources]


def read_run(run):
    name = run.name
    reports = run / "reports" / "asap7" / name / "base"
    logs = run / "logs" / "asap7" / name / "base"
    result = read_summary(reports / "lk_pnr.txt")
    result["name"] = name
    result["drc"] = read_drc(reports / "5_route_drc.rpt")
    result["drc_metric"] = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    result["flow_antenna"] = read_metric(logs / "5_2_route.json",
                                         "detailedroute__antenna__violating__nets")
    result["skew"] = {(corner, check): read_skew(reports / f"lk_skew_{check}_{corner}.txt")
                      for corner in CORNERS for check in CHECKS}
    result["minutes"], result["memory"] = read_elapsed(logs)
    result["commit"], result["changed"] = read_rtl_state(run)
    return result


def failures(result):
    found = []
    if result["unrouted"]:
        found.append(f"{result['unrouted']} unrouted nets")
    if result["drc"] or result["drc_metric"]:
        found.append(f"{max(result['drc'], result['drc_metric'])} DRC violations")
    for (corner, check), (wns, _) in result["corners"].items():
        if wns < 0:
            found.append(f"{check} WNS {wns:.1f} ps at {corner}")
    for (corner, check), wns in result["async"].items():
        if wns is not None and wns < 0:
            found.append(f"{check} WNS {wns:.1f} ps at {corner}")
    return found


def async_text(result, check):
    return " / ".join("none" if result["async"][(corner, check)] is None
                      else f"{result['async'][(corner, check)]:.0f}" for corner in CORNERS)


def skew_text(skew):
    return "-" if skew is None else f"{skew:.1f}"


def print_run(result):
    die, core = result["die"], result["core"]
    macros = ", ".join(f"{count} x {name}" for name, count in result["macros"].items()) or "none"
    print(f"pnr: {result['name']}")
    print(f"  rtl at {result['commit']}, unit files changed from it: "
          f"{', '.join(result['changed']) or 'none'}")
    print(f"  die {die[0]:.1f} x {die[1]:.1f} um ({die[0] * die[1]:.0f} um2), "
          f"core {core[0]:.1f} x {core[1]:.1f} um, utilization {result['utilization']:.1f}%")
    print(f"  cells {result['cells']}, fill and tap cells {result['physical']}, macros {macros}")
    print(f"  unrouted nets {result['unrouted']}, DRC {result['drc']} "
          f"(router metric {result['drc_metric']}), antenna nets {result['antenna']} "
          f"(router metric {result['flow_antenna']})")
    print("  corner  setup WNS  setup TNS   hold WNS   hold TNS  setup skew  hold skew  (ps)")
    for corner in CORNERS:
        setup, hold = result["corners"][(corner, "setup")], result["corners"][(corner, "hold")]
        print(f"  {corner:6s} {setup[0]:10.1f} {setup[1]:10.1f} {hold[0]:10.1f} {hold[1]:10.1f} "
              f"{skew_text(result['skew'][(corner, 'setup')]):>11s} "
              f"{skew_text(result['skew'][(corner, 'hold')]):>10s}")
    print(f"  recovery WNS WC / BC {async_text(result, 'recovery')} ps, "
          f"removal WNS WC / BC {async_text(result, 'removal')} ps")
    print(f"  flow {result['minutes']:.0f} min, peak memory {result['memory']:.1f} GB")
    found = failures(result)
    print("  " + (f"FAILS: {'; '.join(found)}" if found else "closed: routed, no DRC, slack met at WC and BC"))


def print_table(results):
    print("| Run | Die (um) | Util. | Cells | Macros | Setup WNS WC / BC (ps) | Hold WNS WC / BC (ps) "
          "| Recovery WNS WC / BC (ps) | Removal WNS WC / BC (ps) | DRC | Antenna | Skew WC (ps) | Flow (min) "
          "| Closed |")
    print("|" + " --- |" * 14)
    for result in results:
        if "error" in result:
            print(f"| {result['name']} | no result | | | | | | | | | | | | no |")
            continue
        die, corners = result["die"], result["corners"]
        macros = sum(result["macros"].values())
        print(f"| {result['name']} | {die[0]:.0f} x {die[1]:.0f} | {result['utilization']:.0f}% "
              f"| {result['cells']:,} | {macros} "
              f"| {corners[('WC', 'setup')][0]:.0f} / {corners[('BC', 'setup')][0]:.0f} "
              f"| {corners[('WC', 'hold')][0]:.0f} / {corners[('BC', 'hold')][0]:.0f} "
              f"| {async_text(result, 'recovery')} | {async_text(result, 'removal')} "
              f"| {result['drc']} | {result['antenna']} | {skew_text(result['skew'][('WC', 'setup')])} "
              f"| {result['minutes']:.0f} | {'no' if failures(result) else 'yes'} |")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", type=Path, help="run folders of syn/synth.sh")
    parser.add_argument("--table", action="store_true", help="print one Markdown table")
    args = parser.parse_args()

    # Read every run, and fail on a missing report
    results, status = [], 0
    for run in args.runs:
        try:
            results.append(read_run(run.resolve()))
        except (Missing, ValueError, IndexError, json.JSONDecodeError) as error:
            results.append({"name": run.name, "error": str(error)})
            status = 1

    if args.table:
        print_table(results)
    for result in results:
        if "error" in result:
            print(f"pnr: {result['name']} FAILED, {result['error']}")
        elif not args.table:
            print_run(result)
    if status == 0 and any(failures(result) for result in results):
        status = 2
    return status


if __name__ == "__main__":
    sys.exit(main())
