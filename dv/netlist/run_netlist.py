#!/usr/bin/env python3
"""Run the top-level RandomTest on the synthesized netlist with the ASAP7 cell models."""

import argparse
import os
import re
import sys
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
for folder in (ROOT / "dv", ROOT / "dv" / "common", ROOT / "dv" / "top"):
    sys.path.insert(0, str(folder))

import ame_sim  # noqa: E402

CELLS = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"

# The cell models leave undriven and unused pins, and the netlist has no
# timescale of its own.
NETLIST_ARGS = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "--timescale", "1ns/10ps"]

# Verilator allocated 393 MB for the 10,543 cells of the ame_regs netlist, so
# we refuse a build whose share at that rate is more than the free memory
# rather than let it run into the out-of-memory killer hours later.
BYTES_PER_CELL = 38_000
CELL = re.compile(r"^\s*\w+_ASAP7_75t_R\s", re.MULTILINE)


def available_memory():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) * 1024
    raise RuntimeError("no MemAvailable in /proc/meminfo")


class NetlistVerilator(Verilator):
    """Verilator with only the top-level ports public.

    The runner makes every signal public, which on a netlist of half a million
    cells keeps Verilator from inlining any cell and multiplies its memory, and
    the testbench only drives and reads ports.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        commands[0][1:1] = ["--public-depth", "1"]
        return commands


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--messages", type=int, default=12, help="random messages per port")
    parser.add_argument("--build", type=Path, default=ame_sim.BUILD / "netlist" / "random")
    args = parser.parse_args()

    sources = [args.netlist] + sorted(CELLS.glob("*RVT*.v")) + [CELLS / "empty.v"]
    sources += ame_sim.macro_models()
    missing = [str(source) for source in sources if not source.is_file()]
    if missing:
        sys.exit(f"netlist test: missing {' '.join(missing)}")

    cells = len(CELL.findall(args.netlist.read_text()))
    needed, available = cells * BYTES_PER_CELL, available_memory()
    if needed > available:
        sys.exit(f"netlist test: the Verilator build of {cells:,} cells needs about "
                 f"{needed / 2**30:.1f} GB and {available / 2**30:.1f} GB are free")

    path = [str(Path(sys.executable).parent), str(ame_sim.VERILATOR.parent)]
    os.environ["PATH"] = os.pathsep.join(path + [os.environ["PATH"]])
    args.build.mkdir(parents=True, exist_ok=True)

    runner = NetlistVerilator()
    runner.build(sources=sources, build_args=ame_sim.BUILD_ARGS + NETLIST_ARGS,
                 hdl_toplevel="ame_top", build_dir=args.build, always=True,
                 log_file=args.build / "build.log")

    results = args.build / "results.xml"
    seed = ame_sim.SEED
    runner.test(test_module="tb_top", hdl_toplevel="ame_top", testcase="RandomTest", seed=seed,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                extra_env={"AME_SEED": str(seed), "AME_MAX_CYCLES": "400000",
                           "AME_FEATURES": "1111", "AME_BUILD": str(ame_sim.BUILD),
                           "AME_RANDOM_MESSAGES": str(args.messages)},
                build_dir=args.build, test_dir=args.build, results_xml=str(results),
                log_file=args.build / "sim.log")

    if not results.is_file():
        sys.exit(f"netlist test: no results at {results}")
    tests, failed = get_results(results)
    if tests != 1 or failed:
        sys.exit(f"netlist test: {failed} of {tests} tests failed, see {args.build / 'sim.log'}")
    print(f"netlist test: RandomTest passed with {args.messages} messages per port")


if __name__ == "__main__":
    main()
