#!/usr/bin/env python3
"""Tabulate the paths of a timing report by the units they start and end in.

usage: sta_paths.py PATHS_REPORT TOP_INSTANCE
"""

import re
import sys

report, top = sys.argv[1:3]


def unit(point):
    parts = point.split("/")
    if len(parts) == 1:
        return "port"
    if parts[0] == top and len(parts) > 2:
        return parts[1]
    return parts[0].removeprefix(top + ".")


paths = []
start = end = None
for line in open(report):
    match = re.match(r"\s*Startpoint: (\S+)", line)
    if match:
        start = match.group(1)
        continue
    match = re.match(r"\s*Endpoint: (\S+)", line)
    if match:
        end = match.group(1)
        continue
    match = re.match(r"\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", line)
    if match:
        if start is None or end is None:
            sys.exit(f"sta_paths: a slack without its start or end in {report}")
        paths.append((float(match.group(1)), start, end))
        start = end = None

if not paths:
    sys.exit(f"sta_paths: no path in {report}")

row = "{:>8}  {:<10} {:<10} {} -> {}"
print(row.format("slack", "from", "to", "startpoint", "endpoint"))
for slack, start, end in paths:
    print(row.format(f"{slack:.1f}", unit(start), unit(end), start, end))
