#!/usr/bin/env python3
"""Run the tests of every build's list for coverage, then merge and report the data."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import ListError, read_list, run_one  # noqa: E402

TARGET = 90.0
KNOWN_FILE = ROOT / "dv/cov/known.txt"
EXCLUSION_FILE = ROOT / "dv/cov/exclusions.txt"

# Tests that simulate no RTL add nothing to the figures.
SKIPPED_RULES = {
    "model_*": "transaction-level model only, no simulation",
    "tb_*": "testbench components alone, no RTL",
    "top_one_engine": "needs a one-engine top-level build, and its scenario runs in the 2-engine build",
}

# The first test of each of these rules starts its build at once.
TOP_RULES = ("top_", "stream_")

UNITS = ["csr", "dma", "hbuf", "qrd", "qhy", "disp", "pen", "eng", "llr", "rob", "sif", "top"]
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


def unit_of(path):
    name = Path(path).stem
    if path.startswith("rtl/common/"):
        return "common"
    if path.startswith("rtl/pkg/"):
        return "pkg"
    for unit in UNITS:
        if name == f"jsd_{unit}" or name.startswith(f"jsd_{unit}_"):
            return f"jsd_{unit}"
    return "other"


def rtl_files(file_list):
    files = []
    for raw in Path(file_list).read_text().splitlines():
        line = raw.strip()
        if line and not line.startswith(("+", "-", "#", "//")):
            files.append(line)
    return files


def read_known():
    known = {}
    if KNOWN_FILE.exists():
        for number, raw in enumerate(KNOWN_FILE.read_text().splitlines(), 1):
            line, _, reason = raw.partition("#")
            if not line.strip():
                continue
            if not reason.strip():
                raise CoverageError(f"{KNOWN_FILE.name}:{number}: a known failure needs a reason")
            known[line.strip()] = reason.strip()
    return known


def read_exclusions():
    rules = []
    for number, raw in enumerate(EXCLUSION_FILE.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in raw.split("|")]
        if len(fields) != 3 or not all(fields):
            raise CoverageError(f"{EXCLUSION_FILE.name}:{number}: expected WHERE | CODE | REASON")
        where, code, reason = fields
        rules.append(dict(where=where, code=code, reason=reason, line=number, points=0))
    return rules


def order_tests(tests):
    """Put the first top-level test of each build first, so that the long builds start at once."""
    first = []
    for prefix in TOP_RULES:
        match = next((t for t in tests if t["rule"].startswith(prefix)), None)
        if match is not None:
            first.append(match)
    return first + [t for t in tests if t not in first]


def run_tests(tests, known, args, cov_dir):
    """Run the tests of every build in one pool and print a line for each."""
    os.environ.update(COV_ENGINES=str(args.engines), COV_STREAM_ENGINES=str(args.stream_engines),
                      COV_BUILD_DIR=str((cov_dir / "builds").resolve()))
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for t in tests:
            runner = argparse.Namespace(build_dir=str(cov_dir), variant=t["build"], sim="coverage")
            futures.append(pool.submit(run_one, dict(t, known=t["known"] or t["name"] in known),
                                       runner))
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            if result["passed"]:
                word = "KNOWN-PASS" if result["known"] else "PASS"
                note = ""
            else:
                word = "KNOWN-FAIL" if result["known"] else "FAIL"
                reason = known.get(result["name"], "a known issue of the test list") \
                    if result["known"] else result["reason"]
                note = f", {reason}, log {result['log']}"
            print(f"{word:10} {result['build']:6} {result['name']} ({result['seconds']:.1f} s{note})",
                  flush=True)
            results[result["name"]] = result
    return results


def parse_point(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, sep, value = item.partition("\x02")
        if not sep:
            raise CoverageError(f"unreadable coverage key {key!r}")
        fields[name] = value
    return fields


def read_points(path):
    points = []
    lines = Path(path).read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path} is not a coverage file")
    for number, raw in enumerate(lines[1:], 2):
        match = POINT_LINE.match(raw)
        if not match:
            raise CoverageError(f"{path}:{number}: unreadable line")
        points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def span_lines(point):
    """Source lines of a line point, from its S field (17-18,20) or its line."""
    text = point.get("S")
    if not text:
        return [int(point["l"])]
    lines = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


class Source:
    def __init__(self):
        self.cache = {}
        self.spans = {}

    def lines(self, path):
        if path not in self.cache:
            full = ROOT / path
            if not full.exists():
                raise CoverageError(f"source {path} of a coverage point is missing")
            self.cache[path] = full.read_text(errors="replace").splitlines()
        return self.cache[path]

    def line(self, path, number):
        text = self.lines(path)
        if not 1 <= number <= len(text):
            raise CoverageError(f"{path}:{number}: no such line")
        return text[number - 1].strip()


def function_span(source, path, name):
    """Lines of the function NAME in path, from its header to its endfunction."""
    if (path, name) not in source.spans:
        source.spans[(path, name)] = find_function(source.lines(path), name)
    return source.spans[(path, name)]


def find_function(lines, name):
    header = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    for start, text in enumerate(lines, 1):
        if header.search(text):
            for end in range(start, len(lines) + 1):
                if re.search(r"\bendfunction\b", lines[end - 1]):
                    return range(start, end + 1)
    return range(0)


def excluded_by(rules, source, path, module, line, code):
    for rule in rules:
        where = rule["where"]
        if where.startswith("module "):
            if module != where.split()[1]:
                continue
        elif not fnmatch.fnmatch(path, where):
            continue
        if rule["code"].startswith("function "):
            if line in function_span(source, path, rule["code"].split()[1]):
                return rule
        elif rule["code"] == "*" or rule["code"] in code:
            return rule
    return None


def summarize(points, measured, rules, source):
    # Sum every point over instances and builds, keyed by its place in the source.
    merged = {}
    groups = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "covergroup":
            name = fields.get("h", "")
            groups[name] += count
            continue
        if kind not in ("line", "branch"):
            continue
        path = fields.get("f", "")
        if path not in measured:
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        if key not in merged:
            module = fields.get("page", "").partition("/")[2]
            merged[key] = dict(fields=fields, module=module, count=0)
        merged[key]["count"] += count

    stats = defaultdict(lambda: dict(lines=set(), lines_hit=set(), branches=0, branches_hit=0,
                                     excluded=0))
    missed = []
    for (path, line, _, kind, place), entry in sorted(merged.items()):
        unit = unit_of(path)
        code = source.line(path, line)
        rule = excluded_by(rules, source, path, entry["module"], line, code)
        if rule is not None:
            rule["points"] += 1
            stats[unit]["excluded"] += 1
            continue
        hit = entry["count"] > 0
        if kind == "branch":
            stats[unit]["branches"] += 1
            stats[unit]["branches_hit"] += hit
            if not hit:
                missed.append(f"{path}:{line} branch {place}: {code}")
        else:
            for number in span_lines(entry["fields"]):
                stats[unit]["lines"].add((path, number))
                if hit:
                    stats[unit]["lines_hit"].add((path, number))
            if not hit:
                missed.append(f"{path}:{line} {place}: {code}")
    return stats, groups, missed


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(stats, groups, missed, rules, title, out):
    text = []
    text.append(f"Coverage of the RTL, {title}, and unit builds")
    text.append("")
    text.append(f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    total = dict(lines=0, lines_hit=0, branches=0, branches_hit=0, excluded=0)
    for unit in sorted(stats):
        s = stats[unit]
        lines, lines_hit = len(s["lines"]), len(s["lines_hit"])
        text.append(f"{unit:<10} {lines_hit:>7}/{lines:<7} {percent(lines_hit, lines):>6.1f} "
                    f"{s['branches_hit']:>7}/{s['branches']:<7} "
                    f"{percent(s['branches_hit'], s['branches']):>6.1f} {s['excluded']:>9}")
        total["lines"] += lines
        total["lines_hit"] += lines_hit
        total["branches"] += s["branches"]
        total["branches_hit"] += s["branches_hit"]
        total["excluded"] += s["excluded"]
    line_pct = percent(total["lines_hit"], total["lines"])
    branch_pct = percent(total["branches_hit"], total["branches"])
    text.append(f"{'total':<10} {total['lines_hit']:>7}/{total['lines']:<7} {line_pct:>6.1f} "
                f"{total['branches_hit']:>7}/{total['branches']:<7} {branch_pct:>6.1f} "
                f"{total['excluded']:>9}")
    text.append("")
    text.append("Exclusions")
    for rule in rules:
        state = f"{rule['points']} points" if rule["points"] else "matched nothing"
        text.append(f"  {rule['where']} | {rule['code']}: {state}. {rule['reason']}")
    text.append("")
    text.append("Covergroup bins")
    for name in sorted(groups):
        text.append(f"  {'hit ' if groups[name] else 'MISS'} {name} ({groups[name]})")
    text.append("")
    text.append(f"Points not hit ({len(missed)})")
    text.extend(f"  {m}" for m in missed)
    out.write_text("\n".join(text) + "\n")

    # Console: the table, the missed bins and the verdict
    for line in text[:text.index("Exclusions")]:
        print(line)
    misses = [name for name in sorted(groups) if not groups[name]]
    print(f"covergroup bins: {len(groups) - len(misses)} of {len(groups)} hit"
          + (f", missed: {', '.join(misses)}" if misses else ""))
    unused = [r for r in rules if not r["points"]]
    for rule in unused:
        print(f"exclusion line {rule['line']} matched nothing: {rule['where']} | {rule['code']}")
    below = [unit for unit in sorted(stats)
             if percent(len(stats[unit]["lines_hit"]), len(stats[unit]["lines"])) < TARGET
             or percent(stats[unit]["branches_hit"], stats[unit]["branches"]) < TARGET]
    if below:
        print(f"units below the {TARGET:.0f}% target: {', '.join(below)}")
    met = line_pct >= TARGET and branch_pct >= TARGET
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, target {TARGET:.0f}% "
          f"{'met' if met else 'NOT MET'}; report in {out}")
    return met


def parse_build(text):
    name, sep, path = text.partition("=")
    if not sep or not name or not path:
        raise argparse.ArgumentTypeError(f"expected NAME=LIST, not {text!r}")
    return name, path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", action="append", type=parse_build, required=True,
                        metavar="NAME=LIST", help="a build and its test list, in order")
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--engines", type=int, required=True,
                        help="engines of the mm top-level build")
    parser.add_argument("--stream-engines", type=int, required=True,
                        help="engines of the stream top-level build")
    parser.add_argument("--merge", required=True, help="command that merges coverage files")
    parser.add_argument("--build-allowance", type=int, default=3600,
                        help="seconds added to each test's time-out for a shared build")
    parser.add_argument("--only", help="comma-separated test names")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of an earlier run")
    args = parser.parse_args()

    cov_dir = Path(args.build_dir) / "coverage"
    cov_dir.mkdir(parents=True, exist_ok=True)
    builds = [name for name, _ in args.build]
    status = 0
    try:
        known = read_known()
        rules = read_exclusions()

        # A test of a later list with the rule and seed of an earlier one runs once.
        chosen = []
        seen_runs = {}
        for build, list_path in args.build:
            tests = read_list(list_path)
            if args.only:
                wanted = set(args.only.split(","))
                tests = [t for t in tests if t["name"] in wanted]
            shared = 0
            for t in tests:
                reason = next((r for p, r in SKIPPED_RULES.items() if fnmatch.fnmatch(t["rule"], p)),
                              None)
                if reason:
                    print(f"SKIPPED    {build:6} {t['name']} ({reason})")
                elif (t["rule"], t["seed"]) in seen_runs:
                    shared += 1
                else:
                    seen_runs[(t["rule"], t["seed"])] = build
                    chosen.append(dict(t, build=build, timeout=t["timeout"] + args.build_allowance))
            if shared:
                print(f"coverage: {shared} tests of {list_path} run once, with the same rule and "
                      f"seed, under an earlier list")
        names = [t["name"] for t in chosen]
        duplicates = sorted({n for n in names if names.count(n) > 1})
        if duplicates:
            raise CoverageError(f"test names used by two builds: {', '.join(duplicates)}")
        if not chosen:
            raise CoverageError("no test to run")
        chosen = order_tests(chosen)

        if not args.report_only:
            results = run_tests(chosen, known, args, cov_dir)
            failed = [r for r in results.values() if not r["passed"]]
            unexpected = [r for r in failed if not r["known"]]
            print(f"{len(results) - len(failed)} passed, {len(failed)} failed"
                  + (f" ({len(failed) - len(unexpected)} of them known)" if failed else ""))
            if unexpected:
                status = 1
            passed = {name for name, r in results.items() if r["passed"]}
        else:
            # An earlier run's verdict, read back from each test's log
            passed = set()
            for t in chosen:
                log = cov_dir / t["build"] / "tests" / t["name"] / "run.log"
                text = log.read_text(errors="replace") if log.exists() else ""
                if re.search(r"^TEST PASSED\s*$", text, re.MULTILINE) and \
                        not re.search(r"^TEST FAILED", text, re.MULTILINE):
                    passed.add(t["name"])

        data = []
        for t in chosen:
            if t["name"] not in passed:
                continue
            path = cov_dir / t["build"] / "tests" / t["name"] / "coverage.dat"
            if not path.exists():
                print(f"coverage: {t['name']} passed but left no coverage data")
                status = 1
                continue
            data.append(path)
        if not data:
            raise CoverageError("no coverage data")

        tag = "_".join(builds)
        merged = cov_dir / f"{tag}.dat"
        merge = shlex.split(args.merge) + [str(merged)] + [str(p) for p in data]
        if subprocess.call(merge, stdout=subprocess.DEVNULL) != 0 or not merged.exists():
            raise CoverageError("merging the coverage data failed")

        # The measured RTL is every file of the builds run, each point summed
        # over the builds that compile it.
        measured = set()
        for build in builds:
            measured |= set(rtl_files(ROOT / "rtl" / f"jsd_{build}.f"))
        points = read_points(merged)
        stats, groups, missed = summarize(points, measured, rules, Source())
        if not stats:
            raise CoverageError("the merged data holds no point of the RTL")
        if not args.only:
            seen = {fields.get("f", "") for fields, _ in points}
            for path in sorted(measured - seen):
                # Only procedural code carries points, so a module of bare
                # instances and assigns may have none.
                text = (ROOT / path).read_text()
                if re.search(r"^\s*module\b", text, re.MULTILINE) and \
                        re.search(r"\b(always\w*|initial)\b", text):
                    print(f"coverage: no test elaborated {path}")
                    status = 1
        if not groups and any(t["rule"].startswith("top_") for t in chosen):
            raise CoverageError("the merged data holds no covergroup bin of the top-level tests")
        engines = {"mm": args.engines, "stream": args.stream_engines}
        title = ", ".join(f"{b} top with {engines.get(b, '?')} engines" for b in builds)
        report(stats, groups, missed, rules, title, cov_dir / f"{tag}_report.txt")
        stamps = sorted((cov_dir / "builds").glob("*/built"))
        if stamps:
            seconds = {p.parent.name: int(p.read_text().split()[0]) for p in stamps}
            tops = []
            for top in ("jsd_tb_top", "jsd_tb_stream_top"):
                built = [v for k, v in seconds.items() if k.startswith(top + "_")]
                if built:
                    tops.append(f"{top} {max(built)} s")
            print(f"coverage: {len(seconds)} builds took {sum(seconds.values())} s together"
                  + (f", the top levels {', '.join(tops)}" if tops else ""))
    except (OSError, ListError, CoverageError, ValueError, KeyError) as error:
        print(f"coverage: {error}")
        return 1
    return status


if __name__ == "__main__":
    sys.exit(main())
