#!/usr/bin/env python3
"""Build a testbench for coverage once per configuration, then run one test."""

import argparse
import fcntl
import hashlib
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path


def parse_param(text):
    name, _, value = text.partition("=")
    if not name or not value:
        raise SystemExit(f"cov_run: bad parameter '{text}'")
    return name, value.strip('"')


# The build key holds the text of every source, so that a changed file gets a
# build of its own instead of an earlier one under the same names.
def source_files(sources):
    files = []
    pending = list(sources)
    while pending:
        item = pending.pop(0)
        if item == "-f" and pending:
            listed = Path(pending.pop(0))
            files.append(listed)
            for raw in listed.read_text().splitlines():
                line = raw.split("//", 1)[0].strip()
                if line.startswith("-f "):
                    pending[:0] = ["-f", line[3:].strip()]
                elif line and not line.startswith(("+", "-", "#")):
                    files.append(Path(line))
        elif item.startswith("-I"):
            files.extend(sorted(Path(item[2:]).glob("*.svh")))
        elif not item.startswith("-"):
            files.append(Path(item))
    return files


def source_digest(sources):
    digest = hashlib.sha1()
    for path in source_files(sources):
        digest.update(str(path).encode() + b"\0")
        digest.update(path.read_bytes() if path.is_file() else b"missing")
    return digest.digest()


# The first test that needs a build makes it under a lock while the others
# wait. A failed build leaves no stamp, so the next test tries again.
def build(args, build_dir, params, sources):
    stamp = build_dir / "built"
    log_path = build_dir / "build.log"
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists():
            return
        command = shlex.split(args.build_command) + [
            "-j", str(args.build_jobs), "-Mdir", str(build_dir / "obj"),
            "--top-module", args.top,
        ] + [f"-G{name}={value}" for name, value in params] + sources
        start = time.monotonic()
        with open(log_path, "w") as log:
            log.write(" ".join(shlex.quote(c) for c in command) + "\n")
            log.flush()
            code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL)
        seconds = time.monotonic() - start
        if code != 0:
            sys.stdout.write(log_path.read_text(errors="replace")[-20000:])
            raise SystemExit(f"cov_run: build of {args.top} failed ({code}), log {log_path}")
        stamp.write_text(f"{seconds:.0f}\n")
        print(f"cov_run: built {args.top} in {seconds:.0f} s", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--builds", required=True, help="folder of the shared builds")
    parser.add_argument("--build-command", required=True)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--top-build-jobs", type=int, default=4,
                        help="compile jobs of the top-level build, the longest of the run")
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--default-param", action="append", default=[],
                        help="TOP:NAME=VALUE, used when the test does not set NAME")
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--rand-reset", choices=["0", "1", "2"], default="2",
                        help="start of every variable: 0, all ones (1) or random from the seed (2)")
    parser.add_argument("rest", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    # Sources and file lists follow --, and plusargs of the test among them.
    rest = args.rest[1:] if args.rest[:1] == ["--"] else args.rest
    sources = [a for a in rest if not a.startswith("+")]
    plusargs = [a for a in rest if a.startswith("+")]

    # The top-level testbenches take their test file as a plusarg here, so
    # that every test of a build shares one model.
    top_level = args.top in ("jsd_tb_top", "jsd_tb_stream_top")
    params = []
    for text in args.param:
        name, value = parse_param(text)
        if top_level and name == "TEST_FILE":
            plusargs.append(f"+test={value}")
        else:
            params.append((name, value))
    for text in args.default_param:
        top, _, assignment = text.partition(":")
        name, value = parse_param(assignment)
        if top == args.top and name not in {n for n, _ in params}:
            params.append((name, value))
    params.sort()

    key = "\n".join([args.build_command, args.top] + [f"{n}={v}" for n, v in params] + sources)
    digest = hashlib.sha1(key.encode() + source_digest(sources)).hexdigest()[:12]
    build_dir = Path(args.builds) / f"{args.top}_{digest}"
    if top_level:
        args.build_jobs = args.top_build_jobs
    build(args, build_dir, params, sources)

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    if data.exists():
        data.unlink()
    command = [str(build_dir / "obj" / f"V{args.top}"), f"+verilator+seed+{args.seed}",
               f"+verilator+rand+reset+{args.rand_reset}", f"+verilator+coverage+file+{data}"] + plusargs
    print(" ".join(shlex.quote(c) for c in command), flush=True)
    os.execv(command[0], command)


if __name__ == "__main__":
    main()
