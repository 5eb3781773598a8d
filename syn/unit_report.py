#!/usr/bin/env python3
"""Per-unit cells, flops and area from the Yosys statistics of a hierarchical synthesis."""

import argparse
import re
import sys

FLOP = re.compile(r"(ASYNC_)?(S?DFF|SDF)")
GENERIC = {"wires", "wire bits", "public wires", "public wire bits", "ports", "port bits",
           "memories", "memory bits", "processes"}


def parse(path):
    modules = {}
    name = None
    section = None
    with open(path) as stat:
        for line in stat:
            header = re.match(r"=== (.+) ===$", line.strip())
            if header:
                name = header.group(1)
                section = None
                if name == "design hierarchy":
                    name = None
                    continue
                modules[name] = {"cells": 0, "area": 0.0, "flops": 0}
                continue
            if name is None:
                continue
            # The local area column is rounded to three digits, so the area
            # comes from the module's own total line instead.
            area = re.match(r"\s*Chip area for module '\\?(.+)': ([0-9.]+)", line)
            if area:
                modules[name]["area"] = float(area.group(2))
                section = None
                continue
            fields = line.split()
            if len(fields) >= 3 and fields[-1] == "cells" and fields[0].isdigit():
                modules[name]["cells"] = int(fields[0])
                section = "cells"
            elif fields and fields[0].isdigit() and " ".join(fields[2:]) in GENERIC | {"submodules"}:
                section = None
            elif section and len(fields) >= 3 and fields[0].isdigit() and FLOP.match(fields[-1]):
                modules[name]["flops"] += int(fields[0])
    return modules


def instance_of(name, top):
    """Top-level instance that holds a module, from the path that the flow appends to its name."""
    if "$" not in name:
        return None
    path = name.split("$", 1)[1].split(".")
    if len(path) < 2 or path[0] != top:
        sys.exit(f"unit_report: module {name} is not below {top}")
    return path[1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stat", help="synth_stat.txt of the flow")
    parser.add_argument("--top", default="eu_top")
    parser.add_argument("--limit", type=int, default=60000, help="cell budget per unit")
    args = parser.parse_args()

    modules = parse(args.stat)
    if args.top not in modules or not any(module["cells"] for module in modules.values()):
        sys.exit(f"unit_report: no cell counts for {args.top} in {args.stat}")

    # UNIT NAMES
    unit_names = {}
    for name in modules:
        instance = instance_of(name, args.top)
        if instance and name.endswith(f"${args.top}.{instance}"):
            unit_names[instance] = name.split("$", 1)[0]
    # A unit top that only wires its parts together is flattened by the flow,
    # so its name comes from the instance and its glue counts with the top.
    units = {}
    for name, module in modules.items():
        instance = instance_of(name, args.top) if name != args.top else None
        if instance and instance not in unit_names:
            if not instance.startswith("u_"):
                sys.exit(f"unit_report: instance {instance} does not name a unit")
            unit_names[instance] = "eu_" + instance[2:]
        key = unit_names[instance] if instance else f"{args.top} (own cells)"
        row = units.setdefault(key, [0, 0, 0.0])
        row[0] += module["cells"]
        row[1] += module["flops"]
        row[2] += module["area"]

    print(f"{'unit':<20} {'cells':>9} {'flops':>8} {'area um2':>11}")
    over = []
    for unit in sorted(units, key=lambda key: (key.startswith(args.top), key)):
        cells, flops, area = units[unit]
        print(f"{unit:<20} {cells:>9} {flops:>8} {area:>11.1f}")
        if cells >= args.limit and not unit.startswith(args.top):
            over.append(unit)
    cells, flops, area = (sum(row[k] for row in units.values()) for k in range(3))
    print(f"{'total':<20} {cells:>9} {flops:>8} {area:>11.1f}")
    if over:
        print(f"over {args.limit} cells: {' '.join(over)}")
    return 1 if over else 0


if __name__ == "__main__":
    sys.exit(main())
