#!/usr/bin/env python3
"""Run every mutant of the table against its test, on a copy of the RTL."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Unit testbenches: the variable that names their build folder, and their build target
UNIT_BENCH_DEFAULT = ("BUILD_DIR", "build")
UNIT_BENCHES = {
    "ingress": ("BUILD", "build"),
    "maint": ("BUILD", "build"),
}

TIMED_OUT = 124
VERILATOR = os.environ.get("VERILATOR", "verilator")
MAX_WAIVERS = 2

# A survivor listed as equivalent stands only while eqy proves its copy equal to the unchanged RTL
EQUIVALENCE_CONFIG = """[gold]
read_slang --ignore-assertions -DSYNTHESIS -F {gold}/{file_list} --top {top}
prep -top {top}
memory_map

[gate]
read_slang --ignore-assertions -DSYNTHESIS -F {gate}/{file_list} --top {top}
prep -top {top}
memory_map

[strategy sat]
use sat
depth 5
"""

RETIRED_HEADER = (
    "# Rows that left the mutant table because their line is gone or their mutant does not build\n"
    "id\treason\n"
)


class JobSlots:
    """Slots of make's job server, when the runner is started by make -j.

    Every run but one waits for a token from make before it starts, so that the runs share the
    cores with the other targets of the same make. The one free slot is the one make gave us."""

    def __init__(self):
        self.fifo = None
        self.own_slot = threading.Lock()
        auth = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth:
            try:
                self.fifo = os.open(auth[1], os.O_RDWR)
            except OSError:
                self.fifo = None

    def run(self, function, *args):
        if self.fifo is None or self.own_slot.acquire(blocking=False):
            try:
                return function(*args)
            finally:
                if self.fifo is not None:
                    self.own_slot.release()
        token = os.read(self.fifo, 1)
        try:
            return function(*args)
        finally:
            os.write(self.fifo, token)


class Outcome:
    def __init__(self, result, cause=""):
        self.result = result
        self.cause = cause


def read_rows(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 9:
            raise SystemExit(f"{path}: row with {len(fields)} fields: {line[:60]}")
        keys = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test"]
        rows.append(dict(zip(keys, fields)))
    return rows


def read_reasons(path, what):
    """Rows of id and reason, as in the waiver and retired tables."""
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
                ident, _, reason = line.partition("\t")
                if not reason.strip():
                    raise SystemExit(f"{path}: {what} of {ident} has no reason")
                reasons[ident.strip()] = reason.strip()
    return reasons


def locate(lines, row):
    """Index of the line to change: the recorded line if it still holds the old text, else the
    one line of the file that holds exactly that text."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number - 1, ""
    found = [index for index, text in enumerate(lines) if text == row["old"]]
    if len(found) == 1:
        return found[0], f"moved to line {found[0] + 1}"
    if found:
        return None, f"old text of line {number} is on {len(found)} lines of {row['file']}"
    return None, f"old text of line {number} is no longer in {row['file']}"


def first_line(log, pattern):
    for line in log.splitlines():
        if re.search(pattern, line):
            return line.strip()[:160]
    return ""


def run(command, log_path, timeout, env=None):
    with log_path.open("a") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            return subprocess.run(
                command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout, env=env, cwd=ROOT
            ).returncode
        except subprocess.TimeoutExpired:
            return TIMED_OUT


