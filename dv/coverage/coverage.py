#!/usr/bin/env python3
"""Merge the Verilator coverage of one block's top-level runs, apply the exclusions and check the goals."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests"))

from summary import judge_run, merge_coverage, read_known  # noqa: E402

# Arms of if/else, case and ?: in the lcov output. Other BRDA kinds are further
# blocks on one line, which the line count already holds.
BLOCK_KINDS = ("block",)


class Exclusion:
    def __init__(self, number, target, reason):
        self.number = number
        self.target = target
        self.reason = reason
        self.used = 0

    def __str__(self):
        return f"line {self.number}: {self.target}"


class RtlExclusion(Exclusion):
    """A line range, or the lines of a region between two pieces of text, of one or more files."""

    PATTERN = re.compile(r"^(?P<file>[^:\s]+):(?:(?P<first>\d+)(?:-(?P<last>\d+))?(?:@(?P<text>.+))?"
                         r"|/(?P<start>[^/]+)/(?:\.\./(?P<end>[^/]+)/|>>/(?P<next>[^/]+)/)?)$")

    def __init__(self, number, target, reason):
        super().__init__(number, target, reason)
        match = self.PATTERN.match(target)
        if not match:
            raise ValueError(f"exclusion line {number}: cannot read '{target}'")
        self.file = match["file"]
        self.first = int(match["first"]) if match["first"] else None
        self.last = int(match["last"] or match["first"]) if match["first"] else None
        self.text = match["text"]
        if self.first is not None and not self.text:
            raise ValueError(f"exclusion line {number}: a line range must name the text of its first line")
        self.start = match["start"]
        self.end = match["end"]
        self.next = match["next"]

    def lines(self, path, text):
        if not fnmatch.fnmatch(path.name, self.file):
            return set()
        source = text.splitlines()
        if self.first is not None:
            # A line range names its first line's text, so that it cannot drift onto other code
            if self.first > len(source) or self.text.strip() not in source[self.first - 1]:
                raise ValueError(f"exclusion {self}: line {self.first} of {path.name} no longer holds '{self.text.strip()}'")
            return set(range(self.first, self.last + 1))
        result = set()
        index = 0
        while index < len(source):
            if self.start in source[index]:
                if self.next is not None:
                    stop = next((n for n in range(index + 1, len(source)) if self.next in source[n]), None)
                    if stop is None:
                        raise ValueError(f"exclusion {self}: no '{self.next}' after line {index + 1} of {path.name}")
                    result.add(stop + 1)
                elif self.end is None:
                    result.add(index + 1)
                else:
                    stop = index
                    while stop < len(source) and self.end not in source[stop]:
                        stop += 1
                    if stop == len(source):
                        raise ValueError(f"exclusion {self}: no '{self.end}' after line {index + 1} of {path.name}")
                    result.update(range(index + 1, stop + 2))
                    index = stop
            index += 1
        return result


class BinExclusion(Exclusion):
    """An empty bin, for good or only while the tests that fill it are known failures."""

    def __init__(self, number, target, reason):
        super().__init__(number, target, reason)
        target, _, tests = target.partition(" while ")
        point, separator, name = target.partition("=")
        if not separator:
            raise ValueError(f"exclusion line {number}: cover bin '{target}' needs POINT=BIN")
        self.point = point.strip()
        self.bin = name.strip()
        self.tests = tests.split()
        self.waiting = True


def read_exclusions(path):
    rtl, bins = [], []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        target, separator, reason = line.partition(" | ")
        target, reason = target.strip(), reason.strip()
        if not separator or not reason:
            raise ValueError(f"exclusion line {number} has no reason: {line}")
        if target.startswith("bin "):
            bins.append(BinExclusion(number, target[4:], reason))
        else:
            rtl.append(RtlExclusion(number, target, reason))
    return rtl, bins


def judge_runs(runs, known):
    """Failed runs, and the outcome of every test (pass, known or fail).

    A test counts as a known failure only when it failed with the message listed for it, in the
    same way as in the testbench summary.
    """
    failures = []
    outcomes = {}
    for run in runs:
        for kind, name, detail in judge_run(run / "results.xml", known):
            if kind == "fail":
                failures.append(f"run failed: {name}: {detail}")
            if kind != "note":
                outcomes[name] = kind
    return failures, outcomes


def read_info(path):
    """Line and branch counts per source file from an lcov tracefile."""
    files = {}
    current = None
    for line in Path(path).read_text().splitlines():
        if line.startswith("SF:"):
            current = files.setdefault(Path(line[3:]).resolve(), {"lines": {}, "branches": defaultdict(int)})
        elif line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            lines = current["lines"]
            lines[int(number)] = max(lines.get(int(number), 0), int(count))
        elif line.startswith("BRDA:"):
            number, block, kind, count = line[5:].split(",")
            if kind not in BLOCK_KINDS:
                key = (int(number), block, kind)
                current["branches"][key] += 0 if count == "-" else int(count)
        elif line == "end_of_record":
            current = None
        elif line.startswith(("TN:", "LF:", "LH:", "BRF:", "BRH:", "FN", "FNDA:", "FNF:", "FNH:")):
            continue
        elif line.strip():
            raise ValueError(f"unexpected line in {path}: {line}")
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, help="RTL folder whose files are measured")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True, help="known failures of the top-level tests")
    parser.add_argument("--out", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("runs", nargs="+", help="run folders, each with coverage.dat and coverage.yml")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rtl = Path(args.rtl).resolve()
    problems = []

    # Merge the runs
    runs = [Path(run) for run in args.runs]
    data = [run / "coverage.dat" for run in runs]
    missing = [str(path) for path in data if not path.exists()]
    if missing:
        problems += [f"no coverage data: {path}" for path in missing]
        data = [path for path in data if path.exists()]
    if not data:
        problems.append("no coverage data at all")
        return report(out, [], problems)
    info = out / "coverage.info"
    merged = out / "merged.dat"
    for path in (info, merged):
        path.unlink(missing_ok=True)
    command = ["verilator_coverage", "--write", str(merged), "--write-info", str(info)] + [str(p) for p in data]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode or not info.exists():
        problems.append(f"verilator_coverage failed ({result.returncode}): {result.stderr.strip()[:400]}")
        return report(out, [], problems)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1", str(merged)],
                   capture_output=True, text=True)

    rtl_exclusions, bin_exclusions = read_exclusions(args.exclusions)
    if not Path(args.known).exists():
        problems.append(f"no known failures list: {args.known}")
        known = {}
    else:
        known = read_known(args.known)
    failures, outcomes = judge_runs(runs, known)
    problems += failures
    bins = merge_coverage(run / "coverage.yml" for run in runs)
    project_rtl = list((Path(__file__).resolve().parents[2] / "rtl").rglob("*.sv"))
    for exclusion in rtl_exclusions:
        if not any(fnmatch.fnmatch(path.name, exclusion.file) for path in project_rtl):
            problems.append(f"exclusion {exclusion} names no RTL file")

    # The exclusions of one block are left to its own run. An RTL exclusion belongs to the block
    # whose folder holds a file it names, and a bin exclusion to the block whose cover points
    # share its first name.
    measured = sorted(rtl.glob("*.sv"))
    points = {point.split(".")[0] for point in bins}
    rtl_exclusions = [e for e in rtl_exclusions if any(fnmatch.fnmatch(path.name, e.file) for path in measured)]
    bin_exclusions = [e for e in bin_exclusions if e.point.split(".")[0] in points]
    for exclusion in bin_exclusions:
        for test in exclusion.tests:
            if test not in known:
                problems.append(f"exclusion {exclusion} waits for {test}, which is not a known failure")
                exclusion.waiting = False
            elif test not in outcomes:
                problems.append(f"exclusion {exclusion} waits for {test}, which did not run")
                exclusion.waiting = False
            elif outcomes[test] == "pass":
                problems.append(f"exclusion {exclusion} waits for {test}, which passed")
                exclusion.waiting = False
            elif outcomes[test] == "fail":
                problems.append(f"exclusion {exclusion} waits for {test}, which failed with another message")
                exclusion.waiting = False

    # Lines and branches per RTL file
    rows = []
    missed = []
    for path, counts in sorted(read_info(info).items()):
        if path.parent != rtl:
            continue
        text = path.read_text()
        excluded = {}
        for exclusion in rtl_exclusions:
            for number in exclusion.lines(path, text):
                excluded.setdefault(number, exclusion)
        lines = {n: c for n, c in counts["lines"].items() if n not in excluded}
        branches = {k: c for k, c in counts["branches"].items() if k[0] not in excluded}
        for number in set(counts["lines"]) | {k[0] for k in counts["branches"]}:
            if number in excluded:
                excluded[number].used += 1
        row = {
            "file": path.name,
            "lines": (sum(1 for c in lines.values() if c), len(lines)),
            "branches": (sum(1 for c in branches.values() if c), len(branches)),
            "excluded": len(set(counts["lines"]) - set(lines)) + len(counts["branches"]) - len(branches),
        }
        rows.append(row)
        source = text.splitlines()
        for number in sorted({n for n, c in lines.items() if not c} | {k[0] for k, c in branches.items() if not c}):
            arms = [kind for (n, _, kind), c in sorted(branches.items()) if n == number and not c]
            label = f" [{', '.join(arms)}]" if arms else ""
            missed.append(f"{path.name}:{number}{label}: {source[number - 1].strip() if number <= len(source) else ''}")

    if not rows:
        problems.append(f"no RTL file of {rtl} in the coverage data")
    for exclusion in rtl_exclusions:
        if not exclusion.used:
            problems.append(f"exclusion {exclusion} matches no coverage point")

    # Test plan cover points
    for run in runs:
        if not (run / "coverage.yml").exists():
            problems.append(f"no cover point data: {run / 'coverage.yml'}")
    if not bins:
        problems.append("no test plan cover points recorded")
    holes = []
    for point, counts in sorted(bins.items()):
        for name, count in counts.items():
            if count:
                continue
            waiver = next((e for e in bin_exclusions if e.point == point and e.bin == str(name) and e.waiting), None)
            if waiver:
                waiver.used += 1
            else:
                holes.append(f"{point}: bin '{name}' empty")
    for exclusion in bin_exclusions:
        if exclusion.waiting and not exclusion.used:
            problems.append(f"exclusion {exclusion} matches no empty bin")

    line_hit = sum(row["lines"][0] for row in rows)
    line_total = sum(row["lines"][1] for row in rows)
    branch_hit = sum(row["branches"][0] for row in rows)
    branch_total = sum(row["branches"][1] for row in rows)
    total = {"lines": (line_hit, line_total), "branches": (branch_hit, branch_total)}
    for kind in ("lines", "branches"):
        if rows and percent(*total[kind]) < args.goal:
            problems.append(f"{kind} {percent(*total[kind]):.1f}% below the goal of {args.goal:.0f}%")
    problems += holes
    return report(out, rows, problems, total, missed, bins, rtl_exclusions + bin_exclusions)


def report(out, rows, problems, total=None, missed=(), bins=None, exclusions=()):
    text = ["RTL line and branch coverage", "",
            f"{'file':28} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}"]
    for row in rows:
        text.append(f"{row['file']:28} {'%d/%d' % row['lines']:>13} {percent(*row['lines']):6.1f} "
                    f"{'%d/%d' % row['branches']:>13} {percent(*row['branches']):6.1f} {row['excluded']:>9}")
    if total:
        text.append(f"{'total':28} {'%d/%d' % total['lines']:>13} {percent(*total['lines']):6.1f} "
                    f"{'%d/%d' % total['branches']:>13} {percent(*total['branches']):6.1f}")
        combined = (total["lines"][0] + total["branches"][0], total["lines"][1] + total["branches"][1])
        text.append(f"{'lines and branches':28} {'%d/%d' % combined:>13} {percent(*combined):6.1f}")
    text += ["", "Missed lines and branch arms"] + (list(missed) or ["none"])
    if bins is not None:
        text += ["", "Test plan cover points"]
        for point, counts in sorted(bins.items()):
            filled = sum(1 for count in counts.values() if count)
            text.append(f"{point:28} {filled}/{len(counts)} bins hit")
    if exclusions:
        text += ["", "Exclusions applied"]
        text += [f"{e.target} ({e.used} matched): {e.reason}" for e in exclusions]
    text += ["", "Problems"] + (list(problems) or ["none"])
    text.append("")
    text.append("coverage FAILED" if problems else "coverage passed")
    (out / "report.txt").write_text("\n".join(text) + "\n")
    shown = [line for line in text if line not in missed[40:]]
    if len(missed) > 40:
        shown.insert(shown.index("Missed lines and branch arms") + 41, f"... {len(missed) - 40} more")
    print("\n".join(shown))
    print(f"full report in {out / 'report.txt'}")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ValueError as error:
        print(f"coverage FAILED: {error}")
        sys.exit(1)
