#!/usr/bin/env python3
"""Run a test on a copy of the sources with one line changed, and pass when the test fails.

The change is a deliberate test bug that removes a safeguard from the copy. It shows that
the test needs the safeguard. A copy that does not compile, or a run that ends without the
testbench reporting a failure, fails the check.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

# name: file, line as it stands, line in the copy, tests that must fail
CASES = {
    "axi_read_hold": (
        "rtl/axi/fsn_axi_rd.sv",
        "assign blocked[c] = (|overlap) || read_blocked_i[c];",
        "assign blocked[c] = 1'b0;",
        ["bin_axi_hold", "bin_axi_hold_small"],
    ),
    "axi_read_hold_top": (
        "rtl/axi/fsn_axi_rd.sv",
        "assign blocked[c] = (|overlap) || read_blocked_i[c];",
        "assign blocked[c] = 1'b0;",
        ["tb_axi_hold_small", "tb_axi_hold_large"],
    ),
}


def run_case(name, timeout):
    path, old, new, tests = CASES[name]
    folder = os.path.join(ROOT, "build", "without", name)
    tree = os.path.join(folder, "tree")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(tree, part))
    target = os.path.join(tree, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    hits = [k for k, line in enumerate(lines) if line.strip() == old]
    if len(hits) != 1:
        return [f"FAIL {name}: {len(hits)} lines of {path} read '{old}'"]
    indent = lines[hits[0]][:len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
    lines[hits[0]] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    results = []
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    for test in tests:
        out = os.path.join("build", "without", name, "out")
        subprocess.run(["make", "--no-print-directory", "-C", ROOT, f"run-{test}", f"ROOT={tree}",
                        f"BUILD={out}", f"TEST_TIMEOUT={timeout}"], capture_output=True, text=True,
                       env=env)
        log = os.path.join(ROOT, out, "test", test, "seed1.log")
        text = open(log).read() if os.path.exists(log) else ""
        # unit testbenches end in a fatal line, the top-level one in its own summary
        failed = re.search(rf"^(FATAL: .*FAIL {test}( with \d+ errors)?|FAIL {test}: \d+ failures)$",
                           text, re.M) is not None
        if failed:
            first = next((line for line in text.splitlines() if line.startswith("ERROR:")), "")
            first = re.sub(r"^ERROR: \S*/tree/", "", first)
            results.append(f"PASS {name} {test}: fails without the line ({first})")
        else:
            results.append(f"FAIL {name} {test}: the testbench reported no failure, see {log}")
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="*", default=sorted(CASES))
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    results = []
    for name in args.cases:
        results += run_case(name, args.timeout)
    print("\n".join(results))
    failed = sum(1 for line in results if line.startswith("FAIL"))
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
