#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
RESET_CHECKS = ("recovery", "removal")
FINISH_FIELDS = {
    "cell area (um2)": "finish__design__instance__area",
    "standard-cell area (um2)": "finish__design__instance__area__stdcell",
    "macro area (um2)": "finish__design__instance__area__macros",
    "instances": "finish__design__instance__count",
    "utilization": "finish__design__instance__utilization",
}
# Start and end pins are each followed by their cell or port direction
SUMMARY_ROW = re.compile(r"^(\S+)(?: \([^)]*\))?\s+(\S+)(?: \([^)]*\))?\s+(-?[\d.]+)\s*$")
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


def corner_figures(path):
    text = read(path)
    figures = {}
    for check in CHECKS:
        for corner in CORNERS:
            for label, name in (("worst slack", "worst slack"), ("TNS", "total negative slack")):
                match = re.search(rf"^{check} {name} {corner} (-?[\d.]+)$", text, flags=re.M)
                if not match:
                    raise ReportError(f"no {check} {name} at {corner} in {path}")
                figures[f"{check} {label} {corner} (ps)"] = float(match.group(1))
    return text, figures


def reset_coverage(text, path):
    """Reset pins that lack a recovery or removal check at either corner."""
    match = re.search(r"^reset pins (\d+)$", text, flags=re.M)
    if not match:
        raise ReportError(f"no reset pin count in {path}")
    pins = int(match.group(1))
    if pins == 0:
        raise ReportError(f"no asynchronous reset pins found in {path}")
    problems = []
    for check in RESET_CHECKS:
        for corner in CORNERS:
            match = re.search(rf"^{check} endpoints {corner} (\d+)$", text, flags=re.M)
            if not match:
                raise ReportError(f"no {check} endpoint count at {corner} in {path}")
            timed = int(match.group(1))
            if timed != pins:
                problems.append(f"{check} at {corner} times {timed} of {pins} reset pins")
    return pins, problems


def run_time(logs):
    """Wall time in minutes and peak memory in GB over the flow's step logs."""
    seconds = 0.0
    peak = 0
    for log in sorted(logs.glob("*.log")):
        text = log.read_text(errors="replace")
        for match in re.finditer(r"Elapsed time: ([\d:.]+)\[h:\]min:sec.*?Peak memory: (\d+)KB", text):
            value = 0.0
            for part in match.group(1).split(":"):
                value = value * 60 + float(part)
            seconds += value
            peak = max(peak, int(match.group(2)))
    if seconds == 0:
        raise ReportError(f"no step times in {logs}")
    return seconds / 60, peak / 2**20


def failing_paths(text):
    """Summary rows (start, end, slack) that follow each path table heading."""
    rows = []
    for block in re.split(r"^Startpoint\s+Endpoint\s+Slack\s*$", text, flags=re.M)[1:]:
        for line in block.splitlines():
            match = SUMMARY_ROW.match(line)
            if match:
                rows.append(match.groups())
    return rows


def main(work_home, unit):
    base = Path(work_home)
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"

    corners, figures = corner_figures(reports / "6_corners.rpt")
    figures["reset pins"], coverage = reset_coverage(corners, reports / "6_corners.rpt")
    figures.update(metrics(logs / "6_report.json", FINISH_FIELDS))
    figures.update(metrics(logs / "5_2_route.json", ROUTE_FIELDS))
    figures["run time (min)"], figures["peak memory (GB)"] = run_time(logs)

    print(f"layout: {unit} in {base}")
    for label, value in figures.items():
        if label == "utilization":
            print(f"  {label:<28} {100 * value:.1f}%")
        elif isinstance(value, float):
            print(f"  {label:<28} {value:.1f}")
        else:
            print(f"  {label:<28} {value}")

    paths = failing_paths(corners)
    if paths:
        print("  failing paths (start, end, slack in ps):")
        for start, end, slack in paths:
            print(f"    {start} -> {end} {slack}")

    for problem in coverage:
        print(f"  untimed reset pins: {problem}")

    slacks = [figures[f"{check} worst slack {corner} (ps)"] for check in CHECKS for corner in CORNERS]
    closed = min(slacks) >= 0 and figures["DRC violations"] == 0 and not coverage
    print(f"  {'result':<28} {'closed' if closed else 'not closed'}")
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
