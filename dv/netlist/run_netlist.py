#!/usr/bin/env python3
"""Run the top-level RandomTest on the synthesized netlist with the ASAP7 cell models."""

import argparse
import os
import re
import sys
import time
from pathlib import Path

from cocotb_tools.runner import Icarus, Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
for folder in (ROOT / "dv", ROOT / "dv" / "common", ROOT / "dv" / "top"):
    sys.path.insert(0, str(folder))

import ame_sim  # noqa: E402

CELLS = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"
TIMESCALE = ("1ns", "10ps")

# The cell models leave undriven and unused pins, and the netlist has no
# timescale of its own.
VERILATOR_ARGS = ["-Wno-fatal", "-Wno-lint", "-Wno-style"]

# Peak memory of a build as a fixed part plus a part per cell. Verilator took
# 396 MiB for the 10,832 cells of the ame_regs netlist and 1,138 MiB for the
# 40,837 of ame_sequencer, which puts the whole top at 10.1 GiB. Iverilog took
# 153 MiB for ame_regs and 4.5 GiB for the top, and vvp then ran the top in
# 1.7 GiB. We refuse a build that does not fit in the free memory rather than
# let it run into the out-of-memory killer.
MEMORY = {"verilator": (135e6, 25_900), "icarus": (35e6, 11_600)}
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


def build(simulator, sources, build_dir):
    if simulator == "verilator":
        runner = NetlistVerilator()
        build_args = ame_sim.BUILD_ARGS + VERILATOR_ARGS
    else:
        runner = Icarus()
        build_args = []
    runner.build(sources=sources, build_args=build_args, hdl_toplevel="ame_top", build_dir=build_dir,
                 defines={"AME_RAM_RANDOM_INIT": 1}, always=True, timescale=TIMESCALE,
                 log_file=build_dir / "build.log")
    return runner


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--simulator", choices=sorted(MEMORY), default="icarus")
    parser.add_argument("--messages", type=int, default=12, help="random messages per port")
    parser.add_argument("--build", type=Path)
    args = parser.parse_args()
    build_dir = args.build or ame_sim.BUILD / "netlist" / f"random_{args.simulator}"

    sources = [args.netlist] + sorted(CELLS.glob("*RVT*.v")) + [CELLS / "empty.v"]
    sources += ame_sim.macro_models()
    missing = [str(source) for source in sources if not source.is_file()]
    if missing:
        sys.exit(f"netlist test: missing {' '.join(missing)}")

    cells = len(CELL.findall(args.netlist.read_text()))
    fixed, per_cell = MEMORY[args.simulator]
    needed, available = fixed + cells * per_cell, available_memory()
    if needed > available:
        sys.exit(f"netlist test: the {args.simulator} build of {cells:,} cells needs about "
                 f"{needed / 2**30:.1f} GB and {available / 2**30:.1f} GB are free")

    path = [str(Path(sys.executable).parent), str(ame_sim.VERILATOR.parent)]
    os.environ["PATH"] = os.pathsep.join(path + [os.environ["PATH"]])
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)

    started = time.monotonic()
    runner = build(args.simulator, sources, build_dir)
    built = time.monotonic()

    seed = ame_sim.SEED
    runner.test(test_module="tb_top", hdl_toplevel="ame_top", testcase="RandomTest", seed=seed,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                extra_env={"AME_SEED": str(seed), "AME_MAX_CYCLES": "400000",
                           "AME_FEATURES": "1111", "AME_BUILD": str(ame_sim.BUILD),
                           "AME_RANDOM_MESSAGES": str(args.messages)},
                build_dir=build_dir, test_dir=build_dir, results_xml=str(results),
                log_file=build_dir / "sim.log")
    finished = time.monotonic()

    if not results.is_file():
        sys.exit(f"netlist test: no results at {results}")
    tests, failed = get_results(results)
    if tests != 1 or failed:
        sys.exit(f"netlist test: {failed} of {tests} tests failed, see {build_dir / 'sim.log'}")
    print(f"netlist test: RandomTest passed on {cells:,} cells in {args.simulator} with {args.messages} "
          f"messages per port, build {built - started:.0f} s, run {finished - built:.0f} s")


if __name__ == "__main__":
    main()
