# Known failures in the testbench summary and the coverage script

import importlib.util
import subprocess
import sys
from pathlib import Path
from xml.sax.saxutils import quoteattr

import pytest

ROOT = Path(__file__).resolve().parents[2]
SUMMARY = ROOT / "dv" / "tests" / "summary.py"
KNOWN = ROOT / "dv" / "tests" / "known_failures.txt"
MBR_KNOWN = ROOT / "dv" / "mbr" / "tests" / "known_failures.txt"
COVERAGE = ROOT / "dv" / "coverage" / "coverage.py"

PERF_TESTS = ("test_hit_latency", "test_hit_throughput", "test_streaming_misses")
RATE_MESSAGE = "cycle 4810: streaming 0.4553 lines per cycle, target 0.4706"
CORRUPTION = "cycle 40211: read 0x1f40 id 5: data differs from every value its line held"


def case_xml(module, name, message):
    """One testcase element in the form cocotb writes it."""
    properties = ('<properties><property name="cocotb" value="True" /><property name="random_seed" value="1" />'
                  f'<property name="file" value="/work/main/dv/tests/{module}.py" /></properties>')
    if message is None:
        return f'<testcase classname="{module}" name="{name}" time="1.236">{properties}</testcase>'
    failure = ("<failure />" if message == "" else
               f'<failure message={quoteattr(message)} type="CheckError">Traceback (most recent call last):\n'
               f"crl_env.CheckError: {message}\n</failure>")
    return (f'<testcase classname="{module}" name="{name}" time="5.276">{failure}{properties}'
            "<system-err>Test failed with COCOTB_RANDOM_SEED=1\n</system-err></testcase>")


def write_run(base, build, module, outcomes, code=0, log=""):
    """A run folder as the testbench makefile leaves it. outcomes maps a test to None or its message."""
    folder = base / "tb" / build / module
    folder.mkdir(parents=True)
    failures = sum(message is not None for message in outcomes.values())
    cases = "".join(case_xml(module.split(".")[0], name, message) for name, message in outcomes.items())
    (folder / "results.xml").write_text(
        "<?xml version='1.0' encoding='utf-8'?>\n"
        f'<testsuites name="cocotb tests"><testsuite name="{module}" errors="0" failures="{failures}" skipped="0" '
        f'tests="{len(outcomes)}" time="12.512" timestamp="2026-12-21T13:41:18.649206+00:00" hostname="vm">'
        f"{cases}</testsuite></testsuites>")
    (folder / "sim.rc").write_text(f"{code}\n")
    (folder / "sim.log").write_text(log)
    return folder / "results.xml"


def perf_run(base, build="default", **messages):
    return write_run(base, build, "test_perf", {name: messages.get(name) for name in PERF_TESTS})


