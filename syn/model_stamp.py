#!/usr/bin/env python3
"""Stamp of what a unit's layout is made from, and the committed timing models that carry it."""

import argparse
import gzip
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

PLATFORM = "asap7"
NICKNAME = "arberth_me"
CORNERS = ("WC", "BC")
ROOT = Path(__file__).resolve().parent.parent
FLOW_HOME = Path("/opt/orfs/flow")


def sha256(data):
    return hashlib.sha256(data).hexdigest()


def flow_settings(root, unit):
    """The flow's variables for the unit as syn/config.mk sets them, and every file they name."""
    names = ("VERILOG_FILES", "VERILOG_INCLUDE_DIRS", "VERILOG_DEFINES", "VERILOG_TOP_PARAMS")
    rule = ("stamp: ; $(foreach v," + " ".join(names) + ",$(info $(v)=$($(v))))"
            "$(info FILES=$(foreach v,$(.VARIABLES),$(if $(filter file,$(origin $(v))),$($(v)))))")
    run = subprocess.run(["make", "-s", "--no-print-directory", "-f", str(root / "syn" / "config.mk"),
                          f"AME_UNIT={unit}", "--eval", rule, "stamp"],
                         capture_output=True, text=True)
    if run.returncode:
        raise ValueError(f"cannot read syn/config.mk for {unit}:\n{run.stderr}")
    settings = dict(line.split("=", 1) for line in run.stdout.splitlines() if "=" in line)
    missing = [name for name in (*names, "FILES") if name not in settings]
    if missing:
        raise ValueError(f"syn/config.mk gives no {', '.join(missing)}")
    return settings


def flow_scripts(root, settings):
    """syn/config.mk, and every file of syn/ that the flow's variables name or that those source."""
    syn = root / "syn"
    found = [syn / "config.mk"]
    queue = [Path(word) for word in settings["FILES"].split()
             if word.startswith(f"{syn}/") and Path(word).is_file()]
    while queue:
        path = queue.pop(0)
        if path in found:
            continue
        found.append(path)
        if path.suffix == ".tcl":
            for name in re.findall(r"source \[file join \[file dirname \[info script\]\] (\S+?)\]",
                                   path.read_text()):
                queue.append(path.parent / name)
    return sorted(found)


def tcl_words(body):
    """The top-level words of a Tcl list, with braced words kept whole."""
    words, depth, start = [], 0, None
    for index, char in enumerate(body):
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        if start is None and not char.isspace():
            start = index
        elif start is not None and depth == 0 and char.isspace():
            words.append(body[start:index])
            start = None
    if start is not None:
        words.append(body[start:])
    return words


def unit_constraints(text, unit):
    """The SDC as it reaches one unit: without comments, and with each table keyed by unit name
    cut down to that unit's entry, so that a change for another unit leaves this stamp alone."""
    text = "\n".join(line for line in text.splitlines() if not line.lstrip().startswith("#"))
    pieces, position = [], 0
    for match in re.finditer(r"set (\w+) \{", text):
        if match.start() < position:
            continue
        depth, end = 0, match.end() - 1
        for end in range(match.end() - 1, len(text)):
            depth += {"{": 1, "}": -1}.get(text[end], 0)
            if depth == 0:
                break
        words = tcl_words(text[match.end():end])
        keys = words[::2]
        if len(words) % 2 == 0 and keys and all(re.fullmatch(r"ame_\w+", key) for key in keys):
            entries = dict(zip(keys, words[1::2]))
            kept = f"{unit} {entries[unit]}" if unit in entries else ""
            pieces += [text[position:match.end()], kept]
            position = end
    pieces.append(text[position:])
    return "".join(pieces)


def rtl_sources(root, unit, settings):
    """Every source and header that elaborating the unit alone reads, as the flow elaborates it."""
    command = ["slang", "-q", *settings["VERILOG_DEFINES"].split(),
               *[f"-I{folder}" for folder in settings["VERILOG_INCLUDE_DIRS"].split()],
               *settings["VERILOG_FILES"].split(), "--top", unit]
    pairs = settings["VERILOG_TOP_PARAMS"].split()
    command += [f"-G{name}={value}" for name, value in zip(pairs[::2], pairs[1::2])]
    with tempfile.TemporaryDirectory() as folder:
        depfile = Path(folder) / "deps"
        run = subprocess.run([*command, "--depfile-trim", "--Mall", str(depfile)],
                             capture_output=True, text=True)
        if run.returncode or not depfile.exists():
            raise ValueError(f"slang cannot elaborate {unit}:\n{run.stdout}{run.stderr}")
        return sorted({Path(line).resolve() for line in depfile.read_text().split()})


def tool_entries(flow):
    """The flow's scripts and platform by content, and the versions of its tools."""
    digest = hashlib.sha256()
    files = [flow / "Makefile", *(flow / "scripts").rglob("*"), *(flow / "platforms" / PLATFORM).rglob("*")]
    for path in sorted(path for path in files if path.is_file()):
        digest.update(f"{path.relative_to(flow)}\n".encode())
        digest.update(path.read_bytes())
    entries = [(digest.hexdigest(), "flow", "")]
    for name, option in (("openroad", "-version"), ("yosys", "-V")):
        version = subprocess.run([name, option], capture_output=True, text=True, check=True).stdout.strip()
        entries.append((sha256(version.encode()), name, version.splitlines()[-1]))
    return entries


