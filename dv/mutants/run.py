#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
DISPOSITIONS = os.path.join(HERE, "dispositions.tsv")
MOVES = os.path.join(HERE, "moves.tsv")
RECORD = os.path.join(HERE, "results.tsv")
BUILD = os.path.join("build", "mutants")
UNIT_TOP = os.path.join(ROOT, "syn", "unit_top.py")
MAX_WAIVERS = 2
PROOF_TIMEOUT = 1200


def read_tsv(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle
                 if line.strip() and not line.startswith("#")]
    header, rows = lines[0], lines[1:]
    return [dict(zip(header, row)) for row in rows]


def drawn_commit(ident):
    """The commit that added the row, so its line can be followed through later edits."""
    done = subprocess.run(["git", "log", "--reverse", "--format=%H", "-G", f"^{ident}\t", "--",
                           os.path.relpath(TABLE, ROOT)], cwd=ROOT, capture_output=True, text=True)
    commits = done.stdout.split()
    return commits[0] if done.returncode == 0 and commits else None


def follow(path, number, commit):
    """The line's number now, from the diff since the commit, or None if it changed."""
    if commit is None:
        return None
    done = subprocess.run(["git", "diff", "-U0", commit, "--", path], cwd=ROOT, capture_output=True,
                          text=True)
    if done.returncode != 0:
        return None
    shift = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", done.stdout, re.M):
        old_start, old_count = int(match.group(1)), int(match.group(2) or 1)
        new_count = int(match.group(4) or 1)
        if old_count == 0:
            if old_start < number:
                shift += new_count
            continue
        if old_start + old_count <= number:
            shift += new_count - old_count
        elif old_start <= number:
            return None
    return number + shift


