#!/usr/bin/env python3
"""Time the whole block from the glue of ame_top and the units' timing models."""

import argparse
import gzip
import os
import re
import subprocess
import sys
from pathlib import Path

from model_stamp import CORNERS, FLOW_HOME, find_layout, find_models, first_change, stamp, tool_entries

NAMED_PATHS = ("level_walk", "port_enabled", "link_loop")


def clock_tree(model):
    """Return the earliest and latest rising clock tree path of a model's clk_i, in ps.

    write_timing_model gives them as min_clock_tree_path and
    max_clock_tree_path arcs on the clock pin.
    """
    text = gzip.open(model, "rt").read() if model.suffix == ".gz" else model.read_text()
    unit = re.search(r'time_unit\s*:\s*"1(ps|ns)"', text)
    pin = re.search(r'pin\("?clk_i"?\)\s*\{(.*?)\n    \}', text, re.S)
    if unit is None or pin is None:
        raise ValueError(f"{model.name}: no time unit or no clk_i")
    paths = dict(re.findall(r"timing_type : (min|max)_clock_tree_path;\s*cell_rise\(scalar\) \{\s*"
                            r'values\("([-0-9.eE+]+)"\)', pin.group(1)))
    if set(paths) != {"min", "max"}:
        raise ValueError(f"{model.name}: no clock tree paths on clk_i")
    scale = 1000.0 if unit.group(1) == "ns" else 1.0
    return float(paths["min"]) * scale, float(paths["max"]) * scale


def strip_parameters(source, target):
    """Write the glue netlist without the parameter overrides of the unit instances.

    OpenSTA's Verilog reader stops on an instance with parameters (STA-0171),
    and a unit's model already holds the timing of its own parameters.
    """
    text = source.read_text()
    text, count = re.subn(r"(\n\s+ame_\w+) #\(\n(?:\s+\.\w+\([^()\n]*\),?\n)+\s+\)", r"\1", text)
    target.write_text(text)
    return count


