#!/usr/bin/env python3
"""Run the tests of every build's list for coverage, then merge and report the data."""

import argparse
import fnmatch
import functools
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import ListError, failure, read_list, run_all, summary  # noqa: E402

TARGET = 90  # percent of lines and of branches, for the total and each unit
UNITS = ["csr", "dma", "hbuf", "qrd", "qhy", "disp", "pen", "eng", "llr", "rob", "sif", "top"]
TOPS = ("jsd_tb_top", "jsd_tb_stream_top")
TOP_RULES = ("top_", "stream_")  # the first test of each starts its build at once
BUILD_ALLOWANCE = 3600  # seconds added to each test's time-out for a shared build

# Tests that simulate no RTL add nothing to the figures.
SKIPPED_RULES = {
    "model_*": "transaction-level model only, no simulation",
    "tb_*": "testbench components alone, no RTL",
    "cov_*": "checks of the coverage scripts, with a coverage build of their own",
    "top_one_engine": "needs a one-engine top-level build, and its scenario runs in the 2-engine build",
}


class CoverageError(Exception):
    pass


def read_table(path, separator, columns):
    """Fields of every line that is neither blank nor a comment, none of them empty."""
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if raw.strip() and not raw.lstrip().startswith("#"):
            fields = [f.strip() for f in raw.split(separator, 1 if separator == "#" else -1)]
            if len(fields) != len(columns) or not all(fields):
                form = f" {separator} ".join(columns).upper()
                raise CoverageError(f"{path.name}:{number}: expected {form}")
            rows.append(dict(zip(columns, fields), line=number, points=0))
    return rows


# SOURCES
@functools.lru_cache(maxsize=None)
def source(path):
    if not (ROOT / path).exists():
        raise CoverageError(f"source {path} of a coverage point is missing")
    return (ROOT / path).read_text(errors="replace").splitlines()


@functools.lru_cache(maxsize=None)
def function_lines(path, name):
    header = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    lines = list(enumerate(source(path), 1))
    start = next((n for n, text in lines if header.search(text)), 0)
    end = next((n for n, text in lines[start - 1:] if re.search(r"\bendfunction\b", text)), 0)
    return range(start, end + 1) if start and end else range(0)


def excluded_by(rules, path, module, line, code):
    for rule in rules:
        where, what = rule["where"], rule["code"]
        placed = module == where.split()[1] if where.startswith("module ") else fnmatch.fnmatch(path, where)
        if placed and (line in function_lines(path, what.split()[1]) if what.startswith("function ")
                       else what == "*" or what in code):
            return rule
    return None


def unit_of(path):
    if path.startswith(("rtl/common/", "rtl/pkg/")):
        return path.split("/")[1]
    name = Path(path).stem
    return next((f"jsd_{u}" for u in UNITS if name == f"jsd_{u}" or name.startswith(f"jsd_{u}_")), "other")


# COVERAGE DATA
# Each line after the header is C '<fields>' <count>, and each field is
# \x01 NAME \x02 VALUE. The merge tool drops a line that it cannot parse and
# takes a truncated one as a point of its own, so every file is read here
# first, line by line, and any fault fails the run.
HEADER = b"# SystemC::Coverage-3"
POINT = re.compile(r"C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)")
NEEDED = {"line": ("f", "l", "page"), "branch": ("f", "l", "page"), "covergroup": ("h",)}


def fields_of(key):
    return dict(item.split("\x02", 1) for item in key[1:].split("\x01"))


def point_fault(key):
    items = key[1:].split("\x01")
    fields = fields_of(key)
    if len(fields) != len(items):
        return "a field is given twice"
    missing = [name for name in NEEDED.get(fields.get("t"), ("t",)) if not fields.get(name)]
    if missing:
        return f"point of type '{fields.get('t', '')}' without field {', '.join(missing)}"
    if "l" in NEEDED.get(fields["t"], ()) and not fields["l"].isdigit():
        return f"line number '{fields['l']}' is not a number"
    return None


