#!/usr/bin/env python3
"""Sum the top-level results, list the measurements and fail on anything missing."""

import argparse
import json
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import yaml


LABELS = {"known": "KNOWN", "fail": "FAIL", "note": "note"}


def run_name(path):
    """Build and test module of a run. The parts of a split module (test_maint.2) report as the module."""
    return f"{path.parent.parent.name}/{path.parent.name.split('.')[0]}"


def run_label(path):
    return f"{path.parent.parent.name}/{path.parent.name}"


class Known:
    """A test, or a run named alone, that fails for a reason in the known issues."""

    def __init__(self, pattern, reason):
        self.text = pattern
        self.pattern = re.compile(pattern)
        self.reason = reason

    def matches(self, message):
        return message is not None and self.pattern.fullmatch(message) is not None

    def in_log(self, path):
        return any(self.pattern.search(line) for line in path.read_text(errors="replace").splitlines())


def read_known(path):
    """The known failures list: NAME | PATTERN | REASON a line."""
    known = {}
    if not path:
        return known
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ", 2)]
        if len(fields) != 3 or not all(fields):
            raise ValueError(f"{path} line {number}: needs NAME | PATTERN | REASON")
        name, pattern, reason = fields
        if name in known:
            raise ValueError(f"{path} line {number}: {name} is listed twice")
        try:
            known[name] = Known(pattern, reason)
        except re.error as error:
            raise ValueError(f"{path} line {number}: bad pattern ({error})") from error
    return known


def read_cases(path):
    """Test name and failure of every case: None for a pass, else the message, empty when there is none."""
    cases = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        message = None
        if failure is not None:
            message = (failure.get("message") or "").strip()
        cases.append((case.get("name"), message))
    return cases


def judge_run(path, known):
    """Verdicts of one run as (kind, name, detail), kind pass, known, fail or note."""
    if not path.exists():
        return [("fail", run_label(path), f"no results file, see {path.parent / 'sim.log'}")]

    # Assertions in the RTL, a time-out or a crash show only in the exit status. A run listed
    # by name alone may fail on an RTL assertion whose pattern is found in its log.
    verdicts = []
    status = path.parent / "sim.rc"
    log = path.parent / "sim.log"
    code = status.read_text().strip() if status.exists() else "missing"
    entry = known.get(run_name(path))
    if code != "0" and entry and log.exists() and entry.in_log(log):
        verdicts.append(("known", run_name(path), f"simulator exit status {code} ({entry.reason})"))
    elif code != "0" and entry:
        verdicts.append(("fail", run_label(path), f"simulator exit status {code} without '{entry.text}' in {log}"))
    elif code != "0":
        verdicts.append(("fail", run_label(path), f"simulator exit status {code}, see {log}"))
    elif entry:
        verdicts.append(("note", run_label(path), "simulator exit status 0, listed as a known failure"))

    try:
        cases = read_cases(path)
    except (ElementTree.ParseError, OSError) as error:
        return verdicts + [("fail", run_label(path), f"unreadable results ({error})")]
    if not cases:
        verdicts.append(("fail", run_label(path), "no test ran"))
    for case, message in cases:
        name = f"{run_name(path)}.{case}"
        entry = known.get(name)
        if not case:
            verdicts.append(("fail", run_label(path), "a test case without a name"))
        elif message is None:
            verdicts.append(("pass", name, "listed as a known failure" if entry else None))
        elif not message:
            verdicts.append(("fail", name, "failed without a message"))
        elif entry and entry.matches(message):
            verdicts.append(("known", name, message.splitlines()[0]))
        elif entry:
            verdicts.append(("fail", name, f"{message.splitlines()[0]} (listed as a known failure for "
                                           f"another message, '{entry.text}')"))
        else:
            verdicts.append(("fail", name, message.splitlines()[0]))
    return verdicts


def verdict_line(kind, name, detail):
    if kind == "pass":
        return f"pass {name}" + (f" ({detail})" if detail else "")
    return f"{LABELS[kind]} {name}: {detail}"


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
    parser.add_argument("--known-doc", default="doc/known_issues.rst",
                        help="document that gives the reasons of the known failures")
    parser.add_argument("--require-cover", action="append", default=[], metavar="POINT_PREFIX=RUN_PATTERN",
                        help="fail on an empty bin of these points, merged over the runs whose folder matches")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    counts = {"pass": 0, "known": 0, "fail": 0, "note": 0}
    lines = []
    try:
        known = read_known(args.known)
    except (OSError, ValueError) as error:
        known = {}
        counts["fail"] += 1
        lines.append(f"FAIL known failures list: {error}")

    measurement_rows = []
    for name in args.files:
        path = Path(name)
        for kind, case, detail in judge_run(path, known):
            counts[kind] += 1
            lines.append(verdict_line(kind, case, detail))
        if not path.exists():
            continue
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
            counts["fail"] += 1
            lines.append(f"FAIL cover points {prefix}*: none recorded by the runs matching {pattern}")
        for point, bins in sorted(points.items()):
            for key, count in bins.items():
                if not count:
                    counts["fail"] += 1
                    lines.append(f"FAIL cover point {point}: bin '{key}' empty after the runs matching {pattern}")

    report = [f"Top-level results ({args.title})", ""]
    report += lines
    report += ["", "Measurements", f"{'build':8} {'measurement':44} {'value':>10} {'target':>12}"]
    report += measurement_rows or ["none recorded"]
    report += ["", "Cover point holes"] + (holes or ["none"])
    report += ["", f"{counts['known']} known failures, listed in {args.known_doc}"]
    report += ["", f"{counts['pass']} passed, {counts['fail']} failed"]
    text = "\n".join(report) + "\n"
    Path(args.results).parent.mkdir(parents=True, exist_ok=True)
    Path(args.results).write_text(text)
    print(text, end="")
    return 1 if counts["fail"] or not counts["pass"] else 0


if __name__ == "__main__":
    sys.exit(main())
