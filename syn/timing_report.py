#!/usr/bin/env python3
"""Summarize a synthesis run: slack, cells and macros per unit, and the worst paths.

Usage: syn/timing_report.py OUT_DIR [TOP]

Reads the reports that the synthesis step writes into OUT_DIR. Exit status is
0 when every report is present and parsed and no endpoint has negative setup
slack, 1 when timing is missed, and 2 when a report is missing or holds a line
that is not understood.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"

ENDPOINT_LINE = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")

# Lines of a full path report
PATH_END = re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$")
PATH_START = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
PATH_HEADER = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
PATH_PORT_DELAY = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+input delay and latency$")
PATH_STAGE = re.compile(
    rf"^\s+({NUMBER})\s+({NUMBER}) [v^]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+"
    r"(\S+?)(?: -> (\S+))? \(([^)]+)\) (\S+)$"
)
PATH_ARRIVAL = re.compile(rf"^\s+({NUMBER})\s+arrival at (\S+) \(([^)]+)\)$")
PATH_REQUIRED = re.compile(rf"^\s+({NUMBER})\s+required$")
PATH_SLACK = re.compile(rf"^\s+({NUMBER})\s+slack \((met|violated)\)$")

# Lines of the cell report
CELL_SECTION = re.compile(r"^=== (.+) ===$")
CELL_COUNT = re.compile(rf"^\s+(\d+)\s+({NUMBER}|-)\s+(.+)$")
CELL_AREA = re.compile(rf"^\s+Chip area for (?:top )?module '\\?(\S+)': {NUMBER}$")
CELL_SEQ_AREA = re.compile(rf"^\s+of which used for sequential elements: {NUMBER} \({NUMBER}%\)$")

RESULT_LINE = re.compile(rf"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory)"
                         rf" ({NUMBER}|none)(?: \S+)?$")
RESULT_NOTE = re.compile(r"^slacks are by ideal clocks .*$")

MACRO_CELL = re.compile(r"^fake(ram|regfile)\w*$")
REGISTER_CELL = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF)\w*$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path}: empty")
    return lines


def skip(line):
    return not line.strip() or line.startswith("#")


def unit_of(name):
    """Top-level instance that holds a pin, or rhm_top for its own logic and ports.

    A unit inside a generate block (g_quar.u_quar) goes by its instance name.
    """
    match = re.match(r"^\\?(?:g_\w+\.)?(u_[^/.\s]+)[/.]", name)
    return match.group(1) if match else "rhm_top"


def parse_results(path):
    results = {}
    for number, line in enumerate(read_lines(path), 1):
        if skip(line) or RESULT_NOTE.match(line):
            continue
        match = RESULT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line}")
        results[match.group(1)] = match.group(2)
    for key in ("cells", "worst slack"):
        if key not in results:
            raise ReportError(f"{path}: no '{key}' line")
    return results


def parse_endpoints(path):
    endpoints = []
    for number, line in enumerate(read_lines(path), 1):
        if skip(line):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line}")
        endpoints.append((float(match.group(2)), match.group(1), match.group(3)))
    if not endpoints:
        raise ReportError(f"{path}: no endpoint")
    return endpoints


def parse_paths(path):
    """Full path reports, as a list of dicts in report order."""
    paths = []
    current = None
    for number, line in enumerate(read_lines(path), 1):
        if skip(line):
            continue
        where = f"{path}:{number}"
        match = PATH_END.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None,
                       "stages": [], "arrival": None, "required": None, "done": False}
            paths.append(current)
            continue
        if current is None or current["done"]:
            raise ReportError(f"{where}: line outside a path: {line}")
        match = PATH_START.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        if PATH_HEADER.match(line) or PATH_PORT_DELAY.match(line):
            continue
        match = PATH_STAGE.match(line)
        if match:
            current["stages"].append({"delay": float(match.group(1)), "pin": match.group(3),
                                      "cell": match.group(5)})
            continue
        match = PATH_ARRIVAL.match(line)
        if match:
            current["arrival"] = float(match.group(1))
            continue
        match = PATH_REQUIRED.match(line)
        if match:
            current["required"] = float(match.group(1))
            continue
        match = PATH_SLACK.match(line)
        if match:
            if abs(float(match.group(1)) - current["slack"]) > 0.11:
                raise ReportError(f"{where}: slack differs from its endpoint line")
            current["done"] = True
            continue
        raise ReportError(f"{where}: not understood: {line}")
    for entry in paths:
        if not entry["done"] or entry["start"] is None or entry["arrival"] is None:
            raise ReportError(f"{path}: path to {entry['end']} is cut short")
    return paths


def parse_cells(path):
    """Cells, registers and macros of each module, as the module's own counts."""
    modules = {}
    current = None
    for number, line in enumerate(read_lines(path), 1):
        if skip(line):
            continue
        where = f"{path}:{number}"
        match = CELL_SECTION.match(line)
        if match:
            current = {"cells": None, "area": None, "registers": 0, "macros": 0,
                       "submodules": []}
            modules[match.group(1)] = current
            continue
        if current is None:
            raise ReportError(f"{where}: line outside a module: {line}")
        if CELL_AREA.match(line) or CELL_SEQ_AREA.match(line):
            continue
        match = CELL_COUNT.match(line)
        if not match:
            raise ReportError(f"{where}: not understood: {line}")
        count, area, what = int(match.group(1)), match.group(2), match.group(3).strip()
        if what in ("ports", "port bits", "submodules"):
            continue
        if what == "cells":
            current["cells"] = count
            current["area"] = float(area)
        elif area == "-":
            current["submodules"].append(what)
        elif MACRO_CELL.match(what):
            current["macros"] += count
        elif REGISTER_CELL.match(what):
            current["registers"] += count
    for name, figures in modules.items():
        if figures["cells"] is None:
            raise ReportError(f"{path}: module {name} has no cell count")
    return modules


