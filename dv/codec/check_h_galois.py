#!/usr/bin/env python3
# OLS H-matrix cross-check with galois
import ast
import math
import re
import sys
from pathlib import Path

try:
    import galois
    import numpy as np
except ImportError as missing:
    print(f"hgalois: FAIL: python package {missing.name} is missing")
    print("  install it with: python3 -m pip install galois")
    print("0 passed, 1 failed")
    sys.exit(1)

ROOT = Path(__file__).resolve().parents[2]
H_PKG = ROOT / "rtl/ecc/lk_ols_h_pkg.sv"
LK_PKG = ROOT / "rtl/pkg/lk_pkg.sv"

M = 16
GROUPS = 8
ROWS = 128
BITS = 256


class ParseError(Exception):
    pass


def fail(message):
    print(f"hgalois: FAIL: {message}")
    print("0 passed, 1 failed")
    sys.exit(1)


# Reference matrix from galois
def galois_h():
    GF = galois.GF(2**4, irreducible_poly="x^4 + x + 1")
    if GF.irreducible_poly != galois.Poly.Degrees([4, 1, 0]):
        raise RuntimeError(f"galois field uses {GF.irreducible_poly}")
    x = GF(2)
    i = GF(np.repeat(np.arange(M), M))
    j = GF(np.tile(np.arange(M), M))
    bit = 16 * np.arange(M).repeat(M) + np.tile(np.arange(M), M)
    h = np.zeros((ROWS, BITS), dtype=np.uint8)
    for group in range(GROUPS):
        if group == 0:
            s = np.array(i, dtype=int)
        elif group == 1:
            s = np.array(j, dtype=int)
        else:
            s = np.array(x ** (group - 2) * i + j, dtype=int)
        h[M * group + s, bit] = 1
    return h


def structure_errors(h):
    errors = []
    if not (h.sum(axis=1) == M).all():
        errors.append("a row does not cover exactly 16 data bits")
    for group in range(GROUPS):
        if not (h[M * group : M * (group + 1)].sum(axis=0) == 1).all():
            errors.append(f"a data bit is not in exactly one row of group {group}")
    shared = h.T.astype(int) @ h.astype(int)
    np.fill_diagonal(shared, 0)
    if shared.max() > 1:
        errors.append("two data bits share more than one row")
    return errors


# SystemVerilog constant parsing
def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


OPERATORS = {
    ast.Add: lambda a, b: a + b,
    ast.Sub: lambda a, b: a - b,
    ast.Mult: lambda a, b: a * b,
    ast.Div: lambda a, b: a // b,
    ast.FloorDiv: lambda a, b: a // b,
    ast.Mod: lambda a, b: a % b,
    ast.LShift: lambda a, b: a << b,
    ast.RShift: lambda a, b: a >> b,
    ast.Pow: lambda a, b: a**b,
}


