#!/usr/bin/env python3
"""Add, pick, re-anchor and retire rows of the mutant table, and write its notes.

Candidate lines are the statement lines of rtl/core/jsd_*.sv (without
jsd_top.sv, the packages and generated tables) outside comments,
declarations, loop headers, assertion sections and the reset condition, to
which at least one operator applies. A line is control when it is an if or
case condition, or when it assigns, inside an always block, a function or a
continuous assign, a signal whose name holds one of CONTROL_WORDS, and data
otherwise. A draw takes half its lines from each class with shuf and a seed
file of its own. Row n of the table takes applicable operator n modulo the
number that apply to its line. A retired row keeps its id in retired.tsv,
and ids are never given twice.
"""
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
import textwrap
from pathlib import Path

from run import FIELDS, HERE, ROOT, TABLE, read_list, read_tsv, write_tsv

RST = HERE / "mutants.rst"
RETIRED = HERE / "retired.tsv"
PICKED = HERE / "picked.tsv"  # id and reason of each picked row
SEED = HERE / "seed.bin"  # random source of the first draw
RETIRED_FIELDS = ["id", "file", "line", "old", "reason"]

CONTROL_WORDS = ("state", "valid", "ready", "count", "cnt", "ptr", "pointer", "head", "tail",
                 "flag", "busy", "full", "empty", "pending", "req", "grant", "done", "first",
                 "last", "kill")

# unit file prefix and the unit tests that run it, in order of preference
UNIT_TESTS = [("jsd_csr", ["unit_csr"]), ("jsd_dma", ["unit_dma"]), ("jsd_hbuf", ["unit_hbuf"]),
              ("jsd_qrd", ["unit_qrd", "qrd_bringup_mix"]), ("jsd_qhy", ["unit_qhy"]),
              ("jsd_disp", ["unit_disp"]), ("jsd_eng", ["unit_eng", "eng_bringup_full"]),
              ("jsd_pen", ["unit_eng", "eng_bringup_full"]),
              ("jsd_llr", ["unit_eng", "eng_bringup_full"]), ("jsd_rob", ["unit_rob"]),
              ("jsd_sif", ["unit_sif"])]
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
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if text[index] == ")" and depth == 0:
            return index + 1
    return None


def assignment_split(code):
    """Position just after the assignment operator at depth 0, or None."""
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index):
            return index + 2
        elif depth == 0 and char == "=" and code[index - 1] not in "=!<>" and \
                not code.startswith("==", index):
            return index + 1
    return None


def expression_span(code):
    """(start, end) of the part of a statement line that operators may change."""
    match = CONDITION.match(code)
    if match:
        start = code.index("(", match.end() - 1)
        end = balanced_end(code, start)
        return (start, end if end is not None else len(code))
    split = assignment_split(code)
    return None if split is None else (split, len(code))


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
# code, or None when it does not apply.

def op_invert_condition(code, span):
    match = CONDITION.match(code)
    if not match or match.group(4).startswith("case") or balanced_end(code, span[0]) is None:
        return None
    return code[:span[0]] + "(!" + code[span[0]:span[1]] + ")" + code[span[1]:]


def replace_first(code, span, pattern, replace):
    allowed = set(outside_brackets(code, *span))
    for match in re.finditer(pattern, code[span[0]:span[1]]):
        begin = span[0] + match.start()
        if begin in allowed:
            return code[:begin] + replace(match) + code[span[0] + match.end():]
    return None


def swap(pattern, table):
    """Operator that swaps the first match's group 1 by table and keeps the rest of the match."""
    return lambda code, span: replace_first(
        code, span, pattern, lambda m: table[m.group(1)] + m.group()[m.end(1) - m.start():])


def constant_swap(match):
    text = match.group()
    if "'" not in text:
        return "1" if int(text.replace("_", "")) == 0 else "0"
    size, value = text.split("'", 1)
    if not value[0].isalpha():
        return size + "'" + ("0" if value == "1" else "1")
    zero = int(value[1:].replace("_", ""), {"d": 10, "b": 2, "h": 16}[value[0].lower()]) == 0
    return f"{size}'{value[0]}{'1' if zero else '0'}"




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
    for match in re.finditer(r"\s*(&&|\|\||(?<![+&|])[+&|^](?![+&|=]))\s*", code[span[0]:span[1]]):
        begin = span[0] + match.start()
        if begin not in allowed or not re.search(r"[\w)\]']\s*$", code[:begin]):
            continue  # a unary reduction, or no left operand
        operand = span[0] + match.end()
        stop = operand_end(code, operand) if operand < len(code) else None
        return None if stop is None else code[:begin] + code[stop:]
    return None


