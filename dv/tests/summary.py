#!/usr/bin/env python3
"""Sum the top-level results, list the measurements and fail on anything missing."""

import argparse
import json
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import yaml


def run_name(path):
    """Build and test module of a run. The parts of a split module (test_maint.2) report as the module."""
    return f"{path.parent.parent.name}/{path.parent.name.split('.')[0]}"


def run_label(path):
    return f"{path.parent.parent.name}/{path.parent.name}"


def read_cases(path):
    cases = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        message = None
        if failure is not None:
            message = (failure.get("message") or "failed").splitlines()[0]
        cases.append((case.get("name"), message))
    return cases


def read_known(path):
    """Tests that fail for a reason listed in the known issues: name, then the reason."""
    known = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def merge_coverage(paths):
    hits = {}
    for path in paths:
        if not path.exists():
            continue
        data = yaml.safe_load(path.read_text()) or {}
        for name, item in data.items():
            bins = item.get("bins:_hits")
            if not isinstance(bins, dict):
                continue
            merged = hits.setdefault(name, {})
            for key, count in bins.items():
                merged[key] = merged.get(key, 0) + count
    return hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--title", default="simulator")
    parser.add_argument("--known", default=None)
    parser.add_argument("--require-cover", action="append", default=[], metavar="POINT_PREFIX=RUN_PATTERN",
                        help="fail on an empty bin of these points, merged over the runs whose folder matches")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    known = read_known(args.known)

    passed = failed = known_failed = 0
    lines = []
    measurement_rows = []
    for name in args.files:
        path = Path(name)
        if not path.exists():
            failed += 1
            lines.append(f"FAIL {run_label(path)}: no results file, see {path.parent / 'sim.log'}")
            continue
        status = path.parent / "sim.rc"
        code = status.read_text().strip() if status.exists() else "missing"
        if code != "0" and run_name(path) in known:
            # A run listed without a test name fails on an RTL assertion, for a known reason.
            known_failed += 1
            lines.append(f"KNOWN {run_name(path)}: simulator exit status {code} ({known[run_name(path)]})")
        elif code != "0":
            # Assertions in the RTL, a time-out or a crash show only in the exit status.
            failed += 1
            lines.append(f"FAIL {run_label(path)}: simulator exit status {code}, see {path.parent / 'sim.log'}")
        try:
            cases = read_cases(path)
        except ElementTree.ParseError as error:
            failed += 1
            lines.append(f"FAIL {run_label(path)}: unreadable results ({error})")
            continue
        if not cases:
            failed += 1
            lines.append(f"FAIL {run_label(path)}: no test ran")
        for case, message in cases:
            if message is None:
                passed += 1
                lines.append(f"pass {run_name(path)}.{case}")
            elif f"{run_name(path)}.{case}" in known:
                known_failed += 1
                lines.append(f"KNOWN {run_name(path)}.{case}: {message}")
            else:
                failed += 1
                lines.append(f"FAIL {run_name(path)}.{case}: {message}")
        measurements = path.parent / "measurements.json"
        if measurements.exists():
            for key, item in json.loads(measurements.read_text()).items():
                verdict = {True: "met", False: "MISSED", None: ""}[item.get("passed")]
                measurement_rows.append(
                    f"{path.parent.parent.name:8} {key:44} {item['value']:>10} "
                    f"{str(item.get('target') or ''):>12} {verdict}"
                )

    coverage = merge_coverage(Path(name).parent / "coverage.yml" for name in args.files)
    holes = []
    for point, bins in sorted(coverage.items()):
        empty = [key for key, count in bins.items() if not count]
        if empty:
            holes.append(f"{point}: {len(empty)} of {len(bins)} bins empty ({', '.join(map(str, empty[:6]))})")

    # Required bins fail the summary, once runs that fill them are in the list.
    for rule in args.require_cover:
        prefix, _, pattern = rule.partition("=")
        runs = [Path(name).parent for name in args.files if re.fullmatch(pattern, Path(name).parent.name)]
        if not runs:
            continue
        required = merge_coverage(run / "coverage.yml" for run in runs)
        points = {point: bins for point, bins in required.items() if point.startswith(prefix)}
        if not points:
            failed += 1
            lines.append(f"FAIL cover points {prefix}*: none recorded by the runs matching {pattern}")
        for point, bins in sorted(points.items()):
            for key, count in bins.items():
                if not count:
                    failed += 1
                    lines.append(f"FAIL cover point {point}: bin '{key}' empty after the runs matching {pattern}")

    report = [f"Top-level results ({args.title})", ""]
    report += lines
    report += ["", "Measurements", f"{'build':8} {'measurement':44} {'value':>10} {'target':>12}"]
    report += measurement_rows or ["none recorded"]
    report += ["", "Cover point holes"] + (holes or ["none"])
    report += ["", f"{known_failed} known failures, listed in doc/known_issues.rst"]
    report += ["", f"{passed} passed, {failed} failed"]
    text = "\n".join(report) + "\n"
    Path(args.results).parent.mkdir(parents=True, exist_ok=True)
    Path(args.results).write_text(text)
    print(text, end="")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
