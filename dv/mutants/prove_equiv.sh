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
sys.path.insert(0, f"{root}/dv/mutants")
from run import locate
index = locate(row, lines)
if index is None:
    sys.exit(f"equiv: the line of {ident} is gone from {row['file']} or found more than once")
open(f"{work}/gold.sv", "w").writelines(lines)
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + row["new"] + "\n"
open(f"{work}/gate.sv", "w").writelines(lines)
unmatched = proof.get("unmatched") or os.environ.get("EQUIV_UNMATCHED", "")
open(f"{work}/unmatched.txt", "w").write("\n".join(unmatched.split()) + "\n")
method = proof.get("method") or os.environ.get("EQUIV_METHOD", "passes")
if method not in ("cut", "passes"):
    sys.exit(f"equiv: unknown method {method} for {ident}")
open(f"{work}/method.txt", "w").write(method + "\n")
open(f"{work}/guard.txt", "w").write((proof.get("guard") or os.environ.get("EQUIV_GUARD", "")) + "\n")
open(f"{work}/gate_flags.txt", "w").write((proof.get("gate_flags") or os.environ.get("EQUIV_GATE_FLAGS", "")) + "\n")
undef = proof.get("undef") or os.environ.get("EQUIV_UNDEF", "")
if undef not in ("", "anyseq") or (undef and method != "cut"):
    sys.exit(f"equiv: undefined values {undef} of {ident} need the cut method and are empty or anyseq")
open(f"{work}/undef.txt", "w").write(undef + "\n")

# Mark a line that only simulation reads, inside an `ifndef SYNTHESIS branch or the `else of an `ifdef SYNTHESIS
branches = []
for text in lines[:index]:
    words = text.split()
    if words and words[0] in ("`ifdef", "`ifndef"):
        branches.append([words[1:2] == ["SYNTHESIS"], words[0] == "`ifdef"])
    elif words and words[0] == "`else" and branches:
        branches[-1][1] = not branches[-1][1]
    elif words and words[0] == "`endif" and branches:
        branches.pop()
checker = any(synthesis and not when_defined for synthesis, when_defined in branches)
region = "checker" if checker else "design"
open(f"{work}/row.txt", "w").write(f"{row['file']} {index + 1} {os.path.basename(row['file'])[:-3]} {region}\n")
PY
read -r file line top region < "$work/row.txt"
read -r method < "$work/method.txt"
read -r gate_flags < "$work/gate_flags.txt" || true
read -r undef < "$work/undef.txt" || true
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

# Elaborate both sides without source locations, which name each side's own file
# A row can relax a check of slang for the mutant side only (gate_flags), for a fault that indexes past
# the end of an array, which the original never does.
flags_of() { if [ "$1" = gate ]; then echo "$gate_flags"; fi; }
for side in gold gate; do
  yosys -q -p "read_slang -D SYNTHESIS $others $work/macro.v $work/$side.sv --top $top -I $root/rtl/common $(flags_of $side)
    hierarchy -top $top; proc; write_rtlil $work/$side.full.il; opt_clean -purge
    attrmap -remove src; attrmap -modattr -remove src; rename $top netlist; write_rtlil $work/$side.il" \
    >"$work/$side.netlist.log" 2>&1 || { echo "equiv: $id $side does not elaborate"; exit 1; }
done

# Refuse a design line that the elaboration does not reach, such as one in a generate branch that the
# default parameters leave out, because neither comparison below would then see the fault. A line inside a
# procedural block counts as reached when the block is, because a block's flops carry only its first line.
if [ "$region" = design ] && ! python3 - "$work/gold.full.il" "$work/gold.sv" "$line" <<'PY'
import re, sys
netlist, source, line = open(sys.argv[1]).read(), open(sys.argv[2]).readlines(), int(sys.argv[3])
reached = set()
for first, last in re.findall(r"gold\.sv:(\d+)\.\d+(?:-(\d+)\.\d+)?", netlist):
    reached.update(range(int(first), int(last or first) + 1))
if line in reached:
    sys.exit(0)

# Take the header of a generate loop as reached when any line of its body is
header = source[line - 1]
if header.lstrip().startswith("for (genvar"):
    indent = len(header) - len(header.lstrip())
    last = line
    while last < len(source) and (not source[last].strip() or
                                  len(source[last]) - len(source[last].lstrip()) > indent):
        last += 1
    sys.exit(0 if reached & set(range(line + 1, last + 2)) else 1)

