#!/usr/bin/env python3
"""Draw the RTL lines of the mutant table and pick each one's fault.

Usage:
  draw.py                       first draw: 30 lines, writes mutants.tsv and mutants.rst
  draw.py --add N --seed-file F later draw: N more rows from a new seed file
  draw.py --retire ID --reason T move a row that no longer builds or whose line is gone
                                to retired.tsv
  draw.py --rst                 rewrite mutants.rst from mutants.tsv
  draw.py --reanchor            move each row's line number to where its unchanged
                                old text now stands (the nearest exact match)
  draw.py --make-seed PHRASE F  write a random source for shuf from a phrase
  draw.py --pick FILE:LINE --reason T
                                add one row on a chosen candidate line that no
                                drawn row covers, with its operator by the rule below

Candidate lines come from the unit files rtl/core/jsd_*.sv, without
jsd_top.sv, the unit packages and the generated constant tables. A candidate is a statement line that is
not a comment, a declaration, a loop header or part of an assertion section,
and to which at least one operator applies. Half of the lines are drawn from
the control candidates and half from the data candidates, each with shuf and
the committed seed file as its random source.

The synchronous reset condition (if (!i_rst_n)) is not drawn, because it is
the same on every register and every test runs through it.

A line is control when it is an if or case condition, or when it assigns,
inside an always block, a function or a continuous assign, a signal whose
name contains one of CONTROL_WORDS. Every other candidate is data.

The operators are tried in the order of OPERATORS. Row n (counting from 0
over the whole table) takes applicable operator n modulo the number that
apply to its line.

A picked row is added for a line that a review found uncovered. The line must
be a candidate, and its operator follows the same rule as a drawn row. Its
reason is printed with the notes of the table.

A row that leaves the table keeps its id in retired.tsv. A later draw numbers
its rows on from the highest id in either file, so an id is never given
twice.
"""
import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys
import tempfile
import textwrap
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
RST = HERE / "mutants.rst"
RETIRED = HERE / "retired.tsv"
PICKED = HERE / "picked.tsv"  # id and reason of each picked row
SEED = HERE / "seed.bin"
FIRST_DRAW = 30
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test", "result"]
RETIRED_FIELDS = ["id", "file", "line", "old", "reason"]

# Notes on single rows, printed below the table
NOTES = [
    "* M02 runs against ``top_rob_full_unbounded`` in place of ``unit_disp``,",
    "  which it survived. That test fills the reorder buffer behind a long",
    "  unbounded search (63 vectors in flight and one end marker). With the",
    "  mutant the block then admits no bounded vector again, and the test",
    "  fails on its poll limit and on the assertions of ``jsd_disp_adm``.",
    "* M10 also survives ``top_hard_odd_nt``, which checks the pad halfword of",
    "  hard records with Nt 7, 5, 3 and 1 whose symbol indices are nonzero. The",
    "  mutant writes an index into slot Nt of the stored hard row, but",
    "  ``jsd_rob_out`` sends index halfwords only for streams below Nt. It is",
    "  proved equivalent at the ports of ``jsd_rob`` by ``make mutants_equiv``,",
    "  under the invariant proved by ``make formal_rob_rows_induction`` that the",
    "  release reads the output mode and Nt that last wrote the entry's row 0.",
    "  The proof and its environment are in the mutant equivalence notes.",
    "* M07, M08 and M18 survive their tests and are proved equivalent at the",
    "  ports of ``jsd_hbuf``, ``jsd_qhy`` and ``jsd_csr`` by",
    "  ``make mutants_equiv``.",
    "* M12 and M29 survive their tests and are proved equivalent at the ports",
    "  of ``jsd_eng`` and ``jsd_eng_res`` by ``make mutants_equiv``, with the",
    "  changed register guarded by ``running_r`` and ``full_r``.",
    "* M05 is killed by the assertion ``a_bits_bound`` of ``jsd_rob_prep``,",
    "  not at the ports of ``jsd_rob``. With the mutant, the record on the",
    "  idle allocation bus in the last reset cycle runs through the parameter",
    "  stages as if it had been allocated, and ``unit_rob_reset_garbage``",
    "  holds an out-of-range record there. The stray parameter write cannot",
    "  be seen at the ports, because its entry is either written again before",
    "  a result for it may arrive or never read.",
]

