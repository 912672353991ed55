#!/usr/bin/env python3
"""List the flip-flops of the book engine whose names belong to a build option."""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]

# Name patterns of the state each option brings
OPTIONS = {
    "FeatAuction": r"unx|uncross|auction|from_tick",
    "FeatIceberg": r"iceberg|peak|(^|[._])ext(ension)?_|hidden|refresh|slice",
    "FeatStp": r"stp|group",
    "FeatSnapshot": r"snap",
}


def flop_names(netlist):
    """Yield (module, register name, width) for every flip-flop, named after its Q net."""
    for module_name, module in netlist["modules"].items():
        names = {}
        for net_name, net in module.get("netnames", {}).items():
            if net.get("hide_name"):
                continue
            for bit in net["bits"]:
                names.setdefault(bit, net_name)
        widths = {}
        for cell in module.get("cells", {}).values():
            kind = cell["type"]
            if not (kind.startswith("$") and ("dff" in kind or kind in ("$ff", "$dffsr"))):
                continue
            for bit in cell["connections"].get("Q", []):
                name = names.get(bit, "(unnamed)")
                widths[name] = widths.get(name, 0) + 1
        for name, width in sorted(widths.items()):
            yield module_name, name, width


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", nargs="?", default="rtl/ame_reduced.f", help="build list")
    parser.add_argument("--top", default="ame_match")
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    # No optimization after proc, so a register that only synthesis would fold away still shows
    with tempfile.TemporaryDirectory() as tmp:
        out = Path(tmp) / "netlist.json"
        script = (f"read_slang -DSYNTHESIS -Irtl -f {args.build} --top {args.top} --keep-hierarchy; "
                  f"hierarchy -check -top {args.top}; proc; write_json {out}")
        run = subprocess.run([args.yosys, "-q", "-p", script], cwd=ROOT, capture_output=True,
                             text=True)
        if run.returncode != 0:
            sys.stderr.write(run.stdout + run.stderr)
            sys.exit("yosys failed")
        netlist = json.load(open(out))

    flops = list(flop_names(netlist))
    total = sum(width for _, _, width in flops)
    print(f"{args.build} top {args.top}: {total} flip-flop bits in {len(flops)} registers")
    for option, pattern in OPTIONS.items():
        hits = [(m, n, w) for m, n, w in flops if re.search(pattern, n, re.IGNORECASE)]
        bits = sum(w for _, _, w in hits)
        print(f"{option} ({pattern}): {bits} bits in {len(hits)} registers")
        for module, name, width in hits:
            print(f"  {module}: {name} [{width}]")


if __name__ == "__main__":
    main()
