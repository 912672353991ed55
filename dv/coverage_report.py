#!/usr/bin/env python3
"""Line, branch and cover point coverage of rtl/ from the coverage runs."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = Path(os.environ.get("AME_RTL", ROOT / "rtl")).resolve()
BUILD = Path(os.environ.get("AME_BUILD", ROOT / "build")).resolve()
VERILATOR = Path(os.environ.get("VERILATOR", "/usr/local/bin/verilator"))

HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"C '(.*)' (\d+)")
LINES = re.compile(r"\d+(-\d+)?(,\d+(-\d+)?)*")
SPAN = re.compile(r"(\d+)(?:-(\d+))?")
COVER = re.compile(r"`AME_COVER\(\s*(\w+)\s*,")
TYPES = ("line", "branch", "user")
ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


class ReportError(Exception):
    pass


@dataclass
class Unit:
    lines: dict = field(default_factory=lambda: defaultdict(int))
    branches: dict = field(default_factory=lambda: defaultdict(int))
    waived_lines: set = field(default_factory=set)
    waived_branches: set = field(default_factory=set)


@dataclass
class Waiver:
    name: str
    first: int
    last: int
    reason: str
    where: str
    points: int = 0


def relative(path):
    return f"rtl/{path.relative_to(RTL)}"


def rtl_file(path):
    """The file under rtl/ that a data record names, or None for testbench and macro models."""
    path = Path(path).resolve()
    if path.parent != RTL or path.suffix != ".sv":
        return None
    return path


def line_numbers(text, where):
    if not LINES.fullmatch(text):
        raise ReportError(f"{where}: cannot parse line list '{text}'")
    numbers = []
    for span in text.split(","):
        first, _, last = span.partition("-")
        numbers += range(int(first), int(last or first) + 1)
    return numbers


def records(path):
    text = path.read_text(errors="strict").splitlines()
    if not text or text[0] != HEADER:
        raise ReportError(f"{path}: expected '{HEADER}' on the first line")
    for number, record in enumerate(text[1:], 2):
        match = RECORD.fullmatch(record)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse record")
        yield f"{path}:{number}", match


def merge(data_files, merged):
    tool = VERILATOR.parent / "verilator_coverage"
    if not tool.is_file():
        raise ReportError(f"missing {tool}")

    # verilator_coverage skips lines it cannot read, so check the inputs first
    for path in data_files:
        for _ in records(path):
            pass
    merged.unlink(missing_ok=True)
    result = subprocess.run([str(tool), "--write", str(merged), *map(str, data_files)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        raise ReportError(f"verilator_coverage failed:\n{result.stdout}{result.stderr}")


def parse(merged):
    units = defaultdict(Unit)
    covers = {}
    for where, match in records(merged):
        items = match.group(1).split("\x01")
        if items[0]:
            raise ReportError(f"{where}: record does not start with a key")
        keys = {}
        for item in items[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{where}: key without value")
            keys[key] = value
        missing = [key for key in ("f", "l", "t", "o") if key not in keys]
        if missing or not keys["l"].isdigit():
            raise ReportError(f"{where}: record lacks {missing or 'a line number'}")
        if keys["t"] not in TYPES:
            raise ReportError(f"{where}: unexpected coverage type '{keys['t']}'")

        path = rtl_file(keys["f"])
        if path is None:
            continue
        count = int(match.group(2))
        line = int(keys["l"])

        # Cover points merge over instances, code points also over parameter sets
        if keys["t"] == "user":
            point = covers.setdefault((path, keys["o"]), [line, 0])
            point[1] += count
            continue
        unit = units[path]
        for covered in line_numbers(keys["S"], where) if keys.get("S") else [line]:
            unit.lines[covered] += count
        if keys["o"] not in ARMS + ("block",):
            raise ReportError(f"{where}: unexpected kind of point '{keys['o']}'")
        if keys["o"] in ARMS:
            unit.branches[(line, keys.get("n", "0"), keys["o"])] += count
    return units, covers


def read_waivers(path):
    if not path.is_file():
        raise ReportError(f"missing waiver file {path}")
    waivers = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        where = f"{path.name}:{number}"
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            raise ReportError(f"{where}: a waiver needs a file, a line range and a reason")
        name, span, reason = parts
        match = SPAN.fullmatch(span)
        if not name.startswith("rtl/") or not match:
            raise ReportError(f"{where}: expected 'rtl/<file>.sv <first>[-<last>] <reason>'")
        source = RTL / name[len("rtl/"):]
        if not source.is_file():
            raise ReportError(f"{where}: no file {name}")
        first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        if not 1 <= first <= last <= len(source.read_text().splitlines()):
            raise ReportError(f"{where}: line range {span} is outside {name}")
        waivers.append(Waiver(name, first, last, reason, where))
    return waivers


def apply_waivers(units, waivers):
    for waiver in waivers:
        unit = units.get(RTL / waiver.name[len("rtl/"):])
        if unit is None:
            raise ReportError(f"{waiver.where}: no coverage data for {waiver.name}")
        inside = range(waiver.first, waiver.last + 1)

        # A waiver claims the code cannot run, so a hit inside it is an error
        lines = [line for line in unit.lines if line in inside]
        branches = [key for key in unit.branches if key[0] in inside]
        hit = [line for line in lines if unit.lines[line]] + [key[0] for key in branches if unit.branches[key]]
        if hit:
            raise ReportError(f"{waiver.where}: {waiver.name} line {min(hit)} is waived but was hit")
        if not lines and not branches:
            raise ReportError(f"{waiver.where}: no coverage point in {waiver.name} {waiver.first}-{waiver.last}")
        unit.waived_lines.update(lines)
        unit.waived_branches.update(branches)
        waiver.points = len(lines) + len(branches)


def build_list(name):
    path = RTL / name
    if not path.is_file():
        raise ReportError(f"missing build list {path}")
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("rtl/"):
            files.append(RTL / line[len("rtl/"):])
    if not files:
        raise ReportError(f"no source in {path}")
    return files


def declared_covers():
    covers = {}
    for path in sorted(RTL.glob("*.sv")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            for match in COVER.finditer(text):
                covers[(path, match.group(1))] = number
    return covers


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "      -"


def uncovered_regions(path, unit):
    """Runs of unhit, unwaived lines, with no hit line between them."""
    regions = []
    run = []
    for line in sorted(unit.lines):
        if line in unit.waived_lines:
            continue
        if unit.lines[line]:
            if run:
                regions.append(run)
            run = []
        else:
            run.append(line)
    if run:
        regions.append(run)
    return [(len(run), path, run[0], run[-1]) for run in regions]


def place(path, first, last):
    return f"{relative(path)}:{first}" + (f"-{last}" if last != first else "")


def source_line(path, line):
    text = path.read_text().splitlines()[line - 1].strip()
    return text if len(text) <= 60 else text[:57] + "..."


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, default=BUILD / "coverage" / "data",
                        help="folder of coverage.dat files from the runs")
    parser.add_argument("--waivers", type=Path, default=ROOT / "dv" / "coverage_waivers.txt")
    parser.add_argument("--min", type=float, help="fail below this line or branch percentage, "
                        "or on a missed cover point")
    parser.add_argument("--regions", type=int, default=10,
                        help="how many of the largest uncovered regions to list")
    parser.add_argument("--missed", action="store_true",
                        help="list every uncovered region and branch arm")
    args = parser.parse_args()

    # Merge and parse
    data_files = sorted(args.data.glob("*.dat")) if args.data.is_dir() else []
    if not data_files:
        raise ReportError(f"no coverage data in {args.data}, run make test")
    if not (args.data / "complete").is_file():
        raise ReportError(f"the coverage data in {args.data} is not from a whole run of make test")
    simulated = set()
    for path in data_files:
        sources = path.with_suffix(".sources")
        if not sources.is_file():
            raise ReportError(f"missing {sources.name}, the source list of {path.name}")
        simulated.update(Path(line).resolve() for line in sources.read_text().split())
    merged = args.data.parent / "merged.dat"
    merge(data_files, merged)
    units, covers = parse(merged)
    if not units:
        raise ReportError(f"no point of rtl/ in {len(data_files)} data files")

    # Data must be newer than every source it describes
    oldest = min(path.stat().st_mtime for path in data_files)
    shipped = build_list("ame_default.f")
    for path in sorted(set(units) | set(shipped)):
        if path.is_file() and path.stat().st_mtime > oldest:
            raise ReportError(f"{relative(path)} changed after the coverage runs, rerun them")
    empty = [relative(path) for path in shipped if path not in units and path not in simulated]
    if empty:
        raise ReportError(f"no coverage data for {', '.join(empty)}")

    waivers = read_waivers(args.waivers)
    apply_waivers(units, waivers)

    for key, line in declared_covers().items():
        if key not in covers:
            raise ReportError(f"no coverage data for cover point {key[1]} in {relative(key[0])}:{line}")

    # Per file table
    print(f"{len(data_files)} runs merged into {merged}\n")
    print(f"{'file':28} {'lines':>11} {'':7} {'branches':>11} {'':7} {'waived':>6}")
    total = [0, 0, 0, 0]
    regions = []
    for path in sorted(set(RTL.glob("*.sv")) | set(units)):
        unit = units.get(path)
        if unit is None:
            print(f"{relative(path):28} {'no points' if path in simulated else 'no data':>11}")
            continue
        lines = [line for line in unit.lines if line not in unit.waived_lines]
        branches = [key for key in unit.branches if key not in unit.waived_branches]
        counts = [sum(1 for line in lines if unit.lines[line]), len(lines),
                  sum(1 for key in branches if unit.branches[key]), len(branches)]
        total = [a + b for a, b in zip(total, counts)]
        waived = len(unit.waived_lines) + len(unit.waived_branches)
        print(f"{relative(path):28} {counts[0]:>5}/{counts[1]:<5} {percent(*counts[:2])} "
              f"{counts[2]:>5}/{counts[3]:<5} {percent(*counts[2:])} {waived:>6}")
        regions += uncovered_regions(path, unit)
    print(f"{'total':28} {total[0]:>5}/{total[1]:<5} {percent(*total[:2])} "
          f"{total[2]:>5}/{total[3]:<5} {percent(*total[2:])}")

    # Uncovered code
    regions.sort(key=lambda region: (-region[0], str(region[1]), region[2]))
    shown = regions if args.missed else regions[:args.regions]
    if shown:
        print("\nlargest uncovered regions" if not args.missed else "\nuncovered regions")
        for size, path, first, last in shown:
            print(f"  {place(path, first, last):34} {size:>3} lines  {source_line(path, first)}")
    if args.missed:
        print("\nuncovered branch arms")
        for path, unit in sorted(units.items()):
            for key in sorted(unit.branches, key=lambda key: (key[0], key[1])):
                if not unit.branches[key] and key not in unit.waived_branches:
                    print(f"  {place(path, key[0], key[0]):34} {key[2]:9}  {source_line(path, key[0])}")

    # Cover points
    hit = sorted((relative(path), name) for (path, name), point in covers.items() if point[1])
    missed = sorted((relative(path), name) for (path, name), point in covers.items() if not point[1])
    print(f"\ncover points: {len(hit)} hit, {len(missed)} missed")
    for status, entries in (("hit", hit), ("MISSED", missed)):
        for file, name in entries:
            print(f"  {status:6} {file} {name}")

    if waivers:
        print(f"\nwaivers: {sum(waiver.points for waiver in waivers)} points excluded")
        for waiver in waivers:
            location = place(RTL / waiver.name[len("rtl/"):], waiver.first, waiver.last)
            print(f"  {location:34} {waiver.points:>3} points  {waiver.reason}")

    # Gate
    if args.min is None:
        return 0
    failures = []
    for name, hit_count, count in (("line", *total[:2]), ("branch", *total[2:])):
        if count == 0 or 100.0 * hit_count / count < args.min:
            failures.append(f"{name} coverage {percent(hit_count, count).strip()} is below {args.min}%")
    if missed:
        failures.append(f"{len(missed)} cover points missed")
    for failure in failures:
        print(f"FAIL: {failure}", file=sys.stderr)
    if not failures:
        print(f"\ncoverage meets {args.min}%")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        sys.exit(2)