def evaluate(expr, names):
    text = re.sub(r"\b\w+::", "", expr.strip())
    text = re.sub(r"\$clog2\s*\(", "clog2(", text)
    text = re.sub(r"(\d*)'[dD]\s*(\d+)", r"\2", text)

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in names:
            return names[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -walk(node.operand)
        is_clog2 = isinstance(node, ast.Call) and getattr(node.func, "id", "") == "clog2"
        if is_clog2 and len(node.args) == 1:
            return max(0, (walk(node.args[0]) - 1).bit_length())
        raise ParseError(f"cannot evaluate '{expr.strip()}'")

    try:
        return walk(ast.parse(text, mode="eval"))
    except SyntaxError:
        raise ParseError(f"cannot evaluate '{expr.strip()}'") from None


def integer_params(text, names):
    pattern = (
        r"\b(?:localparam|parameter)\s+(?:int\s+unsigned\s+|int\s+|integer\s+)?"
        r"(\w+)\s*=\s*([^;]+);"
    )
    for name, expr in re.findall(pattern, text):
        try:
            names[name] = evaluate(expr, names)
        except (ParseError, ZeroDivisionError):
            pass
    return names


def parse_dims(text, names):
    dims = []
    for body in re.findall(r"\[([^\]]+)\]", re.sub(r"\b\w+::", "", text)):
        if ":" in body:
            left, right = body.split(":", 1)
            dims.append((evaluate(left, names), evaluate(right, names)))
        else:
            dims.append((0, evaluate(body, names) - 1))
    return dims


def typedefs(text, names):
    table = {}
    pattern = r"\btypedef\s+(?:logic|bit)\s+((?:\[[^\]]+\]\s*)+)(\w+)\s*;"
    for dims, name in re.findall(pattern, text):
        table[name] = parse_dims(dims, names)
    return table


TOKEN = re.compile(
    r"\s*(?:(?P<pattern>'\{)|(?P<open>\{)|(?P<close>\})|(?P<comma>,)"
    r"|(?P<literal>\d*\s*'[sS]?[hHbBdDoO]\s*[0-9a-fA-FxXzZ_?]+|'[01]|\d+)|(?P<other>\S))"
)


def tokenize(text):
    tokens = []
    for match in TOKEN.finditer(text):
        kind = match.lastgroup
        if kind == "other":
            raise ParseError(f"unexpected '{match.group(kind)}' in the constant value")
        tokens.append((kind, match.group(kind).replace(" ", "")))
    return tokens


def parse_value(tokens, pos=0):
    kind, text = tokens[pos]
    if kind in ("pattern", "open"):
        items = []
        pos += 1
        # Replication {N{...}}
        if kind == "open" and tokens[pos][0] == "literal" and tokens[pos + 1][0] == "open":
            count = literal(tokens[pos][1])[1]
            inner, pos = parse_value(tokens, pos + 1)
            if tokens[pos][0] != "close":
                raise ParseError("unterminated replication")
            return ("repl", count, inner), pos + 1
        while True:
            item, pos = parse_value(tokens, pos)
            items.append(item)
            if tokens[pos][0] == "comma":
                pos += 1
            elif tokens[pos][0] == "close":
                return (kind, items), pos + 1
            else:
                raise ParseError(f"unexpected '{tokens[pos][1]}' in a list")
    if kind == "literal":
        return ("literal", *literal(text)), pos + 1
    raise ParseError(f"unexpected '{text}' in the constant value")


def literal(text):
    if text in ("'0", "'1"):
        return ("fill", int(text[1]))
    if "'" not in text:
        return (None, int(text))
    width, rest = text.split("'", 1)
    rest = rest.lstrip("sS")
    base = {"h": 16, "b": 2, "d": 10, "o": 8}[rest[0].lower()]
    digits = rest[1:].replace("_", "")
    if re.search(r"[xXzZ?]", digits):
        raise ParseError(f"literal {text} has x or z digits")
    return (int(width) if width else None, int(digits, base))


def value_bits(node, width):
    kind = node[0]
    if kind == "literal":
        size, value = node[1], node[2]
        if size == "fill":
            return (1 << width) - 1 if value else 0, width
        if width is not None and value >> width:
            raise ParseError(f"literal wider than the {width} bits it fills")
        return value, width if width is not None else size
    if kind == "repl":
        inner, inner_width = value_bits(node[2], None)
        value = 0
        for _ in range(node[1]):
            value = (value << inner_width) | inner
        return value, inner_width * node[1]
    if kind == "open":
        value, total = 0, 0
        for item in node[1]:
            item_value, item_width = value_bits(item, None)
            if item_width is None:
                raise ParseError("unsized literal in a concatenation")
            value = (value << item_width) | item_value
            total += item_width
        return value, total
    raise ParseError("an assignment pattern where a packed value is expected")


def fill(node, dims, out, prefix=()):
    size = abs(dims[0][0] - dims[0][1]) + 1
    step = -1 if dims[0][0] > dims[0][1] else 1
    low = min(dims[0])
    if node[0] == "pattern":
        if len(node[1]) != size:
            raise ParseError(f"pattern of {len(node[1])} items for a dimension of {size}")
        for k, item in enumerate(node[1]):
            index = dims[0][0] + step * k - low
            if len(dims) == 1:
                out[prefix + (index,)] = value_bits(item, 1)[0] & 1
            else:
                fill(item, dims[1:], out, prefix + (index,))
        return

    # Packed value: the first index of every dimension holds the most significant bit
    width = int(np.prod([abs(a - b) + 1 for a, b in dims]))
    value, got = value_bits(node, width)
    if got > width:
        raise ParseError(f"value of {got} bits for {width} bits")
    position = width - 1
    for index in np.ndindex(*[abs(a - b) + 1 for a, b in dims]):
        real = tuple(
            (a + (-1 if a > b else 1) * k) - min(a, b) for (a, b), k in zip(dims, index)
        )
        out[prefix + real] = (value >> position) & 1
        position -= 1


def constants(text, names, types):
    found = []
    pattern = re.compile(r"\b(?:localparam|parameter)\s+([^=;]+?)\s*=\s*([^;]+);", re.S)
    for lhs, rhs in pattern.findall(text):
        lhs = lhs.strip()
        head = re.match(r"(?:(logic|bit|\w+)\s+)?(?:(?:signed|unsigned)\s+)?", lhs)
        kind = head.group(1)
        rest = lhs[head.end():]
        named = re.match(r"((?:\[[^\]]+\]\s*)*)(\w+)\s*((?:\[[^\]]+\]\s*)*)$", rest)
        if not named or kind in ("int", "integer", None) and not named.group(1):
            continue
        packed = parse_dims(named.group(1), names)
        if kind not in ("logic", "bit", None):
            if kind not in types:
                continue
            packed = types[kind] + packed
        dims = parse_dims(named.group(3), names) + packed
        if dims:
            found.append((named.group(2), dims, rhs))
    return found


# How a constant of these dimensions holds the H-matrix, None when it cannot
def layout_of(sizes):
    if math.prod(sizes) == ROWS * BITS:
        if len(sizes) == 1:
            return "flat"
        splits = []
        for k in range(1, len(sizes)):
            head = math.prod(sizes[:k])
            if head == ROWS:
                splits.append("rows first")
            elif head == BITS:
                splits.append("data bits first")
        if len(splits) != 1:
            raise ParseError(f"cannot tell rows from data bits in dimensions {sizes}")
        return splits[0]
    if len(sizes) == 3 and sizes[:2] == [BITS, GROUPS]:
        return "row list per data bit"
    if len(sizes) == 3 and sizes[:2] == [ROWS, M]:
        return "data-bit list per row"
    return None


def as_matrix(name, dims, rhs, kind):
    sizes = [abs(a - b) + 1 for a, b in dims]
    out = np.zeros(sizes, dtype=np.uint8)
    tokens = tokenize(rhs)
    node, pos = parse_value(tokens)
    if pos != len(tokens):
        raise ParseError(f"trailing text after the value of {name}")
    fill(node, dims, out)

    if kind in ("flat", "rows first"):
        return out.reshape(ROWS, BITS)
    if kind == "data bits first":
        return out.reshape(BITS, ROWS).T

    # Lists of row or data-bit numbers
    weights = 1 << np.arange(sizes[2])
    if dims[2][0] < dims[2][1]:
        weights = weights[::-1]
    entries = (out.astype(int) * weights).sum(axis=2)
    h = np.zeros((ROWS, BITS), dtype=np.uint8)
    if kind == "row list per data bit":
        for bit in range(BITS):
            for group in range(GROUPS):
                # Four-bit entries are the index within the group
                row = entries[bit, group] + (M * group if sizes[2] == 4 else 0)
                if row >= ROWS:
                    raise ParseError(f"{name} names row {row}")
                h[row, bit] = 1
    else:
        for row in range(ROWS):
            for bit in entries[row]:
                if bit >= BITS:
                    raise ParseError(f"{name} names data bit {bit}")
                h[row, bit] = 1
    return h


def main():
    package = Path(sys.argv[1]) if len(sys.argv) > 1 else H_PKG
    passed = 0

    # Reference from galois
    try:
        reference = galois_h()
    except Exception as error:
        fail(f"galois could not build the reference: {error}")
    errors = structure_errors(reference)
    if errors:
        fail("galois reference: " + "; ".join(errors))
    print(f"hgalois: galois {galois.__version__} built the 128 x 256 H-matrix over GF(2^4)")
    passed += 1

    # Constants from the package
    for path in (package, LK_PKG):
        if not path.is_file():
            fail(f"{path} is missing")
    pkg_text = strip_comments(LK_PKG.read_text())
    text = strip_comments(package.read_text())
    names = integer_params(pkg_text, {})
    names = integer_params(text, names)
    types = typedefs(pkg_text, names)
    types.update(typedefs(text, names))

    checked = 0
    failed = 0
    try:
        found = constants(text, names, types)
        tables = [(n, d, r, layout_of([abs(a - b) + 1 for a, b in d])) for n, d, r in found]
    except ParseError as error:
        fail(f"cannot parse {package.name}: {error}")
    for name, dims, rhs, layout in tables:
        sizes = [abs(a - b) + 1 for a, b in dims]
        if layout is None:
            print(f"hgalois: {name} {sizes} is not an H-matrix table, skipped")
            continue
        try:
            h = as_matrix(name, dims, rhs, layout)
        except (ParseError, KeyError, IndexError, ValueError) as error:
            fail(f"cannot parse {name} in {package.name}: {error}")
        checked += 1
        diff = np.argwhere(h != reference)
        if len(diff) == 0:
            print(f"hgalois: {name} {sizes} ({layout}) matches")
            passed += 1
            continue
        failed += 1
        print(f"hgalois: FAIL: {name} {sizes} ({layout}) differs in {len(diff)} entries")
        for row, bit in diff[:10]:
            print(f"  row {row} data bit {bit}: galois {reference[row, bit]} package {h[row, bit]}")
        for error in structure_errors(h):
            print(f"  {name}: {error}")

    if checked == 0:
        fail(f"no H-matrix constant found in {package.name}")
    if failed == 0:
        print(f"hgalois: pass, {checked} table(s) in {package.name} match galois")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
