#!/usr/bin/env python3
"""Check a finished layout: every net routed, no DRC violation left by the
router, no negative setup, hold, recovery or removal slack at any corner, no
path from the reset pin to an output, and the port delays moved onto the tree.

Usage: syn/pnr/check_layout.py WORK_HOME [CORNER...]

WORK_HOME is the flow's folder. The corners default to WC and BC. Exit status
is 0 when all of these hold, 1 when one fails, and 2 when a report, a section
of one or a corner is missing, or a line is not understood.
"""

import json
import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold", "recovery", "removal", "pin_recovery", "pin_removal")
SLACK_LINE = re.compile(r"^corner (\S+) (" + "|".join(CHECKS) + r") (-?\d+(?:\.\d+)?)$")
RESET_PORT_LINE = re.compile(r"^corner (\S+) reset_to_port (none|untimed|-?\d+(?:\.\d+)?)$")
ROUTED_LINE = re.compile(r"^routed ([01])$")
PORT_CLOCK_LINES = {
    "sinks": re.compile(r"^sinks (\d+)$"),
    "arrival": re.compile(r"^arrival (-?\d+(?:\.\d+)?) (-?\d+(?:\.\d+)?)$"),
    "mean": re.compile(r"^mean (-?\d+(?:\.\d+)?)$"),
    "reference": re.compile(r"^reference (\S+) (-?\d+(?:\.\d+)?)$"),
}

# A violation of the router's DRC report starts unindented, its details are
# indented
DRC_START = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+\S.*$")

FIGURES = {
    "finish__design__instance__count__stdcell": "standard cells",
    "finish__design__instance__count__macros": "macros",
    "finish__design__instance__area__stdcell": "standard-cell area (um2)",
    "finish__design__instance__area": "instance area (um2)",
    "finish__design__core__area": "core area (um2)",
}


class ReportError(Exception):
    pass


def one_file(root, pattern):
    found = sorted(root.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"{root}/{pattern}: {len(found)} files found, 1 expected")
    return found[0]


def read_slack(path, corners):
    slack = {}
    reset_port = {}
    routed = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := SLACK_LINE.match(line):
            slack[(match[1], match[2])] = float(match[3])
        elif match := RESET_PORT_LINE.match(line):
            reset_port[match[1]] = match[2]
        elif match := ROUTED_LINE.match(line):
            routed = match[1] == "1"
        elif line.strip():
            raise ReportError(f"{path}:{number}: not understood: {line}")
    for corner in corners:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
        if corner not in reset_port:
            raise ReportError(f"{path}: no reset_to_port line for corner {corner}")
    if routed is None:
        raise ReportError(f"{path}: no routed line")
    return slack, reset_port, routed


def read_port_clock(path):
    found = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in PORT_CLOCK_LINES.items():
            if match := pattern.match(line):
                found[key] = match.groups()
                break
        else:
            if line.strip():
                raise ReportError(f"{path}:{number}: not understood: {line}")
    missing = [key for key in PORT_CLOCK_LINES if key not in found]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)} line")
    sinks = int(found["sinks"][0])
    low, high = (float(value) for value in found["arrival"])
    mean = float(found["mean"][0])
    reference, latency = found["reference"][0], float(found["reference"][1])
    if sinks == 0 or high <= 0 or not low <= mean <= high or not low <= latency <= high:
        raise ReportError(f"{path}: mean {mean} or reference {latency} outside the tree's "
                          f"{low} to {high}")
    return sinks, low, high, reference, latency


def count_drc(path):
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_START.match(line):
            violations += 1
        elif not line.strip() or (violations and DRC_DETAIL.match(line)):
            continue
        else:
            raise ReportError(f"{path}:{number}: not understood: {line}")
    return violations


def read_figures(path):
    metrics = json.loads(path.read_text())
    missing = [key for key in FIGURES if key not in metrics]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return {label: metrics[key] for key, label in FIGURES.items()}


def main():
    if len(sys.argv) < 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    corners = sys.argv[2:] or ["WC", "BC"]
    failures = []
    try:
        slack, reset_port, routed = read_slack(
            one_file(work, "reports/*/*/*/corner_slack.rpt"), corners)
        sinks, low, high, reference, latency = read_port_clock(
            one_file(work, "reports/*/*/*/port_clock.rpt"))
        violations = count_drc(one_file(work, "reports/*/*/*/5_route_drc.rpt"))
        figures = read_figures(one_file(work, "logs/*/*/*/6_report.json"))
    except (OSError, ValueError, ReportError) as error:
        print(f"error: {error}")
        return 2

    for label, value in figures.items():
        print(f"{label:26s} {value:g}")
    print(f"port delays from          {reference} at {latency:.1f} ps, tree {low:.1f} to "
          f"{high:.1f} ps over {sinks} sinks")
    for corner in corners:
        print(f"{corner} worst slack (ps): "
              + ", ".join(f"{check} {slack[(corner, check)]:.1f}" for check in CHECKS))
        print(f"{corner} rst_ni to an output: {reset_port[corner]}")
        for check in CHECKS:
            if slack[(corner, check)] < 0:
                failures.append(f"negative {check} slack at {corner}")
        if reset_port[corner] != "none":
            failures.append(f"a path from rst_ni to an output at {corner} ({reset_port[corner]})")
    print(f"router DRC violations     {violations}")
    if violations:
        failures.append(f"{violations} DRC violations after routing")
    if not routed:
        failures.append("nets left unrouted")

    for failure in failures:
        print(f"error: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
