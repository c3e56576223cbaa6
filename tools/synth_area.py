#!/usr/bin/env python3
# ============================================================================
# synth_area.py : cells, flops and area per unit from yosys stat
# ============================================================================
"""Reads the synthesis statistics of the OpenROAD flow (yosys stat with the
Liberty files) and prints one row per kept module. Each unit is kept as a
module of its own and flattened inside, so its local count is its total."""
import re
import sys

SEQUENTIAL = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL|ICG)")
MACRO = re.compile(r"^fake")


def read_stat(path):
    modules = {}
    name = None
    with open(path) as stat:
        for text in stat:
            header = re.match(r"^=== (.+) ===$", text.strip())
            if header:
                name = header.group(1)
                if name == "design hierarchy":
                    break
                modules[name] = {"cells": 0, "listed": 0, "flops": 0, "macros": 0, "area": None,
                                 "children": []}
                continue
            if name is None:
                continue
            # yosys prints the area column as 123.4, 1.5E+03 or a dash
            row = re.match(r"^\s*(\d+)\s+([\d.]+(?:[Ee][+-]?\d+)?|-)\s+(\S+)\s*$", text)
            if row:
                count, kind = int(row.group(1)), row.group(3)
                if kind == "cells":
                    modules[name]["cells"] = count
                elif kind.endswith("_ASAP7_75t_R") or MACRO.match(kind):
                    modules[name]["listed"] += count
                    if SEQUENTIAL.match(kind):
                        modules[name]["flops"] += count
                    elif MACRO.match(kind):
                        modules[name]["macros"] += count
                elif kind not in ("wires", "wire", "bits", "ports") and "wire" not in kind:
                    # an instance of a kept module, checked below
                    modules[name]["listed"] += count
                    modules[name]["children"].append(kind.lstrip("\\"))
            area = re.match(r"^\s*Chip area for module '\\?(.+)': ([\d.]+)", text)
            if area:
                modules[name]["area"] = float(area.group(2))
    return modules


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: synth_area.py synth_stat.txt")
    modules = read_stat(sys.argv[1])
    if not modules or any(m["area"] is None for m in modules.values()):
        sys.exit("synth_area: no complete module statistics in %s" % sys.argv[1])
    for name, m in modules.items():
        unknown = [c for c in m["children"] if c not in modules]
        if unknown:
            sys.exit("synth_area: %s holds cells of unknown kind %s" % (name, ", ".join(unknown)))
        if m["listed"] != m["cells"]:
            sys.exit("synth_area: %s lists %d cells of %d" % (name, m["listed"], m["cells"]))
    total = {"cells": 0, "flops": 0, "macros": 0, "area": 0.0}
    print("%-18s %10s %9s %7s %12s" % ("unit", "cells", "flops", "macros", "area um^2"))
    for name in sorted(modules, key=lambda n: -modules[n]["area"]):
        unit = name.split("$")[0]
        m = modules[name]
        print("%-18s %10d %9d %7d %12.1f" % (unit, m["cells"], m["flops"], m["macros"], m["area"]))
        for key in total:
            total[key] += m[key]
    print("%-18s %10d %9d %7d %12.1f" % ("total", total["cells"], total["flops"], total["macros"], total["area"]))


if __name__ == "__main__":
    main()
