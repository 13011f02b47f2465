#!/usr/bin/env python3

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
SEED = "fussen-tbr mutants 1"
TABLE_SIZE = 30

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "result"]

# share of the 30 rows and how many of them are control lines
SHARES = {
    "cfe": (4, 2),
    "pa": (2, 1),
    "clip": (2, 1),
    "bin": (4, 2),
    "pbm": (2, 1),
    "tsched": (2, 1),
    "setup": (1, 0),
    "rast": (1, 1),
    "qord": (3, 2),
    "zs": (1, 0),
    "bary": (1, 0),
    "cbe": (1, 1),
    "wout": (1, 1),
    "axi": (2, 1),
    "common": (3, 1),
}

# test that must catch a mutant of the unit, or of the file for rtl/common
UNIT_TESTS = {
    "cfe": "cfe_random",
    "pa": "geom_basic",
    "clip": "geom_basic",
    "bin": "bin_random",
    "pbm": "bin_random",
    "tsched": "tsched_large",
    "qord": "qord_random_large",
    "bary": "bary_large",
    "cbe": "color_large",
    "wout": "color_large",
    "axi": "axi_random",
}

COMMON_TESTS = {
    "fsn_fifo.sv": "common_fifo",
    "fsn_skid.sv": "common_fifo",
    "fsn_rr_arb.sv": "common_arb",
    "fsn_rst_sync.sv": "common_rst_sync",
    "fsn_ram_1rw.sv": "common_ram",
    "fsn_ram_1r1w.sv": "common_ram",
    "fsn_ram_pkg.sv": "common_ram",
    "fsn_fp_pkg.sv": "common_f32_add",
    "fsn_f32_recip.sv": "common_f32_recip",
    "fsn_f32_add.sv": "common_f32_add",
    "fsn_f32_mul.sv": "common_f32_mul",
    "fsn_i2f.sv": "common_i2f",
    "fsn_f32_to_fixed.sv": "common_f32_to_fixed",
    "fsn_f16_to_f32.sv": "common_f16",
    "fsn_f32_to_f16.sv": "common_f16",
}

# line classes
DECLARATION_WORDS = (
    "logic", "wire", "reg", "bit", "int", "integer", "byte", "shortint", "longint", "real",
    "typedef", "localparam", "parameter", "genvar", "input", "output", "inout", "import",
    "enum", "struct", "union", "automatic", "var",
)
SKIP_WORDS = (
    "module", "endmodule", "package", "endpackage", "function", "endfunction", "task",
    "endtask", "begin", "end", "else", "endcase", "endgenerate", "generate", "default",
    "always_ff", "always_comb", "always_latch", "always", "initial", "final", "for",
    "foreach", "while", "repeat", "fork", "join",
)
ASSERTION_WORDS = ("assert", "assume", "cover", "restrict", "property", "sequence")

CONTROL_NAME = re.compile(
    r"(valid|ready|state|accept|grant|gnt|take|issue|done|last|busy|idle|full|empty|stall|"
    r"fire|push|pop|count|cnt|ptr|credit|beat|timer|budget|pending|free|wait|abort|flush|"
    r"start|stop|enable|ack|priority)"
)
STATE_CONSTANT = re.compile(r"\b[A-Z][A-Z0-9]*_[A-Z0-9_]+\b")

IDENT = r"[A-Za-z_][\w$]*"
LVALUE = re.compile(r"^(\s*(?:assign\s+)?)([A-Za-z_][\w$.]*(?:\s*\[[^\]]*\])*(?:\.[\w$]+(?:\s*\[[^\]]*\])*)*|\{[^}]*\})\s*(<=|=)(?!=)")


def strip_comments(lines):
    out = []
    in_block = False
    for text in lines:
        result = ""
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
                continue
            if text.startswith("/*", i):
                in_block = True
                i += 2
                continue
            if text.startswith("//", i):
                break
            if text[i] == '"':
                end = text.find('"', i + 1)
                end = len(text) if end < 0 else end + 1
                result += text[i:end]
                i = end
                continue
            result += text[i]
            i += 1
        out.append(result.rstrip())
    return out


