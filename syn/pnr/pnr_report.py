#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNER_FIELDS = {
    "setup worst slack WC (ps)": r"setup worst slack WC (-?[\d.]+)",
    "setup TNS WC (ps)": r"setup total negative slack WC (-?[\d.]+)",
    "hold worst slack BC (ps)": r"hold worst slack BC (-?[\d.]+)",
}
FINISH_FIELDS = {
    "cell area (um2)": "finish__design__instance__area",
    "standard-cell area (um2)": "finish__design__instance__area__stdcell",
    "macro area (um2)": "finish__design__instance__area__macros",
    "instances": "finish__design__instance__count",
    "utilization": "finish__design__instance__utilization",
}
ROUTE_FIELDS = {
    "DRC violations": "detailedroute__route__drc_errors",
}


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metrics(path, fields):
    data = json.loads(read(path))
    values = {}
    for label, key in fields.items():
        if key not in data:
            raise ReportError(f"no {key} in {path}")
        values[label] = data[key]
    return values


def failing_paths(text):
    """Summary rows (start, end, slack) that follow each path table heading."""
    rows = []
    for block in re.split(r"^Startpoint\s+Endpoint\s+Slack\s*$", text, flags=re.M)[1:]:
        for line in block.splitlines():
            fields = line.split()
            if len(fields) == 3 and re.fullmatch(r"-?[\d.]+", fields[2]):
                rows.append(fields)
    return rows


def main(work_home, unit):
    base = Path(work_home)
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"

    corners = read(reports / "6_corners.rpt")
    figures = {}
    for label, pattern in CORNER_FIELDS.items():
        match = re.search(pattern, corners)
        if not match:
            raise ReportError(f"no '{label}' in {reports / '6_corners.rpt'}")
        figures[label] = float(match.group(1))
    figures.update(metrics(logs / "6_report.json", FINISH_FIELDS))
    figures.update(metrics(logs / "5_2_route.json", ROUTE_FIELDS))

    print(f"layout: {unit}")
    for label, value in figures.items():
        if label == "utilization":
            print(f"  {label:<26} {100 * value:.1f}%")
        elif isinstance(value, float):
            print(f"  {label:<26} {value:.1f}")
        else:
            print(f"  {label:<26} {value}")

    paths = failing_paths(corners)
    if paths:
        print("  failing paths (start, end, slack in ps):")
        for start, end, slack in paths:
            print(f"    {start} -> {end} {slack}")

    closed = (figures["setup worst slack WC (ps)"] >= 0 and figures["hold worst slack BC (ps)"] >= 0
              and figures["DRC violations"] == 0)
    print(f"  {'result':<26} {'closed' if closed else 'not closed'}")
    return 0 if closed else 1


if __name__ == "__main__":
    if len(sys.argv) != 3:
        print("usage: pnr_report.py WORK_HOME UNIT")
        sys.exit(2)
    try:
        sys.exit(main(sys.argv[1], sys.argv[2]))
    except ReportError as error:
        print(error)
        sys.exit(1)
