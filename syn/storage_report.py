#!/usr/bin/env python3
"""Logical storage of the elaborated design, grouped as the storage target counts it."""

import argparse
import json
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
MBIT = 1 << 20

# Sections, first match wins. Each pattern is searched in the instance path,
# written as instance:module pairs joined by "/" and ending in the array name.
# A section that names modules also counts their flip-flops, for tables that
# are kept in registers.
SECTIONS = [
    ("partition state", "ownership bitmaps", r"ame_order_store.*own", ()),
    ("partition state", "order store", r"ame_order_store", ()),
    ("partition state", "order map", r"ame_order_map", ()),
    ("partition state", "level directory", r"ame_level_index.*dir", ()),
    ("partition state", "leaf bitmaps", r"ame_level_index.*(leaf|bitmap)", ()),
    ("partition state", "level pool", r"ame_level_index", ()),
    ("partition state", "instrument and session tables", r"ame_(trading_ctrl|session)",
     ("ame_trading_ctrl", "ame_session")),
    ("message buffers", "ingress buffers", r"ame_ingress", ()),
    ("message buffers", "egress queues", r"ame_egress", ()),
    ("message buffers", "output FIFOs", r"ame_(journal|report)", ()),
]

FLOP_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
              "$sdffce", "$dffsr", "$dffsre"}
FINE_FLOP = re.compile(r"\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE)_")

# The coarse steps of yosys synth and the start of its fine ones, which are
# where synthesis removes registers that never change
REGISTER_OPT = ("opt_expr; opt_clean; opt -nodffe -nosdff; opt; wreduce; opt_clean; "
                "opt -fast -full; techmap; opt -fast")


def elaborate(file_list, top, json_path):
    """Elaborate with yosys and read_slang and write the design as JSON."""
    # Registers counted as storage are optimized first, because a field that is
    # always written with its reset value (such as the iceberg shift in the
    # instrument table) is held in the RTL but not in the netlist. The arrays
    # are left as elaborated, since their macros are black boxes in synthesis.
    units = " ".join(f"{module}$*" for *_, modules in SECTIONS for module in modules)
    optimize = "; ".join(f"{step} {units}" for step in REGISTER_OPT.split("; "))
    script = (f"read_slang -DSYNTHESIS --keep-hierarchy -I rtl -f {file_list} --top {top}; "
              f"hierarchy -top {top}; proc; {optimize}; memory_collect; write_json {json_path}")
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run([os.environ.get("YOSYS", "yosys"), "-q", "-p", script],
                            cwd=ROOT, env=env, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"storage report: elaboration failed\n{result.stdout}{result.stderr}")


def walk(modules, name, path, memories, flops):
    """Collect every memory and the flip-flop bits of each module below name."""
    for cell_name, cell in modules[name]["cells"].items():
        kind = cell["type"]
        if kind == "$mem_v2":
            size = int(cell["parameters"]["SIZE"], 2)
            width = int(cell["parameters"]["WIDTH"], 2)
            memid = cell["parameters"].get("MEMID", cell_name).lstrip("\\")
            memories.append((f"{path}/{memid}", size, width))
        elif kind in FLOP_TYPES:
            flops[path] += int(cell["parameters"]["WIDTH"], 2)
        elif FINE_FLOP.match(kind):
            flops[path] += 1
        elif kind in modules:
            walk(modules, kind, f"{path}/{cell_name}:{kind}", memories, flops)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--file-list", default="rtl/ame_default.f")
    parser.add_argument("--top", default="ame_top")
    parser.add_argument("--json", default="build/storage/design.json",
                        help="design JSON, written by yosys unless --reuse is given")
    parser.add_argument("--reuse", action="store_true")
    parser.add_argument("--list", action="store_true", help="print every array and stop")
    args = parser.parse_args()

    json_path = ROOT / args.json
    if not args.reuse:
        json_path.parent.mkdir(parents=True, exist_ok=True)
        elaborate(args.file_list, args.top, json_path)
    modules = json.loads(json_path.read_text())["modules"]
    if args.top not in modules:
        sys.exit(f"storage report: top module {args.top} not in {json_path}")

    memories = []
    flops = defaultdict(int)
    walk(modules, args.top, args.top, memories, flops)
    flop_bits = sum(flops.values())

    if args.list:
        for path, size, width in memories:
            print(f"{path} {size}x{width}")
        print(f"flip-flops outside memories {flop_bits} bits")
        return

    sections = defaultdict(list)
    other = []
    for path, size, width in memories:
        for group, label, pattern, _ in SECTIONS:
            if re.search(pattern, path):
                sections[(group, label)].append((path, size, width))
                break
        else:
            other.append((path, size, width))

    section_flops = defaultdict(int)
    for path, bits_here in flops.items():
        for group, label, pattern, modules in SECTIONS:
            if re.search(pattern, path):
                if modules:
                    section_flops[(group, label)] += bits_here
                break

    missing = [label for group, label, _, _ in SECTIONS
               if (group, label) not in sections and not section_flops[(group, label)]]
    if missing:
        sys.exit("storage report: no memory found for " + ", ".join(missing))

    def bits(entries):
        return sum(size * width for _, size, width in entries)

    total = bits(memories)
    for group in dict.fromkeys(group for group, _, _, _ in SECTIONS):
        print(group)
        group_bits = 0
        for section_group, label, _, _ in SECTIONS:
            if section_group != group:
                continue
            entries = sections[(group, label)]
            in_flops = section_flops[(group, label)]
            group_bits += bits(entries) + in_flops
            note = f", {in_flops} in flip-flops" if in_flops else ""
            print(f"  {label:32s} {bits(entries) + in_flops:>10d} bits  "
                  f"{len(entries):>4d} arrays{note}")
        print(f"  {'total':32s} {group_bits:>10d} bits  {group_bits / MBIT:8.3f} Mbit")
    if other:
        print("other memories")
        for path, size, width in other:
            print(f"  {path} {size}x{width}")
        print(f"  {'total':32s} {bits(other):>10d} bits")
    print(f"all memories {total} bits, {total / MBIT:.3f} Mbit")
    print(f"flip-flops outside memories {flop_bits} bits")


if __name__ == "__main__":
    main()