def read_report(path):
    """Read the figures that syn/sta_top.tcl writes, failing on any line it cannot read."""
    slacks, named, worst, arcs, ports, reset = {}, {}, [], None, {}, {"glue": []}
    for line in path.read_text().splitlines():
        port_clock = re.fullmatch(r"port clock (\d+) wrong (\d+) ?(.*)", line)
        latency = re.fullmatch(r"io latency (WC|BC) (none|-?[0-9.]+) units (.*)", line)
        port_hold = re.fullmatch(r"port hold (inputs|outputs) (WC|BC) (none|-?[0-9.]+)(?: (.*))?", line)
        margin = re.fullmatch(r"margin arcs (\d+)", line)
        open_inputs = re.fullmatch(r"open inputs (\d+) ?(.*)", line)
        slack = re.fullmatch(r"(WC|BC) (setup|hold) (-?[0-9.]+)", line)
        path_line = re.fullmatch(r"path (\w+) (WC|BC) setup (none|-?[0-9.]+)(?: (.*))?", line)
        worst_line = re.fullmatch(r"worst (\d+) (WC|BC) (-?[0-9.]+) (.*)", line)
        synchronizer = re.fullmatch(r"reset synchronizer (\d+) loads (\d+) units (\d+)", line)
        reset_latency = re.fullmatch(r"reset latency (WC|BC) (none|-?[0-9.]+) missing (\d+) ?(.*)", line)
        glue_latency = re.fullmatch(r"glue latency (WC|BC) (\S+) (none|-?[0-9.]+) missing (\d+) units ?(.*)",
                                    line)
        reset_check = re.fullmatch(r"reset (recovery|removal) (WC|BC) (none|-?[0-9.]+) timed (\d+) of (\d+)"
                                   r" untimed (\S+) ?(.*)", line)
        if port_clock:
            ports["clock"] = (int(port_clock.group(1)), int(port_clock.group(2)), port_clock.group(3))
        elif latency:
            value = latency.group(2)
            ports[("latency", latency.group(1))] = (None if value == "none" else float(value),
                                                   latency.group(3).replace(",", ", "))
        elif port_hold:
            value = port_hold.group(3)
            ports[(port_hold.group(1), port_hold.group(2))] = (
                None if value == "none" else float(value), port_hold.group(4) or "")
        elif margin:
            arcs = int(margin.group(1))
        elif open_inputs:
            ports["open"] = (int(open_inputs.group(1)), open_inputs.group(2))
        elif slack:
            slacks[(slack.group(1), slack.group(2))] = float(slack.group(3))
        elif path_line:
            value = path_line.group(3)
            named[(path_line.group(1), path_line.group(2))] = (
                None if value == "none" else float(value), path_line.group(4) or "")
        elif worst_line:
            worst.append((worst_line.group(2), float(worst_line.group(3)), worst_line.group(4)))
        elif synchronizer:
            reset["synchronizer"] = tuple(int(group) for group in synchronizer.groups())
        elif reset_latency:
            value = reset_latency.group(2)
            reset[("latency", reset_latency.group(1))] = (
                None if value == "none" else float(value), int(reset_latency.group(3)),
                reset_latency.group(4).replace(",", ", "))
        elif glue_latency:
            value = glue_latency.group(3)
            reset["glue"].append((glue_latency.group(1), glue_latency.group(2),
                                  None if value == "none" else float(value), int(glue_latency.group(4)),
                                  glue_latency.group(5).replace(",", ", ")))
        elif reset_check:
            value = reset_check.group(3)
            untimed = reset_check.group(6)
            reset[(reset_check.group(1), reset_check.group(2))] = (
                None if value == "none" else float(value), int(reset_check.group(4)),
                int(reset_check.group(5)), "" if untimed == "-" else untimed.replace(",", ", "),
                reset_check.group(7))
        else:
            raise ValueError(f"{path.name}: cannot read '{line}'")
    missing = ["margin arcs"] if arcs is None else []
    missing += ["port clock"] if "clock" not in ports else []
    missing += ["open inputs"] if "open" not in ports else []
    missing += [f"{k} {c}" for c in CORNERS for k in ("latency", "inputs", "outputs")
                if (k, c) not in ports]
    missing += [f"{c} {k}" for c in CORNERS for k in ("setup", "hold") if (c, k) not in slacks]
    missing += [f"path {n} {c}" for n in NAMED_PATHS for c in CORNERS if (n, c) not in named]
    missing += ["reset synchronizer"] if "synchronizer" not in reset else []
    missing += [f"reset {k} {c}" for c in CORNERS for k in ("latency", "recovery", "removal")
                if (k, c) not in reset]
    if missing:
        raise ValueError(f"{path.name} has no {', '.join(missing)}")
    return slacks, named, worst, arcs, ports, reset


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True, help="glue netlist of make synth-glue")
    parser.add_argument("--sdc", type=Path, required=True)
    parser.add_argument("--work", type=Path, nargs="+", required=True, help="flow work folders")
    parser.add_argument("--models", type=Path, required=True,
                        help="results folder of this build, where make timing-model writes")
    parser.add_argument("--committed", type=Path, required=True, help="committed models and stamps")
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parent.parent,
                        help="tree the committed stamps are compared with")
    parser.add_argument("--flow", type=Path, default=FLOW_HOME)
    parser.add_argument("--margin", type=float, default=100.0, help="wire margin in ps")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    # Layouts and models
    # A layout of this machine is taken with the models written from it when
    # the stamp recorded at its start is that of this tree, and otherwise the
    # committed models when theirs is. A layout without a recorded stamp may
    # be of any tree, so it is never taken.
    faults = {}
    models = []
    trees = []
    committed = []
    tools = None
    print(f"{'Unit':<24} Models")
    for unit in args.units:
        layout = find_layout(args.work, unit)
        found = layout and find_models([args.models / unit, layout], unit, layout)
        recorded = layout / "stamp" if layout else None
        packed = [args.committed / f"{unit}_{corner}.lib.gz" for corner in CORNERS]
        stamped = args.committed / f"{unit}.stamp"
        current = None
        if (found and recorded.exists()) or stamped.exists():
            try:
                tools = tools or tool_entries(args.flow)
                current = stamp(args.root, unit, args.flow, tools)
            except (OSError, ValueError, subprocess.CalledProcessError) as error:
                sys.exit(f"sta-top: cannot stamp {unit}: {error}")
        change = found and recorded.exists() and first_change(recorded.read_text(), current)
        complete = stamped.exists() and all(map(Path.exists, packed))
        if found and recorded.exists() and not change:
            state = str(layout)
        elif complete and first_change(stamped.read_text(), current) is None:
            found = packed
            state = f"committed in {args.committed}"
            committed.append(unit)
        else:
            if layout is None:
                state = "no layout"
            elif not found:
                state = f"{layout} has no timing model as new as it"
            elif not recorded.exists():
                state = f"{layout} has no recorded stamp"
            else:
                state = f"{layout} is of a tree that differs in {change}"
            if not stamped.exists():
                state += ", none committed"
            elif not complete:
                state += ", a committed stamp without both models"
            else:
                differs = first_change(stamped.read_text(), current)
                state += f", committed models of a tree that differs in {differs}"
            faults.setdefault("units without a layout or committed models of this tree", []).append(
                f"{unit} ({state})")
            found = None
        if found:
            models += [unit, *map(str, found)]
            try:
                for corner, model in zip(CORNERS, found):
                    trees += [unit, corner, *(f"{delay:.1f}" for delay in clock_tree(model))]
            except (OSError, ValueError) as error:
                faults.setdefault("models without a clock tree", []).append(f"{unit} ({error})")
        print(f"{unit:<24} {state}")
    print(f"\nTimed from committed models: {', '.join(committed) or 'none'}")

    # OpenSTA run
    args.out.mkdir(parents=True, exist_ok=True)
    netlist = args.out / "glue.v"
    if strip_parameters(args.netlist, netlist) == 0:
        sys.exit(f"sta-top: no unit instance found in {args.netlist}")
    report = args.out / "sta_top.rpt"
    report.unlink(missing_ok=True)
    environment = dict(os.environ, STA_MODELS=" ".join(models), STA_CLOCK_TREES=" ".join(trees),
                       STA_NETLIST=str(netlist),
                       STA_SDC=str(args.sdc), STA_WIRE_MARGIN=str(args.margin),
                       STA_REPORT=str(report))
    script = Path(__file__).with_name("sta_top.tcl")
    with open(args.out / "sta_top.log", "w") as log:
        run = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(script)],
                             env=environment, stdout=log, stderr=subprocess.STDOUT)
    if run.returncode:
        sys.exit(f"sta-top: OpenSTA failed, see {args.out / 'sta_top.log'}")

    # A layout from other RTL can lack a port that the glue connects, which
    # OpenSTA only warns about (STA-0201) before leaving the pin unconnected.
    log_text = (args.out / "sta_top.log").read_text()
    for instance, port in re.findall(r"Warning 201: .*instance (\S+)\s+port (\S+) not found", log_text):
        faults.setdefault("glue pins missing from a model", []).append(f"{instance}/{port}")
    try:
        slacks, named, worst, arcs, ports, reset = read_report(report)
    except (OSError, ValueError) as error:
        sys.exit(f"sta-top: {error}")

    # Model inputs without a net
    count, examples = ports["open"]
    if count:
        faults.setdefault("model inputs left open by the glue", []).append(
            f"{count}" + (f", such as {examples}" if examples else ""))

    # Block ports
    # The top's data ports are timed from io_clock, whose latency at each
    # corner is the units' clock insertion delay, as the units' own ports are.
    total, wrong, examples = ports["clock"]
    print(f"\nBlock ports: {total - wrong} of {total} data ports timed from io_clock")
    if wrong or not total:
        faults.setdefault("block ports not timed from io_clock", []).append(
            f"{wrong} of {total}" + (f", such as {examples}" if examples else ""))
    for corner in CORNERS:
        latency, units = ports[("latency", corner)]
        if latency is None:
            print(f"{corner} io_clock latency not found, the units on the ports are {units}")
            faults.setdefault("io_clock latency without a model of every unit on the ports",
                              []).append(corner)
        else:
            print(f"{corner} io_clock latency {latency:.1f} ps, the middle of the clock trees of {units}")
        for side in ("inputs", "outputs"):
            slack, text = ports[(side, corner)]
            shown = "not timed" if slack is None else f"{slack:+.1f}"
            way = "from" if side == "inputs" else "to"
            print(f"{corner} hold {way} the block's {side} {shown} {text}".rstrip())
            if slack is None:
                faults.setdefault("block port paths not timed", []).append(f"{side} {corner}")
            elif slack < 0:
                faults.setdefault("negative slack", []).append(f"block {side} {corner} hold")

    # Reset synchronizer and the other glue flops
    flops, loads, units = reset["synchronizer"]
    print(f"\nReset synchronizer of {flops} flip-flops with {loads} loads in {units} units")
    if not flops or not loads:
        faults.setdefault("reset synchronizer or its loads not found", []).append(
            f"{flops} flops, {loads} loads")
    for corner in CORNERS:
        latency, count, examples = reset[("latency", corner)]
        if latency is None:
            print(f"{corner} synchronizer clock latency not found")
            faults.setdefault("reset synchronizer without a clock latency", []).append(corner)
        else:
            print(f"{corner} synchronizer clock latency {latency:.1f} ps, the latest clock tree of its units")
        if count:
            faults.setdefault("units on the reset without a clock tree", []).append(
                f"{count} at {corner}" + (f", such as {examples}" if examples else ""))
        for check in ("recovery", "removal"):
            slack, timed, total, untimed, text = reset[(check, corner)]
            shown = "not timed" if slack is None else f"{slack:+.1f}"
            print(f"{corner} {check} {shown}, {timed} of {total} loads timed {text}".rstrip())
            if slack is None or timed < total:
                faults.setdefault("reset loads not timed", []).append(
                    f"{check} {corner} {total - timed} of {total}"
                    + (f", such as {untimed}" if untimed else ""))
            if slack is not None and slack < 0:
                faults.setdefault("negative slack", []).append(f"reset {check} {corner}")
    for corner, name, latency, count, units in reset["glue"]:
        shown = "not found" if latency is None else f"{latency:.1f} ps"
        print(f"{corner} clock latency of {name} {shown}, "
              f"the middle of the clock trees of {units or 'no unit'}")
        if latency is None or count:
            faults.setdefault("glue flops without a clock latency from every unit around them", []).append(
                f"{name} {corner}")

    # Figures
    print(f"\nWire margin {args.margin:.0f} ps on {arcs} net arcs at unit pins, slack in ps")
    for corner in CORNERS:
        print(f"{corner} setup {slacks[(corner, 'setup')]:+.1f}  hold {slacks[(corner, 'hold')]:+.1f}")
        for check in ("setup", "hold"):
            if slacks[(corner, check)] < 0:
                faults.setdefault("negative slack", []).append(f"{corner} {check}")
    print()
    for name in NAMED_PATHS:
        for corner in CORNERS:
            slack, text = named[(name, corner)]
            shown = "not timed" if slack is None else f"{slack:+.1f}"
            print(f"{name} {corner} setup {shown} {text}".rstrip())
            if slack is None:
                faults.setdefault("named paths not timed", []).append(f"{name} {corner}")
            elif slack < 0:
                faults.setdefault("negative slack", []).append(f"{name} {corner}")
    print("\nTen worst setup paths across units")
    for rank, (corner, slack, text) in enumerate(worst, 1):
        print(f"{rank:>2} {corner} {slack:+.1f} {text}")

    if faults:
        print("\nsta-top failed")
        for fault, items in faults.items():
            print(f"{fault}: {', '.join(dict.fromkeys(items))}")
        sys.exit(1)


if __name__ == "__main__":
    main()
