#!/usr/bin/env python3
"""List the latest paths of gatesyn's report_estimate with the units they start and end in.

usage: estimate_paths.py ESTIMATE COUNT
"""

import re
import sys

estimate, count = sys.argv[1], int(sys.argv[2])


def unit(point):
    head = point.split("/")[0]
    if head == point:
        return "port"
    return head.removeprefix("u_top.")


paths = {}
pattern = re.compile(r"^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$")
for line in open(estimate):
    match = pattern.match(line)
    if match:
        start, end, slack = match.group(1), match.group(2), float(match.group(3))
        if (start, end) not in paths or slack < paths[(start, end)]:
            paths[(start, end)] = slack

if not paths:
    sys.exit(f"estimate_paths: no path in {estimate}")

row = "{:>8}  {:<10} {:<10} {} -> {}"
print(row.format("slack", "from", "to", "startpoint", "endpoint"))
for (start, end), slack in sorted(paths.items(), key=lambda item: item[1])[:count]:
    print(row.format(f"{slack:.1f}", unit(start), unit(end), start, end))
