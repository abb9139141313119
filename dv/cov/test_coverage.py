#!/usr/bin/env python3
"""Damage copies of one test's coverage data and check that the coverage report fails on each."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TEST, RULE = "common_skid", "unit_skid"
LINE = 5  # the damaged line, a point of the testbench


def on_line(change, number=LINE):
    def damage(path):
        lines = path.read_bytes().split(b"\n")
        lines[number - 1] = change(lines[number - 1])
        path.write_bytes(b"\n".join(lines))
    return damage


def rtl_line_past_end(path):
    lines = path.read_bytes().split(b"\n")
    number = next(n for n, line in enumerate(lines) if b"\x01f\x02rtl/" in line)
    lines[number] = re.sub(rb"\x01l\x02\d+", b"\x01l\x0299999", lines[number])
    path.write_bytes(b"\n".join(lines))


def replace(text):
    return lambda path: path.write_bytes(text)


# Name, damage to the test's data, change to the merge, text the output must hold
DATA = f"coverage.dat:{LINE}:"
CASES = [
    ("a line cut short", on_line(lambda line: line[:40]), None, DATA),
    ("a line of other text", on_line(lambda line: b"C 'no fields' 12"), None, DATA),
    ("a count that is not a number", on_line(lambda line: line.rsplit(b" ", 1)[0] + b" 12x"), None, DATA),
    ("a field without its separator", on_line(lambda line: line.replace(b"\x02", b"", 1)), None, DATA),
    ("a point without its type", on_line(lambda line: re.sub(rb"\x01t\x02[^\x01']*", b"", line)),
     None, DATA),
    ("a byte that is not text", on_line(lambda line: line.replace(b"\x02", b"\x02\xff", 1)), None, DATA),
    ("a file cut off in its last line", lambda path: path.write_bytes(path.read_bytes()[:-10]), None,
     "cut off"),
    ("an empty file", replace(b""), None, "coverage.dat: empty"),
    ("a header alone", replace(b"# SystemC::Coverage-3\n"), None, "coverage.dat: holds no point"),
    ("a missing file", lambda path: path.unlink(), None, "coverage.dat: missing"),
    ("a point past the end of its source", rtl_line_past_end, None, ":99999: no such line"),
    ("a merge that drops a point", None, 'sed -i {line}d "$0"', "the merge differs"),
    ("a merge that damages a line", None, "sed -i '{line}s/ [0-9]*$/ x/' \"$0\"", f"mm.dat:{LINE}:"),
    ("a merge that fails", None, "false", "merging the coverage data"),
]


def report(work, merge):
    """Exit code and output of the coverage report of the test's data alone."""
    command = [sys.executable, "-B", str(ROOT / "dv/cov/coverage.py"),
               "--build", f"mm={work / 'tests.list'}", "--build-dir", str(work),
               "--engines", "2", "--stream-engines", "2", "--merge", merge,
               "--only", TEST, "--report-only"]
    done = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    return done.returncode, done.stdout + done.stderr


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="folder of the run")
    parser.add_argument("--merge", required=True, help="command that merges coverage files")
    args = parser.parse_args()

    # One real coverage run of a small unit test
    work = Path(args.work).resolve()
    shutil.rmtree(work / "coverage", ignore_errors=True)
    test_dir = work / "coverage" / "mm" / "tests" / TEST
    test_dir.mkdir(parents=True)
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(test_dir / "run.log", "w") as log:
        code = subprocess.call(["make", "--no-print-directory", RULE, "VARIANT=mm", "SIM=coverage",
                                "SEED=1", f"BUILD_DIR={work}", f"TEST_DIR={test_dir}",
                                f"COV_BUILD_DIR={work / 'coverage' / 'builds'}"],
                               cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT)
    data = test_dir / "coverage.dat"
    if code != 0 or "TEST PASSED" not in (test_dir / "run.log").read_text(errors="replace"):
        print(f"the coverage run of {RULE} failed, log in {test_dir / 'run.log'}\nTEST FAILED")
        return 1
    (work / "tests.list").write_text(f"{TEST} {RULE} 1 300\n")
    intact = work / "intact.dat"
    shutil.copyfile(data, intact)

    failures = 0
    code, output = report(work, args.merge)
    if code != 0 or "coverage: lines" not in output:
        print(f"FAIL intact data: exit code {code}\n{output}")
        failures += 1
    else:
        print("ok   intact data: the report passes")

    for name, damage, merge_step, expected in CASES:
        shutil.copyfile(intact, data)
        if damage:
            damage(data)
        merge = args.merge
        if merge_step == "false":
            merge = "false"
        elif merge_step:
            merge = "sh -c '" + args.merge + " \"$0\" \"$@\" && " + \
                merge_step.format(line=LINE).replace("'", "'\\''") + "'"
        code, output = report(work, merge)
        if code != 0 and expected in output:
            print(f"ok   {name}: {next(l for l in output.splitlines() if expected in l)}")
        else:
            print(f"FAIL {name}: exit code {code}, no line with '{expected}'\n{output}")
            failures += 1

    shutil.copyfile(intact, data)
    print("TEST PASSED" if failures == 0 else f"{failures} cases failed\nTEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
