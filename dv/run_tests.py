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

NAME = re.compile(r"^[A-Za-z0-9_.-]+$")


class ListError(Exception):
    pass


def read_list(path, only=None):
    tests = {}
    section = ""
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line, _, comment = raw.partition("#")
        fields = line.split()
        # A comment line between tests gives the reason of every known issue
        # below it, up to the next blank line.
        if not fields:
            section = comment.strip() if raw.strip() and tests else ""
            continue
        where = f"{path}:{number}"
        if len(fields) not in (4, 5):
            raise ListError(f"{where}: expected NAME RULE SEED TIMEOUT [known]")
        if fields[4:] not in ([], ["known"]):
            raise ListError(f"{where}: the fifth column may only be 'known'")
        name, rule, seed, timeout = fields[:4]
        known = len(fields) == 5
        if known and not (comment.strip() or section):
            raise ListError(f"{where}: a known issue needs its reason in a comment")
        if not NAME.match(name) or not NAME.match(rule):
            raise ListError(f"{where}: bad test or rule name")
        if not seed.isdigit() or not timeout.isdigit() or int(timeout) == 0:
            raise ListError(f"{where}: seed and timeout must be whole numbers")
        if name in tests:
            raise ListError(f"{where}: test {name} is listed twice")
        tests[name] = dict(name=name, rule=rule, seed=seed, timeout=int(timeout), known=known)
    missing = set(only.split(",")) - set(tests) if only else set()
    if missing:
        raise ListError(f"not in {path}: {', '.join(sorted(missing))}")
    return [t for t in tests.values() if not only or t["name"] in only.split(",")]


def failure(text):
    if re.search(r"^TEST FAILED", text, re.MULTILINE):
        return "printed TEST FAILED"
    return None if re.search(r"^TEST PASSED\s*$", text, re.MULTILINE) else "no TEST PASSED line"


def run_one(test, build_dir, sim, cwd="."):
    test_dir = Path(build_dir) / test["variant"] / "tests" / test["name"]
    log_path = Path(cwd) / test_dir / "run.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)

    # The child make gets no jobserver of ours.
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = ["make", "--no-print-directory", test["rule"], f"VARIANT={test['variant']}",
               f"BUILD_DIR={build_dir}", f"SIM={sim}", f"TEST={test['name']}",
               f"SEED={test['seed']}", f"TEST_DIR={test_dir}"]
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, start_new_session=True, cwd=cwd)
        try:
            code = process.wait(timeout=test["timeout"])
            reason = f"exit code {code}" if code else failure(log_path.read_text(errors="replace"))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            reason = f"timed out after {test['timeout']} s"
    return dict(test, passed=reason is None, reason=reason, seconds=time.monotonic() - start,
                log=str(test_dir / "run.log"))


def note(result):
    """The figures and reason that follow a test's verdict."""
    if not result["passed"]:
        return f"{result['seconds']:.1f} s, {result.get('why') or result['reason']}, log {result['log']}"
    known = ", passes but is listed as a known issue" if result["known"] else ""
    return f"{result['seconds']:.1f} s{known}"


def run_all(tests, jobs, build_dir, sim):
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        futures = [pool.submit(run_one, t, build_dir, sim) for t in tests]
        for r in (future.result() for future in concurrent.futures.as_completed(futures)):
            results.append(r)
            word = ("KNOWN-" if r["known"] else "") + ("PASS" if r["passed"] else "FAIL")
            print(f"{word:10} {r.get('label', r['name'])} ({note(r)})", flush=True)
    return results


# The last line is read by CI, and only a failure that is not a known issue
# fails the run.
def summary(results):
    failed = [r for r in results if not r["passed"]]
    unexpected = [r for r in failed if not r["known"]]
    known = len(failed) - len(unexpected)
    if known:
        print(f"{known} of the failures are known issues and do not fail the run")
    print(f"{len(results) - len(failed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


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
        tests = read_list(args.list, args.only)
        if not tests:
            raise ListError(f"{args.list} lists no test")
    except (OSError, ListError) as error:
        print(f"test list: {error}\n0 passed, 1 failed")
        return 1
    tests = [dict(t, variant=args.variant) for t in tests]
    return summary(run_all(tests, args.jobs, args.build_dir, args.sim))


if __name__ == "__main__":
    sys.exit(main())