# Walk out through the enclosing lines, which have less indentation, to the procedural block, and take
# it as reached when its first line or any line of its body is
depth = len(source[line - 1]) - len(source[line - 1].lstrip())
for number in range(line - 1, 0, -1):
    text = source[number - 1]
    if not text.strip() or text.lstrip().startswith("//"):
        continue
    indent = len(text) - len(text.lstrip())
    if indent < depth:
        depth = indent
        if text.lstrip().startswith("always"):
            last = number
            while last < len(source) and (not source[last].strip() or
                                          len(source[last]) - len(source[last].lstrip()) > indent):
                last += 1
            sys.exit(0 if reached & set(range(number, last + 2)) else 1)
sys.exit(1)
PY
then
  echo "equiv: $id NOT proved, line $line of $file is not elaborated with the module's default parameters"
  exit 1
fi

# Take the two sides as equivalent when their netlists after removing unread logic are the same. That
# holds for a line that only simulation reads and for logic that reaches only an assertion.
if cmp -s "$work/gold.il" "$work/gate.il"; then
  echo "equiv: $id proved, the elaborated netlists are the same ($region line)"
  exit 0
fi

# Free every undefined bit of both sides in each cycle (undef anyseq), before any pass can fold it, so that
# a pass holds for every value that an undefined read can give. Note that the frontend already makes an
# arithmetic result with an undefined operand wholly undefined, as the language does, and that the
# original's own undefined bits are free as well, so a failure may come from either side.
# Keep every register through the cut, because a register read only by a now undefined expression would
# otherwise leave one side alone.
free_undef=
release_registers=
if [ "$undef" = anyseq ]; then
  free_undef="setundef -anyseq; setattr -set keep 1 t:\$*dff*;"
  release_registers="setattr -unset keep t:\$*dff*;"
fi

# Cut both sides at their registers and register-file macros, and compare them as combinational logic
# with SAT (method cut). Each register becomes an input for its output and outputs for its next value,
# clock, reset and reset value, and each macro an input for its read data and outputs for its inputs.
# Equal outputs mean equal next states from equal states, so the sides match from reset. This takes
# seconds where the equivalence passes below take tens of minutes, because every point of those runs
# its own SAT problem over its whole input cone.
if [ "$method" = cut ]; then
  start=$SECONDS
  echo "equiv: $id $file:$line ($top), registers cut, unmatched: $(tr '\n' ' ' < "$work/unmatched.txt")${undef:+, undefined bits $undef}"
  for side in gold gate; do
    yosys -q -l "$work/$side.cut.log" -p "read_slang -D SYNTHESIS $others $work/macro.v $work/$side.sv --top $top -I $root/rtl/common $(flags_of $side)
      hierarchy -top $top; proc; flatten; $free_undef memory_map; opt_dff -nodffe -nosdff; opt_clean; splitnets -driver; $release_registers
      expose -dff -evert -evert-dff -sep @; opt_clean
      select -assert-none t:\$*dff* t:\$*latch* t:\$mem* t:\$fsm
      select -assert-none c:* t:\$* %d
      rename $top $side; attrmap -remove src; select $side; write_rtlil -selected $work/$side.cut.il" \
      >/dev/null 2>&1 || { echo "equiv: $id NOT proved, $side cannot be cut at its registers, see $work/$side.cut.log"; exit 1; }
  done

  # Write the checks. A register named unmatched keeps its reset value out of the first check. The
  # second check holds every register that rst_ni resets at its own side's reset value, which is the
  # state during reset and in the first cycle after it, and leaves the other registers and the macro
  # read data free but the same on both sides. Equal outputs and next states there mean that the sides
  # are in the same state one cycle after reset, and the first check carries that on. A register whose
  # output has several names (rec_valid_q and rec_valid_o) is cut once for each, so list every name.
  python3 - "$work" <<'PY' || exit 1
import re, sys
work = sys.argv[1]
unmatched = open(f"{work}/unmatched.txt").read().split()