def read_counts(path):
    """The count of every point of a coverage file, keyed by its fields."""
    try:
        data = path.read_bytes()
    except FileNotFoundError:
        raise CoverageError(f"{path}: missing") from None
    if not data:
        raise CoverageError(f"{path}: empty")
    lines = data.split(b"\n")
    if lines[-1]:
        raise CoverageError(f"{path}:{len(lines)}: cut off, the last line has no end")
    lines.pop()
    if lines[0] != HEADER:
        raise CoverageError(f"{path}:1: not a coverage file of this format")
    if len(lines) == 1:
        raise CoverageError(f"{path}: holds no point")
    counts = {}
    for number, raw in enumerate(lines[1:], 2):
        try:
            match = POINT.fullmatch(raw.decode("utf-8"))
        except UnicodeDecodeError:
            match = None
        fault = point_fault(match.group(1)) if match else "unreadable line"
        if fault:
            raise CoverageError(f"{path}:{number}: {fault}")
        counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
    return counts


def merge(paths, total, command, merged):
    """Merge the files and check the result against their sum, point by point."""
    merged.unlink(missing_ok=True)
    if subprocess.call(shlex.split(command) + [str(merged)] + [str(p) for p in paths],
                       stdout=subprocess.DEVNULL) != 0:
        raise CoverageError(f"merging the coverage data into {merged} failed")
    counts = read_counts(merged)
    differ = sorted(key for key in counts.keys() | total.keys() if counts.get(key) != total.get(key))
    if differ:
        first = fields_of(differ[0])
        raise CoverageError(f"{merged}: the merge differs from the sum of its files in {len(differ)} "
                            f"point{'s' if len(differ) > 1 else ''}, first "
                            f"{first.get('f', first.get('h', '?'))}:{first.get('l', '?')} "
                            f"({counts.get(differ[0])} in place of {total.get(differ[0])})")
    return [(fields_of(key), count) for key, count in counts.items()]


def span_lines(point):
    """Source lines of a line point, from its S field (17-18,20) or its line."""
    parts = point["S"].split(",") if point.get("S") else [point["l"]]
    bounds = [part.partition("-") for part in parts]
    return [n for low, _, high in bounds for n in range(int(low), int(high or low) + 1)]


def summarize(points, measured, rules):
    # Sum every point over instances and builds, keyed by its place in the source.
    merged, groups = {}, defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "covergroup":
            groups[fields.get("h", "")] += count
        elif kind in ("line", "branch") and fields.get("f", "") in measured:
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            merged.setdefault(key, dict(fields=fields, count=0))["count"] += count

    stats = defaultdict(lambda: dict(lines_hit=set(), lines=set(), branches_hit=0, branches=0, excluded=0))
    missed = []
    for (path, line, _, kind, place), entry in sorted(merged.items()):
        if not 1 <= line <= len(source(path)):
            raise CoverageError(f"{path}:{line}: no such line")
        unit, code, hit = stats[unit_of(path)], source(path)[line - 1].strip(), entry["count"] > 0
        rule = excluded_by(rules, path, entry["fields"].get("page", "").partition("/")[2], line, code)
        if rule:
            rule["points"] += 1
            unit["excluded"] += 1
            continue
        if kind == "branch":
            unit["branches_hit"] += hit
            unit["branches"] += 1
        else:
            spans = {(path, n) for n in span_lines(entry["fields"])}
            unit["lines"].update(spans)
            unit["lines_hit"].update(spans if hit else ())
        if not hit:
            missed.append(f"{path}:{line} {'branch ' if kind == 'branch' else ''}{place}: {code}")
    counts = {u: [len(v) if isinstance(v, set) else v for v in s.values()] for u, s in stats.items()}
    return counts, groups, missed


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, lines_hit, lines, branches_hit, branches, excluded):
    return (f"{name:<10} {lines_hit:>7}/{lines:<7} {percent(lines_hit, lines):>6.1f} "
            f"{branches_hit:>7}/{branches:<7} {percent(branches_hit, branches):>6.1f} {excluded:>9}")


def report(counts, groups, missed, rules, title, out):
    total = [sum(c[i] for c in counts.values()) for i in range(5)]
    table = [f"Coverage of the RTL, {title}, and unit builds", "",
             f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}"]
    table += [row(unit, *counts[unit]) for unit in sorted(counts)] + [row("total", *total), ""]
    text = table + ["Exclusions"]
    for rule in rules:
        state = f"{rule['points']} points" if rule["points"] else "matched nothing"
        text.append(f"  {rule['where']} | {rule['code']}: {state}. {rule['reason']}")
    text += ["", "Covergroup bins"] + [f"  {'hit ' if groups[g] else 'MISS'} {g} ({groups[g]})"
                                        for g in sorted(groups)]
    text += ["", f"Points not hit ({len(missed)})"] + [f"  {m}" for m in missed]
    out.write_text("\n".join(text) + "\n")

    print("\n".join(table))
    misses = [g for g in sorted(groups) if not groups[g]]
    print(f"covergroup bins: {len(groups) - len(misses)} of {len(groups)} hit"
          + (f", missed: {', '.join(misses)}" if misses else ""))
    return total, misses


