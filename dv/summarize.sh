#!/usr/bin/env bash
# Sum the results of the test targets
set -uo pipefail
results=$1
shift
known_file=$(dirname "$0")/known_failures.txt
total_pass=0
total_fail=0
total_known=0
for target in "$@"; do
  log="$results/$target.log"
  line=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -n 1)
  if [[ -z "$line" && -e "$results/$target.pass" ]]; then
    pass=1
    fail=0
  elif [[ -z "$line" ]]; then
    pass=0
    fail=1
  else
    pass=$(sed -E 's/^([A-Za-z]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$line")
    fail=$(sed -E 's/^([A-Za-z]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$line")
  fi

  # Count a target that exits non-zero with no failures as one failure
  if [[ -e "$results/$target.fail" && "$fail" -eq 0 ]]; then
    fail=1
  fi
  status=PASS
  [[ "$fail" -ne 0 ]] && status=FAIL

  # Accept the failure count that the known-issues list gives for this target (* for any count)
  known=$(awk -v t="$target" '$1 == t {print $2}' "$known_file" 2>/dev/null)
  if [[ "$fail" -ne 0 && -n "$known" && ( "$known" == "*" || "$fail" -eq "$known" ) ]]; then
    status=KNOWN
    total_known=$((total_known + fail))
    total_pass=$((total_pass + pass))
    printf '%-22s %s  %s\n' "$target" "$status" "$line"
    continue
  fi
  printf '%-22s %s  %s\n' "$target" "$status" "${line:-no result line}"
  if [[ "$fail" -ne 0 ]]; then
    echo "---- tail of $log"
    tail -n 25 "$log"
    echo "----"
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
done
[[ "$total_known" -ne 0 ]] && echo "known failures (listed in the known issues, not counted): $total_known"

# Show where the time went, per step and for the slowest targets, from the usage that run-% records
if compgen -G "$results/*.time" >/dev/null; then
  for file in "$results"/*.time; do
    name=$(basename "$file" .time)
    case $name in
      lint-*) step=lint ;;
      elab-*) step=elab ;;
      mutant-*) step=mutants ;;
      coverage) step=coverage ;;
      formal-*) step=formal ;;
      *) step=test ;;
    esac
    echo "$step $name $(cat "$file")"
  done > "$results/usage.txt"
  echo
  echo "step      targets  first start to last end  CPU s   largest process MB"
  awk '{ n[$1]++; cpu[$1] += $6; if (!($1 in first) || $3 < first[$1]) first[$1] = $3
         if ($4 > last[$1]) last[$1] = $4; if ($7 > memory[$1]) memory[$1] = $7
         if (start == "" || $3 < start) start = $3; if ($4 > end) end = $4; total += $6 }
       END { for (s in n) printf "%-9s %7d  %19d s  %7d  %7d\n", s, n[s], last[s] - first[s], cpu[s], memory[s]
             printf "%-9s %7d  %19d s  %7d\n", "all", NR, end - start, total }' "$results/usage.txt"
  echo
  echo "slowest targets                              wall s    CPU s  largest process MB"
  sort -k5,5nr "$results/usage.txt" | head -n 10 | awk '{ printf "%-42s %8d %8d %8d\n", $2, $5, $6, $7 }'

  # Replay the measured targets on 8 and 2 cores. Each target keeps its measured CPU time and its own
  # parallelism (CPU over wall, 1 to 4), running targets share the cores, and make starts ready targets in
  # the order they started here. A top-level test waits for its testbench, a mutant row for its own test,
  # and the full testbench waits for the reduced one when it started after the reduced one ended.
  echo
  python3 - "$results/usage.txt" "$(python3 "$(dirname "$0")/mutants/run.py" --list-tests 2>/dev/null)" <<'PYTHON'
import sys

targets = {}
for line in open(sys.argv[1]):
    step, name, start, end, wall, cpu, memory = line.split()
    targets[name] = (int(start), int(end), max(int(wall), 1), max(int(cpu), 1))
order = sorted(targets, key=lambda name: targets[name][0])
needs = {name: set() for name in targets}
for name in targets:
    for build in ("reduced", "full"):
        if name.startswith(f"tb-{build}-") and f"tb-build-{build}" in targets:
            needs[name].add(f"tb-build-{build}")
for pair in sys.argv[2].split():
    row, test = pair.split(":")
    if f"mutant-{row}" in targets and test in targets:
        needs[f"mutant-{row}"].add(test)
# A re-profiling verdict waits for the baseline and its own walk
for cls in ("1", "3"):
    name = f"tb-reduced-migrate-reprofile-class{cls}-s1"
    if name in targets:
        needs[name] |= {f"tb-reduced-migrate-reprofile-{part}-s1" for part in ("baseline", f"walk-class{cls}")} & targets.keys()
# make test and make ci build both testbenches before every other target
builds = {"tb-build-reduced", "tb-build-full"}
if builds <= targets.keys():
    for name in targets.keys() - builds:
        needs[name] |= builds
# The coverage merge waits for every test
if "coverage" in targets:
    needs["coverage"] = {name for name in targets
                         if not name.startswith(("lint-", "elab-", "mutant-", "formal-")) and name != "coverage"}
if {"tb-build-full", "tb-build-reduced"} <= targets.keys():
    if targets["tb-build-full"][0] >= targets["tb-build-reduced"][1]:
        needs["tb-build-full"].add("tb-build-reduced")
width = {name: min(4.0, max(1.0, cpu / wall)) for name, (_, _, wall, cpu) in targets.items()}
for cores in (8, 2):
    left = {name: float(targets[name][3]) for name in targets}
    waiting, running, finished, clock = list(order), [], set(), 0.0
    while waiting or running:
        for name in list(waiting):
            if len(running) < cores and needs[name] <= finished:
                running.append(name)
                waiting.remove(name)
        share = min(1.0, cores / sum(width[name] for name in running))
        step = min(left[name] / (width[name] * share) for name in running)
        clock += step
        for name in list(running):
            left[name] -= width[name] * share * step
            if left[name] < 1e-6:
                running.remove(name)
                finished.add(name)
    print(f"estimated wall time on {cores} cores: {clock:.0f} s")
PYTHON
fi

# Count the mutant rows by the outcome that each row's log ends with
mutant_logs=()
for target in "$@"; do
  [[ $target == mutant-* ]] && mutant_logs+=("$results/$target.log")
done
if [[ ${#mutant_logs[@]} -ne 0 ]]; then
  echo
  for log in "${mutant_logs[@]}"; do
    row=$(basename "$log" .log)
    line=$(grep -E "^mutants: ${row#mutant-} " "$log" 2>/dev/null | tail -n 1)
    echo "${line:-mutants: ${row#mutant-} no-result}"
  done | awk '{ status = $3; if (status == "killed") k++; else if (status == "proved") p++
                else if ($0 ~ /\(waived/) w++; else { s++; left = left " " $2 " (" status ")" } }
              END { printf "mutants: %d rows, %d killed, %d proved equivalent, %d waived, %d survived\n",
                      NR, k, p, w, s
                    if (s) print "mutants: not killed:" left }'
fi

echo "$total_pass passed, $total_fail failed"
[[ "$total_fail" -eq 0 ]]