def rewrite(side, tie):
    text = open(f"{work}/{side}.cut.il").read()
    ports = set(re.findall(r"^\s*wire .*?(?:input|output) \d+ (\\\S+)$", text, re.M))
    names = {p[1:-2] for p in ports if p.endswith("@v")}

    # Refuse an unmatched register with a second name, because the other side would read its value there
    aliased = set(re.findall(r"^  connect \\(\S+)@d \\(\S+)@d$", text, re.M))
    for name in unmatched:
        if any(name in pair for pair in aliased):
            sys.exit(f"equiv: unmatched register {name} of {side} has a second name")
        if name not in names:
            sys.exit(f"equiv: unmatched register {name} of {side} is not a register with a reset")
        text = re.sub(r"^(\s*wire .*?)output \d+ (\\" + re.escape(name) + r"@v)$", r"\1\2", text, flags=re.M)
    if tie:
        # Tie only the registers that rst_ni resets, and leave any other register free
        resets = set(re.findall(r"cell \$(?:not|logic_not) \S+\n(?:\s+parameter .*\n)*\s+connect \\A \\rst_ni\n"
                                r"\s+connect \\Y \\(\S+)@r\n", text))
        for name in unmatched:
            if name not in resets:
                sys.exit(f"equiv: unmatched register {name} of {side} is not reset by rst_ni")
        print(f"equiv: {side} starts {len(names & resets)} registers at their reset values, "
              f"{len(names - resets)} other registers with a reset stay free")
        links = []
        for name in sorted(names & resets):
            text = re.sub(r"^(\s*wire .*?)input \d+ (\\" + re.escape(name) + r"@q)$", r"\1\2", text, flags=re.M)
            links.append(f"  connect \\{name}@q \\{name}@v\n")
        text = re.sub(r"^end$", lambda match: "".join(links) + "end", text, count=1, flags=re.M)
    return text

guard = open(f"{work}/guard.txt").read().strip()
for check, tie in [("step", False)] + ([("reset", True)] if unmatched and not guard else []):
    for side in ("gold", "gate"):
        open(f"{work}/{side}.{check}.il", "w").write(rewrite(side, tie))
if not guard:
    sys.exit(0)

# Write the guard check, in which the unmatched registers are free on the mutant side
def ports(side):
    text = open(f"{work}/{side}.step.il").read()
    found = re.findall(r"^\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$", text, re.M)
    return {name: (direction, int(width or 1)) for width, direction, name in found}

gold, gate = ports("gold"), ports("gate")
if gold != gate:
    sys.exit("equiv: the two sides have different registers or ports")
registers = {name[:-2] for name in gold if name.endswith("@q")}

# Refuse a guard that reads an input or an unmatched register, because it must have the same value on
# both sides
for name in re.findall(r"(?<!['\w])([A-Za-z_]\w*)", guard):
    if name not in registers or name in unmatched:
        sys.exit(f"equiv: guard name {name} is not a matched register")

def condition(suffix, prefix=""):
    def swap(match):
        name = match.group(1)
        if name not in registers:
            return name
        if suffix == "@v" and f"{name}@v" not in gold:
            sys.exit(f"equiv: guard register {name} has no reset")
        return f"\\{prefix}{name}{suffix} "
    return "(" + re.sub(r"(?<!['\w])([A-Za-z_]\w*)", swap, guard) + ")"

lines = ["module guard_check (" + ", ".join(
    [f"\\{name} " for name, (direction, _) in gold.items() if direction == "input"] +
    [f"\\{name}@gate " for name in unmatched]) + ");"]
for name, (direction, width) in gold.items():
    if direction == "input":
        lines.append(f"  input [{width - 1}:0] \\{name} ;")
for name in unmatched:
    lines.append(f"  input [{gold[name + '@q'][1] - 1}:0] \\{name}@gate ;")
for side in ("gold", "gate"):
    for name, (direction, width) in gold.items():
        if direction == "output":
            lines.append(f"  wire [{width - 1}:0] \\{side}:{name} ;")
    connections = []
    for name, (direction, _) in gold.items():
        if direction == "input":
            source = f"{name[:-2]}@gate" if side == "gate" and name[:-2] in unmatched and name.endswith("@q") else name
            connections.append(f"    .\\{name} (\\{source} )")
        else:
            connections.append(f"    .\\{name} (\\{side}:{name} )")
    lines.append(f"  {side} u_{side} (\n" + ",\n".join(connections) + "\n  );")
