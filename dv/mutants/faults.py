#!/usr/bin/env python3
"""Candidate lines and one-line faults for the mutant table."""

import argparse
import math
import re
import sys
from pathlib import Path

# Fixed operator list, in the order used to break ties
OPERATORS = [
    "invert_condition",
    "swap_and_or",
    "eq_ne",
    "swap_lt_le",
    "off_by_one",
    "drop_or_term",
    "stuck_value",
    "delete_increment",
]

# Files of each unit, and the test that should catch a fault there
UNITS = {
    "crl_ingress": "ingress",
    "crl_ingress_wake": "ingress",
    "crl_ingress_write_queue": "ingress",
    "crl_ingress_accept": "ingress",
    "crl_ingress_table": "ingress",
    "crl_ingress_wait": "ingress",
    "crl_ingress_issue": "ingress",
    "crl_wrr_arbiter": "ingress",
    "crl_tag_pipe": "tag_pipe",
    "crl_tag_array": "tag_pipe",
    "crl_tag_match": "tag_pipe",
    "crl_tag_outcome": "tag_pipe",
    "crl_victim_select": "tag_pipe",
    "crl_tag_choice": "tag_pipe",
    "crl_tag_decision": "tag_pipe",
    "crl_tag_maint": "tag_pipe",
    "crl_tag_occupancy": "tag_pipe",
    "crl_tag_ways": "tag_pipe",
    "crl_maint": "maint",
    "crl_mshr_file": "mshr",
    "crl_mshr_quota": "mshr",
    "crl_mshr_ar_queue": "mshr",
    "crl_fill_slots": "mshr",
    "crl_data_banks": "banks",
    "crl_bank": "banks",
    "crl_wbb": "wbb",
    "crl_responses": "responses",
    "crl_read_tracker": "responses",
    "crl_regs": "regs",
    "crl_regs_config": "regs",
    "crl_regs_status": "regs",
    "crl_feedback": "feedback",
    "crl_predictor": "predictor",
    "crl_llc_slice": "slice",
    "crl_mbr_read_queues": "mbr_queues",
    "crl_mbr_write_queues": "mbr_queues",
    "crl_mbr_budget": "mbr_budget",
    "crl_mbr_arbiter": "mbr_budget",
    "crl_mbr_regs": "mbr_budget",
    "crl_mbr_downstream": "mbr_downstream",
    "crl_mbr_slice": "mbr_downstream",
    "crl_mbr_error_slot": "mbr_downstream",
    "crl_mbr": "mbr",
}

UNIT_TESTS = {
    "ingress": "unit/ingress",
    "mshr": "unit/mshr",
    "responses": "unit/responses",
    "banks": "unit/banks",
    "feedback": "unit/feedback",
    "predictor": "unit/predictor",
    "maint": "unit/maint",
    "tag_pipe": "test_serial.test_random_serial",
    "wbb": "test_random.test_random_colliding_sets",
    "regs": "test_coverage_regs.test_register_map",
    "slice": "test_smoke.test_basic_traffic",
    "mbr_queues": "mbr/unit/queues",
    "mbr_budget": "mbr:test_mbr_random.test_random",
    "mbr_downstream": "mbr:test_mbr_random.test_random",
    "mbr": "mbr:test_mbr_random.test_random",
}

# Files whose unit testbench holds only part of their unit
FILE_TESTS = {
    "crl_mbr_budget": "mbr/unit/budget",
}

# Top-level lines that name one of these go to the test written for it. Unit testbenches
# cover these cases themselves. The statistics counters are compared only by the serial tests.
COUNTERS = re.compile(r"\bstat|counter|occupancy")
KEYWORD_TESTS = [
    (re.compile(r"err|slverr|resp|irq"), "test_errors.test_write_errors"),
    (re.compile(r"prefetch"), "test_review.test_demand_hit_on_inflight_prefetch"),
    (re.compile(r"init|walk"), "test_smoke.test_init_walk_first_access"),
    (re.compile(r"stale|replay|forward|bypass|t4_|wake"), "test_random.test_random_colliding_sets"),
]
MBR_KEYWORD_TESTS = [
    (re.compile(r"apb|paddr|pwdata|pstrb|prdata|pready|pslverr"), "mbr:test_mbr_smoke.test_register_map"),
]