def top_level(test, rtl, work, timeout):
    """One cocotb test of the slice's top-level testbench on the default build, or of the regulator's."""
    block, _, test = test.rpartition(":")
    module, _, name = test.partition(".")
    build = work / "build"
    if block == "mbr":
        bench, setting, results = "dv/mbr", f"RTL_LIST={rtl}/mbr/crl_mbr.f", build / "tb" / "mbr"
    else:
        bench, setting, results = "dv", f"RTL_DIR={rtl}", build / "tb" / "default"
    results = results / module / "results.xml"
    environment = dict(os.environ, COCOTB_TEST_FILTER=rf"\.{name}$")
    command = [
        "make", "--no-print-directory", "-C", str(ROOT / bench), setting, f"BUILD={build}",
        f"RUN_TIMEOUT={timeout}", str(results),
    ]
    status = run(command, work / "run.log", timeout + 60, environment)
    rc_file = results.parent / "sim.rc"
    sim_log_path = results.parent / "sim.log"
    sim_log = sim_log_path.read_text(errors="replace") if sim_log_path.exists() else ""
    code = rc_file.read_text().strip() if rc_file.exists() else str(status)
    if code == str(TIMED_OUT) or status == TIMED_OUT:
        return Outcome("timed out", f"no end within {timeout} s")

    # cocotb prints its banner only once the design has elaborated
    started = results.exists() or re.search(r"cocotb\.(initialize|regression)", sim_log)
    if not started:
        return Outcome("not built", first_line(sim_log, r"[Ee]rror") or f"exit status {code}")

    cases = []
    if results.exists():
        try:
            for case in ElementTree.parse(results).getroot().iter("testcase"):
                failure = case.find("failure")
                if failure is None:
                    failure = case.find("error")
                message = None if failure is None else (failure.get("message") or "failed")
                cases.append((case.get("name"), message))
        except ElementTree.ParseError as error:
            return Outcome("undecided", f"unreadable results ({error})")
    failed = [(case, message) for case, message in cases if message is not None]

    if failed:
        case, message = failed[0]
        text = message.splitlines()[0][:140]
        if re.search(r"SimFailure|ended prematurely", sim_log) or "ended prematurely" in message:
            return Outcome("killed", "assertion: " + (first_line(sim_log, r"[Aa]ssert|\$error|\$fatal") or text))
        watchdog = re.search(r"no (progress|handshake) for", message)
        if watchdog or re.search(r"SimTimeoutError|timed out after", sim_log):
            return Outcome("killed", "watchdog: " + text)
        # The APB driver raises APBSlvErr when PSLVERR differs from the response the test expects
        if re.search(r"CheckError|AssertionError|APBSlvErr", sim_log):
            return Outcome("killed", "check: " + text)
        return Outcome("undecided", "testbench error: " + text)
    if code != "0":
        # The simulator exits non-zero on a failed assertion even when every test passed
        return Outcome("killed", "assertion: " + (first_line(sim_log, r"[Aa]ssert|\$error") or f"exit {code}"))
    if not cases:
        return Outcome("undecided", "no test ran")
    return Outcome("survived")


def unit_bench(test, rtl, work, timeout):
    """The whole test target of a unit testbench."""
    bench = test.split("/", 1)[1]
    if not (ROOT / "dv" / "unit" / bench / "Makefile").exists():
        return Outcome("undecided", f"unknown testbench {test}")
    variable, target = UNIT_BENCHES.get(bench, UNIT_BENCH_DEFAULT)
    build = work / "build"
    base = ["make", "--no-print-directory", "-C", str(ROOT / "dv" / "unit" / bench), f"RTL_DIR={rtl}",
            f"{variable}={build}"]
    log_path = work / "run.log"

    status = run(base + [target.format(build=build)], log_path, timeout)
    if status == TIMED_OUT:
        return Outcome("timed out", f"build not done within {timeout} s")
    if status != 0:
        return Outcome("not built", first_line(log_path.read_text(errors="replace"), r"%Error|[Ee]rror") or "")

    mark = log_path.stat().st_size
    status = run(base + ["test"], log_path, timeout)
    output = log_path.read_text(errors="replace")[mark:]
    if status == TIMED_OUT:
        return Outcome("timed out", f"no end within {timeout} s")
    if status == 0:
        return Outcome("survived")

    # A failed check or assertion kills, while a crash or a bench that stops without one does not
    cause = first_line(output, r"Assertion failed|%Fatal|%Error: .*\.sv:\d+") \
        or first_line(output, r"^\s*(\w+: )?FAIL\b|TEST FAILED|(?i:error at cycle)")
    if cause:
        return Outcome("killed", cause)
    return Outcome("undecided", first_line(output, r"[Ee]rror|ended without") or f"exit {status}")


def mbr_unit_bench(test, rtl, work, timeout):
    """The whole test target of a unit testbench of the regulator."""
    bench = ROOT / "dv" / test
    if not (bench / "Makefile").exists():
        return Outcome("undecided", f"unknown testbench {test}")
    log_path = work / "run.log"

    # These benches have no build target of their own, so a lint of the copy finds the mutants
    # that do not build
    lint = [VERILATOR, "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "crl_mbr",
            "-F", str(rtl / "mbr" / "crl_mbr.f")]
    status = run(lint, log_path, timeout)
    if status == TIMED_OUT:
        return Outcome("timed out", f"lint not done within {timeout} s")
    if status != 0:
        return Outcome("not built", first_line(log_path.read_text(errors="replace"), r"%Error") or f"exit {status}")

    # The benches take the RTL, the tools and their build folder from ROOT, so the copy's run
    # gets a root of its own beside the copied RTL
    (work / "tools").symlink_to(ROOT / "tools")
    mark = log_path.stat().st_size
    status = run(["make", "--no-print-directory", "-C", str(bench), f"ROOT={work}", "test"], log_path, timeout)
    output = log_path.read_text(errors="replace")[mark:]
    if status == TIMED_OUT:
        return Outcome("timed out", f"no end within {timeout} s")
    if status == 0:
        return Outcome("survived")

    # A failed check or assertion prints an ERROR line, while a compile error or a bench that
    # stops without one does not
    cause = first_line(output, r"^\s*ERROR\b|TEST FAILED|^FAIL \S+ \(\d+ errors\)")
    if cause:
        return Outcome("killed", cause)
    return Outcome("undecided", first_line(output, r"[Ee]rror|without") or f"exit {status}")


