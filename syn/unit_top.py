#!/usr/bin/env python3
"""Write a top for synthesizing one unit of a build alone.

A unit takes the structs that follow the build as type parameters, so it can't
be a top by itself. The top written here has the unit's ports, with each type
parameter replaced by the build's typedef of fsn_types or by the parameter's
own default, and instantiates the unit with them.

usage: unit_top.py UNIT_SOURCE CONFIG OUT
"""

import re
import sys

source, config, out = sys.argv[1:4]
text = re.sub(r"//[^\n]*", "", open(source).read())

header = re.search(
    r"module\s+(\w+)\s*(.*?)#\((.*?)\)\s*\((.*?)\);", text, re.S
)
if header is None:
    sys.exit(f"unit_top: no module header with parameters in {source}")
unit, imports, parameters, ports = header.groups()

with open(re.sub(r"/[^/]*$", "", __file__) + "/../rtl/fsn_pkg.sv") as handle:
    package = handle.read()
body = package[package.index("virtual class fsn_types"):package.index("endclass")]
class_types = set(re.findall(r"}\s*(\w+_t)\s*;", body))

types = {}
constants = []
for item in parameters.split(","):
    item = item.strip()
    match = re.match(r"parameter\s+type\s+(\w+)\s*=\s*(\w+)$", item)
    if match:
        types[match.group(1)] = match.group(2)
    elif item.startswith("localparam"):
        constants.append(item)
    elif not re.match(r"parameter\s+fsn_cfg_t\s+CFG\b", item):
        sys.exit(f"unit_top: parameter not handled: {item}")

for name, default in types.items():
    if name in class_types:
        ports = re.sub(rf"\b{name}\b", f"fsn_types#(CFG)::{name}", ports)
    elif default != "logic":
        ports = re.sub(rf"\b{name}\b", default, ports)
    else:
        sys.exit(f"unit_top: type parameter {name} has neither a typedef nor a default")

names = [re.search(r"(\w+)$", line.strip().rstrip(",")).group(1) for line in ports.split("\n") if line.strip()]
passed = [name for name in types if name in class_types]

lines = [f"module {unit}_unit", "  import fsn_pkg::*;", "#("]
lines.append(",\n".join([f"    localparam fsn_cfg_t CFG = {config}"] + [f"    {c}" for c in constants]))
lines.append(") (")
lines.append(",\n".join(f"    {line.strip().rstrip(',')}" for line in ports.strip().split("\n") if line.strip()))
lines.append(");")
lines.append("")
for name in passed:
    lines.append(f"  typedef fsn_types#(CFG)::{name} {name};")
lines.append("")
lines.append(f"  {unit} #(")
lines.append(",\n".join(["      .CFG(CFG)"] + [f"      .{name}({name})" for name in passed]))
lines.append("  ) u_unit (")
lines.append(",\n".join(f"      .{name}" for name in names))
lines.append("  );")
lines.append("")
lines.append("endmodule")
open(out, "w").write("\n".join(lines) + "\n")
