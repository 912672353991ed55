#!/usr/bin/env python3
"""Fail when a layout unit is built with other parameters than the default build gives it.

slang elaborates the build list with its top and, as further tops, each unit
with the overrides that syn/config.mk names in AME_PARAMS_<unit>, as the flow
builds it, and dumps the design as JSON. Every parameter of every instance of
the unit under the top must equal that of the unit built alone.
"""

import argparse
import json
import subprocess
import sys
import tempfile
from pathlib import Path


def unit_overrides(config, extra):
    """Return the layout units and their AME_PARAMS_<unit> as name value pairs, read by make."""
    rule = "unit-params: ; $(foreach u,$(AME_PNR_UNITS),$(info $(u) $(AME_PARAMS_$(u))))"
    lines = subprocess.run(["make", "-s", "--no-print-directory", "-f", str(config), "--eval", rule,
                            "unit-params"], check=True, capture_output=True, text=True).stdout
    units = {}
    for line in lines.splitlines():
        unit, *words = line.split()
        if len(words) % 2:
            raise ValueError(f"AME_PARAMS_{unit} is not name value pairs: {' '.join(words)}")
        units[unit] = list(zip(words[::2], words[1::2]))
    if not units:
        raise ValueError(f"no AME_PNR_UNITS in {config}")
    for unit in extra:
        units.setdefault(unit, [])
    return units


def elaborate(args, tops, overrides):
    """Return the design members and the bodies by address from slang's AST dump."""
    with tempfile.TemporaryDirectory() as folder:
        dump = Path(folder) / "ast.json"
        command = [args.slang, "-q", "-DSYNTHESIS", "-DAME_SYNTH_MACROS",
                   "-I", str(args.include), "-f", str(args.file_list), *map(str, args.macros),
                   *[arg for top in tops for arg in ("--top", top)],
                   *[f"-G{name}={value}" for name, value in overrides], "--ast-json", str(dump)]
        run = subprocess.run(command, capture_output=True, text=True)
        if run.returncode or not dump.exists():
            raise ValueError(f"slang failed:\n{run.stdout}{run.stderr}")
        design = json.loads(dump.read_text())["design"]
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(design)
    return [m for m in design["members"] if m.get("kind") == "Instance"], bodies


def body_of(instance, bodies):
    """An instance's body, or the address and name of an equal body dumped before it."""
    body = instance["body"]
    return body if isinstance(body, dict) else bodies[body.split()[0]]


def parameters(body):
    """Every parameter of a module body, by name, as slang gives its value."""
    values = {}
    for member in body["members"]:
        if member["kind"] == "Parameter":
            values[member["name"]] = member["value"]
        elif member["kind"] == "TypeParameter":
            values[member["name"]] = member["type"]
    return values


def instances(scope, bodies, path, found):
    """Every instance below a body or generate block, by module name, with its path and body."""
    for member in scope.get("members", []):
        kind, name = member["kind"], member["name"]
        if kind == "Instance":
            inner = body_of(member, bodies)
            found.setdefault(inner["name"], []).append((f"{path}.{name}", inner))
            instances(inner, bodies, f"{path}.{name}", found)
        elif kind == "GenerateBlock" and not member["isUninstantiated"]:
            instances(member, bodies, f"{path}.{name}" if name else path, found)
        elif kind in ("GenerateBlockArray", "InstanceArray"):
            blocks = [block for block in member["members"] if block["kind"] == "GenerateBlock"]
            for index, block in enumerate(blocks):
                if not block["isUninstantiated"]:
                    instances(block, bodies, f"{path}.{name}[{index}]", found)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--config", type=Path, required=True, help="syn/config.mk")
    parser.add_argument("--file-list", type=Path, required=True)
    parser.add_argument("--include", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--macros", type=Path, nargs="*", default=[], help="macro models")
    parser.add_argument("--unit", action="append", default=[],
                        help="a further unit to check, such as the one the flow builds")
    args = parser.parse_args()

    try:
        units = unit_overrides(args.config, args.unit)
        plain = [unit for unit, pairs in units.items() if not pairs]
        tops, bodies = elaborate(args, [args.top, *plain], [])
        alone = {}
        for top in tops:
            alone[top["name"]] = parameters(body_of(top, bodies))
        for unit, pairs in units.items():
            if pairs:
                more, more_bodies = elaborate(args, [unit], pairs)
                alone[unit] = parameters(body_of(more[0], more_bodies))
        top = next(top for top in tops if top["name"] == args.top)
        found = {}
        instances(body_of(top, bodies), bodies, args.top, found)
    except (OSError, ValueError, KeyError, TypeError, StopIteration, IndexError,
            subprocess.CalledProcessError) as error:
        sys.exit(f"unit-params: cannot read the parameters: {error!r}")

    faults, checked = 0, 0
    for unit, pairs in units.items():
        given = " ".join(f"{name}={value}" for name, value in pairs) or "its defaults"
        if unit not in found or unit not in alone:
            print(f"{unit}: {'no instance under ' + args.top if unit not in found else 'not elaborated'}")
            faults += 1
            continue
        for path, body in found[unit]:
            values = parameters(body)
            names = sorted(set(values) | set(alone[unit]))
            diffs = [f"{name} {values.get(name, 'absent')} in {args.top}, "
                     f"{alone[unit].get(name, 'absent')} alone" for name in names
                     if values.get(name) != alone[unit].get(name)]
            checked += 1
            if diffs:
                faults += 1
                print(f"{unit} with {given}, at {path}: " + "; ".join(diffs))
    if faults:
        sys.exit(f"unit-params: {faults} units or instances differ from the {args.top} build")
    print(f"unit-params: {len(units)} units, {checked} instances in {args.top}, every parameter equal")


if __name__ == "__main__":
    main()
