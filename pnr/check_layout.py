#!/usr/bin/env python3
"""Layout result check."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNER_SECTIONS = ("setup WC", "hold WC", "setup BC", "hold BC")
SECTIONS = CORNER_SECTIONS + ("constraints", "routing", "end")


def fail(message):
    print(f"check_layout: FAIL: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def split_sections(text, path):
    sections = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^=== (.+)$", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    for name in SECTIONS:
        if name not in sections:
            fail(f"section '{name}' missing from {path}")
    return sections


def worst_slack(lines, name):
    # Take the lowest slack of the end-point tables, one row per path group
    slacks = []
    for line in lines:
        match = re.match(r"^\S+ \(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)", line)
        if match:
            slacks.append(float(match.group(3)))
    if not slacks:
        fail(f"no timed endpoint in section '{name}'")
    return min(slacks)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="work folder of the layout flow for one variant")
    parser.add_argument("design", help="top module")
    args = parser.parse_args()

    base = Path("asap7") / args.design / "base"
    reports = args.work / "reports" / base
    logs = args.work / "logs" / base
    print(f"check_layout: {args.design} in {args.work}")

    # Timing of each corner, port constraints and routing
    corner_path = reports / "6_corners.rpt"
    sections = split_sections(read(corner_path), corner_path)
    slacks = {name: worst_slack(sections[name], name) for name in CORNER_SECTIONS}
    constraint_lines = [line for line in sections["constraints"] if line.strip()]
    match = re.match(r"^unrouted nets (\d+)$", sections["routing"][0] if sections["routing"] else "")
    if not match:
        fail(f"no count of unrouted nets in {corner_path}")
    unrouted = int(match.group(1))

    # Router violations, one block per violation in the report, which is empty
    # when clean, and the count the router leaves in its metrics
    drc_path = reports / "5_route_drc.rpt"
    drc_count = len(re.findall(r"^\s*violation type:", read(drc_path), re.MULTILINE))
    route_path = logs / "5_2_route.json"
    try:
        route_metrics = json.loads(read(route_path))
        drc_count = max(drc_count, int(route_metrics["detailedroute__route__drc_errors"]))
        antenna_nets = int(route_metrics["detailedroute__antenna__violating__nets"])
    except (ValueError, KeyError) as error:
        fail(f"no violation count in {route_path}: {error}")

    # Cells and area of the finished design
    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read(metrics_path))
        cells = int(metrics["finish__design__instance__count__stdcell"])
        cell_area = float(metrics["finish__design__instance__area__stdcell"])
        macros = int(metrics["finish__design__instance__count__class:macro"])
        macro_area = float(metrics["finish__design__instance__area__class:macro"])
        die_area = float(metrics["finish__design__die__area"])
    except (ValueError, KeyError) as error:
        fail(f"no cell count or area in {metrics_path}: {error}")

    for name in CORNER_SECTIONS:
        print(f"  {name:9} worst slack {slacks[name]:9.1f} ps")
    print(f"  standard cells {cells} ({cell_area:.0f} um2), macros {macros} ({macro_area:.0f} um2),"
          f" die {die_area:.0f} um2")
    print(f"  router violations {drc_count}, antenna nets {antenna_nets}, unrouted nets {unrouted}")

    problems = []
    problems += [f"negative {name} slack" for name in CORNER_SECTIONS if slacks[name] < 0]
    if drc_count:
        problems.append(f"{drc_count} router violations")
    if antenna_nets:
        problems.append(f"{antenna_nets} nets with antenna violations")
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if constraint_lines:
        problems.append("ports or endpoints without constraints: " + "; ".join(constraint_lines[:5]))
    if problems:
        fail(", ".join(problems))
    print("check_layout: PASS")


if __name__ == "__main__":
    main()