def paren_depth(text):
    return text.count("(") + text.count("[") + text.count("{") - text.count(")") - text.count("]") - text.count("}")


def first_word(text):
    match = re.match(r"\s*([A-Za-z_`$][\w$]*)", text)
    return match.group(1) if match else ""


def is_declaration(code):
    word = first_word(code)
    if word in DECLARATION_WORDS:
        return True
    # a user type followed by a name, with optional packed and unpacked dimensions
    return re.match(
        rf"^\s*{IDENT}(?:::{IDENT})?(?:\s*\[[^\]]*\])*\s+{IDENT}(?:\s*\[[^\]]*\])*\s*(?:,\s*{IDENT}(?:\s*\[[^\]]*\])*\s*)*;\s*$",
        code,
    ) is not None and word not in ("assign", "return")


def statements(code_lines):
    n = len(code_lines)
    i = 0
    while i < n:
        code = code_lines[i]
        if not code.strip():
            i += 1
            continue
        start = i
        depth = 0
        j = i
        while True:
            depth += paren_depth(code_lines[j])
            line = code_lines[j].rstrip()
            ends = (
                depth <= 0
                and (
                    line.endswith(";")
                    or line.endswith("begin")
                    or re.search(r"\bbegin\s*:\s*\w+$", line)
                    or re.search(r"\b(end|endcase|else|endmodule|endpackage|endfunction|endgenerate)$", line)
                    or line.endswith(")")
                    and re.match(r"\s*(always|always_ff|always_comb|if|else|for|case|unique|priority)\b", code_lines[start])
                    or line.endswith(":")
                    or line.startswith("`")
                )
            )
            if ends or j == n - 1:
                break
            j += 1
        yield start, j
        i = j + 1


def classify(path):
    with open(path) as handle:
        raw = handle.read().split("\n")
    code_lines = strip_comments(raw)
    result = []
    header = False
    for start, end in statements(code_lines):
        first = code_lines[start]
        word = first_word(first)
        joined = " ".join(code_lines[start:end + 1])

        # module and port lists
        if word in ("module", "package", "interface") or header:
            header = not re.search(r"\)\s*;\s*$", joined) and word != "package"
            if word == "package":
                header = False
            continue
        if word in ASSERTION_WORDS or re.match(r"\s*(\w+\s*:\s*)?(assert|assume|cover)\b", first):
            continue
        if is_declaration(first) or word.startswith("`"):
            continue
        # generate loops declare hardware, like declarations
        if re.match(r"\s*for\s*\(\s*genvar\b", first):
            continue
        # elaboration checks and messages count as assertions
        if re.search(r"\$(error|fatal|warning|info|display)\b", joined):
            continue
        if re.search(r"\bbegin\s*:\s*\w*checks?\b", joined):
            continue
        if re.match(r"\s*(end\s+)?else\s*$|\s*(end|begin)\b\s*(:\s*\w+)?\s*$", first) and start == end:
            continue
        if word in ("function", "endfunction", "task", "endtask", "endmodule", "endpackage", "endcase"):
            continue
        # an instance header, parameter values or a bare port connection
        if re.match(rf"\s*{IDENT}\s*#\s*\(\s*$", first) or re.match(rf"\s*\)\s*{IDENT}\s*\(\s*$", first):
            continue
        if re.match(rf"\s*{IDENT}\s+{IDENT}\s*\(\s*$", first):
            continue

        kind = "control" if is_control(code_lines, start, end) else "data"
        for number in range(start, end + 1):
            text = raw[number]
            if not code_lines[number].strip():
                continue
            if re.match(r"\s*\.\w+\s*(\([^()]*\))?\s*,?\s*$", code_lines[number]) and not has_operator(code_lines[number]):
                continue
            result.append((number + 1, text, code_lines[number], kind))
    return result


def has_operator(code):
    return re.search(r"==|!=|&&|\|\||[<>+\-!~&|^?]", code) is not None


