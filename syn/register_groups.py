#!/usr/bin/env python3
"""Count the register bits of a flat elaborated netlist by unit and by group.

A register is a signal that a nonblocking assignment writes. Its bits are its
declared width times its words, before synthesis removes bits that nothing
reads. A group is the register's name cut after DEPTH levels of hierarchy.

usage: register_groups.py NETLIST DEPTH PREFIX..
"""

import collections
import re
import sys

netlist, depth = sys.argv[1], int(sys.argv[2])
prefixes = sys.argv[3:]
text = open(netlist).read()

declared = {}
declaration = re.compile(
    r"^\s*reg\s+(?:signed\s+)?(?:\[(\d+):(\d+)\])?\s*\\(\S+)\s*(?:\[(\d+):(\d+)\])?\s*;", re.M
)
for match in declaration.finditer(text):
    width = abs(int(match[1]) - int(match[2])) + 1 if match[1] else 1
    words = abs(int(match[4]) - int(match[5])) + 1 if match[4] else 1
    declared[match[3]] = width * words

written = set(
    re.findall(r"^\s*(?:\S+:\s*)?\\(\S+)\s*(?:\[[^\]]*\]\s*)*<=", text, re.M)
)
missing = sorted(name for name in written if name not in declared)
if missing:
    sys.exit(f"no declaration for {len(missing)} registers, such as {missing[0]}")

units = collections.Counter()
groups = collections.Counter()
for name in written:
    parts = name.split(".")
    if len(parts) > 2:
        units[parts[1]] += declared[name]
    for prefix in prefixes:
        if name.startswith(prefix + "."):
            group = ".".join(parts[:depth]) + (".*" if len(parts) > depth else "")
            groups[group] += declared[name]

print("unit register bits")
for unit, bits in units.most_common():
    print(f"{unit:14s} {bits:9,d}")
for prefix in prefixes:
    print(f"\n{prefix}")
    for group, bits in groups.most_common():
        if group.startswith(prefix + "."):
            print(f"{bits:9,d}  {group}")
