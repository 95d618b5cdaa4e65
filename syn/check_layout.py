#!/usr/bin/env python3
"""Judges one finished layout from the flow's reports.

Usage: check_layout.py REPORTS_DIR LOGS_DIR EQUIVALENCE_REPORT

Reads layout_figures.rpt (written at the final report), the detailed
router's metrics and the outcome of the equivalence check of the routed
netlist, prints the figures, and exits 1 when a figure misses its limit, a
report, section or figure is missing or a line cannot be parsed.
"""

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
PERIOD_PS = 2500.0

PATTERNS = {
    "design": re.compile(r"design (\w+)$"),
    "clock_period_ps": re.compile(r"clock_period_ps ([0-9.]+)$"),
    "setup_slack_ps": re.compile(r"setup_slack_ps (\w+) (-?[0-9.]+)$"),
    "hold_slack_ps": re.compile(r"hold_slack_ps (\w+) (-?[0-9.]+)$"),
    "signal_nets": re.compile(r"signal_nets (\d+)$"),
    "unrouted_nets": re.compile(r"unrouted_nets (\d+)$"),
    "standard_cells": re.compile(r"standard_cells (\d+)$"),
    "registers": re.compile(r"registers (\d+)$"),
    "macros": re.compile(r"macros (\d+)$"),
    "physical_cells": re.compile(r"physical_cells (\d+)$"),
    "cell_area_um2": re.compile(r"cell_area_um2 ([0-9.]+)$"),
    "die_um": re.compile(r"die_um ([0-9.]+) ([0-9.]+)$"),
}


def fail(message):
    print(f"check_layout: {message}")
    sys.exit(1)


def read_figures(path):
    if not path.is_file():
        fail(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        key = line.split()[0]
        pattern = PATTERNS.get(key)
        match = pattern.match(line) if pattern else None
        if not match:
            fail(f"{path.name}:{number}: unparsed line: {line}")
        if key in ("setup_slack_ps", "hold_slack_ps"):
            figures.setdefault(key, {})[match.group(1)] = float(match.group(2))
        elif key == "die_um":
            figures[key] = (float(match.group(1)), float(match.group(2)))
        elif key == "design":
            figures[key] = match.group(1)
        else:
            figures[key] = float(match.group(1))
    for key in PATTERNS:
        if key not in figures:
            fail(f"{path.name}: no {key} line")
    for key in ("setup_slack_ps", "hold_slack_ps"):
        for corner in CORNERS:
            if corner not in figures[key]:
                fail(f"{path.name}: no {key} at corner {corner}")
    return figures


def read_route_errors(path):
    if not path.is_file():
        fail(f"missing router metrics {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(f"{path.name}: not JSON: {error}")
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        fail(f"{path.name}: no {key}")
    return int(metrics[key])


def read_equivalence(path):
    """Returns the unknown values of the reference and the exit status."""
    if not path.is_file():
        fail(f"missing equivalence report {path}")
    found = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.match(r"(reference_unknowns|equivalence_exit) (\w+)$", line)
        if not match:
            fail(f"{path.name}:{number}: unparsed line: {line}")
        found[match.group(1)] = match.group(2)
    for key in ("reference_unknowns", "equivalence_exit"):
        if key not in found:
            fail(f"{path.name}: no {key} line")
    if not found["reference_unknowns"].isdigit():
        fail(f"{path.name}: reference_unknowns is not a count")
    return int(found["reference_unknowns"]), found["equivalence_exit"]


def main():
    if len(sys.argv) != 4:
        fail("usage: check_layout.py REPORTS_DIR LOGS_DIR EQUIVALENCE_REPORT")
    reports = pathlib.Path(sys.argv[1])
    logs = pathlib.Path(sys.argv[2])
    figures = read_figures(reports / "layout_figures.rpt")
    drc_errors = read_route_errors(logs / "5_2_route.json")
    unknowns, equivalence = read_equivalence(pathlib.Path(sys.argv[3]))

    width, height = figures["die_um"]
    print(f"{figures['design']}: {int(figures['standard_cells'])} cells, "
          f"{int(figures['registers'])} registers, {int(figures['macros'])} macros, "
          f"cell area {figures['cell_area_um2']:.0f} um2, die {width:.1f} x {height:.1f} um")
    for corner in CORNERS:
        print(f"{figures['design']}: {corner} setup slack {figures['setup_slack_ps'][corner]} ps, "
              f"hold slack {figures['hold_slack_ps'][corner]} ps")
    print(f"{figures['design']}: {int(figures['unrouted_nets'])} of "
          f"{int(figures['signal_nets'])} nets unrouted, {drc_errors} router DRC violations")
    print(f"{figures['design']}: {unknowns} unknown values in the reference, "
          f"equivalence check exit {equivalence}")

    misses = []
    if figures["clock_period_ps"] != PERIOD_PS:
        misses.append(f"clock period {figures['clock_period_ps']} ps, not {PERIOD_PS}")
    for corner in CORNERS:
        for key in ("setup_slack_ps", "hold_slack_ps"):
            if figures[key][corner] < 0:
                misses.append(f"negative {key.split('_')[0]} slack at {corner}")
    if figures["unrouted_nets"] > 0:
        misses.append("unrouted nets")
    if drc_errors > 0:
        misses.append("router DRC violations")
    if unknowns > 0:
        misses.append("unknown values in the equivalence reference")
    if equivalence != "0":
        misses.append(f"equivalence not proved (exit {equivalence})")
    if misses:
        fail("; ".join(misses))
    print(f"{figures['design']}: layout passes")


if __name__ == "__main__":
    main()