def summarize(tmp_path, files, known=KNOWN, *options):
    result = subprocess.run([sys.executable, str(SUMMARY), "--known", str(known), "--results",
                             str(tmp_path / "results.txt"), *options, *map(str, files)],
                            capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


# Listed test, other message
@pytest.mark.parametrize("message", [
    CORRUPTION,
    "cycle 40211: 1199 fills for 1200 misses",
    "cycle 40211: no progress for 4000 cycles; outstanding: read 0x1f40 id 5",
    "cycle 40211: traffic did not drain",
    "cycle 4810: streaming 0.4553 lines per cycle, target 0.4706; cycle 4811: B for write id 3 twice",
    "streaming 0.4553 lines per cycle, target 0.4706",
])
def test_listed_test_failing_otherwise_fails(tmp_path, message):
    code, out = summarize(tmp_path, [perf_run(tmp_path, test_streaming_misses=message)])
    assert code == 1, out
    assert f"FAIL default/test_perf.test_streaming_misses: {message}" in out
    assert "KNOWN" not in out
    assert "0 known failures" in out
    assert "2 passed, 1 failed" in out


# Listed test, listed message
@pytest.mark.parametrize("build", ["default", "lean"])
@pytest.mark.parametrize("message", [
    RATE_MESSAGE,
    "cycle 12: streaming 0.3000 lines per cycle, target 0.4706",
    "cycle 123456: streaming 0.4705 lines per cycle, target 0.4706",
])
def test_listed_test_failing_with_its_message_is_known(tmp_path, build, message):
    code, out = summarize(tmp_path, [perf_run(tmp_path, build, test_streaming_misses=message)])
    assert code == 0, out
    assert f"KNOWN {build}/test_perf.test_streaming_misses: {message}" in out
    assert "1 known failures" in out
    assert "2 passed, 0 failed" in out


def test_listed_message_on_another_build_fails(tmp_path):
    code, out = summarize(tmp_path, [perf_run(tmp_path, "small", test_streaming_misses=RATE_MESSAGE)])
    assert code == 1, out
    assert "2 passed, 1 failed" in out


def test_listed_test_that_passes_is_shown(tmp_path):
    code, out = summarize(tmp_path, [perf_run(tmp_path)])
    assert code == 0, out
    assert "pass default/test_perf.test_streaming_misses (listed as a known failure)" in out
    assert "3 passed, 0 failed" in out


# Unlisted failures
@pytest.mark.parametrize("message", [RATE_MESSAGE, "cycle 300: unloaded read hit latency 11 cycles, target 10"])
def test_unlisted_failure_fails(tmp_path, message):
    code, out = summarize(tmp_path, [perf_run(tmp_path, test_hit_latency=message)])
    assert code == 1, out
    assert f"FAIL default/test_perf.test_hit_latency: {message}" in out
    assert "2 passed, 1 failed" in out


def test_unlisted_failure_beside_a_known_one_fails(tmp_path):
    run = perf_run(tmp_path, test_hit_throughput=CORRUPTION, test_streaming_misses=RATE_MESSAGE)
    code, out = summarize(tmp_path, [run])
    assert code == 1, out
    assert "1 known failures" in out
    assert "1 passed, 1 failed" in out


# Results that cannot be read
@pytest.mark.parametrize("text", [
    "",
    "<?xml version='1.0' encoding='utf-8'?>\n<testsuites name=\"cocotb tests\"><testsuite name=\"test_perf\">",
    "not a results file",
])
def test_unreadable_results_fail(tmp_path, text):
    passing = write_run(tmp_path, "default", "test_smoke", {"test_reads": None})
    broken = perf_run(tmp_path)
    broken.write_text(text)
    code, out = summarize(tmp_path, [passing, broken])
    assert code == 1, out
    assert "FAIL default/test_perf: unreadable results" in out


def test_missing_results_fail(tmp_path):
    passing = write_run(tmp_path, "default", "test_smoke", {"test_reads": None})
    code, out = summarize(tmp_path, [passing, tmp_path / "tb" / "default" / "test_perf" / "results.xml"])
    assert code == 1, out
    assert "FAIL default/test_perf: no results file" in out


def test_listed_failure_without_a_message_fails(tmp_path):
    code, out = summarize(tmp_path, [perf_run(tmp_path, test_streaming_misses="")])
    assert code == 1, out
    assert "FAIL default/test_perf.test_streaming_misses: failed without a message" in out


def test_unreadable_known_list_fails(tmp_path):
    known = tmp_path / "known.txt"
    known.write_text("default/test_perf.test_streaming_misses streaming miss bandwidth below 0.4706 lines per cycle\n")
    code, out = summarize(tmp_path, [perf_run(tmp_path, test_streaming_misses=RATE_MESSAGE)], known)
    assert code == 1, out
    assert "FAIL known failures list" in out
    code, out = summarize(tmp_path, [perf_run(tmp_path / "other")], tmp_path / "absent.txt")
    assert code == 1, out


# Runs listed by name alone
def test_run_listed_alone_needs_its_assertion_in_the_log(tmp_path):
    known = tmp_path / "known.txt"
    known.write_text("default/soak-7 | a_newest_unsent_first | the tag match assertion fails during a join flush\n")
    run = write_run(tmp_path / "a", "default", "soak-7", {"test_soak": None}, code=1,
                    log="123.0ns: crl_tb_top.u_dut.u_tag_pipe.a_newest_unsent_first failed\n")
    code, out = summarize(tmp_path, [run], known)
    assert code == 0, out
    assert "KNOWN default/soak-7: simulator exit status 1" in out
    run = write_run(tmp_path / "b", "default", "soak-7", {"test_soak": None}, code=1,
                    log="123.0ns: crl_tb_top.u_dut.u_mshr_file.a_one_owner failed\n")
    code, out = summarize(tmp_path, [run], known)
    assert code == 1, out
    assert "FAIL default/soak-7: simulator exit status 1" in out


# Closing line of each block
def test_closing_line_names_the_block_document(tmp_path):
    code, out = summarize(tmp_path, [perf_run(tmp_path, test_streaming_misses=RATE_MESSAGE)])
    assert "1 known failures, listed in doc/known_issues.rst" in out
    run = write_run(tmp_path, "mbr", "test_mbr_smoke", {"test_reads": None})
    code, out = summarize(tmp_path, [run], MBR_KNOWN, "--known-doc", "doc/mbr/known_issues.rst")
    assert code == 0, out
    assert "0 known failures, listed in doc/mbr/known_issues.rst" in out


# Coverage script
def load_coverage():
    spec = importlib.util.spec_from_file_location("crl_coverage_script", COVERAGE)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def test_coverage_counts_only_the_listed_message_as_known(tmp_path):
    coverage = load_coverage()
    known = coverage.read_known(KNOWN)
    runs = [perf_run(tmp_path / "a", test_streaming_misses=RATE_MESSAGE).parent]
    failures, outcomes = coverage.judge_runs(runs, known)
    assert failures == []
    assert outcomes["default/test_perf.test_streaming_misses"] == "known"
    runs = [perf_run(tmp_path / "b", test_streaming_misses=CORRUPTION).parent]
    failures, outcomes = coverage.judge_runs(runs, known)
    assert len(failures) == 1 and CORRUPTION in failures[0]
    assert outcomes["default/test_perf.test_streaming_misses"] == "fail"
