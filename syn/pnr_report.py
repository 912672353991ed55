#!/usr/bin/env python3
"""Layout figures of every unit from the flow's reports, one row per unit."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
NICKNAME = "arberth_me"
CORNERS = ("WC", "BC")


def read_metrics(path, keys):
    """Pick the named metrics out of one of the flow's stage JSON files."""
    metrics = json.loads(path.read_text())
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ValueError(f"{path.name} has no {', '.join(missing)}")
    return [metrics[key] for key in keys]


def read_corners(path):
    """Read the cell, slack and unrouted lines that syn/pnr_corners.tcl writes."""
    figures = {}
    for line in path.read_text().splitlines():
        slack = re.fullmatch(r"(\w+) (setup|hold) (-?[0-9.]+)", line.strip())
        count = re.fullmatch(r"(cells|unrouted nets) (\d+)", line.strip())
        if slack:
            figures[(slack.group(1), slack.group(2))] = float(slack.group(3))
        elif count:
            figures[count.group(1)] = int(count.group(2))
        else:
            raise ValueError(f"{path.name}: cannot read '{line.strip()}'")
    missing = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")
               if (corner, check) not in figures]
    missing += [name for name in ("cells", "unrouted nets") if name not in figures]
    if missing:
        raise ValueError(f"{path.name} has no {', '.join(missing)}")
    return figures


def unit_row(work, unit):
    """Return the figures of one unit and what keeps it from passing."""
    logs = work / "logs" / PLATFORM / NICKNAME / unit
    reports = work / "reports" / PLATFORM / NICKNAME / unit
    results = work / "results" / PLATFORM / NICKNAME / unit
    row = {"unit": unit}

    if not (results / "6_final.odb").exists():
        row["status"] = "did not finish"
        return row

    try:
        area, utilisation = read_metrics(
            logs / "6_report.json",
            ["finish__design__instance__area", "finish__design__instance__utilization"])
        (drc,) = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        corners = read_corners(reports / "6_corners.rpt")
    except (OSError, ValueError) as error:
        row["status"] = f"unreadable: {error}"
        return row

    row.update(cells=corners["cells"], area=area, utilisation=utilisation, drc=drc,
               unrouted=corners["unrouted nets"])
    for corner in CORNERS:
        row[f"{corner} setup"] = corners[(corner, "setup")]
        row[f"{corner} hold"] = corners[(corner, "hold")]

    faults = [f"{name} slack" for name in (f"{c} {k}" for c in CORNERS for k in ("setup", "hold"))
              if row[name] < 0]
    if drc:
        faults.append("router DRC")
    if row["unrouted"]:
        faults.append("unrouted nets")
    row["status"] = "fails " + ", ".join(faults) if faults else "ok"
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="WORK_HOME of the flow")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = [unit_row(args.work, unit) for unit in args.units]

    columns = ["cells", "area", "utilisation", "WC setup", "WC hold", "BC setup", "BC hold",
               "drc", "unrouted"]
    headers = ["Unit", "Cells", "Area (um2)", "Util.", "WC setup (ps)", "WC hold (ps)",
               "BC setup (ps)", "BC hold (ps)", "Router DRC", "Unrouted nets", "Status"]
    print("| " + " | ".join(headers) + " |")
    print("|---|" + "---:|" * len(columns) + "---|")
    for row in rows:
        cells = []
        for column in columns:
            value = row.get(column)
            if value is None:
                cells.append("")
            elif column == "area":
                cells.append(f"{value:,.0f}")
            elif column == "utilisation":
                cells.append(f"{100 * value:.0f} %")
            elif isinstance(value, float):
                cells.append(f"{value:+.1f}")
            else:
                cells.append(f"{value:,}")
        print(f"| {row['unit']} | " + " | ".join(cells) + f" | {row['status']} |")

    failed = [row["unit"] for row in rows if row["status"] != "ok"]
    if failed:
        print(f"pnr report: {len(failed)} of {len(rows)} units fail: {' '.join(failed)}",
              file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