CONTROL = re.compile(r"valid|ready|state|enable|_en\b|_en_|count|cnt|grant|wait|done", re.IGNORECASE)
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|"
    r"typedef|import|module|endmodule|function|endfunction|task|endtask|package|endpackage|"
    r"struct|enum|union|generate|endgenerate|always_ff|always_comb|always_latch|always|initial|"
    r"automatic|var)\b"
)
TYPED_DECLARATION = re.compile(r"^\s*(\w+::)?\w+_t\b(\s*\[[^\]]*\])*\s+\w")
INSTANCE = re.compile(r"^\s*\w+\s*(#\s*\(|\w+\s*\()")
ASSERTION = re.compile(r"\b(assert|assume|cover|restrict|property|sequence)\b")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(unique\s+|priority\s+)?(if|case[zx]?)\s*\(")
NUMBER = re.compile(r"(?<![\w'$.])(\d+)'([sS]?[dD])(\d+)\b|(?<![\w'$.])(\d+)\b(?!\s*')")
INCREMENT = re.compile(r"\s+[+-]\s+(\d+'[sS]?[bdhBDH])?0*1\b(?!')")
LITERAL = re.compile(r"^(\d*'[sS]?[bdhBDH]?[0-9a-fA-F_xXzZ]+|\d+|'[01xz])$")
ZERO = re.compile(r"^('0|0|\d+'[bdh]0+|'b0|'d0|1'b0)$")


def split_comment(text):
    """Code and comment parts of a line (no string literals in logic lines)."""
    at = text.find("//")
    if at < 0:
        return text, ""
    return text[:at], text[at:]


def matching_paren(code, open_at):
    depth = 0
    for at in range(open_at, len(code)):
        if code[at] in "([{":
            depth += 1
        elif code[at] in ")]}":
            depth -= 1
            if depth == 0:
                return at
    return -1


def assignment_at(code):
    """Position and length of the assignment operator of a statement, if any."""
    depth = 0
    at = 0
    while at < len(code):
        char = code[at]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "<" and code[at + 1 : at + 2] == "=":
            return at, 2
        elif depth == 0 and char == "=" and code[at + 1 : at + 2] != "=":
            if at > 0 and code[at - 1] in "=!<>":
                at += 1
                continue
            return at, 1
        elif depth == 0 and char in "?&|^~!":
            return None
        at += 1
    return None


def spans(code, continuation):
    """Ranges of a line where a fault may go: conditions and right-hand sides."""
    if continuation:
        return [(0, len(code))]
    result = []
    start = 0
    condition = CONDITION.match(code)
    if condition:
        open_at = condition.end() - 1
        close_at = matching_paren(code, open_at)
        if close_at < 0:
            return [(open_at + 1, len(code))]
        if condition.group(4).startswith("case"):
            return []
        result.append((open_at + 1, close_at))
        start = close_at + 1
    rest = code[start:]
    label = re.match(r"^\s*[\w']+(\s*,\s*[\w']+)*\s*:(?!:)", rest)
    if label and not condition:
        start += label.end()
        rest = code[start:]
    returned = re.match(r"^\s*return\b", rest)
    if returned:
        result.append((start + returned.end(), len(code)))
        return result
    assign = re.match(r"^\s*assign\b", rest)
    if assign:
        start += assign.end()
        rest = code[start:]
    found = assignment_at(rest)
    if found:
        result.append((start + found[0] + found[1], len(code)))
    return result


def depth_at(code, at):
    depth = 0
    for char in code[:at]:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
    return depth


def find_in_spans(code, pattern, ranges):
    for begin, end in ranges:
        for match in re.finditer(pattern, code[begin:end]):
            yield begin + match.start(), begin + match.end(), match


def op_invert_condition(code, ranges, continuation, lhs):
    condition = CONDITION.match(code)
    if condition and not continuation and not condition.group(4).startswith("case"):
        open_at = condition.end() - 1
        close_at = matching_paren(code, open_at)
        if close_at > open_at + 1:
            inner = code[open_at + 1 : close_at]
            return code[: open_at + 1] + "!(" + inner + ")" + code[close_at:]
    if lhs and CONTROL.search(lhs) and not condition and not continuation:
        begin, end = ranges[-1]
        tail = code[begin:end].rstrip()
        body = tail[:-1].strip()
        if tail.endswith(";") and body and not LITERAL.match(body):
            return code[:begin] + " ~(" + body + ");" + code[begin + len(tail) :]
    return None


def op_swap_and_or(code, ranges, continuation, lhs):
    for start, end, match in find_in_spans(code, r"&&|\|\|", ranges):
        swap = "||" if match.group(0) == "&&" else "&&"
        return code[:start] + swap + code[end:]
    for start, end, match in find_in_spans(code, r"(?<=\s)[&|](?=\s)", ranges):
        swap = "|" if match.group(0) == "&" else "&"
        return code[:start] + swap + code[end:]
    return None


def op_eq_ne(code, ranges, continuation, lhs):
    for start, end, match in find_in_spans(code, r"(?<![=!<>])(==|!=)(?!=)", ranges):
        swap = "!=" if match.group(0) == "==" else "=="
        return code[:start] + swap + code[end:]
    return None


def op_swap_lt_le(code, ranges, continuation, lhs):
    pattern = r"(?<![<>=\-])(<=|>=|<|>)(?![<>=])"
    for start, end, match in find_in_spans(code, pattern, ranges):
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(0)]
        return code[:start] + swap + code[end:]
    return None