def locate(lines, number, old, path=None, commit=None):
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number - 1, ""
    matches = [k for k, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return None, "line is gone"
    # edits since the draw or the move shift the line, which the diff since then follows
    if path and commit:
        moved = follow(path, number, commit)
        if moved is not None and 0 < moved <= len(lines) and lines[moved - 1].strip() == old:
            return moved - 1, f"line moved to {moved}"
    if len(matches) == 1:
        return matches[0], f"line moved to {matches[0] + 1}"
    return None, f"old text is on {len(matches)} lines and the edits since the draw do not place it"


def read_moves():
    """The last entry of moves.tsv for each row, which holds the row's present place."""
    return {move["id"]: move for move in read_tsv(MOVES)}


def place_row(row, moves, tree=ROOT):
    """File, line index, mutant text and note of a row, or None for the file with the verdict.

    A row listed in moves.tsv is placed from its entry there, and one that is not listed is placed
    from its own file and line. A row whose line is not found is lost unless moves.tsv lists it as
    gone, with the commit that removed the line."""
    move = moves.get(row["id"])
    if move and move["status"] == "gone":
        path = os.path.join(tree, row["file"])
        if os.path.exists(path):
            with open(path) as handle:
                index, _ = locate(handle.read().split("\n"), int(row["line"]), row["old"])
            if index is not None:
                return None, None, None, "error", f"moves.tsv lists the row as gone, but its line is {index + 1}"
        return None, None, None, "gone", f"line removed by {move['commit'][:7]}: {move['reason']}"
    if move:
        relative, number, old, new, commit = (move["file"], int(move["line"]), move["old"],
                                              move["new"], move["commit"])
    else:
        relative, number, old, new, commit = (row["file"], int(row["line"]), row["old"], row["new"],
                                              drawn_commit(row["id"]))
    path = os.path.join(tree, relative)
    if not os.path.exists(path):
        return None, None, None, "lost", f"{relative} is gone and moves.tsv does not follow the row"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index, note = locate(lines, number, old, relative, commit)
    if index is None:
        return None, None, None, "lost", f"{note}, and moves.tsv does not follow the row"
    if move:
        note = f"followed to {relative}:{index + 1}, moved by {commit[:7]}"
    return relative, index, new, "", note


def slang(files, tree):
    command = ["slang", "--quiet", "--error-limit", "20", "-y", os.path.join(tree, "rtl", "macro"),
               "--libext", ".sv"] + files
    done = subprocess.run(command, capture_output=True, text=True, timeout=300)
    return done.returncode == 0, done.stdout + done.stderr


def unit_tops(sources, tree):
    """Tops for the units that take the build's struct types as type parameters.

    Such a unit can't be elaborated with the defaults of its type parameters, so it is elaborated
    under the top that synthesis uses, written from its ports."""
    config = "FSN_CFG_SMALL" if "+define+TB_SMALL" in sources else "FSN_CFG_LARGE"
    tops = []
    for word in sources:
        found = re.fullmatch(re.escape(os.path.join(tree, "rtl")) + r"/(\w+)/fsn_\1\.sv", word)
        if not found:
            continue
        with open(word) as handle:
            if not re.search(r"parameter\s+type\s+\w+\s*=\s*logic\b", handle.read()):
                continue
        top = os.path.join(os.path.dirname(tree), f"fsn_{found.group(1)}_unit.sv")
        subprocess.run([sys.executable, UNIT_TOP, word, config, top], check=True)
        tops.append(top)
    return tops


def build_check(files_list, tree, mutated, original):
    with open(files_list) as handle:
        words = handle.read().split()
    sources = []
    skip = False
    for word in words:
        if skip:
            sources.append(word)
            skip = False
        elif word in ("-y", "-v", "-I"):
            skip = True
            sources.append(word)
        elif word.startswith("+") or word.startswith("-"):
            sources.append(word)
        elif not word.startswith(os.path.join(tree, "dv") + os.sep):
            sources.append(word)
    if mutated not in sources:
        return "error", f"{os.path.relpath(mutated, tree)} is not in the test's file list"
    sources += unit_tops(sources, tree)
    baseline = [original if word == mutated else word for word in sources]
    ok, log = slang(baseline, tree)
    if not ok:
        return "error", "the sources do not elaborate without the mutant: " + log.strip().splitlines()[0]
    ok, log = slang(sources, tree)
    if not ok:
        first = next((line for line in log.splitlines() if "error" in line), log.strip()[:200])
        return "removed", "does not build: " + re.sub(r"^\S*/tree/", "", first.strip())
    return "ok", ""


def run_row(row, timeout, test=None):
    ident = row["id"]
    folder = os.path.join(ROOT, BUILD, ident)
    tree = os.path.join(folder, "tree")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"), ignore=ignore)
    shutil.copytree(os.path.join(ROOT, "dv"), os.path.join(tree, "dv"), ignore=ignore)

    # the one-line change, in the copy only
    relative, index, new, verdict, note = place_row(row, read_moves(), tree)
    if relative is None:
        return ident, verdict, note
    target = os.path.join(tree, relative)
    with open(target) as handle:
        lines = handle.read().split("\n")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    test = test or row["test"]
    out = os.path.join(BUILD, ident, "out")
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    start = time.time()
    subprocess.run(
        ["make", "--no-print-directory", "-C", ROOT, f"run-{test}", f"ROOT={tree}", f"BUILD={out}",
         f"TEST_TIMEOUT={timeout}", "STOP_ON_FAILURE=1"],
        capture_output=True, text=True, env=env,
    )
    seconds = time.time() - start
    result_file = os.path.join(ROOT, out, "test", test, "result")
    if not os.path.exists(result_file):
        return ident, "error", f"{test} left no result"
    with open(result_file) as handle:
        results = [line.strip() for line in handle if line.strip()]

    files_list = os.path.join(ROOT, out, "test", test, "files.f")
    if not os.path.exists(files_list):
        return ident, "error", f"{test} has no file list: {results[0] if results else ''}"
    verdict, detail = build_check(files_list, tree, target, os.path.join(ROOT, relative))
    if verdict != "ok":
        return ident, verdict, detail

    where = f" ({note})" if note else ""
    failed = [line for line in results if not line.startswith("PASS ")]
    if not failed:
        seeds = f"{len(results)} seed" + ("s" if len(results) > 1 else "")
        return ident, "survived", f"{test} passed on {seeds} in {seconds:.0f} s{where}"
    first = failed[0]
    if "time limit" in first:
        return ident, "timeout", f"{first}{where}"
    if "preparation failed" in first or "file list" in first or "no " + test + "_F" in first:
        return ident, "error", f"{first}{where}"
    if "no PASS line" in first:
        return ident, "unclear", f"{test} ended without PASS and without a failure{where}"
    seed = re.search(r"seed (\d+)", first)
    log = os.path.join(ROOT, out, "test", test, f"seed{seed.group(1) if seed else 1}.log")
    if not os.path.exists(log):
        return ident, "error", f"{test} failed and left no log{where}"
    with open(log, errors="replace") as handle:
        text = handle.read()

    # only a failure reported while the test runs is a kill, never a compile error
    for line in text.splitlines():
        found = re.search(r"/tree/((?:rtl|dv)/\S+?\.svh?:\d+):?\s*(.*)", line)
        if not found or not re.match(r"\s*(ERROR|FATAL)\b", line):
            continue
        place, message = found.groups()
        # text in brackets after the place is the simulator's own, not the testbench's
        if place.startswith("rtl/") or message.startswith("["):
            reason = f"assertion at {place}"
        else:
            reason = f"check at {place}: {message[:120]}"
        return ident, "caught", f"{test} failed in {seconds:.0f} s: {reason}{where}"
    compile_error = re.search(r"/tree/((?:rtl|dv)/\S+?:\d+): error: (.*)", text)
    if compile_error:
        place, message = compile_error.groups()
        return ident, "error", f"{test} does not compile: {place}: {message[:100]}{where}"
    return ident, "error", f"{test} failed without a failure line in its log{where}"


def prove(disposition):
    name = disposition.get("proof", "").strip()
    script = os.path.join(HERE, name)
    if not name or not os.path.exists(script):
        return False, "no proof file"
    folder = os.path.join(ROOT, BUILD, disposition["id"], "proof")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(os.path.dirname(folder), exist_ok=True)
    if name.endswith(".sby"):
        command, where = ["sby", "-f", script, "-d", folder], HERE
    else:
        command, where = ["eqy", "-j", "2", "-f", script, "-d", folder], ROOT
    # sby takes job slots from a make job server that it finds in MAKEFLAGS, which would take
    # them from the other targets of make ci, so the proof runs on the runner's own jobs.
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    start = time.time()
    try:
        done = subprocess.run(command, cwd=where, capture_output=True, text=True, env=env,
                              timeout=PROOF_TIMEOUT)
    except (OSError, subprocess.TimeoutExpired) as failure:
        return False, f"{command[0]} did not finish: {failure}"
    seconds = time.time() - start
    with open(os.path.join(os.path.dirname(folder), "proof.log"), "w") as handle:
        handle.write(done.stdout + done.stderr)
    # sby can end with code 0 on an undecided proof, so only a PASS line counts
    passed = done.returncode == 0 and (command[0] != "sby" or "DONE (PASS" in done.stdout)
    if passed:
        return True, f"proved by {command[0]} in {seconds:.0f} s"
    return False, f"{command[0]} exit {done.returncode} after {seconds:.0f} s"


def expected_seconds(row, dispositions):
    """Seconds the row took in the committed record, with a proof counted as the longest."""
    disposition = dispositions.get(row["id"])
    if disposition and disposition["disposition"] == "equivalent":
        return PROOF_TIMEOUT
    for record in read_tsv(RECORD):
        if record["id"] == row["id"]:
            found = re.search(r" in (\d+) s", record.get("note", ""))
            return int(found.group(1)) if found else 0
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--units", default="", help="run the rows of these units")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=120)
    parser.add_argument("--record", action="store_true", help="write dv/mutants/results.tsv")
    args = parser.parse_args()

    rows = read_tsv(TABLE)
    units = set(args.units.split())
    chosen = [r for r in rows if r["id"] in args.ids or r["unit"] in units]
    if not chosen:
        sys.exit("run.py: no row chosen")
    dispositions = {d["id"]: d for d in read_tsv(DISPOSITIONS)}
    waivers = [d for d in dispositions.values() if d["disposition"] == "waived"]

    # The rows that took longest last time start first, a row with a proof ahead of all, so that
    # the slowest do not end the run. A proof runs in the worker of its row as soon as the row
    # has survived its test.
    chosen.sort(key=lambda row: expected_seconds(row, dispositions), reverse=True)

    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        def run(row):
            disposition = dispositions.get(row["id"])
            # a survivor of its drawn test runs against the test added for it
            extra = disposition["proof"] if disposition and disposition["disposition"] == "test" else None
            ident, result, note = run_row(row, args.timeout, extra)
            ok = result in ("caught", "removed", "gone")
            shown = result
            if result in ("survived", "timeout", "unclear") and disposition:
                if disposition["disposition"] == "equivalent":
                    ok, proof = prove(disposition)
                    shown = "equivalent" if ok else f"{result}, proof failed"
                    note = f"{note}; {proof}; {disposition['reason']}"
                elif disposition["disposition"] == "waived":
                    ok = True
                    shown = "waived"
                    note = f"{note}; {disposition['reason']}"
            print(f"{ident}\t{shown}\t{note}", flush=True)
            return ident, shown, note, ok

        outcomes = sorted(pool.map(run, chosen))

    failures = 0
    lines = []
    for ident, shown, note, ok in outcomes:
        if not ok:
            failures += 1
        lines.append((ident, shown, note))
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        failures += 1
    for d in waivers:
        if not d.get("reason", "").strip():
            print(f"waiver of {d['id']} gives no reason")
            failures += 1
    summary = {}
    for _, shown, _ in lines:
        summary[shown] = summary.get(shown, 0) + 1
    print(", ".join(f"{v} {k}" for k, v in sorted(summary.items())) + f" in {time.time() - start:.0f} s")

    output = os.path.join(ROOT, BUILD, "results.tsv")
    targets = [output] + ([RECORD] if args.record else [])
    for path in targets:
        with open(path, "w") as handle:
            handle.write(f"# generated by dv/mutants/run.py from {' '.join(sys.argv[1:])}\n")
            handle.write("id\tresult\tnote\n")
            for line in lines:
                handle.write("\t".join(line) + "\n")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
