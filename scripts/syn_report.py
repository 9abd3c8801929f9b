#!/usr/bin/env python3
"""Prints slack, worst paths and size per unit from the reports of make synth."""

import argparse
import os
import re
import sys

CORNER = "WC"
PATH_COUNT = 10

NUMBER = r"-?\d+(?:\.\d+)?"
SLACK_LINES = {
    "setup": re.compile(rf"^worst slack max ({NUMBER})$"),
    "hold": re.compile(rf"^worst slack min ({NUMBER})$"),
    "tns": re.compile(rf"^tns max ({NUMBER})$"),
}
ENDPOINT_LINE = re.compile(
    rf"^(\S+) \((\S+)\)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)$")
ENDPOINT_HEADERS = [
    re.compile(r"^\s*Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
]
PATH_POINT = re.compile(rf"^\s*({NUMBER})\s+({NUMBER}) ([\^v]) (\S+) \((\S+)\)$")
PATH_OTHER = [
    re.compile(r"^\s+\((rising|falling) edge-triggered flip-flop clocked by \S+\)$"),
    re.compile(r"^\s+\((input|output) port clocked by \S+\)$"),
    re.compile(r"^Path Group: .+$"),
    re.compile(r"^Path Type: max$"),
    re.compile(r"^\s*Delay\s+Time\s+Description$"),
    re.compile(r"^-+$"),
    re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+clock \S+ \((rise|fall) edge\)$"),
    re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+clock network delay \(ideal\)$"),
    re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+clock reconvergence pessimism$"),
    re.compile(rf"^\s*({NUMBER})\s+({NUMBER})( [\^v])?\s+(input|output) external delay$"),
    re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+library (setup|hold) time$"),
    re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+max_delay$"),
    re.compile(rf"^\s*({NUMBER})(\s+{NUMBER})? [\^v] \S+ \(\S+\)$"),
    re.compile(rf"^\s*({NUMBER})\s+data (required|arrival) time$"),
]
PATH_SLACK = re.compile(rf"^\s*({NUMBER})\s+slack \((MET|VIOLATED)\)$")
UNIT_LINE = re.compile(rf"^(\S+) (\d+) ({NUMBER})$")
STAT_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
STAT_AREA = re.compile(rf"^\s*Chip area for top module '\\?\S+': ({NUMBER})$")


class ReportError(Exception):
    pass


def read_lines(directory, name):
    path = os.path.join(directory, name)
    if not os.path.isfile(path):
        raise ReportError(f"{name}: missing")
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def unit_of(name):
    """First hierarchy element of an instance or pin name, or top for the top level."""
    match = re.match(r"^([^/.]+)[/.]", name)
    return match.group(1) if match else "top"


def parse_slack(lines):
    values = {}
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        for key, pattern in SLACK_LINES.items():
            match = pattern.match(line)
            if match:
                values[key] = float(match.group(1))
                break
        else:
            raise ReportError(f"syn_slack.rpt:{number}: cannot parse '{line}'")
    missing = [key for key in SLACK_LINES if key not in values]
    if missing:
        raise ReportError(f"syn_slack.rpt: no {', '.join(missing)} line")
    return values


def parse_endpoints(lines):
    endpoints = []
    group = None
    for number, line in enumerate(lines, 1):
        match = re.match(r"^max_delay/setup group (.+)$", line)
        if match:
            group = match.group(1)
            continue
        if not line.strip() or any(header.match(line) for header in ENDPOINT_HEADERS):
            continue
        if group is None:
            raise ReportError(f"syn_endpoints.rpt:{number}: endpoint before any path group")
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"syn_endpoints.rpt:{number}: cannot parse '{line}'")
        pin, cell, required, actual, slack, state = match.groups()
        required, actual, slack = float(required), float(actual), float(slack)
        if abs(required - actual - slack) > 0.15 or (slack < 0) != (state == "VIOLATED"):
            raise ReportError(f"syn_endpoints.rpt:{number}: inconsistent figures '{line}'")
        unit = "ports" if cell == "output" else unit_of(pin)
        endpoints.append({"pin": pin, "unit": unit, "group": group, "slack": slack})
    if not endpoints:
        raise ReportError("syn_endpoints.rpt: no endpoint")
    return endpoints


