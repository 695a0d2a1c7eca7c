#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original
set -euo pipefail
id=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${2:-$root/build/equiv}/$id
rm -rf "$work" && mkdir -p "$work"
export TMPDIR=/tmp

# Take the row, and the registers that equivalent.csv (or EQUIV_UNMATCHED for a new proof) leaves unmatched
python3 - "$root" "$id" "$work" <<'PY'
import csv, os, sys
root, ident, work = sys.argv[1:]
row = next((r for r in csv.DictReader(open(f"{root}/dv/mutants/mutants.csv")) if r["id"] == ident), None)
if row is None:
    sys.exit(f"equiv: no row {ident}")
proof = next((r for r in csv.DictReader(open(f"{root}/dv/mutants/equivalent.csv")) if r["id"] == ident), {})
lines = open(f"{root}/{row['file']}").readlines()
index = int(row["line"]) - 1
if index >= len(lines) or lines[index].strip() != row["old"]:
    # Follow a line that moved, when its text is still there exactly once
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) != 1:
        sys.exit(f"equiv: the line of {ident} is gone from {row['file']}")
    index = matches[0]
open(f"{work}/gold.sv", "w").writelines(lines)
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + row["new"] + "\n"
open(f"{work}/gate.sv", "w").writelines(lines)
unmatched = proof.get("unmatched") or os.environ.get("EQUIV_UNMATCHED", "")
open(f"{work}/unmatched.txt", "w").write("\n".join(unmatched.split()) + "\n")
open(f"{work}/row.txt", "w").write(f"{row['file']} {index + 1} {os.path.basename(row['file'])[:-3]}\n")
PY
read -r file line top < "$work/row.txt"
others=$(grep -v '^+' "$root/rtl/lk_hbmc_src.f" | grep -v "^$file\$" | sed "s|^|$root/|" | tr '\n' ' ')

# Take the register-file macro as a black box. Gold and gate keep the same instances, and a macro whose
# inputs are proven equal gives equal outputs.
cat > "$work/macro.v" <<'V'
(* blackbox *)
module fakeregfile_64x64 (
    input wclk, input wen_in, input [5:0] waddr_in, input [63:0] wdata_in, input [63:0] wmask_in,
    input rclk, input ren_in, input [5:0] raddr_in, output [63:0] rdata_out
);
endmodule
V

# Compare the two modules with Yosys's sequential equivalence passes. A register named in unmatched.txt
# gets no equivalence point of its own, so only what it drives has to match.
echo "equiv: $id $file:$line ($top), unmatched: $(tr '\n' ' ' < "$work/unmatched.txt")"
cat > "$work/equiv.ys" <<YS
read_slang -D SYNTHESIS $others $work/macro.v $work/gold.sv --top $top -I $root/rtl/common
hierarchy -top $top; flatten; rename $top gold
design -stash gold
read_slang -D SYNTHESIS $others $work/macro.v $work/gate.sv --top $top -I $root/rtl/common
hierarchy -top $top; flatten; rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc; opt_clean; memory_map; opt -fast
async2sync
equiv_make -blacklist $work/unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
YS
start=$SECONDS
if yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null 2>&1; then
  grep -E "Equivalence successfully proven" "$work/equiv.log"
  echo "equiv: $id proved in $((SECONDS - start)) s"
else
  grep -E "unproven|Found [0-9]+ unproven|ERROR" "$work/equiv.log" | head -20
  echo "equiv: $id NOT proved, see $work/equiv.log"
  exit 1
fi
