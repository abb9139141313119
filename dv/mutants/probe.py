#!/usr/bin/env python3
"""Show that chosen assertions fire, each on a deliberate test bug in a copy.

Usage: probe.py [--ids P1,P3] [--sim default|verilator] [--jobs N]

Each row of probes.tsv names one line to change in a copy of the tree under
build/probes/<id>-<sim>/, the listed test that runs through it, and a text
that only the expected failure prints: the path of an assertion below the
testbench top, or the message of a testbench check. A row passes when the
test passes on an unmutated copy, fails on the mutated copy, and its log
holds that text, so any other failure of the test does not count. A run
stopped by the wall-clock limit fails the row. A row runs only in the
simulators of its last column. Verilator stops at the first failed
assertion, so a testbench check that comes later is probed in the other
simulator alone.
"""
import argparse
import concurrent.futures
import csv
import os
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from run import RESULT_LINE, copy_tree  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "probes.tsv"
WORK = ROOT / "build" / "probes"


def apply(dest, row):
    path = dest / row["file"]
    lines = path.read_text().split("\n")
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(found) != 1:
        return f"old text found {len(found)} times in {row['file']}"
    line = lines[found[0]]
    lines[found[0]] = line[:len(line) - len(line.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return None


def list_of(test):
    """The build whose test list holds the test, the mm build first."""
    for variant in ("mm", "stream"):
        listed = ROOT / "dv" / "tests" / f"{variant}.list"
        if any(line.split()[:1] == [test] for line in listed.read_text().splitlines()):
            return variant
    return "mm"


def run_test(dest, test, sim):
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    variant = list_of(test)
    command = ["make", "--no-print-directory", "test", f"TESTS={test}", f"SIM={sim}",
               f"VARIANT={variant}", "BUILD_DIR=build", "JOBS=1"]
    result = subprocess.run(command, cwd=dest, capture_output=True, text=True, env=env)
    for line in result.stdout.splitlines():
        match = RESULT_LINE.match(line)
        if match and match.group(2) == test:
            log = dest / "build" / variant / "tests" / test / "run.log"
            text = log.read_text(errors="replace") if log.exists() else ""
            return match.group(1).endswith("PASS"), match.group(3), text
    return None, "the runner printed no result", ""


def probe(row, sim):
    base = WORK / f"{row['id']}-{sim}-clean"
    copy_tree(base, ROOT)
    passed, detail, _ = run_test(base, row["test"], sim)
    if not passed:
        return False, f"{row['test']} does not pass without the bug ({detail})"

    dest = WORK / f"{row['id']}-{sim}"
    copy_tree(dest, ROOT)
    error = apply(dest, row)
    if error:
        return False, error
    passed, detail, log = run_test(dest, row["test"], sim)
    if passed is None:
        return False, detail
    if passed:
        return False, f"{row['test']} passes with the bug"
    if "timed out" in detail:
        return False, f"{row['test']} {detail}, which is no failure of the assertion"
    if row["fires"] not in log:
        return False, f"{row['test']} fails ({detail}) but printed no '{row['fires']}'"
    return True, f"'{row['fires']}' in {row['test']}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ids", help="comma-separated probe ids")
    parser.add_argument("--sim", default="default")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    with TABLE.open(newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
        if len(rows) != len(wanted):
            print(f"unknown ids in {args.ids}")
            return 1
    rows = [row for row in rows if args.sim in row["sims"].split()]
    if not rows:
        print(f"no probe runs in the simulator {args.sim}")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(lambda row: probe(row, args.sim), rows))
    failed = 0
    for row, (ok, detail) in zip(rows, outcomes):
        failed += not ok
        print(f"{row['id']} {args.sim:9} {'fired' if ok else 'FAILED':7} ({detail})")
    print(f"{len(rows) - failed} of {len(rows)} probes fired")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
