#!/usr/bin/env python3

import argparse
import fnmatch
import os
import re
import subprocess
import sys
import tempfile

BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            if not line.startswith("C '"):
                if line.startswith("#") or not line.strip():
                    continue
                sys.exit(f"{path}:{number}: line not understood")
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            if "f" not in fields or "l" not in fields or "page" not in fields:
                sys.exit(f"{path}:{number}: point without file, line or page")
            fields["count"] = int(count)
            points.append(fields)
    return points


def read_info(path):
    """Line counts per file from the lcov file that verilator_coverage writes."""
    lines = {}
    current = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                current = lines.setdefault(text[3:], {})
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                current[int(number)] = max(current.get(int(number), 0), int(count))
    return lines


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            cells = text.rstrip("\n").split("\t")
            if len(cells) != 3 or not cells[2].strip():
                sys.exit(f"{path}:{number}: an exclusion needs a file, lines and a reason")
            pattern, span, _ = cells
            if span == "return":
                first, last = "return", None
            elif span.startswith("/") and span.endswith("/") and len(span) > 2:
                first, last = "text", re.compile(span[1:-1])
            elif span == "*":
                first, last = 1, 10**9
            else:
                first, _, last = span.partition("-")
                first, last = int(first), int(last or first)
            rules.append((pattern, first, last, number))
    return rules


RETURN = re.compile(r"^[^/]*\breturn\b")
FUNCTION = re.compile(r"^\s*function\b")
END_FUNCTION = re.compile(r"^\s*endfunction\b")


def returning_functions(lines):
    """First line, last line and first return of every function that holds a return."""
    functions = []
    start = None
    for number, text in enumerate(lines, 1):
        if FUNCTION.search(text):
            start = number
        elif END_FUNCTION.search(text) and start is not None:
            returns = [k for k in range(start, number) if RETURN.search(lines[k - 1])]
            if returns:
                functions.append((start, number, returns[0]))
            start = None
    return functions


def statement_lines(span):
    numbers = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def block_lines(text, first):
    """A line and the lines below it that are indented deeper."""
    indent = len(text[first - 1]) - len(text[first - 1].lstrip())
    numbers = [first]
    for number in range(first + 1, len(text) + 1):
        line = text[number - 1]
        if line.strip() and len(line) - len(line.lstrip()) <= indent:
            break
        numbers.append(number)
    return numbers


def point_key(relative, point):
    return (relative, point["l"], point.get("n", ""), point["o"], point.get("S", ""))


def returning_points(points, in_scope, project_path, source):
    """Points and lines of functions that a return leaves miscounted, per file."""
    keys = set()
    lines = {}
    bodies = set()
    for point in points:
        relative = project_path(point["f"])
        if not in_scope(relative) or not point["page"].startswith(("v_line/", "v_branch/")):
            continue
        if "S" not in point or point["o"] in ("cond_then", "cond_else"):
            continue
        functions, text = source(relative)
        numbers = statement_lines(point["S"])
        inside = [f for f in functions if f[0] <= numbers[0] <= f[1]]
        if not inside:
            continue
        start, _, first_return = inside[0]
        # the body's counter follows the return's jump target, so it counts every call
        if point["o"] == "block" and int(point["l"]) == start:
            bodies.add((relative, start))
            lines.setdefault(relative, set()).update(n for n in numbers if n > first_return)
            continue
        # a block's counter follows its statements, which a return inside it skips
        region = {k for n in numbers for k in block_lines(text, n)}
        if any(RETURN.search(text[k - 1]) for k in region):
            keys.add(point_key(relative, point))
            lines.setdefault(relative, set()).update(numbers)

    # a function with points and no body point would leave its body lines unchecked
    for point in points:
        relative = project_path(point["f"])
        if not in_scope(relative):
            continue
        for start, end, _ in source(relative)[0]:
            if start <= int(point["l"]) <= end and (relative, start) not in bodies:
                sys.exit(f"{relative}:{start}: function that returns without a point on its body")
    return keys, lines