def stamp(root, unit, flow=FLOW_HOME, tools=None):
    """The stamp text of the unit's layout inputs in the tree at root."""
    root = root.resolve()
    settings = flow_settings(root, unit)
    entries = []
    for name in ("VERILOG_TOP_PARAMS", "VERILOG_DEFINES"):
        value = " ".join(settings[name].split())
        label = "parameters" if name == "VERILOG_TOP_PARAMS" else "defines"
        entries.append((sha256(value.encode()), label, value or "none"))
    for path in [*rtl_sources(root, unit, settings), *flow_scripts(root, settings)]:
        try:
            name = path.relative_to(root)
        except ValueError:
            raise ValueError(f"{unit} reads {path}, outside {root}") from None
        if name == Path("syn/constraint.sdc"):
            entries.append((sha256(unit_constraints(path.read_text(), unit).encode()), str(name), "unit part"))
        else:
            entries.append((sha256(path.read_bytes()), str(name), ""))
    entries += tools if tools is not None else tool_entries(flow)
    body = "".join(f"{digest} {name}\n" for digest, name, _ in entries)
    lines = [f"{sha256(body.encode())} {unit}"]
    lines += [f"{digest} {name} {value}".rstrip() for digest, name, value in entries]
    return "\n".join(lines) + "\n"


def read_stamp(text):
    """The stamp's unit, its overall hash and its inputs by name with their hashes."""
    head, *lines = text.splitlines()
    total, unit = head.split()
    inputs = {}
    for line in lines:
        digest, name = line.split()[:2]
        inputs[name] = digest
    return unit, total, inputs


def first_change(old, new):
    """The first input of new whose hash differs from old, or None if the stamps are equal."""
    _, old_total, old_inputs = read_stamp(old)
    _, new_total, new_inputs = read_stamp(new)
    if old_total == new_total:
        return None
    for name, digest in new_inputs.items():
        if name not in old_inputs:
            return f"{name} (not read before)"
        if old_inputs[name] != digest:
            return name
    for name in old_inputs:
        if name not in new_inputs:
            return f"{name} (no longer read)"
    return "the stamp's own hash"


def find_layout(works, unit):
    """The results folder of the first work folder holding the unit's layout."""
    for work in works:
        results = work / "results" / PLATFORM / NICKNAME / unit
        if (results / "6_final.odb").exists():
            return results
    return None


def find_models(folders, unit, layout):
    """The unit's WC and BC models, if both exist, are newer than its layout and were
    written from it.

    The flow writes models into the layout's own folder. make timing-model
    writes them elsewhere with the database it read in a file named source,
    because a model as new as one clone's layout can come from another's.
    """
    database = layout / "6_final.odb"
    built = database.stat().st_mtime
    for folder in folders:
        if folder.resolve() != layout.resolve():
            source = folder / "source"
            if not source.exists() or source.read_text().strip() != str(database.resolve()):
                continue
        models = [folder / f"{unit}_{corner}.lib" for corner in CORNERS]
        if all(model.exists() and model.stat().st_mtime >= built for model in models):
            return models
    return None


def commit(args, unit):
    """Copy the models of the unit's layout, compressed, and its stamp into the committed folder."""
    layout = find_layout(args.work, unit)
    if layout is None:
        sys.exit(f"model-commit: no layout of {unit} in {' '.join(map(str, args.work))}")
    models = find_models([args.models / unit, layout], unit, layout)
    if models is None:
        sys.exit(f"model-commit: {layout} has no timing models as new as it, run make timing-model")

    # Layouts made before make pnr recorded the stamp are stamped for the
    # tree that the caller names, which must be the one they were made from.
    recorded = layout / "stamp"
    if recorded.exists() and args.tree:
        sys.exit(f"model-commit: {recorded} exists, MODEL_TREE is only for a layout without one")
    if recorded.exists():
        text = recorded.read_text()
    elif args.tree:
        text = stamp(args.tree, unit, args.flow)
    else:
        sys.exit(f"model-commit: {layout} has no stamp, name the tree it was laid out from "
                 "with MODEL_TREE=")
    if read_stamp(text)[0] != unit:
        sys.exit(f"model-commit: the stamp of {layout} is for {read_stamp(text)[0]}")

    args.commit.mkdir(parents=True, exist_ok=True)
    for corner, model in zip(CORNERS, models):
        packed = gzip.compress(model.read_bytes(), compresslevel=9, mtime=0)
        (args.commit / f"{unit}_{corner}.lib.gz").write_bytes(packed)
    (args.commit / f"{unit}.stamp").write_text(text)
    change = first_change(text, stamp(ROOT, unit, args.flow))
    print(f"model-commit {unit} from {models[0].parent}, layout {layout}, "
          + ("stamp equal to this tree" if change is None else f"this tree differs in {change}"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=ROOT, help="tree to stamp")
    parser.add_argument("--flow", type=Path, default=FLOW_HOME)
    parser.add_argument("--out", type=Path, help="file to write the stamp of one unit to")
    parser.add_argument("--commit", type=Path, help="committed model folder to copy a layout's models to")
    parser.add_argument("--work", type=Path, nargs="+", default=[], help="flow work folders, for --commit")
    parser.add_argument("--models", type=Path, help="results folder of make timing-model, for --commit")
    parser.add_argument("--tree", type=Path, help="tree a layout without a stamp was made from, for --commit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    try:
        if args.commit:
            if not args.models or not args.work or len(args.units) != 1:
                sys.exit("model-commit: needs --work, --models and one unit")
            commit(args, args.units[0])
            return
        if args.out and len(args.units) != 1:
            sys.exit("model-stamp: --out takes one unit")
        tools = tool_entries(args.flow)
        texts = [stamp(args.root, unit, args.flow, tools) for unit in args.units]
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        sys.exit(f"model-stamp: {error}")
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(texts[0])
    else:
        print("".join(texts), end="")


if __name__ == "__main__":
    main()