CONTROL_WORDS = ("state", "valid", "ready", "count", "cnt", "ptr", "pointer", "head", "tail",
                 "flag", "busy", "full", "empty", "pending", "req", "grant", "done", "first",
                 "last", "kill")

# unit file prefix and the unit test that runs it, in order of preference
UNIT_TESTS = [
    ("jsd_csr", ["unit_csr"]),
    ("jsd_dma", ["unit_dma"]),
    ("jsd_hbuf", ["unit_hbuf"]),
    ("jsd_qrd", ["unit_qrd", "qrd_bringup_mix"]),
    ("jsd_qhy", ["unit_qhy"]),
    ("jsd_disp", ["unit_disp"]),
    ("jsd_eng", ["unit_eng", "eng_bringup_full"]),
    ("jsd_pen", ["unit_eng", "eng_bringup_full"]),
    ("jsd_llr", ["unit_eng", "eng_bringup_full"]),
    ("jsd_rob", ["unit_rob"]),
    ("jsd_sif", ["unit_sif"]),
]
TOP_TEST = "top_workload_4x4_16"

DECLARATION = re.compile(
    r"^\s*(module|endmodule|import|export|package|endpackage|parameter|localparam|input|output|"
    r"inout|logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|typedef|struct|enum|"
    r"function|endfunction|task|endtask|generate|endgenerate|for|foreach|while|repeat|initial|"
    r"final|always_ff|always_comb|always_latch|always|default\s*:\s*(begin)?\s*$|begin|end|endcase|else\s*$|"
    r"`)\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|disable\s+iff)\b"
                       r"|\$(error|fatal|warning|info|past|stable|rose|fell|isunknown|onehot)")