def op_off_by_one(code, ranges, continuation, lhs):
    for start, end, match in find_in_spans(code, NUMBER, ranges):
        if match.group(1):
            value = int(match.group(3)) + 1
            if value >= 2 ** int(match.group(1)):
                continue
            text = f"{match.group(1)}'{match.group(2)}{value}"
        else:
            text = str(int(match.group(4)) + 1)
        return code[:start] + text + code[end:]
    return None


def op_drop_or_term(code, ranges, continuation, lhs):
    for start, end, match in find_in_spans(code, r"\|\||(?<=\s)\|(?=\s)", ranges):
        depth = 0
        limit = next(stop for begin, stop in ranges if begin <= start < stop)
        cut = end
        while cut < limit:
            char = code[cut]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                if depth == 0:
                    break
                depth -= 1
            elif depth == 0 and char in ";?:,":
                break
            elif depth == 0 and code.startswith(match.group(0), cut) and code[cut - 1].isspace():
                break
            cut += 1
        if not code[end:cut].strip():
            continue
        while cut > end and code[cut - 1].isspace():
            cut -= 1
        keep = start
        while keep > 0 and code[keep - 1].isspace():
            keep -= 1
        return code[:keep] + code[cut:]
    return None


def op_stuck_value(code, ranges, continuation, lhs):
    if continuation or not lhs:
        return None
    begin, end = ranges[-1]
    tail = code[begin:end].rstrip()
    if not tail.endswith(";") or tail.strip() == ";":
        return None
    body = tail[:-1].strip()
    value = "'1" if ZERO.match(body) else "'0"
    if body == value:
        return None
    return code[:begin] + " " + value + ";" + code[begin + len(tail) :]


def op_delete_increment(code, ranges, continuation, lhs):
    for start, end, match in find_in_spans(code, INCREMENT, ranges):
        if code[:start].count("[") == code[:start].count("]"):
            return code[:start] + code[end:]
    return None


APPLY = {name: globals()[f"op_{name}"] for name in OPERATORS}


def left_side(code, continuation):
    if continuation or CONDITION.match(code):
        return None
    rest = re.sub(r"^\s*([\w']+(\s*,\s*[\w']+)*\s*:(?!:))?\s*(assign\b)?", "", code)
    found = assignment_at(rest)
    return rest[: found[0]] if found else None


def faults(text, continuation):
    """Every operator that applies to a line, with the new line it gives."""
    code, comment = split_comment(text)
    if "\t" in text or not code.strip():
        return {}
    ranges = spans(code, continuation)
    if not ranges:
        return {}
    lhs = left_side(code, continuation)
    result = {}
    for name in OPERATORS:
        changed = APPLY[name](code, ranges, continuation, lhs)
        if changed is not None and changed != code:
            result[name] = changed + comment
    return result


def logic_lines(path):
    """Lines that hold logic, each with its class and whether it continues a statement."""
    in_block_comment = False
    skip_depth = 0
    in_statement_skip = False
    in_property = False
    open_statement = None
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code, _ = split_comment(text)
        if in_block_comment:
            if "*/" not in code:
                continue
            in_block_comment = False
            code = code.split("*/", 1)[1]
        if "/*" in code:
            in_block_comment = "*/" not in code.split("/*", 1)[1]
            continue
        stripped = code.strip()

        # Simulation-only blocks
        if skip_depth:
            if re.match(r"`if(n)?def\b", stripped):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if stripped.startswith("`ifndef SYNTHESIS") or stripped.startswith("`ifdef FORMAL"):
            skip_depth = 1
            continue
        if stripped.startswith("`"):
            continue

        # Assertions, declarations, instances and loop headers
        if in_property:
            in_property = not re.search(r"\bend(property|sequence)\b", stripped)
            continue
        if re.match(r"^(property|sequence)\b", stripped):
            in_property = True
            continue
        if in_statement_skip:
            in_statement_skip = not stripped.endswith(";")
            continue
        if (
            ASSERTION.search(stripped)
            or DECLARATION.match(code)
            or TYPED_DECLARATION.match(code)
            or (INSTANCE.match(code) and not CONDITION.match(code) and "=" not in code)
            or stripped.startswith(".")
            or re.match(r"^(for|foreach|while|repeat)\b", stripped)
        ):
            in_statement_skip = not (
                stripped.endswith(";") or stripped.endswith("begin") or stripped.endswith("end")
            )
            open_statement = None
            continue
        if not stripped or re.fullmatch(r"(end|begin|else|endcase|default\s*:|end\s+else|else\s+begin|"
                                        r"end\s+else\s+begin|[\w']+\s*:\s*begin|default\s*:\s*begin)", stripped):
            open_statement = None
            continue

        continuation = open_statement is not None
        control = bool(CONDITION.match(code) or CONTROL.search(code))
        if continuation:
            control = control or open_statement
        if "rst_n" not in code:
            yield number, text, ("control" if control else "data"), continuation

        closed = stripped.endswith(";") or stripped.endswith("begin") or stripped.endswith("end")
        if CONDITION.match(code) and matching_paren(code, CONDITION.match(code).end() - 1) >= 0:
            closed = True
        open_statement = None if closed else control


