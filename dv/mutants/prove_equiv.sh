#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original
set -euo pipefail
id=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${2:-$root/build/equiv}/$id
mkdir -p "$work"
export TMPDIR=/tmp

# Rebuild the mutated file from the table row
read -r file line old new < <(python3 - "$root/dv/mutants/mutants.csv" "$id" <<'PY'
import csv, sys
for row in csv.DictReader(open(sys.argv[1])):
    if row["id"] == sys.argv[2]:
        print(row["file"], row["line"], row["old"].replace(" ", "\x01"), row["new"].replace(" ", "\x01"))
PY
)
[[ -n "${file:-}" ]] || { echo "equiv: no row $id"; exit 1; }
old=${old//$'\x01'/ }
new=${new//$'\x01'/ }
top=$(basename "$file" .sv)
cp "$root/$file" "$work/gold.sv"
python3 - "$work/gold.sv" "$work/gate.sv" "$line" "$old" "$new" <<'PY'
import sys
gold, gate, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(gold).readlines()
assert lines[line - 1].strip() == old, "line gone"
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new + "\n"
open(gate, "w").writelines(lines)
PY
others=$(grep -v '^+' "$root/rtl/lk_hbmc_src.f" | grep -v "^$file\$" | sed "s|^|$root/|" | tr '\n' ' ')

# Compare the two modules with Yosys's sequential equivalence passes
echo "equiv: $id $file:$line ($top)"
cat > "$work/equiv.ys" <<YS
read_slang -D SYNTHESIS $others $work/gold.sv --top $top -I $root/rtl/common
hierarchy -top $top; flatten; rename $top gold
design -stash gold
read_slang -D SYNTHESIS $others $work/gate.sv --top $top -I $root/rtl/common
hierarchy -top $top; flatten; rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc; opt_clean; memory_map; opt -fast
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
YS
yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null
grep -E "Equivalence successfully proven" "$work/equiv.log"
