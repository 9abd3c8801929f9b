#!/usr/bin/env python3
"""Line and branch coverage of the RTL, summed per file from verilator_coverage's merged data."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s+(line|branch|user)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)$")
KINDS = ("line", "branch")
CHECKS = {"line": "coverage_lines", "branch": "coverage_branches", "points": "coverage_points"}


class Unparsed(Exception):
    pass


def read_data(path):
    """Points of a coverage data file as dictionaries of their keys, with the count."""
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise Unparsed(f"{path}: not a coverage data file")
    points = []
    for number, text in enumerate(lines[1:], start=2):
        match = RECORD.match(text)
        if not match:
            raise Unparsed(f"{path}:{number}: {text[:60]!r}")
        fields = match.group(1).split("\x01")[1:]
        point = dict(field.split("\x02", 1) for field in fields)
        for key in ("f", "l", "n", "t", "o", "h"):
            if key not in point:
                raise Unparsed(f"{path}:{number}: no {key} key")
        point["count"] = int(match.group(2))
        points.append(point)
    return points


def source_points(points):
    """One entry per construct of the source, hit when any instance hit it."""
    merged = {}
    for p in points:
        ident = (int(p["l"]), int(p["n"]), p["t"], p["o"], p.get("S", p["l"]))
        merged[ident] = max(merged.get(ident, 0), p["count"])
    return merged


def read_summary(path):
    totals = {}
    for text in path.read_text().splitlines():
        match = SUMMARY.match(text)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in KINDS:
        if kind not in totals:
            raise Unparsed(f"{path}: no {kind} total in the verilator_coverage summary")
    return totals


def read_exclusions(path):
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", fields[1]) if len(fields) == 3 else None
        if not match:
            raise Unparsed(f"{path}:{number}: expected file, line or range, and a reason")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        rules.append({"file": fields[0], "first": first, "last": last, "comment": match.group(3),
                      "reason": fields[2], "where": f"{path}:{number}", "points": 0})
    return rules


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cover_points(data_files):
    """Cover points of the top-level tests: {point: {test: count}}."""
    table = defaultdict(dict)
    tests = []
    for path in data_files:
        test = path.stem
        tests.append(test)
        found = False
        for p in read_data(path):
            if p["t"] != "user" or ".u_coverage" not in p["h"]:
                continue
            found = True
            table[p["h"].split(".u_coverage.", 1)[1]][test] = p["count"]
        if not found:
            raise Unparsed(f"{path}: no cover points of the test plan in it")
    return tests, table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, required=True, help="merged coverage data")
    parser.add_argument("--summary", type=Path, required=True, help="verilator_coverage output")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--tests", type=Path, nargs="*", default=[],
                        help="data files of the top-level tests, for the cover points")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--rtl", type=Path, nargs="+", required=True, help="RTL source files")
    parser.add_argument("--results", type=Path, help="file to append one pass or fail line a check to")
    args = parser.parse_args()

    def record(failed):
        if args.results:
            with args.results.open("a") as out:
                for key, check in CHECKS.items():
                    out.write(f"{'fail' if key in failed else 'pass'} {check}\n")

    try:
        points = read_data(args.data)
        summary = read_summary(args.summary)
        rules = read_exclusions(args.exclusions)
        tests, table = cover_points(args.tests)
    except (Unparsed, OSError, ValueError) as error:
        print(f"coverage report FAILED: {error}")
        record(set(CHECKS))
        return 1
    if not tests:
        print("coverage report FAILED: no top-level test data for the cover points")
        record(set(CHECKS))
        return 1
    # Each failure as (the check it fails, text)
    failures = []

    # The points read must add up to the tool's own totals
    for kind in KINDS:
        hit = sum(1 for p in points if p["t"] == kind and p["count"] > 0)
        total = sum(1 for p in points if p["t"] == kind)
        if (hit, total) != summary[kind]:
            failures.append((kind, f"{kind} points read {hit}/{total} differ from the summary "
                                   f"{summary[kind][0]}/{summary[kind][1]}"))

    by_file = defaultdict(list)
    for p in points:
        by_file[p["f"]].append(p)

    rows = []
    grand = {kind: [0, 0] for kind in KINDS}
    instances = {kind: [0, 0] for kind in KINDS}
    uncovered = []
    for path in sorted(set(str(path) for path in args.rtl)):
        file_rules = [r for r in rules if r["file"] == path]
        figures = {kind: [0, 0] for kind in KINDS}
        excluded = 0
        for p in by_file.get(path, []):
            if p["t"] in KINDS:
                instances[p["t"]][0] += p["count"] > 0
                instances[p["t"]][1] += 1
        for (line, column, kind, comment, span), count in sorted(
                source_points(by_file.get(path, [])).items()):
            if kind not in KINDS:
                continue
            rule = next((r for r in file_rules if r["first"] <= line <= r["last"]
                         and r["comment"] in (None, comment)), None)
            if rule:
                rule["points"] += 1
                excluded += 1
                if count > 0:
                    failures.append((kind, f"{path}:{line}: excluded by {rule['where']} but reached"))
                continue
            figures[kind][1] += 1
            if count > 0:
                figures[kind][0] += 1
            else:
                uncovered.append(f"{path}:{span} {kind} {comment}")
        for kind in KINDS:
            grand[kind][0] += figures[kind][0]
            grand[kind][1] += figures[kind][1]
        rows.append((path, figures, excluded))

    for rule in rules:
        if rule["points"] == 0:
            for kind in KINDS:
                failures.append((kind, f"{rule['where']}: the exclusion matches no point"))
    for name in sorted(set(by_file) - set(str(path) for path in args.rtl)):
        if name.startswith("rtl/"):
            for kind in KINDS:
                failures.append((kind, f"{name}: has points but is not in the RTL file list"))

    print(f"{'file':36} {'line':>20} {'branch':>20} {'excl':>5}")
    for path, figures, excluded in rows:
        if figures["line"][1] + figures["branch"][1] + excluded == 0:
            print(f"{path:36} {'no points':>20}")
            continue
        cells = [f"{h:5}/{t:<5} {percent(h, t):5.1f}%" for h, t in (figures[k] for k in KINDS)]
        print(f"{path:36} {cells[0]:>20} {cells[1]:>20} {excluded:5}")
    both = [sum(grand[k][0] for k in KINDS), sum(grand[k][1] for k in KINDS)]
    cells = [f"{h:5}/{t:<5} {percent(h, t):5.1f}%" for h, t in (grand[k] for k in KINDS)]
    print(f"{'total':36} {cells[0]:>20} {cells[1]:>20}")
    print(f"line and branch together: {both[0]}/{both[1]} {percent(*both):.1f}%")
    print("per instance, as verilator_coverage counts them: " + ", ".join(
        f"{k} {instances[k][0]}/{instances[k][1]} {percent(*instances[k]):.1f}%" for k in KINDS))

    print(f"\nuncovered points ({len(uncovered)}):")
    for entry in uncovered:
        print(f"  {entry}")

    if tests:
        print(f"\ncover points over {len(tests)} top-level tests:")
        for name in sorted(table):
            hits = [t for t in tests if table[name].get(t, 0) > 0]
            status = "hit" if hits else "MISSED"
            print(f"  {name:44} {status:6} {' '.join(h.removeprefix('top-') for h in hits)}")
        missed = [name for name in table if not any(table[name].values())]
        print(f"{len(table) - len(missed)} of {len(table)} cover points hit")
        failures += [("points", f"cover point {name} missed by every test") for name in missed]
    if not table:
        failures.append(("points", "no cover points in the data"))

    for kind in KINDS:
        if grand[kind][1] == 0:
            failures.append((kind, f"no {kind} points of the RTL in the data"))
        elif percent(*grand[kind]) < args.min:
            failures.append((kind, f"{kind} coverage {percent(*grand[kind]):.1f}% is below {args.min}%"))
    for kind, failure in failures:
        print(f"FAIL {failure}")
    record({kind for kind, _ in failures})
    print("coverage FAILED" if failures else "coverage passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