def excluded(rules, path, line, used, source, returning, point=None):
    for pattern, first, last, number in rules:
        if not fnmatch.fnmatch(path, pattern):
            continue
        if first == "return":
            if point is not None:
                hit = point_key(path, point) in returning[0]
            else:
                hit = line in returning[1].get(path, ())
        elif first == "text":
            text = source(path)[1]
            hit = 0 < line <= len(text) and last.search(text[line - 1]) is not None
        else:
            hit = first <= line <= last
        if hit:
            used.add(number)
            return True
    return False


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def measure(data, in_scope, project_path, rules, used, source):
    """Lines and branch arms of rtl/ in one coverage file."""
    points = read_points(data)
    returning = returning_points(points, in_scope, project_path, source)

    # cover points are left out of the line figures
    with tempfile.TemporaryDirectory() as folder:
        code = os.path.join(folder, "code.dat")
        with open(data, encoding="latin-1") as source_data, open(code, "w",
                                                                   encoding="latin-1") as target:
            for line in source_data:
                if "\x01t\x02user\x01" not in line:
                    target.write(line)
        info = os.path.join(folder, "code.info")
        done = subprocess.run(["verilator_coverage", "--write-info", info, code],
                              capture_output=True, text=True)
        if done.returncode != 0 or not os.path.exists(info):
            sys.exit(f"verilator_coverage --write-info failed: {done.stderr.strip()}")
        info_lines = read_info(info)

    # lines
    lines = {}
    for path, counts in info_lines.items():
        relative = project_path(path)
        if not in_scope(relative):
            continue
        for number, count in counts.items():
            if excluded(rules, relative, number, used, source, returning):
                continue
            key = (relative, number)
            lines[key] = max(lines.get(key, 0), count)

    # branch arms
    arms = {}
    for point in points:
        relative = project_path(point["f"])
        if not in_scope(relative) or point.get("o") not in BRANCH_ARMS:
            continue
        if not point["page"].startswith(("v_line/", "v_branch/")):
            continue
        number = int(point.get("S", point["l"]).split(",")[0].split("-")[0])
        if excluded(rules, relative, number, used, source, returning, point):
            continue
        key = (relative, number, point.get("n", ""), point["o"], point.get("S", ""))
        arms[key] = arms.get(key, 0) + point["count"]

    covers = {}
    for point in points:
        if point["page"].startswith("v_user/"):
            name = point.get("o", "?")
            covers[name] = covers.get(name, 0) + point["count"]

    if not lines or not arms:
        sys.exit(f"{data}: no line or branch points of rtl/")
    return lines, arms, covers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+", help="BUILD=FILE, one merged coverage file per build")
    parser.add_argument("--root", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--uncovered", type=int, default=25)
    args = parser.parse_args()

    root = os.path.abspath(args.root) + "/"
    known = set(args.known.split())
    rules = read_exclusions(args.exclusions)
    used = set()

    def project_path(path):
        path = os.path.normpath(path)
        return path[len(root):] if path.startswith(root) else None

    def in_scope(path):
        return path is not None and path.startswith("rtl/") and not path.startswith(
            ("rtl/macro/", "rtl/lint/"))

    functions = {}

    def source(path):
        if path not in functions:
            with open(os.path.join(root, path), encoding="latin-1") as handle:
                text = handle.read().split("\n")
            functions[path] = (returning_functions(text), text)
        return functions[path]

    builds = []
    for item in args.data:
        build, _, data = item.partition("=")
        if not data:
            sys.exit(f"{item}: give the data as BUILD=FILE")
        builds.append((build,) + measure(data, in_scope, project_path, rules, used, source))

    # every unit and the total, on each build
    failed = 0
    print(f"{'build':<6} {'unit':<8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for build, lines, arms, _ in builds:
        units = sorted({unit_of(path) for path, _ in lines} | {unit_of(key[0]) for key in arms})
        for unit in units + ["total"]:
            if unit == "total":
                mine = lambda path: True
            else:
                mine = lambda path, u=unit: unit_of(path) == u
            line_total = sum(1 for (path, _) in lines if mine(path))
            line_hit = sum(1 for (path, _), count in lines.items() if mine(path) and count > 0)
            arm_total = sum(1 for key in arms if mine(key[0]))
            arm_hit = sum(1 for key, count in arms.items() if mine(key[0]) and count > 0)
            line_share = percent(line_hit, line_total)
            arm_share = percent(arm_hit, arm_total)
            verdict = ""
            if line_share < args.goal or arm_share < args.goal:
                if unit in known:
                    verdict = "  KNOWN ISSUE below goal"
                else:
                    verdict = "  FAIL below goal"
                    failed += 1
            print(f"{build:<6} {unit:<8} {line_hit:>7}/{line_total:<7} {line_share:6.1f} "
                  f"{arm_hit:>7}/{arm_total:<7} {arm_share:6.1f}{verdict}")
    print(f"goal {args.goal:.0f}% of lines and of branches, on each build")

    for pattern, first, last, number in rules:
        if number in used:
            print(f"exclusion on line {number} of {args.exclusions} applied")
        else:
            print(f"FAIL exclusion on line {number} of {args.exclusions} matches no point")
            failed += 1

    # cover points, hit in either build
    names = sorted({name for build in builds for name in build[3]})
    print()
    if not names:
        print("FAIL no cover point in the data")
        failed += 1
    for name in names:
        counts = [build[3].get(name, 0) for build in builds]
        detail = ", ".join(f"{build[0]} {count}" for build, count in zip(builds, counts))
        if sum(counts) > 0:
            print(f"cover {name:<32} hit ({detail})")
        elif name in known:
            print(f"cover {name:<32} KNOWN ISSUE never hit")
        else:
            print(f"cover {name:<32} FAIL never hit")
            failed += 1

    # largest uncovered areas: runs of lines missed on every build
    merged = {}
    for _, lines, _, _ in builds:
        for key, count in lines.items():
            merged[key] = max(merged.get(key, 0), count)
    missed = {}
    for (path, number), count in merged.items():
        if count == 0:
            missed.setdefault(path, []).append(number)
    runs = []
    for path, numbers in missed.items():
        numbers.sort()
        start = previous = numbers[0]
        for number in numbers[1:] + [None]:
            if number is not None and number - previous <= 3:
                previous = number
                continue
            runs.append((sum(1 for n in numbers if start <= n <= previous), path, start, previous))
            if number is not None:
                start = previous = number
    runs.sort(key=lambda run: (-run[0], run[1], run[2]))
    print()
    print("largest runs of lines missed on every build")
    for size, path, start, end in runs[:args.uncovered]:
        print(f"{size:>5} {path}:{start}-{end}")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