def prove_equivalent(row, gold, gate, work, timeout):
    config = work / "equivalence.eqy"
    file_list = "mbr/crl_mbr.f" if row["file"].startswith("rtl/mbr/") else "crl_default.f"
    config.write_text(EQUIVALENCE_CONFIG.format(gold=gold, gate=gate, file_list=file_list,
                                                top=Path(row["file"]).stem))
    status = run(["eqy", "-f", str(config), "-d", str(work / "equivalence")], work / "eqy.log", timeout)
    log = (work / "eqy.log").read_text(errors="replace")
    if status == 0 and re.search(r"DONE \(PASS", log):
        return Outcome("survived", "equivalent by eqy")
    if status == TIMED_OUT:
        return Outcome("undecided", f"listed as equivalent, but eqy did not end within {timeout} s")
    return Outcome("undecided", "listed as equivalent, but eqy did not prove it: "
                   + (first_line(log, r"DONE|ERROR|[Ff]ailed") or f"exit {status}"))


def run_test(test, rtl, work, timeout):
    if test.startswith("unit/"):
        return unit_bench(test, rtl, work, timeout)
    if test.startswith("mbr/unit/"):
        return mbr_unit_bench(test, rtl, work, timeout)
    if re.fullmatch(r"(mbr:)?test_\w+\.test_\w+", test):
        return top_level(test, rtl, work, timeout)
    return Outcome("undecided", f"unknown test {test}")


def prepare(work, source):
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(source, work / "rtl")
    return work / "rtl"


def prune(work):
    """Delete a finished run's build products, keeping its logs and results."""
    build = work / "build"
    if build.exists():
        for path in build.rglob("*"):
            if path.is_file() and path.suffix not in (".log", ".xml", ".rc", ".txt"):
                path.unlink()


def run_mutant(row, out, source, timeout, equivalent):
    start = time.monotonic()
    work = out / row["id"]
    rtl = prepare(work, source)
    target = rtl / Path(row["file"]).relative_to("rtl")
    if not target.exists():
        return row, Outcome("line gone", f"{row['file']} is no longer in the RTL"), 0.0
    lines = target.read_text().split("\n")
    index, note = locate(lines, row)
    if index is None:
        return row, Outcome("line gone", note), 0.0
    lines[index] = row["new"]
    target.write_text("\n".join(lines))
    outcome = run_test(row["test"], rtl, work, timeout)
    if outcome.result == "survived" and equivalent:
        outcome = prove_equivalent(row, source, rtl, work, timeout)
    if note:
        outcome.cause = "; ".join(text for text in (note, outcome.cause) if text)
    prune(work)
    return row, outcome, time.monotonic() - start


def run_baseline(test, out, source, timeout):
    work = out / ("baseline-" + re.sub(r"\W", "-", test))
    outcome = run_test(test, prepare(work, source), work, timeout)
    prune(work)
    return test, outcome


def find_line(row, source):
    target = source / Path(row["file"]).relative_to("rtl")
    if not target.exists():
        return None, f"{row['file']} is no longer in the RTL"
    return locate(target.read_text().split("\n"), row)


def record_retired(path, leaving):
    new_table = not path.exists() or path.stat().st_size == 0
    with path.open("a") as table_file:
        if new_table:
            table_file.write(RETIRED_HEADER)
        for ident, reason in leaving:
            table_file.write(f"{ident}\t{reason}\n")
    print(f"{len(leaving)} rows added to {path}")


