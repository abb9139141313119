#!/usr/bin/env python3
"""Run each mutant of mutants.tsv, or each probe of probes.tsv, against its test on a copy of the tree.

A mutant is killed when its test fails on the copy, by the testbench's cycle
watchdog too. A mutant that does not build, a test that fails without the
mutant, and a run stopped by the wall-clock limit are no kill. A mutant
builds when every build whose file list holds the mutated file passes slang
and elaborates in the simulator that runs the test. A probe fires when its
test fails on the copy with the probe's text in its log, and it runs only in
the simulators of its last column.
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
BUILD_DIR = "build"
WORK = ROOT / BUILD_DIR / "mutants"
SNAPSHOT = WORK / "snapshot"  # every copy is taken from this one, so all see the same tree
BUILDS = ("mm", "stream")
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
    source = source or SNAPSHOT
    # The build folder may lie in the tree under another name, and it holds
    # the copies themselves.
    outputs = {"build", Path(BUILD_DIR).parts[0]}

    def ignore(folder, names):
        skip = {name for name in names if name in (".git", "__pycache__", "build")}
        if Path(folder) == source:
            skip |= outputs & set(names)
        return skip

    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(source, dest, symlinks=True, ignore=ignore)


def builds_of(dest, file):
    """The builds whose file list holds the file."""
    return [variant for variant in BUILDS
            if file in (dest / "rtl" / f"jsd_{variant}.f").read_text().split()]


def builds(dest, variants, sim):
    """(True, "") when every build of variants passes slang and the simulator's elaboration.

    Otherwise (False, the failed build and its first error line).
    """
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    for variant in variants:
        command = ["make", "--no-print-directory", "mutant_build", f"VARIANT={variant}",
                   f"SIM={sim}", "BUILD_DIR=build"]
        result = subprocess.run(command, cwd=dest, capture_output=True, text=True, env=env,
                                stdin=subprocess.DEVNULL)
        if result.returncode != 0:
            lines = (result.stdout + result.stderr).strip().splitlines()
            errors = [line for line in lines if "error" in line.lower()]
            return False, f"{variant} build: " + ((errors or lines or ["no message"])[0]).strip()
    return True, ""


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
        variants = builds_of(dest, row["file"])
        if not variants:
            return "error", f"{row['file']} is in no build's file list"
        ok, message = builds(dest, variants, sim)
        if not ok:
            return "does not build", message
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


def time_limit(test):
    """The test's time limit in its list, 0 when no list holds it."""
    for variant in ("mm", "stream"):
        try:
            return read_list(ROOT / "dv" / "tests" / f"{variant}.list", test)[0]["timeout"]
        except ListError:
            continue
    return 0


def run_all(rows, sim, jobs, probe):
    """Run each test without a bug and each row, side by side.

    The rows do not wait for the runs without a bug, and a row whose test
    fails without its bug is set aside afterwards. The tests with the
    longest time limits start first.
    """
    results = {}

    def baseline(test):
        dest = WORK / "baseline" / f"{test}-{sim}"
        copy_tree(dest)
        return run_test(dest, test, sim)[:2]

    tests = sorted({row["test"] for row in rows}, key=lambda test: (-time_limit(test), test))
    rank = {test: index for index, test in enumerate(tests)}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        clean = {test: pool.submit(baseline, test) for test in tests}
        judged = {row["id"]: pool.submit(judge, row, sim, probe)
                  for row in sorted(rows, key=lambda row: rank[row["test"]])}
        for row in rows:
            passed, detail = clean[row["test"]].result()
            outcome = judged[row["id"]].result()
            if not passed:
                outcome = ("not run", f"{row['test']} fails without the bug ({detail})")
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


def set_build_dir(build_dir, name):
    global BUILD_DIR, WORK, SNAPSHOT
    BUILD_DIR = build_dir
    WORK = ROOT / build_dir / name
    SNAPSHOT = WORK / "snapshot"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ids", help="comma-separated ids")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--probes", action="store_true", help="run the probes of probes.tsv")
    parser.add_argument("--sim", default="default")
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    parser.add_argument("--ci", action="store_true",
                        help="pass while every mutant is killed or is a recorded survivor")
    parser.add_argument("--build-dir", default=BUILD_DIR, help="folder of the copies, in the tree")
    args = parser.parse_args()
    set_build_dir(args.build_dir, "probes" if args.probes else "mutants")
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
    ok, message = builds(SNAPSHOT, BUILDS, args.sim)
    if not ok:
        print(f"the unmutated tree does not build, so no row can be judged: {message}")
        return 1
    results = run_all(chosen, args.sim, args.jobs, args.probes)
    if args.probes:
        return report_probes(chosen, results, args.sim)
    return report_mutants(rows, chosen, results, args)


if __name__ == "__main__":
    sys.exit(main())