RESET = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*i_rst_n\s*\)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(unique\s+|priority\s+|unique0\s+)?(if|case|casez)\s*\(")


# TEXT HELPERS

def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def balanced_end(text, start):
    """Index after the parenthesis group that opens at text[start], or None."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return None


def assignment_split(code):
    """Position just after the assignment operator at depth 0, or None."""
    depth = 0
    index = 0
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index):
            return index + 2
        elif depth == 0 and char == "=" and code[index - 1] not in "=!<>" and \
                not code.startswith("==", index):
            return index + 1
        index += 1
    return None


def expression_span(code):
    """(start, end) of the part of a statement line that operators may change."""
    match = CONDITION.match(code)
    if match:
        start = code.index("(", match.end() - 1)
        end = balanced_end(code, start)
        return (start, end if end is not None else len(code))
    split = assignment_split(code)
    if split is None:
        return None
    return (split, len(code))


def outside_brackets(code, start, end):
    """Positions in [start, end) outside [] selects and the widths of casts."""
    inside = set()
    depth = 0
    opened = []
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth:
            inside.add(index)
        if char == "]":
            depth -= 1
        if char == "(":
            opened.append(index)
        elif char == ")" and opened:
            begin = opened.pop()
            if code[index + 1:index + 2] == "'":
                inside.update(range(begin, index + 1))
    return [index for index in range(start, end) if index not in inside]


# OPERATORS
# Each takes the code of a line and its expression span and returns the new
# code or None when it does not apply.

def op_invert_condition(code, span):
    match = CONDITION.match(code)
    if not match or match.group(4).startswith("case"):
        return None
    start = code.index("(", match.end() - 1)
    end = balanced_end(code, start)
    if end is None:
        return None
    return code[:start] + "(!" + code[start:end] + ")" + code[end:]


def replace_first(code, span, pattern, replace):
    allowed = set(outside_brackets(code, *span))
    for match in re.finditer(pattern, code[span[0]:span[1]]):
        begin = span[0] + match.start()
        if begin in allowed:
            return code[:begin] + replace(match) + code[span[0] + match.end():]
    return None


def op_equality(code, span):
    return replace_first(code, span, r"==|!=", lambda m: "!=" if m.group() == "==" else "==")


def op_relational(code, span):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_first(code, span, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", lambda m: swap[m.group(1)])


def op_plus_minus(code, span):
    return replace_first(code, span, r"(?<![+\-])([+\-])(\s*)((\d+)?'[dDbBhH]0*1\b|\b1\b)(?!')",
                         lambda m: ("-" if m.group(1) == "+" else "+") + m.group(2) + m.group(3))


def op_and_or(code, span):
    return replace_first(code, span, r"&&|\|\|", lambda m: "||" if m.group() == "&&" else "&&")


def constant_swap(match):
    text = match.group()
    if "'" in text:
        size, value = text.split("'", 1)
        base, digits = (value[0], value[1:]) if value[0].isalpha() else ("", value)
        if base == "":
            return size + "'" + ("0" if value == "1" else "1")
        zero = int(digits.replace("_", ""), {"d": 10, "b": 2, "h": 16}[base.lower()]) == 0
        return f"{size}'{base}{'1' if zero else '0'}"
    return "1" if int(text.replace("_", "")) == 0 else "0"


def op_constant(code, span):
    return replace_first(code, span, r"(?<![\w'$])(\d+'[dDbBhH][0-9a-fA-F_]+|'[01]\b|\b\d[\d_]*\b)(?!')",
                         constant_swap)


def operand_end(code, start):
    """End of the operand at start: a group, or a name with its cast, call and selects."""
    if code[start] == "(":
        return balanced_end(code, start)
    token = re.match(r"[!~]?[\w.$]+'?", code[start:])
    if not token:
        return None
    stop = start + token.end()
    if code[stop:stop + 1] == "(":
        stop = balanced_end(code, stop)
        if stop is None:
            return None
    while code[stop:stop + 1] == "[":
        close = code.find("]", stop)
        if close < 0:
            return None
        stop = close + 1
    return stop


def op_drop_term(code, span):
    allowed = set(outside_brackets(code, *span))
    text = code[span[0]:span[1]]
    for match in re.finditer(r"\s*(&&|\|\||(?<![+&|])[+&|^](?![+&|=]))\s*", text):
        begin = span[0] + match.start()
        if begin not in allowed or not re.search(r"[\w)\]']\s*$", code[:begin]):
            continue  # a unary reduction, or no left operand
        operand = span[0] + match.end()
        if operand >= len(code):
            return None
        stop = operand_end(code, operand)
        if stop is None:
            return None
        return code[:begin] + code[stop:]
    return None


def op_drop_negation(code, span):
    return replace_first(code, span, r"(?<![!~=])[!~](?![=^&|])", lambda m: "")


def op_hold_register(code, span):
    """A register keeps its old value in place of the one it loads."""
    if code[span[0] - 2:span[0]] != "<=" or not code.rstrip().endswith(";"):
        return None
    target = code[:span[0] - 2].strip()
    if not re.fullmatch(r"[\w.]+(\[[^\]]+\])*", target):
        return None
    if code[span[0]:].strip() == target + ";":
        return None
    return code[:span[0]] + " " + target + ";"


OPERATORS = [
    ("invert condition", op_invert_condition),
    ("swap == and !=", op_equality),
    ("swap < and <=", op_relational),
    ("swap +1 and -1", op_plus_minus),
    ("swap && and ||", op_and_or),
    ("constant to 0 or 1", op_constant),
    ("drop a term", op_drop_term),
    ("drop a negation", op_drop_negation),
    ("hold a register", op_hold_register),  # added with the first picked row
]


# CANDIDATES

def unit_files():
    files = []
    for path in sorted((ROOT / "rtl" / "core").glob("jsd_*.sv")):
        if path.name == "jsd_top.sv" or path.name.endswith("_pkg.sv"):
            continue
        if "generated by" in path.read_text().splitlines()[0]:
            continue  # a constant table, checked by its generator
        files.append(path)
    return files


def candidates(path):
    """(line number, text, class, operators that apply) for every candidate line."""
    found = []
    in_assertions = False
    in_block_comment = False
    procedural = 0  # begin depth inside always blocks and functions
    procedural_open = False
    in_function = False
    entered = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw
        if in_block_comment:
            if "*/" not in line:
                continue
            line = line.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in line:
            line, _, rest = line.partition("/*")
            in_block_comment = "*/" not in rest
        if re.match(r"^\s*// ASSERTIONS", raw):
            in_assertions = True
        code = strip_comment(line)
        words = re.findall(r"\b\w+\b", code)
        if "endmodule" in words:
            in_assertions = False

        # procedural region tracking
        opener = re.match(r"^\s*(always\w*|function)\b", code)
        if opener:
            procedural_open = True
            in_function = opener.group(1) == "function"
            procedural = 0
            entered = False
        inside = procedural_open and not opener
        if procedural_open:
            procedural += words.count("begin") - words.count("end")
            procedural += words.count("case") + words.count("casez") - words.count("endcase")
            entered = entered or procedural > 0
            if in_function:
                procedural_open = "endfunction" not in words
            elif procedural <= 0 and (entered or (not opener and ";" in code)):
                procedural_open = False

        if in_assertions or not code.strip() or DECLARATION.match(code) or ASSERTION.search(code):
            continue
        if RESET.match(code):
            continue
        if re.match(r"^\s*\.", code) or re.match(r"^\s*\w+\s*(#\s*\(|\w+\s*\()", code) and \
                assignment_split(code) is None and not CONDITION.match(code):
            continue  # instances and port connections
        span = expression_span(code)
        if span is None:
            continue
        if not CONDITION.match(code):
            target = code[:span[0]].strip().rstrip("<=").strip()
            target = re.sub(r"^(assign|\w+\s*:)\s*", "", target)
            if re.search(r"\w\s+\w", target):
                continue  # a declaration with an initial value
        applicable = []
        for name, operator in OPERATORS:
            new = operator(code, span)
            if new is not None and new != code:
                applicable.append(name)
        if not applicable:
            continue
        if CONDITION.match(code):
            kind = "control"
        else:
            target = code[:span[0]].lower()
            is_assign = bool(re.match(r"^\s*assign\b", code))
            named = any(word in target for word in CONTROL_WORDS)
            kind = "control" if named and (inside or is_assign) else "data"
        found.append((number, raw.rstrip(), kind, applicable))
    return found


def mutate(raw, operator_name):
    code = strip_comment(raw)
    comment = raw[len(code):]
    span = expression_span(code)
    operator = dict(OPERATORS)[operator_name]
    new = operator(code, span)
    return None if new is None else new + comment


# TESTS

def listed_tests():
    names = {}
    for raw in (ROOT / "dv" / "tests" / "mm.list").read_text().splitlines():
        fields = raw.partition("#")[0].split()
        if len(fields) >= 4:
            names[fields[0]] = len(fields) == 5
    return names


def test_for(path, tests):
    for prefix, choices in UNIT_TESTS:
        if path.name.startswith(prefix):
            for name in choices:
                if name in tests and not tests[name]:
                    return name
    return TOP_TEST


# TABLE

def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as table:
        return list(csv.DictReader(table, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as table:
        writer = csv.DictWriter(table, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_retired():
    if not RETIRED.exists():
        return []
    with open(RETIRED, newline="") as table:
        return list(csv.DictReader(table, delimiter="\t"))


def write_retired(rows):
    with open(RETIRED, "w", newline="") as table:
        writer = csv.DictWriter(table, RETIRED_FIELDS, delimiter="\t", lineterminator="\n",
                                extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def id_number(identity):
    match = re.fullmatch(r"M(\d+)", identity)
    if not match:
        raise SystemExit(f"malformed mutant id {identity!r}")
    return int(match.group(1))


def next_id_number(rows):
    """One past the highest id in the table or among the retired rows."""
    used = [id_number(row["id"]) for row in rows + read_retired()]
    return max(used, default=0) + 1


def retire(rows, identity, reason):
    left = [row for row in rows if row["id"] != identity]
    if len(left) == len(rows):
        raise SystemExit(f"{identity} is not in the table")
    gone = next(row for row in rows if row["id"] == identity)
    write_retired(read_retired() + [dict(gone, reason=reason)])
    return left


def rst_literal(text):
    text = text.strip()
    return "``" + text.replace("`", "'") + "``" if text else ""


def write_rst(rows):
    lines = [
        "Mutants",
        "=======",
        "",
        "The rows below are deliberate test bugs. Each one is a single-line fault",
        "that ``dv/mutants/run.py`` applies to a copy of the tree under",
        "``build/mutants/<id>/`` and never to the design itself. A mutant is killed",
        "when its test fails on the copy, including by the testbench's cycle",
        "watchdog. A mutant that does not build, or a run that reaches its",
        "wall-clock limit, is reported as such and is not a kill.",
        "",
        "The lines were drawn once by ``dv/mutants/draw.py`` with ``shuf`` and the",
        "committed random source ``dv/mutants/seed.bin``, half from control logic",
        "and half from data paths, with the rules given in the script. Later draws",
        "only add rows, and a row leaves the table only when it does not build or",
        "its line is gone. This file and ``mutants.tsv`` are written by",
        "``draw.py``, and the result column by ``run.py --record``.",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "   :widths: 5 14 5 7 12 24 24 12 10",
        "",
        "   * - id",
        "     - file",
        "     - line",
        "     - class",
        "     - operator",
        "     - old text",
        "     - new text",
        "     - test",
        "     - result",
    ]
    for row in rows:
        lines.append(f"   * - {row['id']}")
        for field in FIELDS[1:]:
            value = row[field]
            if field in ("old", "new"):
                value = rst_literal(value)
            elif field == "file":
                value = f"``{value}``"
            lines.append(f"     - {value}" if value else "     -")
    retired = read_retired()
    if retired:
        lines += ["", "Retired rows", "------------", "",
                  "These rows left the table. Their ids are not given again.", ""]
        lines += [f"* {row['id']} (``{row['file']}``): {row['reason']}" for row in retired]
    lines += ["", "Notes", "-----", ""] + NOTES
    if PICKED.exists():
        with open(PICKED, newline="") as table:
            for row in csv.DictReader(table, delimiter="\t"):
                lines += textwrap.wrap(f"* {row['id']} was picked, not drawn: {row['reason']}",
                                       width=74, subsequent_indent="  ")
    RST.write_text("\n".join(lines) + "\n")


def shuf(items, count, seed_file):
    if count == 0:
        return []
    if not items:
        raise SystemExit("no candidate lines to draw from")
    with tempfile.NamedTemporaryFile("w", delete=False) as listing:
        listing.write("\n".join(items) + "\n")
    try:
        output = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}", listing.name],
                                check=True, capture_output=True, text=True).stdout
    finally:
        os.unlink(listing.name)
    return output.split()


def draw(count, seed_file, rows):
    tests = listed_tests()
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "data": []}
    details = {}
    for path in unit_files():
        relative = path.relative_to(ROOT).as_posix()
        for number, raw, kind, applicable in candidates(path):
            key = f"{relative}:{number}"
            if (relative, str(number)) in taken:
                continue
            pools[kind].append(key)
            details[key] = (path, relative, number, raw, kind, applicable)
    print(f"candidates: {len(pools['control'])} control, {len(pools['data'])} data lines")

    drawn = shuf(pools["control"], count - count // 2, seed_file) + shuf(pools["data"], count // 2, seed_file)
    for key in drawn:
        path, relative, number, raw, kind, applicable = details[key]
        index = len(rows)
        operator = applicable[index % len(applicable)]
        identity = f"M{next_id_number(rows):02d}"
        rows.append(dict(id=identity, file=relative, line=str(number), kind=kind,
                         operator=operator, old=raw.strip(), new=mutate(raw, operator).strip(),
                         test=test_for(path, tests), result="not run"))
        rows[-1]["class"] = rows[-1].pop("kind")
    return rows


def pick(rows, where):
    """Add one row on the candidate line FILE:LINE, with the operator rule of a draw."""
    relative, _, number = where.rpartition(":")
    path = ROOT / relative
    if path not in unit_files() or not number.isdigit():
        raise SystemExit(f"{where} is not a line of a unit file")
    if (relative, number) in {(row["file"], row["line"]) for row in rows}:
        raise SystemExit(f"{where} has a row already")
    found = [c for c in candidates(path) if c[0] == int(number)]
    if not found:
        raise SystemExit(f"{where} is not a candidate line")
    _, raw, kind, applicable = found[0]
    operator = applicable[len(rows) % len(applicable)]
    rows.append({"id": f"M{next_id_number(rows):02d}", "file": relative, "line": number,
                 "class": kind, "operator": operator, "old": raw.strip(),
                 "new": mutate(raw, operator).strip(), "test": test_for(path, listed_tests()),
                 "result": "not run"})
    return rows


def reanchor(rows):
    """Point each row at the line that now holds its old text.

    Edits above a drawn line move it. The row keeps its fault; only its line
    number follows the text, to the exact match nearest the recorded line.
    A row whose text is nowhere in its file is left as it is, and run.py
    reports it as not run until it is retired.
    """
    moved = 0
    for row in rows:
        path = ROOT / row["file"]
        if not path.exists():
            continue
        lines = path.read_text().split("\n")
        number = int(row["line"])
        if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
            continue
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            print(f"{row['id']}: old text not found in {row['file']}")
            continue
        nearest = min(matches, key=lambda line: abs(line - number))
        print(f"{row['id']}: {row['file']} line {number} -> {nearest}")
        row["line"] = str(nearest)
        moved += 1
    return moved


def make_seed(phrase, path):
    data = b"".join(hashlib.sha256(f"{phrase}:{n}".encode()).digest() for n in range(256))
    Path(path).write_bytes(data)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--add", type=int, help="rows to add to an existing table")
    parser.add_argument("--seed-file", default=str(SEED))
    parser.add_argument("--rst", action="store_true", help="only rewrite mutants.rst")
    parser.add_argument("--reanchor", action="store_true",
                        help="move line numbers to where the unchanged old text now stands")
    parser.add_argument("--make-seed", nargs=2, metavar=("PHRASE", "FILE"))
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--retire", metavar="ID", help="move a row to retired.tsv")
    parser.add_argument("--reason", help="why the retired row left: does not build, or line gone")
    parser.add_argument("--pick", metavar="FILE:LINE", help="add a row on a chosen candidate line")
    args = parser.parse_args()

    if args.make_seed:
        make_seed(*args.make_seed)
        return 0
    if args.list:
        for path in unit_files():
            for number, raw, kind, applicable in candidates(path):
                print(f"{path.relative_to(ROOT)}:{number}\t{kind}\t{','.join(applicable)}\t{raw.strip()}")
        return 0
    rows = read_table()
    if args.rst:
        write_rst(rows)
        return 0
    if args.reanchor:
        moved = reanchor(rows)
        write_table(rows)
        write_rst(rows)
        print(f"{moved} rows moved")
        return 0
    if args.retire:
        if not args.reason:
            print("a retired row needs its --reason")
            return 1
        rows = retire(rows, args.retire, args.reason)
        write_table(rows)
        write_rst(rows)
        print(f"{args.retire} retired, {len(rows)} rows left")
        return 0
    if args.pick:
        if not args.reason:
            print("a picked row needs its --reason")
            return 1
        rows = pick(rows, args.pick)
        picked = PICKED.read_text() if PICKED.exists() else "id\treason\n"
        PICKED.write_text(picked + f"{rows[-1]['id']}\t{args.reason}\n")
        write_table(rows)
        write_rst(rows)
        print(f"{rows[-1]['id']} added on {args.pick} ({args.reason}), {len(rows)} rows")
        return 0
    if args.add is None:
        if rows:
            print("the table is drawn already; later draws only add rows (--add N --seed-file F)")
            return 1
        rows = draw(FIRST_DRAW, args.seed_file, [])
    else:
        if Path(args.seed_file).resolve() == SEED.resolve():
            print("a later draw needs a seed file of its own")
            return 1
        rows = draw(args.add, args.seed_file, rows)
    write_table(rows)
    write_rst(rows)
    print(f"{TABLE.relative_to(ROOT)}: {len(rows)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
