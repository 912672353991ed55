#!/usr/bin/env python3
"""Fail on nets that elaboration left undriven, read from a yosys JSON netlist."""

import json
import sys

# read_slang drives a variable that nothing assigns through a buffer from a
# constant x, so we report every buffer with an x input bit.
design = json.load(open(sys.argv[1]))
problems = []
for module_name, module in design["modules"].items():
    names = {}
    for net_name, net in module.get("netnames", {}).items():
        for bit in net["bits"]:
            names.setdefault(bit, net_name)
    for cell_name, cell in module.get("cells", {}).items():
        directions = cell.get("port_directions", {})
        for port, bits in cell.get("connections", {}).items():
            if cell["type"] == "$buf" and directions.get(port) == "input" and "x" in bits:
                driven = [names.get(bit) for bit in cell["connections"].get("Y", [])]
                target = next((name for name in driven if name), cell_name)
                problems.append(f"{module_name}: {target} has undriven bits ({cell['type']})")
for problem in problems:
    print(problem)
sys.exit(1 if problems else 0)
