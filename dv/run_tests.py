#!/usr/bin/env python3
"""Run the tests of one list and print one line per test and a summary."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

PASS_LINE = re.compile(r"^TEST PASSED\s*$", re.MULTILINE)
FAIL_LINE = re.compile(r"^TEST FAILED", re.MULTILINE)
NAME = re.compile(r"^[A-Za-z0-9_.-]+$")


class ListError(Exception):
    pass


def read_list(path):
    tests = []
    names = set()
    section = ""
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line, _, comment = raw.partition("#")
        line = line.strip()
        if not line:
            # A comment line between tests gives the reason of every known
            # issue below it, up to the next blank line.
            if not raw.strip():
                section = ""
            elif tests:
                section = comment.strip()
            continue
        fields = line.split()
        where = f"{path}:{number}"
        if len(fields) not in (4, 5):
            raise ListError(f"{where}: expected NAME RULE SEED TIMEOUT [known]")
        name, rule, seed, timeout = fields[:4]
        known = len(fields) == 5
        if known and fields[4] != "known":
            raise ListError(f"{where}: the fifth column may only be 'known'")
        if known and not (comment.strip() or section):
            raise ListError(f"{where}: a known issue needs its reason in a comment")
        if not NAME.match(name) or not NAME.match(rule):
            raise ListError(f"{where}: bad test or rule name")
        if not seed.isdigit() or not timeout.isdigit() or int(timeout) == 0:
            raise ListError(f"{where}: seed and timeout must be whole numbers")
        if name in names:
            raise ListError(f"{where}: test {name} is listed twice")
        names.add(name)
        tests.append(dict(name=name, rule=rule, seed=seed, timeout=int(timeout), known=known))
    return tests


def run_one(test, args):
    test_dir = Path(args.build_dir) / args.variant / "tests" / test["name"]
    test_dir.mkdir(parents=True, exist_ok=True)
    log_path = test_dir / "run.log"

    # The child make gets no jobserver of ours.
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = [
        "make", "--no-print-directory", test["rule"],
        f"VARIANT={args.variant}", f"BUILD_DIR={args.build_dir}", f"SIM={args.sim}",
        f"TEST={test['name']}", f"SEED={test['seed']}", f"TEST_DIR={test_dir}",
    ]
    start = time.monotonic()
    reason = None
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, start_new_session=True)
        try:
            code = process.wait(timeout=test["timeout"])
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            reason = f"timed out after {test['timeout']} s"
    seconds = time.monotonic() - start

    text = log_path.read_text(errors="replace")
    if reason is None:
        if code != 0:
            reason = f"exit code {code}"
        elif FAIL_LINE.search(text):
            reason = "printed TEST FAILED"
        elif not PASS_LINE.search(text):
            reason = "no TEST PASSED line"
    return dict(test, passed=reason is None, reason=reason, seconds=seconds, log=str(log_path))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True)
    parser.add_argument("--variant", required=True)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--sim", default="default")
    parser.add_argument("--only", help="comma-separated test names")
    args = parser.parse_args()

    try:
        tests = read_list(args.list)
    except (OSError, ListError) as error:
        print(f"test list: {error}")
        print("0 passed, 1 failed")
        return 1
    if args.only:
        wanted = set(args.only.split(","))
        missing = wanted - {t["name"] for t in tests}
        if missing:
            print(f"not in {args.list}: {', '.join(sorted(missing))}")
            print("0 passed, 1 failed")
            return 1
        tests = [t for t in tests if t["name"] in wanted]
    if not tests:
        print(f"{args.list} lists no test")
        print("0 passed, 1 failed")
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, t, args) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            if result["passed"]:
                word = "KNOWN-PASS" if result["known"] else "PASS"
                note = ", passes but is listed as a known issue" if result["known"] else ""
            else:
                word = "KNOWN-FAIL" if result["known"] else "FAIL"
                note = f", {result['reason']}, log {result['log']}"
            print(f"{word:10} {result['name']} ({result['seconds']:.1f} s{note})", flush=True)

    passed = sum(r["passed"] for r in results)
    failed = len(results) - passed
    unexpected = sum(not r["passed"] and not r["known"] for r in results)
    known_failed = failed - unexpected
    if known_failed:
        print(f"{known_failed} of the failures are known issues and do not fail the run")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