def unit_of(path):
    return UNITS.get(path.stem, path.stem.removeprefix("crl_"))


def test_for(unit, text, stem=""):
    test = FILE_TESTS.get(stem) or UNIT_TESTS.get(unit, "test_random.test_random_spread")
    if test.startswith(("unit/", "mbr/unit/")):
        return test
    code = split_comment(text)[0].lower()
    if unit.startswith("mbr"):
        return next((keyword_test for pattern, keyword_test in MBR_KEYWORD_TESTS if pattern.search(code)), test)
    if unit == "regs" and COUNTERS.search(code):
        return "test_serial.test_random_serial"
    for pattern, keyword_test in KEYWORD_TESTS:
        if pattern.search(code):
            return keyword_test
    return test


def list_candidates(files):
    for name in files:
        path = Path(name)
        for number, text, kind, continuation in logic_lines(path):
            found = faults(text, continuation)
            if found:
                flag = "c" if continuation else "s"
                print(f"{name}\t{number}\t{unit_of(path)}\t{kind}\t{flag}\t{','.join(found)}\t{text}")


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(line.split("\t"))
    return rows


def pick(count, table_path, header):
    existing = read_table(table_path)
    taken = {(row[1], row[6]) for row in existing}
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    shuffled = [line.rstrip("\n").split("\t", 6) for line in sys.stdin if line.strip()]
    units = sorted({fields[2] for fields in shuffled})
    unit_cap = math.ceil(count / max(len(units), 1)) + 1
    class_quota = {"control": count - count // 2, "data": count // 2}
    per_unit = {}
    used = {name: 0 for name in OPERATORS}
    operator_cap = math.ceil(count / len(OPERATORS)) + 1
    rows = []
    for name, number, unit, kind, flag, operators, text in shuffled:
        if (name, text) in taken or class_quota[kind] == 0 or per_unit.get(unit, 0) >= unit_cap:
            continue
        choices = faults(text, flag == "c")
        applicable = [
            op for op in OPERATORS if op in operators.split(",") and op in choices and used[op] < operator_cap
        ]
        if not applicable:
            continue
        operator = min(applicable, key=lambda op: (used[op], OPERATORS.index(op)))
        used[operator] += 1
        class_quota[kind] -= 1
        per_unit[unit] = per_unit.get(unit, 0) + 1
        taken.add((name, text))
        rows.append([f"m{next_id:02d}", name, number, unit, kind, operator, text, choices[operator],
                     test_for(unit, text, Path(name).stem)])
        next_id += 1
        if not any(class_quota.values()):
            break
    if any(class_quota.values()):
        print(f"only {count - sum(class_quota.values())} of {count} lines could be drawn", file=sys.stderr)
        return 1
    new_table = not table_path.exists() or table_path.stat().st_size == 0
    with table_path.open("a") as table:
        if new_table:
            table.write(header)
        for row in rows:
            table.write("\t".join(str(field) for field in row) + "\n")
    print(f"{len(rows)} mutants added to {table_path}")
    return 0


HEADER = (
    "# Deliberate one-line RTL bugs, planted on purpose to test the tests. Each is applied only to a\n"
    "# copy of rtl/ under build/mutants, never to the RTL itself. Rows are only added. A row leaves\n"
    "# through retired.tsv, with its reason, only when it does not build or its line is gone.\n"
    "id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\n"
)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    candidates = commands.add_parser("candidates")
    candidates.add_argument("files", nargs="+")
    chooser = commands.add_parser("pick")
    chooser.add_argument("--count", type=int, default=30)
    chooser.add_argument("--table", type=Path, required=True)
    args = parser.parse_args()
    if args.command == "candidates":
        list_candidates(args.files)
        return 0
    return pick(args.count, args.table, HEADER)


if __name__ == "__main__":
    sys.exit(main())