lines.append("  always @* begin")
lines.append(f"    assume ({condition('@q')});")
for name, (direction, _) in gold.items():
    if direction != "output":
        continue
    same = f"\\gold:{name}  == \\gate:{name} "
    if name[:-2] in unmatched and name.endswith("@d"):
        same = f"{same} || {condition('@d', 'gold:')}"
    lines.append(f"    assert ({same});")
lines.append("  end")
lines.append("endmodule")
open(f"{work}/guard_check.v", "w").write("\n".join(lines) + "\n")

# Check the guard on the reset values without the assumption, which would make an unsatisfiable guard pass
inputs = [name for name, (direction, _) in gold.items() if direction == "input"]
start = ["module guard_start (" + ", ".join(f"\\{name} " for name in inputs) + ");"]
start += [f"  input [{gold[name][1] - 1}:0] \\{name} ;" for name in inputs]
start += [f"  wire [{width - 1}:0] \\gold:{name} ;" for name, (direction, width) in gold.items()
          if direction == "output"]
start.append("  gold u_gold (\n" + ",\n".join(
    f"    .\\{name} (\\{name if direction == 'input' else 'gold:' + name} )"
    for name, (direction, _) in gold.items()) + "\n  );")
start.append(f"  always @* assert ({condition('@v', 'gold:')});")
start.append("endmodule")
open(f"{work}/guard_start.v", "w").write("\n".join(start) + "\n")
PY
  checks=step
  if grep -q . "$work/unmatched.txt"; then checks="step reset"; fi
  if grep -q . "$work/guard.txt"; then checks="step start guard"; fi
  for check in $checks; do
    # Run proc on the guard checks, because without it the enables of their assume and asserts stay free
    if [ "$check" = start ]; then
      script="read_rtlil $work/gold.step.il; read_verilog -formal $work/guard_start.v
        hierarchy -top guard_start; proc; flatten; chformal -lower; opt -fast; sat -verify -prove-asserts guard_start"
    elif [ "$check" = guard ]; then
      script="read_rtlil $work/gold.step.il; read_rtlil $work/gate.step.il; read_verilog -formal $work/guard_check.v
        hierarchy -top guard_check; proc; flatten; chformal -lower; opt -fast; sat -verify -prove-asserts -set-assumes guard_check"
    else
      script="read_rtlil $work/gold.$check.il; read_rtlil $work/gate.$check.il
        miter -equiv -flatten -make_assert gold gate miter; hierarchy -top miter; opt -fast
        sat -verify -prove-asserts miter"
    fi
    if ! yosys -q -l "$work/$check.log" -p "$script" >/dev/null 2>&1; then
      grep -E "ERROR|FAIL|model found" "$work/$check.log" | head -5
      echo "equiv: $id NOT proved in the $check check, see $work/$check.log"
      exit 1
    fi
    echo "equiv: $id $check check passed, $(grep -o 'Imported [0-9]* cells' "$work/$check.log")"
  done
  echo "equiv: $id proved in $((SECONDS - start)) s"
  exit 0
fi

# Compare the two modules with Yosys's sequential equivalence passes. A register named in unmatched.txt
# gets no equivalence point of its own, so only what it drives has to match. Merge the logic that is the
# same on both sides first, which leaves the SAT proofs to the cone of the fault.
# Run a one-step induction over every point before the per-point passes, because equiv_simple takes
# hours on a module of tens of thousands of points (lk_defect_march). Leave the register-file macros out
# of the inductions, which have no model of them. Both sides' macros drive the same wire, so their read
# data is one free value per cycle, and the points on their inputs are proved like any other.
echo "equiv: $id $file:$line ($top), unmatched: $(tr '\n' ' ' < "$work/unmatched.txt")"
cat > "$work/equiv.ys" <<YS
read_slang -D SYNTHESIS $others $work/macro.v $work/gold.sv --top $top -I $root/rtl/common
hierarchy -top $top; flatten; rename $top gold
design -stash gold
read_slang -D SYNTHESIS $others $work/macro.v $work/gate.sv --top $top -I $root/rtl/common $gate_flags
hierarchy -top $top; flatten; rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc; opt_clean; memory_map; opt -fast
async2sync
equiv_make -blacklist $work/unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_induct -seq 1 t:fakeregfile_64x64 %n
equiv_simple -seq 3
equiv_induct -seq 3 t:fakeregfile_64x64 %n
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
