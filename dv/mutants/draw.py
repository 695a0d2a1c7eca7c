#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

from run import locate

# Fixed operator list: (name, pattern, replacement), tried in this order on each drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r"(?<![<>=])>=", ">"),
    ("lt-to-le", r"(?<![<\-=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|=])", "&"),
    ("xor-to-xnor", r"\^(?!~)", "~^"),
]

# A line that moves or transforms payload bits is data; every other logic line is control
DATA_WORDS = re.compile(
    r"data|syndrome|parity|strb|payload|slot|sideband|addr|row|col|mask|bits|flip|route|lane|word")

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"function|endfunction|task|end|begin|else\s*$|assert|\w+\s*:\s*assert|"
                  r"`LK_)|unused|\$error|\$display|\$fatal|\$stable|\$past|\$rose|\$fell|\$isunknown|\$onehot|\|->|\|=>|##")


def candidates(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            body = text.split("//")[0]
            if not body.strip() or SKIP.search(text):
                continue
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, body):
                    rows.append((number, text))
                    break
    return rows


def mutate(text, seed_index):
    body, _, comment = text.partition("//")
    applicable = [op for op in OPERATORS if re.search(op[1], body)]
    name, pattern, replacement = applicable[seed_index % len(applicable)]
    new_body = re.sub(pattern, replacement, body, count=1)
    new = new_body + ("//" + comment if comment else "")
    return name, new


def builds(row):
    # Elaborate the reduced build with slang, the lint and synthesis front end, with the row applied
    with open(row["file"]) as handle:
        lines = handle.readlines()
    index = locate(row, lines)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    folder = tempfile.mkdtemp(prefix="lk_mutant_")
    mutated = os.path.join(folder, os.path.basename(row["file"]))
    with open(mutated, "w") as handle:
        handle.writelines(lines)
    with open("rtl/lk_hbmc_src.f") as handle:
        sources = [mutated if text.strip() == row["file"] else text.strip() for text in handle if text.strip()]
    with open(os.path.join(folder, "files.f"), "w") as handle:
        handle.write("\n".join(sources) + "\n")
    result = subprocess.run(["slang", "-q", "--top", "lk_hbmc", "-GNUM_PORTS=2", "-GNUM_PCS=2",
                             "-f", os.path.join(folder, "files.f")], capture_output=True, text=True)
    shutil.rmtree(folder)
    errors = [text for text in (result.stdout + result.stderr).splitlines() if "error:" in text]
    return result.returncode == 0, errors


def shuffled(items, seed):
    # Draw with shuf so the order is reproducible from the seed alone
    data = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    source = f"/tmp/lk_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", f"--random-source={source}"], input=data, text=True,
                         capture_output=True, check=True).stdout.split()
    os.unlink(source)
    return [items[int(i)] for i in out]


def unique(lines):
    # Keep the first of several lines with the same text in a file, because one row covers them all
    seen = set()
    kept = []
    for path, number, text in lines:
        if (path, text.strip()) not in seen:
            seen.add((path, text.strip()))
            kept.append((path, number, text))
    return kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--replace", nargs="+", default=[],
                        help="rows of the unit whose line is gone, each replaced by a new row of its kind")
    parser.add_argument("--more", action="store_true",
                        help="add --count rows to a unit already drawn, on lines that carry no row yet")
    args = parser.parse_args()
    if args.count is None and not args.replace:
        sys.exit("draw: give --count for a new unit or --replace for gone rows")
    if args.more and args.replace:
        sys.exit("draw: --more and --replace are separate draws")

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = list(csv.DictReader(handle))
    drawn = any(row["unit"] == args.unit for row in existing)
    if drawn and not (args.replace or args.more):
        sys.exit(f"draw: unit {args.unit} already drawn; give --more to add rows to it")
    if args.more and not drawn:
        sys.exit(f"draw: unit {args.unit} has no rows yet; draw it without --more")

    # Drop only rows of this unit whose old text no longer occurs in their file, or whose fault does not build
    gone = []
    why = {}
    for ident in args.replace:
        row = next((r for r in existing if r["id"] == ident), None)
        if row is None or row["unit"] != args.unit:
            sys.exit(f"draw: {ident} is not a row of unit {args.unit}")
        present = False
        if os.path.exists(row["file"]):
            with open(row["file"]) as handle:
                present = locate(row, handle.readlines()) is not None
        why[ident] = f"its line is gone from {row['file']}"
        if present:
            ok, errors = builds(row)
            if ok:
                sys.exit(f"draw: the line of {ident} is still in {row['file']} and its fault builds; "
                         "only a gone line or a fault that does not build is redrawn")
            why[ident] = f"its fault does not elaborate ({errors[0].strip() if errors else 'slang failed'})"
        gone.append(row)
    existing = [row for row in existing if row not in gone]

    control, data = [], []
    for path in args.files:
        for number, text in candidates(path):
            (data if DATA_WORDS.search(text) else control).append((path, number, text))
    control = unique(shuffled(control, args.seed))
    data = unique(shuffled(data, args.seed + 1))

    # Skip lines that already carry a row, of any unit
    if gone or args.more:
        taken = {(row["file"], row["old"]) for row in existing}
        control = [c for c in control if (c[0], c[2].strip()) not in taken]
        data = [d for d in data if (d[0], d[2].strip()) not in taken]

    if gone:
        wanted_control = sum(row["kind"] == "control" for row in gone)
        picks = [("control", c) for c in control[:wanted_control]]
        picks += [("data", d) for d in data[:len(gone) - wanted_control]]
        if len(picks) < len(gone):
            sys.exit(f"draw: only {len(picks)} free lines for {len(gone)} rows")
    else:
        wanted_control = (args.count + 1) // 2
        picks = [("control", c) for c in control[:wanted_control]]
        picks += [("data", d) for d in data[:args.count - len(picks)]]
        if len(picks) < args.count:
            picks += [("control", c) for c in control[wanted_control:wanted_control + args.count - len(picks)]]
    for row in gone:
        print(f"draw: {row['id']} left the table, {why[row['id']]}")

    # Number new rows after the highest id, so that an id is never reused
    next_id = max([int(row["id"][1:]) for row in existing + gone] + [0]) + 1
    fields = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
    rows = list(existing)
    for index, (kind, (path, number, text)) in enumerate(picks):
        name, new = mutate(text, args.seed + index)
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "file": path,
                     "line": number, "operator": name, "old": text.strip(), "new": new.strip(),
                     "test": args.test})
        print(f"draw: M{next_id:02d} {path}:{number} {name}")
        next_id += 1
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
