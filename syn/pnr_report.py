#!/usr/bin/env python3
"""Checks and prints the sign-off figures of a finished layout from the flow's reports and logs."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")

NUMBER = r"-?\d+(?:\.\d+)?"
CHECK_LINES = {
    "nets": re.compile(r"^nets (\d+) routed (\d+)$"),
    "unrouted": re.compile(r"^unrouted (\S+)$"),
    "is_routed": re.compile(r"^design_is_routed ([01])$"),
    "slack": re.compile(rf"^slack (\S+) (max|min) ({NUMBER})$"),
    "cells": re.compile(rf"^cells (\d+) area ({NUMBER}) core ({NUMBER})$"),
    "worst": re.compile(rf"^worst slack (max|min) ({NUMBER})$"),
    "tns": re.compile(rf"^tns (max|min) ({NUMBER})$"),
    "finished": re.compile(r"^checks finished$"),
}
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
STAGE_LOG = re.compile(r"^\d_\d?_?[a-z0-9_]+\.log$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def parse_checks(lines):
    """Everything that pnr_checks.tcl wrote; any other line is a constraint problem."""
    figures = {"unrouted": [], "slack": {}, "worst": {}, "tns": {}}
    problems = []
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        for key, pattern in CHECK_LINES.items():
            match = pattern.match(line)
            if not match:
                continue
            if key == "nets":
                figures["nets"] = (int(match.group(1)), int(match.group(2)))
            elif key == "unrouted":
                figures["unrouted"].append(match.group(1))
            elif key == "is_routed":
                figures["is_routed"] = match.group(1) == "1"
            elif key == "slack":
                figures["slack"][(match.group(1), match.group(2))] = float(match.group(3))
            elif key == "cells":
                figures["cells"] = (int(match.group(1)), float(match.group(2)),
                                    float(match.group(3)))
            elif key in ("worst", "tns"):
                figures[key][match.group(1)] = float(match.group(2))
            else:
                figures["finished"] = number
            break
        else:
            problems.append(line)

    if "finished" not in figures or figures["finished"] != len(lines):
        raise ReportError("pnr_checks.rpt: the check script did not finish")
    for key in ("nets", "is_routed", "cells"):
        if key not in figures:
            raise ReportError(f"pnr_checks.rpt: no {key} line")
    for corner in CORNERS:
        for kind in ("max", "min"):
            if (corner, kind) not in figures["slack"]:
                raise ReportError(f"pnr_checks.rpt: no {kind} slack at {corner}")
    for key in ("worst", "tns"):
        if set(figures[key]) != {"max", "min"}:
            raise ReportError(f"pnr_checks.rpt: no {key} max and min lines")
    if problems:
        raise ReportError("pnr_checks.rpt: constraint problems or unparsed lines:\n  "
                          + "\n  ".join(problems))
    return figures


def route_violations(logs):
    """Router violation count from the route log and from its metrics, which must agree."""
    counts = [int(match.group(1)) for line in read_lines(os.path.join(logs, "5_2_route.log"))
              for match in [VIOLATIONS.search(line)] if match]
    if not counts:
        raise ReportError("5_2_route.log: no violation count")
    path = os.path.join(logs, "5_2_route.json")
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path, encoding="utf-8") as handle:
        metrics = json.load(handle)
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"5_2_route.json: no {key}")
    if int(metrics[key]) != counts[-1]:
        raise ReportError(f"router violations: {counts[-1]} in the log, {metrics[key]} in the "
                          "metrics")
    return counts[-1]


def run_time(logs):
    """Wall-clock seconds summed over the flow's stage logs."""
    total = 0.0
    stages = 0
    for name in sorted(os.listdir(logs)):
        if not STAGE_LOG.match(name):
            continue
        for line in read_lines(os.path.join(logs, name)):
            match = ELAPSED.match(line)
            if match:
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                stages += 1
    if stages == 0:
        raise ReportError(f"{logs}: no stage run times")
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", help="flow reports folder of the layout")
    parser.add_argument("logs", help="flow logs folder of the layout")
    args = parser.parse_args()

    try:
        figures = parse_checks(read_lines(os.path.join(args.reports, "pnr_checks.rpt")))
        violations = route_violations(args.logs)
        seconds = run_time(args.logs)

        # The per-corner figures must agree with the overall ones
        for kind in ("max", "min"):
            worst = min(figures["slack"][(corner, kind)] for corner in CORNERS)
            if abs(worst - figures["worst"][kind]) > 0.15:
                raise ReportError(f"worst {kind} slack {figures['worst'][kind]} differs from "
                                  f"the corner figures")
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 1

    nets, routed = figures["nets"]
    cells, area, core = figures["cells"]
    print(f"Routed nets: {routed} of {nets}")
    print(f"Router DRC violations: {violations}")
    print(f"{'corner':<8} {'setup ps':>10} {'hold ps':>10}")
    for corner in CORNERS:
        print(f"{corner:<8} {figures['slack'][(corner, 'max')]:10.1f} "
              f"{figures['slack'][(corner, 'min')]:10.1f}")
    print(f"TNS setup {figures['tns']['max']:.1f} ps, hold {figures['tns']['min']:.1f} ps")
    print(f"Cells: {cells}, cell area {area:.1f} um2, core {core:.1f} um2 "
          f"({100.0 * area / core:.1f}% utilization)")
    print(f"Flow run time: {seconds / 60.0:.1f} min")

    failures = []
    if routed != nets or figures["unrouted"] or not figures["is_routed"]:
        failures.append(f"{nets - routed} nets unrouted")
    if violations:
        failures.append(f"{violations} router DRC violations")
    for (corner, kind), slack in sorted(figures["slack"].items()):
        if slack < 0:
            failures.append(f"{'setup' if kind == 'max' else 'hold'} slack {slack:.1f} ps at "
                            f"{corner}")
    for failure in failures:
        print(f"pnr_report: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
