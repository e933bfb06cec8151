#!/usr/bin/env python3
"""Checks the reports of tools/synth.tcl and writes synth_summary.txt beside them.

Fails on a missing report or group, or on any line that it does not recognise.
"""

import re
import sys
from pathlib import Path

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:e[+-]?[0-9]+)?"

ENDPOINT = re.compile(rf"^Endpoint (\S+), slack ({NUMBER})(?:, from (\S+))?$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
HEADER = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
STEP = re.compile(
    rf"^\s+{NUMBER}\s+{NUMBER} [v^]\s+[0-9]+\s+{NUMBER}\s+{NUMBER}\s+\S+( -> \S+)? \(\S+\) \S+$")
LATENCY = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+(input|output) delay( and latency)?$")
ARRIVAL = re.compile(rf"^\s+{NUMBER}\s+arrival at \S+( \(\S+\))?$")
REQUIRED = re.compile(rf"^\s+{NUMBER}\s+required$")
SLACK = re.compile(rf"^\s+({NUMBER})\s+slack \((met|violated)\)$")
GROUP = re.compile(r"^=== group (\S+) endpoints ([0-9]+)$")
PATHS = re.compile(r"^=== paths (\S+)$")

COUNT = re.compile(r"^(cells|flops|other_registers|macros) ([0-9]+)$")
MACRO = re.compile(r"^macro (\S+) ([0-9]+)$")
SLACK_TOTAL = re.compile(rf"^(worst_slack|total_negative_slack) ({NUMBER})$")
GROUP_COUNT = re.compile(
    rf"^group (\S+) endpoints ([0-9]+) worst (none|{NUMBER}) failing ([0-9]+)$")

ESTIMATE = re.compile(
    r"\[FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+); "
    r"the clock of ([0-9]+) ps is (met with|missed by) ([0-9]+) ps")
RESULT = re.compile(rf"^(cells|registers|area|worst slack|total negative slack) ({NUMBER})$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def parse_counts(path):
    counts = {"macro": {}, "group": {}}
    for number, line in enumerate(read_lines(path), 1):
        if match := COUNT.match(line):
            counts[match[1]] = int(match[2])
        elif match := MACRO.match(line):
            counts["macro"][match[1]] = int(match[2])
        elif match := SLACK_TOTAL.match(line):
            counts[match[1]] = float(match[2])
        elif match := GROUP_COUNT.match(line):
            worst = None if match[3] == "none" else float(match[3])
            counts["group"][match[1]] = (int(match[2]), worst, int(match[4]))
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for key in ("cells", "flops", "other_registers", "macros", "worst_slack"):
        if key not in counts:
            raise ReportError(f"{path}: no '{key}' line")
    if sum(counts["macro"].values()) != counts["macros"]:
        raise ReportError(f"{path}: macro kinds do not add up to the macro count")
    return counts


def parse_results(path):
    results = {}
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("#") or line.startswith("slacks are by") or not line.strip():
            continue
        if match := RESULT.match(line):
            results[match[1]] = float(match[2])
        elif re.match(rf"^(cpu {NUMBER} s|peak memory [0-9]+ MB)$", line):
            continue
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in results:
            raise ReportError(f"{path}: no '{key}' line")
    return results


def parse_timing(path, groups):
    """Returns the listed endpoints of every group and checks every path line."""
    listed = {}
    group = None
    ended = False
    for number, line in enumerate(read_lines(path), 1):
        if ended:
            raise ReportError(f"{path}:{number}: text after the end marker")
        if not line.strip():
            continue
        if match := GROUP.match(line):
            group = match[1]
            listed[group] = []
        elif PATHS.match(line) or line == "=== end":
            ended = line == "=== end"
        elif match := ENDPOINT.match(line):
            if group is None:
                raise ReportError(f"{path}:{number}: endpoint before any group")
            if match[3] is not None:
                listed[group].append((match[1], float(match[2]), match[3]))
        elif not any(pattern.match(line)
                     for pattern in (STARTPOINT, HEADER, STEP, LATENCY, ARRIVAL, REQUIRED, SLACK)):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    if not ended:
        raise ReportError(f"{path}: no end marker, the report was cut off")
    for name in groups:
        if name not in listed:
            raise ReportError(f"{path}: no group '{name}'")
    return listed


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_summary.py REPORT_DIR LOG")
    folder = Path(sys.argv[1])
    log = Path(sys.argv[2])
    try:
        counts = parse_counts(folder / "synth_counts.txt")
        results = parse_results(folder / "synth_results.rpt")
        listed = parse_timing(folder / "synth_timing.rpt", counts["group"])
        estimate = [match for line in read_lines(log) if (match := ESTIMATE.search(line))]
        if len(estimate) != 1:
            raise ReportError(f"{log}: expected one layout estimate, found {len(estimate)}")
        for key, other in (("cells", "cells"), ("flops", "registers")):
            if key == "flops":
                total = counts["flops"] + counts["other_registers"]
            else:
                total = counts["cells"]
            if total != int(results[other]):
                raise ReportError(f"{key} of the counts ({total}) differ from the results "
                                  f"({int(results[other])})")
        if abs(counts["worst_slack"] - results["worst slack"]) > 0.01:
            raise ReportError("worst slack of the counts differs from the results")
    except ReportError as error:
        print(f"synthesis reports: {error}", file=sys.stderr)
        sys.exit(1)

    lines = []
    lines.append(f"cells            {counts['cells']}")
    lines.append(f"flops            {counts['flops']}")
    lines.append(f"latches          {counts['other_registers']}")
    lines.append(f"macros           {counts['macros']}")
    for kind, number in sorted(counts["macro"].items()):
        lines.append(f"  {kind:<22} {number}")
    lines.append(f"area             {results['area']:.0f} um2")
    lines.append(f"worst slack      {counts['worst_slack']:.0f} ps")
    lines.append(f"total neg. slack {counts['total_negative_slack']:.0f} ps")
    verdict = estimate[0]
    sign = "" if verdict[5] == "met with" else "-"
    lines.append(f"layout estimate  {sign}{verdict[6]} ps slack at {verdict[4]} ps")
    lines.append("")
    lines.append(f"{'group':<14} {'endpoints':>9} {'worst ps':>9} {'failing':>8}  worst endpoint")
    for group, (endpoints, worst, failing) in counts["group"].items():
        worst_text = "-" if worst is None else f"{worst:.0f}"
        first = listed[group][0][0] if listed.get(group) else "-"
        lines.append(f"{group:<14} {endpoints:>9} {worst_text:>9} {failing:>8}  {first}")
    text = "\n".join(lines) + "\n"
    (folder / "synth_summary.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