def parse_paths(lines):
    paths = []
    current = None
    for number, line in enumerate(lines, 1):
        where = f"syn_paths.rpt:{number}"
        if not line.strip():
            continue
        if line.startswith("Startpoint: "):
            if current is not None:
                raise ReportError(f"{where}: path before it has no slack line")
            current = {"start": line.split()[1], "points": [], "arrival_done": False}
            continue
        if current is None:
            raise ReportError(f"{where}: line outside a path '{line}'")
        if line.startswith("Endpoint: "):
            current["end"] = line.split()[1]
            continue
        if line.startswith("Corner: "):
            current["corner"] = line.split()[1]
            continue
        match = PATH_SLACK.match(line)
        if match:
            current["slack"] = float(match.group(1))
            finish_path(current, where)
            paths.append(current)
            current = None
            continue
        if re.match(rf"^\s*{NUMBER}\s+data arrival time$", line):
            # The closing summary repeats the arrival with a minus sign.
            if not current["arrival_done"]:
                current["arrival"] = float(line.split()[0])
            current["arrival_done"] = True
            continue
        match = PATH_POINT.match(line)
        if match and not current["arrival_done"]:
            current["points"].append((match.group(4), match.group(5)))
            continue
        if not any(pattern.match(line) for pattern in PATH_OTHER):
            raise ReportError(f"{where}: cannot parse '{line}'")
    if current is not None:
        raise ReportError("syn_paths.rpt: last path has no slack line")
    if not paths:
        raise ReportError("syn_paths.rpt: no path")
    return paths


def finish_path(path, where):
    for key in ("end", "corner", "arrival"):
        if key not in path:
            raise ReportError(f"{where}: path from {path['start']} has no {key}")
    if path["corner"] != CORNER:
        raise ReportError(f"{where}: path from {path['start']} is at corner {path['corner']}")

    # Logic depth counts the cells between the launching and the capturing element.
    inner = []
    for pin, cell in path["points"]:
        instance = pin.rsplit("/", 1)[0]
        if cell in ("in", "out") or instance in (path["start"], path["end"]):
            continue
        if instance not in inner:
            inner.append(instance)
    path["depth"] = len(inner)
    path["start_unit"] = unit_of(path["start"]) if is_instance(path["start"]) else "ports"
    path["end_unit"] = unit_of(path["end"]) if is_instance(path["end"]) else "ports"


def is_instance(name):
    return "/" in name or "." in name


def parse_check(lines):
    if not lines or lines[-1] != "check_setup finished":
        raise ReportError("syn_check.rpt: check_setup did not finish")
    problems = [line for line in lines[:-1] if line.strip()]
    if problems:
        raise ReportError("syn_check.rpt: constraint problems:\n  " + "\n  ".join(problems))


def parse_units(lines):
    if not lines or lines[0] != "unit cells area_um2":
        raise ReportError("syn_units.rpt: header missing")
    units = {}
    for number, line in enumerate(lines[1:], 2):
        match = UNIT_LINE.match(line)
        if not match:
            raise ReportError(f"syn_units.rpt:{number}: cannot parse '{line}'")
        units[match.group(1)] = (int(match.group(2)), float(match.group(3)))
    if not units:
        raise ReportError("syn_units.rpt: no unit")
    return units