def instance_modules(netlist, top):
    """Instances of kept modules in the top module of the netlist."""
    if not netlist.is_file():
        raise ReportError(f"{netlist}: missing")
    instances = {}
    inside = False
    with netlist.open() as handle:
        for line in handle:
            if line.startswith(f"module {top}("):
                inside = True
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = re.match(r"^\s+(rhm_\w+)\s+\\?(?:g_\w+\.)?(u_\w+)\s+\($", line)
                if match:
                    instances[match.group(2)] = match.group(1)
    if not instances and top == "rhm_top":
        raise ReportError(f"{netlist}: no unit instance in module {top}")
    return instances


def path_summary(entry):
    cells = [stage["cell"] for stage in entry["stages"] if stage["cell"] != "port"]
    units = []
    for stage in entry["stages"]:
        unit = unit_of(stage["pin"])
        if not units or units[-1] != unit:
            units.append(unit)
    return len(cells), " > ".join(units) if units else unit_of(entry["end"])


def main():
    if len(sys.argv) not in (2, 3):
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 2
    out_dir = Path(sys.argv[1])
    top = sys.argv[2] if len(sys.argv) == 3 else "rhm_top"

    results = parse_results(out_dir / "results.rpt")
    endpoints = parse_endpoints(out_dir / "endpoints.rpt")
    worst_paths = parse_paths(out_dir / "timing.rpt")
    modules = parse_cells(out_dir / "cells.rpt")
    instances = instance_modules(out_dir / f"{top}.v", top)
    if top not in modules:
        raise ReportError(f"{out_dir / 'cells.rpt'}: no section for {top}")

    # Worst setup slack per unit, by the unit of the endpoint
    worst = {}
    failing = defaultdict(int)
    for slack, end, start in endpoints:
        unit = unit_of(end)
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, end, start)
        if slack < 0:
            failing[unit] += 1

    unit_paths = {}
    for unit in sorted(worst):
        if unit == "rhm_top":
            continue
        report = out_dir / f"paths_{unit}.rpt"
        unit_paths[unit] = parse_paths(report)
        if not unit_paths[unit]:
            raise ReportError(f"{report}: no path")

    print(f"Synthesis of {top}: {results['cells']} cells, {results.get('registers', '?')} registers, "
          f"area {results.get('area', '?')} um2, worst setup slack {results['worst slack']} ps")
    print()
    print("Per unit (slack by endpoint, in ps; cells and macros of the unit's own netlist module)")
    print(f"{'unit':<14}{'module':<15}{'worst slack':>12}{'failing':>9}{'cells':>10}"
          f"{'registers':>11}{'macros':>8}")
    units = sorted(set(worst) | set(instances))
    for unit in units:
        module = top if unit == "rhm_top" else instances.get(unit, f"in {top}")
        figures = modules.get(module) if unit in instances or unit == "rhm_top" else None
        slack = f"{worst[unit][0]:.1f}" if unit in worst else "untimed"
        if figures:
            counts = f"{figures['cells']:>10}{figures['registers']:>11}{figures['macros']:>8}"
        else:
            counts = f"{'-':>10}{'-':>11}{'-':>8}"
        print(f"{unit:<14}{module:<15}{slack:>12}{failing[unit]:>9}{counts}")

    print()
    print("Ten worst paths")
    for rank, entry in enumerate(worst_paths[:10], 1):
        levels, units_crossed = path_summary(entry)
        print(f"{rank:>2}. {entry['slack']:8.1f} ps  {entry['start']} -> {entry['end']}")
        print(f"    {levels} cells, arrival {entry['arrival']:.1f} ps, through {units_crossed}")

    print()
    print("Worst path into each unit")
    for unit, paths in unit_paths.items():
        entry = paths[0]
        levels, units_crossed = path_summary(entry)
        print(f"{unit}: {entry['slack']:.1f} ps  {entry['start']} -> {entry['end']}")
        print(f"    {levels} cells, arrival {entry['arrival']:.1f} ps, through {units_crossed}")

    worst_slack = min(slack for slack, _, _ in endpoints)
    if worst_slack < 0:
        print()
        print(f"timing: missed, worst setup slack {worst_slack:.1f} ps at "
              f"{sum(failing.values())} endpoints")
        return 1
    print()
    print(f"timing: met, worst setup slack {worst_slack:.1f} ps")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        sys.exit(2)