def is_control(code_lines, start, end):
    first = code_lines[start]
    if re.match(r"\s*(end\s+)?(else\s+)?if\b|\s*(unique\s+|priority\s+)?case[zx]?\b", first):
        return True
    match = LVALUE.match(first)
    target = match.group(2) if match else ""
    if target and CONTROL_NAME.search(target.lower()):
        return True
    joined = " ".join(code_lines[start:end + 1])
    if "?" in joined and re.search(r"\?\s*[A-Z][A-Z0-9_]+\s*:", joined):
        return True
    if target and STATE_CONSTANT.search(joined.split("=", 1)[-1]) and re.search(r"state", target):
        return True
    # a case item whose body moves the state machine
    if re.match(r"\s*[A-Z][A-Z0-9_, ]*:\s*", first) and "state" in joined:
        return True
    return False


# fault operators, tried in this order, each on the first place in the line where it applies


def regions(code, first_of_statement):
    spans = []
    offset = 0
    match = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if match and first_of_statement:
        open_at = match.end() - 1
        depth = 0
        for k in range(open_at, len(code)):
            if code[k] == "(":
                depth += 1
            elif code[k] == ")":
                depth -= 1
                if depth == 0:
                    spans.append((open_at + 1, k))
                    offset = k + 1
                    break
        else:
            return [(open_at + 1, len(code))]
    rest = code[offset:]
    match = re.match(r"\s*(?:unique\s+|priority\s+)?case[zx]?\s*\(", rest)
    if match and first_of_statement:
        return spans + [(offset + match.end(), len(code))]
    match = re.match(r"\s*return\b", rest)
    if match:
        return spans + [(offset + match.end(), len(code))]
    match = re.match(r"\s*[\w'`\s,]+:(?!:)\s*", rest)
    if match and first_of_statement and not re.match(r"\s*\w+\s*::", rest):
        offset += match.end()
        rest = code[offset:]
    match = LVALUE.match(rest)
    if match and first_of_statement:
        return spans + [(offset + match.end(), len(code))]
    match = re.match(r"\s*\.\w+\s*\(", rest)
    if match:
        return spans + [(offset + match.end(), len(code))]
    if first_of_statement and spans:
        return spans
    return spans + [(offset, len(code))]


def masked(code, spans):
    allowed = [False] * len(code)
    for lo, hi in spans:
        depth = 0
        for k in range(lo, hi):
            if code[k] == "[":
                depth += 1
            elif code[k] == "]":
                depth -= 1
            elif depth == 0:
                allowed[k] = True
    # width expressions of casts, such as (W + 1)'(x)
    for match in re.finditer(r"\(", code):
        depth = 0
        for k in range(match.start(), len(code)):
            depth += {"(": 1, ")": -1}.get(code[k], 0)
            if depth == 0:
                if code[k + 1:k + 2] == "'":
                    for m in range(match.start(), k + 1):
                        allowed[m] = False
                break
    return allowed


def find(pattern, code, allowed):
    for match in re.finditer(pattern, code):
        if all(allowed[match.start():match.end()]):
            return match
    return None


def op_equality(code, allowed):
    match = find(r"(?<![=!<>])(==|!=)(?!=)", code, allowed)
    if match:
        return "swap == and !=", match.start(), match.end(), "!=" if match.group() == "==" else "=="