def parse_stat(lines):
    """Whole-design cell count and area from the last hierarchy total of the Yosys statistics."""
    cells = None
    area = None
    for line in lines:
        match = STAT_CELLS.match(line)
        if match:
            cells = int(match.group(1))
        match = STAT_AREA.match(line)
        if match:
            area = float(match.group(1))
    if cells is None or area is None:
        raise ReportError("synth_stat.txt: no cell count or chip area")
    return cells, area


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", help="flow reports folder of the synthesis run")
    args = parser.parse_args()

    try:
        slack = parse_slack(read_lines(args.reports, "syn_slack.rpt"))
        endpoints = parse_endpoints(read_lines(args.reports, "syn_endpoints.rpt"))
        paths = parse_paths(read_lines(args.reports, "syn_paths.rpt"))
        parse_check(read_lines(args.reports, "syn_check.rpt"))
        units = parse_units(read_lines(args.reports, "syn_units.rpt"))
        stat_cells, stat_area = parse_stat(read_lines(args.reports, "synth_stat.txt"))

        # Cross-checks between the reports
        worst = min(endpoint["slack"] for endpoint in endpoints)
        paths.sort(key=lambda path: path["slack"])
        if abs(paths[0]["slack"] - worst) > 0.15:
            raise ReportError(f"worst path slack {paths[0]['slack']} differs from the worst "
                              f"endpoint slack {worst}")
        total_cells = sum(cells for cells, _ in units.values())
        total_area = sum(area for _, area in units.values())
        if total_cells != stat_cells:
            raise ReportError(f"{total_cells} cells in the database, {stat_cells} in synthesis")
        if abs(total_area - stat_area) > 0.01 * stat_area:
            raise ReportError(f"{total_area:.1f} um2 in the database, {stat_area:.1f} in synthesis")
    except ReportError as error:
        print(f"syn_report: {error}", file=sys.stderr)
        return 1

    violating = [endpoint for endpoint in endpoints if endpoint["slack"] < 0]
    print(f"Worst setup slack ({CORNER}): {worst:.1f} ps, "
          f"{len(violating)} of {len(endpoints)} endpoints violating, "
          f"TNS {sum(endpoint['slack'] for endpoint in violating):.1f} ps")
    for group in sorted({endpoint["group"] for endpoint in endpoints}):
        group_worst = min(endpoint["slack"] for endpoint in endpoints
                          if endpoint["group"] == group)
        print(f"  path group {group}: {group_worst:.1f} ps")
    print(f"Worst setup slack (all corners): {slack['setup']:.1f} ps, "
          f"worst hold slack (all corners, ideal clocks): {slack['hold']:.1f} ps")

    print(f"\nWorst {PATH_COUNT} setup paths ({CORNER}, one per endpoint)")
    print(f"{'slack':>8} {'arrival':>8} {'depth':>5}  {'units':<24} start -> end")
    for path in paths[:PATH_COUNT]:
        units_text = f"{path['start_unit']} -> {path['end_unit']}"
        print(f"{path['slack']:8.1f} {path['arrival']:8.1f} {path['depth']:5d}  "
              f"{units_text:<24} {path['start']} -> {path['end']}")

    print(f"\nWorst setup slack per endpoint unit ({CORNER})")
    worst_by_unit = {}
    for endpoint in endpoints:
        unit = endpoint["unit"]
        if unit not in worst_by_unit or endpoint["slack"] < worst_by_unit[unit]["slack"]:
            worst_by_unit[unit] = endpoint
    for unit in sorted(worst_by_unit):
        endpoint = worst_by_unit[unit]
        count = sum(1 for other in endpoints if other["unit"] == unit)
        print(f"{unit:<14} {endpoint['slack']:8.1f}  {count:5d} endpoints  worst {endpoint['pin']}")

    print("\nCells and area per unit")
    print(f"{'unit':<14} {'cells':>7} {'area um2':>10}")
    for unit in sorted(units):
        cells, area = units[unit]
        print(f"{unit:<14} {cells:7d} {area:10.1f}")
    print(f"{'total':<14} {total_cells:7d} {total_area:10.1f}")

    if violating:
        print(f"syn_report: {len(violating)} endpoints miss setup at {CORNER}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
