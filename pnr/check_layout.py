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
    for number, line in enumerate(text.splitlines(), 1):
        match = re.match(r"^=== (.+)$", line)
        if match:
            name = match.group(1)
            if name not in SECTIONS:
                fail(f"unknown section '{name}' at line {number} of {path}")
            if name in sections:
                fail(f"section '{name}' given twice in {path}")
            sections[name] = []
        elif name is None:
            fail(f"line {number} of {path} lies outside any section: {line!r}")
        else:
            sections[name].append((number, line))
    for name in SECTIONS:
        if name not in sections:
            fail(f"section '{name}' missing from {path}")
    if sections["end"]:
        fail(f"lines after the end marker of {path}")
    return sections


def parse_lines(lines, pattern, path):
    # Every line of a section must match its pattern
    matches = []
    for number, line in lines:
        match = re.fullmatch(pattern, line.strip())
        if not match:
            fail(f"unparsed line {number} of {path}: {line!r}")
        matches.append(match)
    return matches


def worst_slack(lines, name, path):
    matches = parse_lines(lines, r"worst_slack (-?\d+\.\d+|none)", path)
    if len(matches) != 1:
        fail(f"section '{name}' of {path} holds {len(matches)} slack lines, not one")
    if matches[0].group(1) == "none":
        fail(f"no timed path in section '{name}' of {path}")
    return float(matches[0].group(1))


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
    slacks = {name: worst_slack(sections[name], name, corner_path) for name in CORNER_SECTIONS}
    constraint_lines = [match.group(1) for match in
                        parse_lines(sections["constraints"], r"unconstrained (.+)", corner_path)]
    routing = parse_lines(sections["routing"], r"unrouted_nets (\d+)|unrouted_net (.+)", corner_path)
    if not routing or routing[0].group(1) is None:
        fail(f"no count of unrouted nets in {corner_path}")
    unrouted = int(routing[0].group(1))
    if any(match.group(1) is not None for match in routing[1:]):
        fail(f"two counts of unrouted nets in {corner_path}")

    # Router violations, one block per violation in the report, which is empty
    # when clean, and the count the router leaves in its metrics
    drc_path = reports / "5_route_drc.rpt"
    drc_text = read(drc_path)
    drc_count = len(re.findall(r"^\s*violation type:", drc_text, re.MULTILINE))
    if drc_text.strip() and not drc_count:
        fail(f"{drc_path} is not empty but names no violation")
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