def op_relation(code, allowed):
    match = find(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", code, allowed)
    if match:
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return "swap < and <=", match.start(), match.end(), swap[match.group()]


def op_logic(code, allowed):
    match = find(r"&&|\|\|", code, allowed)
    if match:
        return "swap && and ||", match.start(), match.end(), "||" if match.group() == "&&" else "&&"


def op_not(code, allowed):
    match = find(r"!(?!=)\s*", code, allowed)
    if match:
        return "invert a condition", match.start(), match.end(), ""


def op_arith(code, allowed):
    for match in re.finditer(r"(?<=[\w)\]}'\s])\s*([+-])(?![+:=-])", code):
        k = match.start(1)
        before = code[:k].rstrip()
        if not allowed[k] or not before or before[-1] in "=(,?:<>!&|^~+-*{":
            continue
        return "swap + and -", k, k + 1, "-" if match.group(1) == "+" else "+"


def op_constant_bit(code, allowed):
    match = find(r"1'b[01]|(?<![\w'])'[01]\b", code, allowed)
    if match:
        swap = {"1'b1": "1'b0", "1'b0": "1'b1", "'1": "'0", "'0": "'1"}
        return "replace a constant bit", match.start(), match.end(), swap[match.group()]


def op_bitwise(code, allowed):
    for match in re.finditer(r"(?<![&|])([&|^])(?![&|=])", code):
        k = match.start(1)
        before = code[:k].rstrip()
        if not allowed[k] or not before or before[-1] in "=(,?:<>!&|^~+-*{":
            continue
        swap = {"&": "|", "|": "&", "^": "|"}
        return "swap & and |", k, k + 1, swap[match.group(1)]


def op_invert_bits(code, allowed):
    match = find(r"~\s*", code, allowed)
    if match:
        return "drop a bitwise inversion", match.start(), match.end(), ""


def op_off_by_one(code, allowed):
    match = find(r"(?<![\w'.$])(\d+'d)?(\d+)(?![\w'.])", code, allowed)
    if match:
        prefix = match.group(1) or ""
        return "off-by-one constant", match.start(), match.end(), prefix + str(int(match.group(2)) + 1)


OPERATORS = [
    op_equality,
    op_relation,
    op_logic,
    op_not,
    op_constant_bit,
    op_arith,
    op_bitwise,
    op_invert_bits,
    op_off_by_one,
]


def mutate(code, text, first_of_statement):
    spans = regions(code, first_of_statement)
    allowed = masked(code, spans)
    for operator in OPERATORS:
        found = operator(code, allowed)
        if found:
            name, lo, hi, replacement = found
            return name, text[:lo] + replacement + text[hi:]
    return None


def file_candidates(path, lines):
    relative = os.path.relpath(path, ROOT)
    with open(path) as handle:
        raw = handle.read().split("\n")
    code_lines = strip_comments(raw)
    starts = {s for s, _ in statements(code_lines)}
    for number, text, code, kind in classify(path):
        if "\t" in text:
            continue
        found = mutate(code, text, number - 1 in starts)
        if not found:
            continue
        operator, new = found
        lines[kind].append((relative, number, kind, operator, text.strip(), new.strip()))


def candidates(unit):
    folder = os.path.join(ROOT, "rtl", unit)
    files = sorted(f for f in os.listdir(folder) if f.endswith(".sv"))
    lines = {"control": [], "data": []}
    for name in files:
        file_candidates(os.path.join(folder, name), lines)
    return lines


def random_source(tag, folder):
    path = os.path.join(folder, hashlib.sha256(tag.encode()).hexdigest()[:16])
    with open(path, "wb") as handle:
        block = hashlib.sha256(tag.encode()).digest()
        for _ in range(8192):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    return path


def shuffle_pick(items, count, tag, folder):
    if count == 0:
        return []
    keys = [f"{r[0]}:{r[1]}" for r in items]
    if len(keys) < count:
        sys.exit(f"draw.py: {tag} has {len(keys)} candidate lines, {count} wanted")
    source = random_source(tag, folder)
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    index = {k: r for k, r in zip(keys, items)}
    return [index[k] for k in picked]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    if rows and rows[0] == COLUMNS:
        rows = rows[1:]
    return rows


def test_for(unit, relative, overrides):
    if unit in overrides:
        return overrides[unit]
    if unit == "common":
        return COMMON_TESTS.get(os.path.basename(relative))
    return UNIT_TESTS.get(unit)


def rows_left(rows):
    """Rows whose line is gone from the source, or whose mutant did not build in the recorded run."""
    sys.path.insert(0, HERE)
    import run

    removed = {r["id"] for r in run.read_tsv(run.RECORD) if r["result"] == "removed"}
    moves = run.read_moves()
    left, places = [], set()
    for row in rows:
        relative, index, _, verdict, note = run.place_row(dict(zip(COLUMNS, row)), moves)
        if verdict in ("lost", "error"):
            sys.exit(f"draw.py: {row[0]}: {note}; follow it or list it as gone in moves.tsv first")
        if relative is None or row[0] in removed:
            left.append(row)
        else:
            places.add((relative, index + 1))
    return left, places


def replacement_draw(rows, count, files, overrides, folder):
    left, places = rows_left(rows)
    live = len(rows) - len(left)
    if count > TABLE_SIZE - live:
        sys.exit(f"draw.py: {live} rows are live, so at most {TABLE_SIZE - live} replacements are drawn")

    # lines of the units that lost rows and of the named files, less the lines that hold a live row
    units = sorted({row[1] for row in left})
    pool = {"control": [], "data": []}
    for unit in units:
        for kind, items in candidates(unit).items():
            pool[kind] += items
    for relative in sorted(files):
        unit = relative.split("/")[1]
        if unit not in units:
            file_candidates(os.path.join(ROOT, relative), pool)
    for kind in pool:
        pool[kind] = [item for item in pool[kind] if (item[0], item[1]) not in places]

    control = min(count // 2, len(pool["control"]))
    data = min(count - control, len(pool["data"]))
    control = count - data
    first = f"M{max(int(row[0][1:]) for row in rows) + 1:02d}"
    print(f"draw.py: rows left: {' '.join(row[0] for row in left) or 'none'}; pool from "
          f"{' '.join(units + sorted(files))}", file=sys.stderr)
    picked = shuffle_pick(pool["control"], control, f"{SEED}/replace/{first}/control", folder)
    picked += shuffle_pick(pool["data"], data, f"{SEED}/replace/{first}/data", folder)
    return [(item[0].split("/")[1],) + item for item in picked]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*")
    parser.add_argument("--test", action="append", default=[], help="UNIT=TEST")
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("--candidates", action="store_true", help="list the candidate lines")
    parser.add_argument("--replace", type=int, default=0, metavar="N",
                        help="draw N rows in place of rows that left the table")
    parser.add_argument("--files", nargs="*", default=[], help="added files for the replacement draw")
    args = parser.parse_args()
    overrides = dict(item.split("=", 1) for item in args.test)
    if bool(args.units) == bool(args.replace):
        sys.exit("draw.py: name units or give --replace, not both")

    rows = read_table()
    drawn = {row[1] for row in rows}
    number = max((int(row[0][1:]) for row in rows), default=0)
    new_rows = []
    with tempfile.TemporaryDirectory() as folder:
        if args.replace:
            for unit, relative, line, kind, operator, old, new in replacement_draw(
                    rows, args.replace, args.files, overrides, folder):
                test = test_for(unit, relative, overrides)
                if not test:
                    sys.exit(f"draw.py: no test for {relative}, give --test {unit}=TEST")
                number += 1
                new_rows.append([f"M{number:02d}", unit, relative, str(line), kind, operator, old, new, test, ""])
        for unit in args.units:
            if unit not in SHARES:
                sys.exit(f"draw.py: no share for unit {unit}")
            if unit in drawn and not args.candidates:
                sys.exit(f"draw.py: unit {unit} is already drawn")
            share, control = SHARES[unit]
            pool = candidates(unit)
            if args.candidates:
                for kind in ("control", "data"):
                    for item in pool[kind]:
                        print("\t".join(str(v) for v in item))
                continue
            picked = shuffle_pick(pool["control"], control, f"{SEED}/{unit}/control", folder)
            picked += shuffle_pick(pool["data"], share - control, f"{SEED}/{unit}/data", folder)
            for relative, line, kind, operator, old, new in picked:
                test = test_for(unit, relative, overrides)
                if not test:
                    sys.exit(f"draw.py: no test for {relative}, give --test {unit}=TEST")
                number += 1
                new_rows.append([f"M{number:02d}", unit, relative, str(line), kind, operator, old, new, test, ""])
    if args.candidates:
        return
    for row in new_rows:
        print("\t".join(row))
    if args.dry_run:
        return
    exists = os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if not exists:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")


if __name__ == "__main__":
    main()