def below_target(name, lines_hit, lines, branches_hit, branches, *_):
    # Whole numbers, so that a figure that rounds to the target still fails it.
    return [f"{name} {kind} at {percent(hit, count):.2f}% ({hit} of {count}) are below the {TARGET}% target"
            for kind, hit, count in (("lines", lines_hit, lines), ("branches", branches_hit, branches))
            if 100 * hit < TARGET * count]


def verdict(counts, total, misses, rules, points, partial):
    """Every reason why the data misses the target, one line each."""
    reasons = below_target("total", *total)
    for unit in sorted(counts):
        reasons += below_target(unit, *counts[unit])
    reasons += [f"covergroup bin {bin_name} was never hit" for bin_name in misses]

    # A run of some tests may not elaborate the file of an exclusion, so
    # there only an exclusion whose file has points in the data is judged.
    files = {fields.get("f", "") for fields, _ in points}
    modules = {fields.get("page", "").partition("/")[2] for fields, _ in points}
    for rule in (r for r in rules if not r["points"]):
        where = rule["where"]
        present = where.split()[1] in modules if where.startswith("module ") else \
            any(fnmatch.fnmatch(path, where) for path in files)
        text = f"{where} | {rule['code']} ({rule['reason']})"
        if partial and not present:
            print(f"coverage: exclusion line {rule['line']} not judged, no point of its file in "
                  f"this run: {text}")
        else:
            reasons.append(f"exclusion line {rule['line']} matches nothing: {text}")
    return reasons


# RUN
def choose(args):
    chosen, runs = [], set()
    for build, list_path in args.build:
        shared = 0
        for t in read_list(list_path):
            skipped = [r for p, r in SKIPPED_RULES.items() if fnmatch.fnmatch(t["rule"], p)]
            if args.only and t["name"] not in args.only.split(","):
                continue
            if skipped:
                print(f"SKIPPED    {build:6} {t['name']} ({skipped[0]})")
            elif (t["rule"], t["seed"]) in runs:
                shared += 1
            else:
                runs.add((t["rule"], t["seed"]))
                chosen.append(dict(t, variant=build, label=f"{build:6} {t['name']}",
                                   timeout=t["timeout"] + BUILD_ALLOWANCE))
        if shared:
            print(f"coverage: {shared} tests of {list_path} run once, with the same rule and "
                  f"seed, under an earlier list")
    names = [t["name"] for t in chosen]
    if len(set(names)) < len(names):
        twice = sorted({n for n in names if names.count(n) > 1})
        raise CoverageError(f"test names used by two builds: {', '.join(twice)}")
    if not chosen:
        raise CoverageError("no test to run")
    first = [next((t for t in chosen if t["rule"].startswith(p)), None) for p in TOP_RULES]
    return [t for t in first if t] + [t for t in chosen if t not in first]


