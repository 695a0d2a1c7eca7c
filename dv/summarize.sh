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
echo "$total_pass passed, $total_fail failed"
[[ "$total_fail" -eq 0 ]]
