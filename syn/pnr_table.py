#!/usr/bin/env python3
"""Results table of a finished layout, from the flow's reports."""

import re
import sys
from pathlib import Path

SLACK = re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
FIGURE = re.compile(r"(cells|macros|cell_area|macro_area|core_area|utilization|unrouted_nets) (-?[\d.]+)$")
FIGURES = ("cells", "macros", "cell_area", "macro_area", "core_area", "utilization", "unrouted_nets")
CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr_table: {message}", file=sys.stderr)
    sys.exit(1)


def read_summary(path):
    if not path.is_file():
        fail(f"{path} is missing")
    slacks = {}
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := SLACK.match(line):
            corner, side, worst, total = match.groups()
            slacks[corner, side] = (float(worst), float(total))
        elif match := FIGURE.match(line):
            figures[match[1]] = float(match[2])
        else:
            fail(f"{path}:{number}: line not understood: {line!r}")
    for corner in CORNERS:
        for side in ("setup", "hold"):
            if (corner, side) not in slacks:
                fail(f"{path}: no {side} slack of corner {corner}")
    for name in FIGURES:
        if name not in figures:
            fail(f"{path}: no {name}")
    return slacks, figures


# A violation starts at "violation type:" and its details are indented below it
def count_drc(path):
    if not path.is_file():
        fail(f"{path} is missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not (line[0].isspace() and count):
            fail(f"{path}:{number}: line not understood: {line!r}")
    return count


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_table.py REPORTS_DIR")
    reports = Path(sys.argv[1])
    slacks, figures = read_summary(reports / "6_summary.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")

    rows = [
        ("setup worst slack, WC (ps)", f"{slacks['WC', 'setup'][0]:+.0f}"),
        ("setup total negative slack, WC (ps)", f"{slacks['WC', 'setup'][1]:.0f}"),
        ("hold worst slack, BC (ps)", f"{slacks['BC', 'hold'][0]:+.0f}"),
        ("setup worst slack, BC (ps)", f"{slacks['BC', 'setup'][0]:+.0f}"),
        ("hold worst slack, WC (ps)", f"{slacks['WC', 'hold'][0]:+.0f}"),
        ("router DRC violations", f"{drc}"),
        ("unrouted nets", f"{figures['unrouted_nets']:.0f}"),
        ("standard cells", f"{figures['cells']:,.0f}"),
        ("macros", f"{figures['macros']:.0f}"),
        ("core area (um2)", f"{figures['core_area']:,.0f}"),
        ("utilization, cells and macros (%)", f"{figures['utilization']:.1f}"),
    ]
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value:>10}")

    misses = [f"{side} slack at {corner}" for corner in CORNERS for side in ("setup", "hold")
              if slacks[corner, side][0] < 0]
    if drc:
        misses.append("router DRC violations")
    if figures["unrouted_nets"]:
        misses.append("unrouted nets")
    if misses:
        fail("targets missed: " + ", ".join(misses))


if __name__ == "__main__":
    main()
