#!/usr/bin/env python3
"""Run each mutant of mutants.tsv, or each probe of probes.tsv, against its test on a copy of the tree.

A mutant is killed when its test fails on the copy, by the testbench's cycle
watchdog too. A mutated file that fails slang on the mm build, a test that
fails without the mutant, and a run stopped by the wall-clock limit are no
kill. A probe fires when its test fails on the copy with the probe's text in
its log, and it runs only in the simulators of its last column.
"""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import ListError, note, read_list, run_one  # noqa: E402

TABLE = HERE / "mutants.tsv"
PROBES = HERE / "probes.tsv"
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test", "result"]
WORK = ROOT / "build" / "mutants"
SNAPSHOT = WORK / "snapshot"  # every copy is taken from this one, so all see the same tree
SLANG = os.environ.get("SLANG", "slang")
SETTLED = ("waived", "equivalent")  # survivors closed without a kill


# TABLES

def read_tsv(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_tsv(path, rows, fields=FIELDS):
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fields, delimiter="\t", lineterminator="\n",
                                extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def mutate_text(text, row):
    """The text with the row's line changed, or None when its old text is gone.

    A row without a line number, or whose line no longer holds the old
    text, takes the one line that does.
    """
    lines = text.split("\n")
    number = int(row.get("line") or 0)
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        found = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(found) != 1:
            return None
        number = found[0]
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    return "\n".join(lines)


# COPIES AND TESTS

def copy_tree(dest, source=None):
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(source or SNAPSHOT, dest, symlinks=True,
                    ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))


def builds(dest):
    command = [SLANG, "-q", "--top", "jsd_top", "-f", "rtl/lint/slang.f", "-f", "rtl/jsd_mm.f",
               "-f", "rtl/macros/jsd_macros_sim.f"]
    result = subprocess.run(command, cwd=dest, capture_output=True, text=True)
    return result.returncode == 0, (result.stdout + result.stderr).strip()


def run_test(dest, test, sim):
    """(passed or None, the runner's note, the test's log), from the first list that holds the test."""
    for variant in ("mm", "stream"):
        try:
            listed = read_list(dest / "dv" / "tests" / f"{variant}.list", test)
        except ListError:
            continue
        result = run_one(dict(listed[0], variant=variant), "build", sim, dest)
        return result["passed"], note(result), (dest / result["log"]).read_text(errors="replace")
    return None, f"{test} is in no test list", ""


def judge(row, sim, probe):
    dest = WORK / (f"{row['id']}-{sim}" if probe else row["id"])
    copy_tree(dest)
    path = dest / row["file"]
    if not path.exists():
        return "not run", "file gone"
    text = mutate_text(path.read_text(), row)
    if text is None:
        return "not run", "line gone"
    path.write_text(text)
    if not probe:
        ok, message = builds(dest)
        if not ok:
            return "does not build", message.splitlines()[0] if message else ""
    passed, detail, log = run_test(dest, row["test"], sim)
    if passed is None:
        return "error", detail
    if passed:
        return "survived", detail
    if "timed out" in detail:
        return "time-out, no kill", detail
    if probe and row["fires"] not in log:
        return "failed without its text", f"{detail}, printed no '{row['fires']}'"
    return "killed", detail


def run_all(rows, sim, jobs, probe):
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        def baseline(test):
            dest = WORK / "baseline" / f"{test}-{sim}"
            copy_tree(dest)
            return run_test(dest, test, sim)[:2]

        tests = sorted({row["test"] for row in rows})
        clean = dict(zip(tests, pool.map(baseline, tests)))
        runnable = []
        for row in rows:
            passed, detail = clean[row["test"]]
            if passed:
                runnable.append(row)
            else:
                results[row["id"]] = ("not run", f"{row['test']} fails without the bug ({detail})")
        for row, outcome in zip(runnable, pool.map(lambda row: judge(row, sim, probe), runnable)):
            results[row["id"]] = outcome
            print(f"{row['id']} {outcome[0]}", flush=True)
    return results


# REPORTS

def report_probes(rows, results, sim):
    failed = 0
    for row in rows:
        outcome, detail = results[row["id"]]
        fired = outcome == "killed"
        failed += not fired
        print(f"{row['id']} {sim:9} {'fired' if fired else 'FAILED':7} "
              f"({repr(row['fires']) + ' in ' + row['test'] if fired else outcome + ': ' + detail})")
    print(f"{len(rows) - failed} of {len(rows)} probes fired")
    return 1 if failed else 0


def report_mutants(rows, chosen, results, args):
    print(f"\n{'id':4}  {'file:line':34}  {'test':20}  result")
    counts = {}
    for row in chosen:
        outcome, detail = results[row["id"]]
        counts[outcome] = counts.get(outcome, 0) + 1
        where = f"{row['file'].removeprefix('rtl/core/')}:{row['line']}"
        print(f"{row['id']:4}  {where:34}  {row['test']:20}  {outcome} ({detail})")
    print("; ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))

    if args.record:
        from draw import write_rst
        for row in rows:
            outcome = results.get(row["id"], ("",))[0]
            if outcome and not (outcome == "survived" and row["result"] in SETTLED):
                row["result"] = outcome
        write_tsv(TABLE, rows)
        write_rst(rows)
    if not args.ci:
        return 0 if counts.get("survived", 0) == 0 and counts.get("error", 0) == 0 else 1

    # A survivor recorded in the table is a listed known issue. Anything else
    # that is not a kill, a check that could not run included, fails.
    recorded = {row["id"]: row["result"] for row in rows}
    failed = []
    for identity, (outcome, _) in results.items():
        if outcome == "survived" and recorded[identity] in ("survived",) + SETTLED:
            print(f"{identity} survives, recorded as {recorded[identity]}")
        elif outcome != "killed":
            failed.append(f"{identity} {outcome}")
    if failed:
        print("mutants: " + ", ".join(failed))
        return 1
    print("mutants: every mutant is killed or a listed survivor")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ids", help="comma-separated ids")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--probes", action="store_true", help="run the probes of probes.tsv")
    parser.add_argument("--sim", default="default")
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    parser.add_argument("--ci", action="store_true",
                        help="pass while every mutant is killed or is a recorded survivor")
    args = parser.parse_args()

    global WORK, SNAPSHOT
    if args.probes:
        WORK = ROOT / "build" / "probes"
        SNAPSHOT = WORK / "snapshot"
    rows = read_tsv(PROBES if args.probes else TABLE)
    chosen = rows
    if args.ids:
        wanted = set(args.ids.split(","))
        chosen = [row for row in rows if row["id"] in wanted]
        if len(chosen) != len(wanted):
            print(f"unknown ids: {', '.join(sorted(wanted - {row['id'] for row in rows}))}")
            return 1
    if args.probes:
        chosen = [row for row in chosen if args.sim in row["sims"].split()]
    if not chosen:
        print("no row to run")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    copy_tree(SNAPSHOT, ROOT)
    ok, message = builds(SNAPSHOT)
    if not ok:
        print(f"the unmutated tree does not pass slang, so no row can be judged:\n{message}")
        return 1
    results = run_all(chosen, args.sim, args.jobs, args.probes)
    if args.probes:
        return report_probes(chosen, results, args.sim)
    return report_mutants(rows, chosen, results, args)


if __name__ == "__main__":
    sys.exit(main())
