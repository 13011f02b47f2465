#!/usr/bin/env python3
"""Check the reports of a unit's layout, or print the table of several.

usage: check.py RUN_DIR
       check.py --table [--proofs PROOF_DIR] RUN_DIR...

A run passes when the flow ended without error, every signal net is routed,
the router left no DRC violation and no setup, hold, recovery or removal path
has a negative slack at either corner. A report, line or figure that is missing,
or a line given twice, fails the run.

With --proofs, a run also needs PROOF_DIR/NAME/result to prove its routed
netlist equivalent, written after that netlist. The table then gives the proof
and the wall time of the layout and the proof, each with its synthesis.
"""

import glob
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")


class Missing(Exception):
    pass


def one_file(run, pattern):
    paths = glob.glob(os.path.join(run, pattern))
    if len(paths) != 1:
        raise Missing(f"{len(paths)} files match {pattern} in {run}")
    return paths[0]


def read(path):
    with open(path) as handle:
        return handle.read()


def figure(text, pattern, path):
    matches = list(re.finditer(pattern, text, re.M))
    if len(matches) != 1:
        raise Missing(f"{len(matches)} lines matching '{pattern}' in {path}")
    return matches[0]


def parse(run):
    result = {}
    status_path = os.path.join(run, "flow_status")
    if not os.path.exists(status_path):
        raise Missing(f"no {status_path}")
    result["flow_status"] = int(read(status_path).strip())
    config_path = os.path.join(run, "config.txt")
    result["config"] = figure(read(config_path), r"^config (\w+)$", config_path).group(1)
    synth_path = os.path.join(run, "synth_summary.txt")
    result["synth_cells"] = int(figure(read(synth_path), r"^cells ([0-9]+)$", synth_path).group(1))

    # router DRC: the count at the end of the log and the report must agree
    path = one_file(run, "logs/asap7/*/base/5_2_route.log")
    counts = re.findall(r"Number of violations = ([0-9]+)", read(path))
    if not counts:
        raise Missing(f"no violation count in {path}")
    result["drc"] = int(counts[-1])
    path = one_file(run, "reports/asap7/*/base/5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", read(path), re.M))
    if listed != result["drc"]:
        raise Missing(f"{path} lists {listed} violations, the router log {result['drc']}")

    # timing, nets and cells of the final layout
    try:
        path = one_file(run, "reports/asap7/*/base/signoff.rpt")
        text = read(path)
        for corner in CORNERS:
            for check in CHECKS:
                match = figure(
                    text,
                    rf"^corner {corner} {check} wns (-?[0-9.]+) tns (-?[0-9.]+) "
                    rf"failing ([0-9]+) endpoints ([0-9]+)$",
                    path,
                )
                wns, tns, failing, endpoints = match.groups()
                if int(endpoints) == 0:
                    raise Missing(f"no timed endpoint for {check} at {corner} in {path}")
                worst = figure(text, rf"^corner {corner} {check} worst (-?[0-9.]+)$", path)
                result[corner, check] = (float(worst.group(1)), float(tns), int(failing), float(wns))
            for check in RESET_CHECKS:
                match = figure(
                    text,
                    rf"^corner {corner} {check} worst (-?[0-9.]+) failing ([0-9]+) "
                    rf"endpoints ([0-9]+)$",
                    path,
                )
                worst, failing, endpoints = match.groups()
                if int(endpoints) == 0:
                    raise Missing(f"no timed endpoint for {check} at {corner} in {path}")
                result[corner, check] = (float(worst), int(failing))
        match = figure(text, r"^nets ([0-9]+) unrouted ([0-9]+)$", path)
        result["nets"], result["unrouted"] = int(match.group(1)), int(match.group(2))
        if result["nets"] == 0:
            raise Missing(f"no signal net in {path}")
        match = figure(text, r"^cells ([0-9]+) area ([0-9.]+)$", path)
        result["cells"], result["area"] = int(match.group(1)), float(match.group(2))
    except Missing as error:
        raise Missing(f"{error}, with {result['drc']} DRC violations left by the router")

    one_file(run, "results/asap7/*/base/6_final.v")
    one_file(run, "results/asap7/*/base/6_final.gds")
    return result