def run(args, cov_dir):
    started = time.time()
    builds = [name for name, _ in args.build]
    tag = "_".join(builds)
    known_file = ROOT / "dv/cov/known.txt"
    known = read_table(known_file, "#", ("name", "reason")) if known_file.exists() else []
    known = {row["name"]: row["reason"] for row in known}
    rules = read_table(ROOT / "dv/cov/exclusions.txt", "|", ("where", "code", "reason"))
    chosen = choose(args)

    status = 0
    if args.report_only:
        # An earlier run's verdict, read back from each test's log
        logs = {t["name"]: cov_dir / t["variant"] / "tests" / t["name"] / "run.log" for t in chosen}
        passed = {name for name, log in logs.items()
                  if log.exists() and not failure(log.read_text(errors="replace"))}
    else:
        os.environ.update(COV_ENGINES=str(args.engines), COV_STREAM_ENGINES=str(args.stream_engines),
                          COV_BUILD_DIR=str((cov_dir / "builds").resolve()))
        for t in chosen:
            t["known"] = t["known"] or t["name"] in known
            t["why"] = known.get(t["name"], "a known issue of the test list") if t["known"] else None
        results = run_all(chosen, args.jobs, str(cov_dir), "coverage")
        status = summary(results)
        passed = {r["name"] for r in results if r["passed"]}

    # Every test that passed must have left data that reads in full. A file
    # that does not is named and left out, and fails the run.
    data, total = [], {}
    for t in (t for t in chosen if t["name"] in passed):
        path = cov_dir / t["variant"] / "tests" / t["name"] / "coverage.dat"
        try:
            counts = read_counts(path)
        except CoverageError as error:
            print(f"coverage: {t['name']} passed, but its data cannot be used: {error}")
            status = 1
            continue
        data.append(path)
        for key, count in counts.items():
            total[key] = total.get(key, 0) + count
    if not data:
        raise CoverageError("no coverage data")
    points = merge(data, total, args.merge, cov_dir / f"{tag}.dat")

    # The measured RTL is every file of the builds run, each point summed
    # over the builds that compile it.
    file_lists = [(ROOT / f"rtl/jsd_{build}.f").read_text() for build in builds]
    listed = [line.strip() for text in file_lists for line in text.splitlines()]
    measured = {line for line in listed if line and not line.startswith(("+", "-", "#", "//"))}
    counts, groups, missed = summarize(points, measured, rules)
    if not counts:
        raise CoverageError("the merged data holds no point of the RTL")

    # Only procedural code carries points, so a module of bare instances and
    # assigns may have none.
    for path in [] if args.only else sorted(measured - {fields.get("f", "") for fields, _ in points}):
        text = (ROOT / path).read_text()
        if re.search(r"^\s*module\b", text, re.MULTILINE) and \
                re.search(r"\b(always\w*|initial)\b", text):
            print(f"coverage: no test elaborated {path}")
            status = 1
    if not groups and any(t["rule"].startswith("top_") for t in chosen):
        raise CoverageError("the merged data holds no covergroup bin of the top-level tests")
    engines = {"mm": args.engines, "stream": args.stream_engines}
    title = ", ".join(f"{b} top with {engines.get(b, '?')} engines" for b in builds)
    out = cov_dir / f"{tag}_report.txt"
    total, misses = report(counts, groups, missed, rules, title, out)
    reasons = verdict(counts, total, misses, rules, points, bool(args.only))
    for reason in reasons:
        print(f"coverage: {reason}")
    line_pct, branch_pct = percent(*total[:2]), percent(*total[2:4])
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, target {TARGET}% "
          f"{'NOT MET' if reasons else 'met'}; report in {out}")

    # Each stamp holds the build's wall time and CPU time in seconds. Builds
    # of earlier runs that this one reused are not counted.
    stamps = {p.parent.name: p.read_text().split() for p in (cov_dir / "builds").glob("*/built")
              if p.stat().st_mtime >= started}
    built = {name: int(fields[0]) for name, fields in stamps.items()}
    cpu = sum(int(fields[1]) for fields in stamps.values() if len(fields) > 1)
    tops = [f"{top} {max(s for b, s in built.items() if b.startswith(top + '_'))} s" for top in TOPS
            if any(b.startswith(top + "_") for b in built)]
    if built:
        print(f"coverage: {len(built)} builds of this run took {sum(built.values())} s together "
              f"({cpu} s of CPU)"
              + (f", the top levels {', '.join(tops)}" if tops else ""))
    if reasons:
        print(f"coverage: FAILED for the {len(reasons)} reason{'s' if len(reasons) > 1 else ''} above")
        return 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", action="append", required=True, metavar="NAME=LIST",
                        help="a build and its test list, in order")
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--engines", type=int, required=True, help="engines of the mm top-level build")
    parser.add_argument("--stream-engines", type=int, required=True, help="engines of the stream top")
    parser.add_argument("--merge", required=True, help="command that merges coverage files")
    parser.add_argument("--only", help="comma-separated test names")
    parser.add_argument("--report-only", action="store_true", help="report the data of an earlier run")
    args = parser.parse_args()
    args.build = [tuple(text.split("=", 1)) for text in args.build]
    if not all(len(pair) == 2 and all(pair) for pair in args.build):
        parser.error("--build takes NAME=LIST")
    cov_dir = Path(args.build_dir) / "coverage"
    cov_dir.mkdir(parents=True, exist_ok=True)
    try:
        return run(args, cov_dir)
    except (OSError, ListError, CoverageError, ValueError, KeyError) as error:
        print(f"coverage: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
