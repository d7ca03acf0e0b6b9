#!/usr/bin/env python3
"""Summary of one layout run of the OpenROAD flow."""

import json
import re
import sys
from pathlib import Path

# Metrics read from the finish stage, with the label printed for each
FINISH_METRICS = [
    ("finish__design__core__area", "core_area_um2"),
    ("finish__design__instance__area", "cell_area_um2"),
    ("finish__design__instance__utilization", "utilization"),
    ("finish__design__instance__count__stdcell", "cells"),
    ("finish__design__instance__count__macros", "macros"),
]

CORNER_LINE = re.compile(
    r"^corner (\w+) setup_ws_ps (-?[0-9.]+) hold_ws_ps (-?[0-9.]+) "
    r"setup_tns_ps (-?[0-9.]+) hold_tns_ps (-?[0-9.]+)$"
)
GRID_LINE = re.compile(r"^power_grid (VDD|VSS) (connected|unconnected)$")


def fail(message):
    print(f"pnr: FAIL, {message}")
    sys.exit(1)


def read_json(path):
    if not path.is_file():
        fail(f"missing {path.name}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(f"{path.name} does not parse ({error})")


def number(metrics, key, source):
    value = metrics.get(key)
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        fail(f"{source} has no number for {key}")
    return value


def read_power(path):
    """Total power of each corner from the report_power section."""
    if not path.is_file():
        fail(f"missing {path.name}")
    powers = {}
    corner = None
    in_power = False
    for line in path.read_text().splitlines():
        if line.strip() == "finish report_power":
            in_power = True
        elif in_power and line.startswith("Corner: "):
            corner = line.split()[1]
        elif in_power and corner and line.startswith("Total "):
            fields = line.split()
            try:
                powers[corner] = float(fields[4])
            except (IndexError, ValueError):
                fail(f"{path.name} power line does not parse: {line}")
            corner = None
    return powers


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py <work folder> <unit>")
    work = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"
    print(f"pnr: reading the reports of {unit} in {work}")

    # Read the slack of each corner
    corners_path = reports / "6_corners.rpt"
    if not corners_path.is_file():
        fail(f"missing {corners_path.name}")
    corners = []
    grids = {}
    for line in corners_path.read_text().splitlines():
        match = CORNER_LINE.match(line)
        grid = GRID_LINE.match(line)
        if match:
            corners.append((match.group(1), [float(field) for field in match.groups()[1:]]))
        elif grid:
            grids[grid.group(1)] = grid.group(2)
        else:
            fail(f"{corners_path.name} line does not parse: {line}")
    if sorted(name for name, _ in corners) != ["BC", "WC"]:
        fail(f"{corners_path.name} does not give exactly the corners WC and BC")
    if sorted(grids) != ["VDD", "VSS"]:
        fail(f"{corners_path.name} does not give the power grid check of VDD and VSS")

    # Read the routing and finish metrics
    route = read_json(logs / "5_2_route.json")
    drc = number(route, "detailedroute__route__drc_errors", "5_2_route.json")
    finish = read_json(logs / "6_report.json")
    values = [(label, number(finish, key, "6_report.json")) for key, label in FINISH_METRICS]
    powers = read_power(reports / "6_finish.rpt")
    if sorted(powers) != sorted(name for name, _ in corners):
        fail("6_finish.rpt does not give the power of both corners")

    # Print the summary and judge it
    print(f"summary {unit}")
    met = True
    for name, (setup, hold, setup_tns, hold_tns) in corners:
        print(f"corner {name} setup_ps {setup:.1f} hold_ps {hold:.1f} "
              f"setup_tns_ps {setup_tns:.1f} hold_tns_ps {hold_tns:.1f}")
        met = met and setup >= 0 and hold >= 0
    print(f"drc_errors {drc}")
    for label, value in values:
        print(f"{label} {value:.4g}" if isinstance(value, float) else f"{label} {value}")
    for name in sorted(powers):
        print(f"power_w {name} {powers[name]:.4g}")
    for net in sorted(grids):
        print(f"power_grid {net} {grids[net]}")
    if drc != 0:
        fail(f"{drc} DRC violations")
    unconnected = [net for net in sorted(grids) if grids[net] != "connected"]
    if unconnected:
        fail(f"instances not connected to the {' and '.join(unconnected)} grid")
    if not met:
        fail("negative slack")
    print("pnr: routed with no DRC violation, no negative slack and every instance on the power grid")


if __name__ == "__main__":
    main()
