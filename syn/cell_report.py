#!/usr/bin/env python3
"""Cells and area of a synthesized build, in total and for each unit kept as hierarchy."""

import argparse
import re
import sys

MACRO_PREFIX = "fakeram7_"


def read_stat(path):
    """Read the per-module and hierarchy sections of the flow's yosys stat report."""
    modules = {}
    totals = {}
    section = None
    for line in open(path):
        header = re.match(r"=== (.+) ===$", line.strip())
        if header:
            section = header.group(1)
            if section != "design hierarchy":
                modules[section] = {"cells": None, "area": 0.0, "macros": 0}
            continue
        if section is None:
            continue
        fields = line.split()
        if section == "design hierarchy":
            # Each module's count with everything below it, top first
            if len(fields) == 3 and fields[0].isdigit() and fields[2] not in ("cells", "wires"):
                totals.setdefault(fields[2], int(fields[0]))
            continue
        module = modules[section]
        if len(fields) == 3 and fields[2] == "cells" and module["cells"] is None:
            module["cells"] = int(fields[0])
        elif len(fields) == 3 and fields[2].startswith(MACRO_PREFIX):
            module["macros"] += int(fields[0])
        area = re.match(r"Chip area for (?:top )?module '\\?(.+)': ([0-9.]+)", line.strip())
        if area:
            module["area"] = float(area.group(2))
    return modules, totals


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", help="synth_stat.txt of the flow")
    parser.add_argument("--top", default="ame_top")
    parser.add_argument("--units", action="store_true", help="also list every unit")
    args = parser.parse_args()

    modules, totals = read_stat(args.stat)
    if args.top not in modules or any(m["cells"] is None for m in modules.values()):
        sys.exit(f"cell report: {args.stat} is not a stat report of {args.top}")

    # A unit's module is named after its module and instance path (ame_book$ame_top.u_book)
    units = []
    for name, module in modules.items():
        path = name.split("$", 1)[1] if "$" in name else name
        units.append((path, name.split("$", 1)[0], module))
    units.sort(key=lambda unit: unit[0])

    cells = sum(module["cells"] for _, _, module in units)
    macros = sum(module["macros"] for _, _, module in units)
    area = sum(module["area"] for _, _, module in units)
    if args.top in totals and totals[args.top] != cells:
        sys.exit(f"cell report: units add up to {cells} cells, the hierarchy to {totals[args.top]}")
    print(f"cells {cells} with {macros} macros, area {area:.0f} um2")

    if args.units:
        print(f"{'unit':40s} {'module':20s} {'cells':>9s} {'below':>9s} {'macros':>6s} "
              f"{'area um2':>10s}")
        for path, kind, module in units:
            below = sum(other["cells"] for other_path, _, other in units
                        if other_path.startswith(path + "."))
            label = "(top level)" if path == args.top else path.removeprefix(args.top + ".")
            print(f"{label:40s} {kind:20s} {module['cells']:>9d} {below:>9d} "
                  f"{module['macros']:>6d} {module['area']:>10.0f}")


if __name__ == "__main__":
    main()