def op_hold_register(code, span):
    """A register keeps its old value in place of the one it loads."""
    if code[span[0] - 2:span[0]] != "<=" or not code.rstrip().endswith(";"):
        return None
    target = code[:span[0] - 2].strip()
    if not re.fullmatch(r"[\w.]+(\[[^\]]+\])*", target) or code[span[0]:].strip() == target + ";":
        return None
    return code[:span[0]] + " " + target + ";"


OPERATORS = [
    ("invert condition", op_invert_condition),
    ("swap == and !=", swap(r"(==|!=)", {"==": "!=", "!=": "=="})),
    ("swap < and <=", swap(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])",
                           {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("swap +1 and -1", swap(r"(?<![+\-])([+\-])(\s*)((\d+)?'[dDbBhH]0*1\b|\b1\b)(?!')",
                            {"+": "-", "-": "+"})),
    ("swap && and ||", swap(r"(&&|\|\|)", {"&&": "||", "||": "&&"})),
    ("constant to 0 or 1", lambda code, span: replace_first(
        code, span, r"(?<![\w'$])(\d+'[dDbBhH][0-9a-fA-F_]+|'[01]\b|\b\d[\d_]*\b)(?!')", constant_swap)),
    ("drop a term", op_drop_term),
    ("drop a negation", lambda code, span: replace_first(code, span, r"(?<![!~=])[!~](?![=^&|])",
                                                         lambda m: "")),
    ("hold a register", op_hold_register),
]


# CANDIDATES

def unit_files():
    return [path for path in sorted((ROOT / "rtl" / "core").glob("jsd_*.sv"))
            if path.name != "jsd_top.sv" and not path.name.endswith("_pkg.sv")
            and "generated by" not in path.read_text().splitlines()[0]]


def candidates(path):
    """(line number, text, class, operators that apply) for every candidate line."""
    found = []
    in_assertions = in_block_comment = procedural_open = in_function = entered = False
    procedural = 0  # begin depth inside always blocks and functions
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

        # procedural regions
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

        if in_assertions or not code.strip() or DECLARATION.match(code) or ASSERTION.search(code) \
                or RESET.match(code):
            continue
        condition = CONDITION.match(code)
        if re.match(r"^\s*\.", code) or re.match(r"^\s*\w+\s*(#\s*\(|\w+\s*\()", code) and \
                assignment_split(code) is None and not condition:
            continue  # instances and port connections
        span = expression_span(code)
        if span is None:
            continue
        if not condition:
            target = code[:span[0]].strip().rstrip("<=").strip()
            if re.search(r"\w\s+\w", re.sub(r"^(assign|\w+\s*:)\s*", "", target)):
                continue  # a declaration with an initial value
        applicable = [name for name, operator in OPERATORS
                      if operator(code, span) not in (None, code)]
        if not applicable:
            continue
        named = any(word in code[:span[0]].lower() for word in CONTROL_WORDS)
        control = condition or named and (inside or re.match(r"^\s*assign\b", code))
        found.append((number, raw.rstrip(), "control" if control else "data", applicable))
    return found


# ROWS

def new_row(rows, path, number, raw, kind, applicable):
    tests = {test["name"]: test["known"] for test in read_list(ROOT / "dv" / "tests" / "mm.list")}
    test = next((name for prefix, names in UNIT_TESTS if path.name.startswith(prefix)
                 for name in names if name in tests and not tests[name]), TOP_TEST)
    operator = applicable[len(rows) % len(applicable)]
    code = strip_comment(raw)
    new = dict(OPERATORS)[operator](code, expression_span(code)) + raw[len(code):]
    used = [int(re.fullmatch(r"M(\d+)", row["id"]).group(1)) for row in rows + read_tsv(RETIRED)]
    rows.append({"id": f"M{max(used, default=0) + 1:02d}", "file": path.relative_to(ROOT).as_posix(),
                 "line": str(number), "class": kind, "operator": operator, "old": raw.strip(),
                 "new": new.strip(), "test": test, "result": "not run"})


def shuf(items, count, seed_file):
    if count == 0:
        return []
    if not items:
        raise SystemExit("no candidate lines to draw from")
    # shuf samples a pipe another way than a file, so the list goes in a file.
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("\n".join(items) + "\n")
        listing.flush()
        return subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}",
                               listing.name], check=True, capture_output=True,
                              text=True).stdout.split()