def faults(result):
    found = []
    if result["flow_status"] != 0:
        found.append(f"flow exit {result['flow_status']}")
    for corner in CORNERS:
        for check in CHECKS:
            worst, tns, failing, wns = result[corner, check]
            if failing > 0 or min(worst, tns, wns) < 0:
                found.append(f"{check} at {corner}")
        for check in RESET_CHECKS:
            worst, failing = result[corner, check]
            if failing > 0 or worst < 0:
                found.append(f"{check} at {corner}")
    if result["unrouted"] > 0:
        found.append(f"{result['unrouted']} unrouted nets")
    if result["drc"] > 0:
        found.append(f"{result['drc']} DRC violations")
    return found


def row(run):
    name = os.path.basename(os.path.normpath(run))
    try:
        result = parse(run)
    except (Missing, OSError, ValueError) as error:
        return [name] + ["-"] * 17, [str(error)]
    timing = []
    for corner in CORNERS:
        for check in CHECKS:
            worst, tns, _, _ = result[corner, check]
            timing += [f"{worst:.1f}", f"{tns:.1f}"]
    for corner in CORNERS:
        for check in RESET_CHECKS:
            timing.append(f"{result[corner, check][0]:.1f}")
    cells = [name, result["config"], str(result["synth_cells"]), str(result["cells"]),
             f"{result['area']:.0f}"]
    return cells + timing + [str(result["drc"])], faults(result)


def seconds(run, name):
    try:
        return str(int(read(os.path.join(run, name)).strip()))
    except (OSError, ValueError):
        return "-"


# unit, configuration, kind, cells, verdict, exit status and seconds of a proof
PROOF_LINE = r"(\S+) (\w+) (\w+) cells ([0-9]+) (\w+) exit (-?[0-9]+) after ([0-9]+) s"


def proof(run, proof_dir):
    name = os.path.basename(os.path.normpath(run))
    path = os.path.join(proof_dir, name, "result")
    if not os.path.exists(path):
        return "none", "no proof result"
    match = re.fullmatch(PROOF_LINE, read(path).strip())
    if not match:
        return "?", f"unparsed {path}"
    unit, _, kind, _, verdict, code, _ = match.groups()
    if unit != name or kind != "routed":
        return verdict, f"{path} is no proof of the routed netlist of {name}"
    netlists = glob.glob(os.path.join(run, "results/asap7/*/base/6_final.v"))
    if len(netlists) != 1 or os.path.getmtime(path) < os.path.getmtime(netlists[0]):
        return verdict, "proof older than the routed netlist"
    if verdict != "equivalent" or code != "0":
        return verdict, f"proof {verdict}, exit {code}"
    return verdict, None


def main():
    args = sys.argv[1:]
    table = bool(args) and args[0] == "--table"
    runs = args[1:] if table else args
    proof_dir = None
    if table and runs[:1] == ["--proofs"]:
        if len(runs) < 2:
            sys.exit(__doc__)
        proof_dir, runs = runs[1], runs[2:]
    if not runs or (not table and len(runs) != 1):
        sys.exit(__doc__)
    header = ["unit", "config", "synthesized", "cells", "area",
              "WC setup", "TNS", "WC hold", "TNS",
              "BC setup", "TNS", "BC hold", "TNS",
              "WC recovery", "WC removal", "BC recovery", "BC removal", "DRC"]
    if proof_dir is not None:
        header += ["layout s", "proof", "proof s"]
    header.append("result")
    rows = []
    passed = True
    for run in runs:
        cells, found = row(run)
        if proof_dir is not None:
            verdict, fault = proof(run, proof_dir)
            cells += [seconds(run, "layout_seconds"), verdict, seconds(run, "proof_seconds")]
            if fault:
                found.append(fault)
        cells.append("FAIL (" + ", ".join(found) + ")" if found else "pass")
        rows.append(cells)
        passed = passed and not found
    widths = [max(len(line[i]) for line in [header] + rows) for i in range(len(header) - 1)]
    for line in [header] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(line, widths)) + "  " + line[-1])
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