def check_lines(rows, source, retired_path, retire):
    """Where every row's line stands now, without building or running anything."""
    leaving = []
    moved = 0
    for row in rows:
        index, note = find_line(row, source)
        if index is None:
            leaving.append((row["id"], f"line gone: {note}"))
            print(f"{row['id']}  {row['file']}  line gone  {note}")
        elif note:
            moved += 1
            print(f"{row['id']}  {row['file']}  {note}")
    print(f"{len(rows)} rows checked, {len(rows) - len(leaving)} found ({moved} moved), {len(leaving)} line gone")
    if leaving and retire:
        record_retired(retired_path, leaving)
        return 0
    return 1 if leaving else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", type=Path, default=ROOT / "dv/mutants/waivers.tsv")
    parser.add_argument("--equivalent", type=Path, default=ROOT / "dv/mutants/equivalent.tsv")
    parser.add_argument("--retired", type=Path, default=ROOT / "dv/mutants/retired.tsv")
    parser.add_argument("--out", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--rtl", type=Path, default=ROOT / "rtl", help="RTL folder that is copied")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per run")
    parser.add_argument("--units", nargs="+", help="run only the rows of these units")
    parser.add_argument("--retire", action="store_true",
                        help="record rows whose line is gone or that do not build in the retired table")
    parser.add_argument("--check", action="store_true",
                        help="only find the line of every row, and run no test")
    parser.add_argument("ids", nargs="*", help="run only these rows")
    args = parser.parse_args()

    rows = read_rows(args.table)
    waivers = read_reasons(args.waivers, "waiver")
    equivalent = read_reasons(args.equivalent, "equivalence")
    retired = read_reasons(args.retired, "retirement")
    known = {row["id"] for row in rows}
    for ident in list(waivers) + list(equivalent) + list(retired):
        if ident not in known:
            print(f"{ident} is waived, equivalent or retired but not in {args.table}")
            return 1
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1

    rows = [row for row in rows if row["id"] not in retired]
    if args.units:
        unknown = set(args.units) - {row["unit"] for row in rows}
        if unknown:
            print(f"no live rows for unit {' '.join(sorted(unknown))}")
            return 1
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"no mutants to run in {args.table}")
        return 1
    if args.check:
        return check_lines(rows, args.rtl.resolve(), args.retired, args.retire)
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Every named test must pass on the unchanged RTL first, or its kills mean nothing
    tests = sorted({row["test"] for row in rows})
    slots = JobSlots()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = [pool.submit(slots.run, run_baseline, test, out, args.rtl.resolve(), args.timeout)
                     for test in tests]
        mutants = [pool.submit(slots.run, run_mutant, row, out, args.rtl.resolve(), args.timeout,
                               row["id"] in equivalent)
                   for row in rows]
        baseline = dict(future.result() for future in baselines)
        finished = [future.result() for future in mutants]

    table = [["id", "file", "line", "unit", "class", "operator", "test", "result", "cause", "waiver", "seconds"]]
    counts = {}
    open_rows = []
    leaving = []
    for row, outcome, seconds in sorted(finished, key=lambda item: item[0]["id"]):
        base = baseline[row["test"]]
        if outcome.result in ("killed", "survived") and base.result != "survived":
            outcome = Outcome("undecided", f"test fails without the mutant ({base.result}: {base.cause})")
        waiver = waivers.get(row["id"]) or equivalent.get(row["id"], "")
        if outcome.result in ("line gone", "not built"):
            leaving.append((row["id"], f"{outcome.result}: {outcome.cause}"))
        elif outcome.result != "killed" and not (outcome.result == "survived" and waiver):
            open_rows.append(row["id"])
        counts[outcome.result] = counts.get(outcome.result, 0) + 1
        table.append([row["id"], row["file"], row["line"], row["unit"], row["class"], row["operator"],
                      row["test"], outcome.result, outcome.cause.replace("\t", " "), waiver, f"{seconds:.0f}"])

    results = out / "results.tsv"
    results.write_text("".join("\t".join(fields) + "\n" for fields in table))
    for fields in table:
        print("  ".join(fields[i] for i in (0, 3, 4, 5, 6, 7)) + ("  " + fields[8] if fields[8] else ""))
    failed_baselines = [test for test in tests if baseline[test].result != "survived"]
    for test in failed_baselines:
        print(f"baseline {test}: {baseline[test].result} {baseline[test].cause}")

    waived = sum(1 for fields in table[1:] if fields[7] == "survived" and fields[0] in waivers)
    proved = sum(1 for fields in table[1:] if fields[7] == "survived" and fields[0] in equivalent)
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived "
          f"({proved} proved equivalent, {waived} waived), "
          f"{counts.get('not built', 0)} not built")
    others = [f"{counts[name]} {name}" for name in ("line gone", "timed out", "undecided") if counts.get(name)]
    if others:
        print(", ".join(others))
    if retired:
        print(f"{len(retired)} retired: {' '.join(sorted(retired))}")
    print(f"results in {results}")

    # Rows leave the table only through the retired table, with their reason
    if leaving and args.retire:
        record_retired(args.retired, leaving)
    elif leaving:
        print(f"{len(leaving)} rows can no longer run ({' '.join(ident for ident, _ in leaving)}); "
              f"rerun with --retire to record them")

    status = 0
    if open_rows:
        print(f"{len(open_rows)} mutants neither killed nor waived: {' '.join(open_rows)}")
        status = 1
    if failed_baselines:
        print(f"{len(failed_baselines)} tests fail on the unchanged RTL")
        status = 1
    if leaving and not args.retire:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