def draw(rows, count, seed_file):
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "data": []}
    details = {}
    for path in unit_files():
        relative = path.relative_to(ROOT).as_posix()
        for found in candidates(path):
            if (relative, str(found[0])) not in taken:
                pools[found[2]].append(f"{relative}:{found[0]}")
                details[pools[found[2]][-1]] = (path,) + found
    print(f"candidates: {len(pools['control'])} control, {len(pools['data'])} data lines")
    for key in shuf(pools["control"], count - count // 2, seed_file) + \
            shuf(pools["data"], count // 2, seed_file):
        new_row(rows, *details[key])


def pick(rows, where):
    relative, _, number = where.rpartition(":")
    path = ROOT / relative
    if path not in unit_files() or not number.isdigit():
        raise SystemExit(f"{where} is not a line of a unit file")
    if (relative, number) in {(row["file"], row["line"]) for row in rows}:
        raise SystemExit(f"{where} has a row already")
    found = [found for found in candidates(path) if found[0] == int(number)]
    if not found:
        raise SystemExit(f"{where} is not a candidate line")
    new_row(rows, path, *found[0])


def reanchor(rows):
    """Move each row's line number to the nearest line that holds its unchanged old text."""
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


# NOTES OF THE TABLE
# The text of mutants.rst around the rows is written by hand and kept.

def write_rst(rows):
    """Rewrite the rows, the retired rows and the picked notes, and keep the text around them."""
    old = RST.read_text()
    lines = old[:old.index("\n   * - M") + 1].split("\n")[:-1]
    for row in rows:
        lines.append(f"   * - {row['id']}")
        for field in FIELDS[1:]:
            value = row[field].strip() if field in ("old", "new") else row[field]
            if value and field in ("old", "new"):
                value = "``" + value.replace("`", "'") + "``"
            elif field == "file":
                value = f"``{value}``"
            lines.append(f"     - {value}" if value else "     -")
    retired = read_tsv(RETIRED)
    if retired:
        lines += ["", "Retired rows", "------------", "",
                  "These rows left the table. Their ids are not given again.", ""]
        lines += [f"* {row['id']} (``{row['file']}``): {row['reason']}" for row in retired]
    notes = old[old.index("\nNotes\n-----\n") + 1:]
    lines += [""] + re.split(r"\n\* M\d+ was picked, not drawn", notes)[0].rstrip("\n").split("\n")
    for row in read_tsv(PICKED):
        lines += textwrap.wrap(f"* {row['id']} was picked, not drawn: {row['reason']}",
                               width=74, subsequent_indent="  ")
    RST.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--add", type=int, metavar="N", help="draw N more rows")
    parser.add_argument("--seed-file", help="random source of shuf for --add, one per draw")
    parser.add_argument("--pick", metavar="FILE:LINE", help="add a row on a chosen candidate line")
    parser.add_argument("--reanchor", action="store_true",
                        help="move line numbers to where the unchanged old text now stands")
    parser.add_argument("--retire", metavar="ID", help="move a row to retired.tsv")
    parser.add_argument("--reason", help="why a row is picked or retired")
    parser.add_argument("--rst", action="store_true", help="only rewrite mutants.rst")
    parser.add_argument("--list", action="store_true", help="print the candidate lines")
    parser.add_argument("--make-seed", nargs=2, metavar=("PHRASE", "FILE"),
                        help="write a random source for shuf from a phrase")
    args = parser.parse_args()

    rows = read_tsv(TABLE)
    if args.make_seed:
        phrase, path = args.make_seed
        Path(path).write_bytes(b"".join(hashlib.sha256(f"{phrase}:{n}".encode()).digest()
                                        for n in range(256)))
        return 0
    if args.list:
        for path in unit_files():
            for number, raw, kind, applicable in candidates(path):
                print(f"{path.relative_to(ROOT)}:{number}\t{kind}\t{','.join(applicable)}\t{raw.strip()}")
        return 0
    if args.reanchor:
        print(f"{reanchor(rows)} rows moved")
    elif args.retire:
        if not args.reason:
            raise SystemExit("a retired row needs its --reason")
        gone = [row for row in rows if row["id"] == args.retire]
        if not gone:
            raise SystemExit(f"{args.retire} is not in the table")
        write_tsv(RETIRED, read_tsv(RETIRED) + [dict(gone[0], reason=args.reason)], RETIRED_FIELDS)
        rows.remove(gone[0])
        print(f"{args.retire} retired, {len(rows)} rows left")
    elif args.pick:
        if not args.reason:
            raise SystemExit("a picked row needs its --reason")
        pick(rows, args.pick)
        picked = PICKED.read_text() if PICKED.exists() else "id\treason\n"
        PICKED.write_text(picked + f"{rows[-1]['id']}\t{args.reason}\n")
        print(f"{rows[-1]['id']} added on {args.pick} ({args.reason}), {len(rows)} rows")
    elif args.add:
        if not args.seed_file or Path(args.seed_file).resolve() == SEED.resolve():
            raise SystemExit("a later draw needs a seed file of its own (--seed-file)")
        draw(rows, args.add, args.seed_file)
        print(f"{TABLE.relative_to(ROOT)}: {len(rows)} rows")
    elif not args.rst:
        parser.print_usage()
        return 1
    if not args.rst:
        write_tsv(TABLE, rows)
    write_rst(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
