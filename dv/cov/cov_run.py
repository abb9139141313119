#!/usr/bin/env python3
"""Build a testbench for coverage once per configuration, then run one test."""

import argparse
import fcntl
import hashlib
import os
import re
import resource
import shlex
import subprocess
import time
from pathlib import Path


def parse_param(text):
    name, _, value = text.partition("=")
    if not name or not value:
        raise SystemExit(f"cov_run: bad parameter '{text}'")
    return name, value.strip('"')


# The build key holds the text of every source, so that a changed file gets a
# build of its own instead of an earlier one under the same names.
def source_digest(sources):
    digest = hashlib.sha1()
    pending = list(sources)
    while pending:
        item = pending.pop(0)
        files = [] if item.startswith("-") else [Path(item)]
        if item == "-f" and pending:
            files = [Path(pending.pop(0))]
            for raw in files[0].read_text().splitlines():
                line = raw.split("//", 1)[0].strip()
                if line.startswith("-f "):
                    pending[:0] = ["-f", line[3:].strip()]
                elif line and not line.startswith(("+", "-", "#")):
                    files.append(Path(line))
        elif item.startswith("-I"):
            files = sorted(Path(item[2:]).glob("*.svh"))
        for path in files:
            text = path.read_bytes() if path.is_file() else b"missing"
            digest.update(str(path).encode() + b"\0" + text)
    return digest.digest()


# A testbench parameter that is also read by plusarg_setting() can be set by a
# plusarg of its name. Only whole numbers are passed that way.
SETTING = re.compile(r'\bplusarg_setting\(\s*"(\w+)"')
WHOLE_NUMBER = re.compile(r"^-?\d+$")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
STRING = re.compile(r'"(?:\\.|[^"\\])*"')


def run_time_names(top, sources):
    """Parameters of the testbench top that a plusarg of the same name sets."""
    header = re.compile(rf"^\s*module\s+{re.escape(top)}\b", re.MULTILINE)
    for item in sources:
        path = Path(item)
        if path.suffix in (".sv", ".v") and path.is_file():
            code = COMMENT.sub(" ", path.read_text(errors="replace"))
            if header.search(code):
                return {name for name in set(SETTING.findall(code)) if only_through_setting(name, code, top)}
    return set()


# A parameter that the code also reads directly would keep its default when
# the plusarg sets another value, so it stays a build parameter. Its name may
# appear in its declaration and once in each plusarg_setting() call.
def only_through_setting(name, code, top):
    calls = len(re.findall(rf'\bplusarg_setting\(\s*"{name}"', code))
    code = STRING.sub(" ", code)
    uses = len(re.findall(rf"\b{name}\b", code))
    declared = len(re.findall(rf"\bparameter\b[^,;)=]*\b{name}\s*=", code))
    if uses > declared + calls:
        print(f"cov_run: {top} reads {name} directly as well, so it stays a build parameter", flush=True)
        return False
    return True


def build(command, build_dir, top):
    log_path = build_dir / "build.log"
    log_path.write_text(shlex.join(command) + "\n")
    start, before = time.monotonic(), resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(log_path, "a") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    seconds = time.monotonic() - start
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
    if code != 0:
        print(log_path.read_text(errors="replace")[-20000:], end="")
        raise SystemExit(f"cov_run: build of {top} failed ({code}), log {log_path}")
    (build_dir / "built").write_text(f"{seconds:.0f} {cpu:.0f}\n")
    print(f"cov_run: built {top} in {seconds:.0f} s, {cpu:.0f} s of CPU", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--builds", required=True, help="folder of the shared builds")
    parser.add_argument("--build-command", required=True)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--top-build-jobs", type=int, default=4, help="jobs of a top-level build")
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
    sources, plusargs = [a for a in rest if a[:1] != "+"], [a for a in rest if a[:1] == "+"]

    # The top-level testbenches take their test file as a plusarg here, so
    # that every test of a build shares one model.
    top_level = args.top in ("jsd_tb_top", "jsd_tb_stream_top")
    params = dict(parse_param(text) for text in args.param)
    if top_level and "TEST_FILE" in params:
        plusargs.append(f"+test={params.pop('TEST_FILE')}")

    # Parameters that the testbench can take at run time leave the build key,
    # so that tests which differ only in them share one build.
    for name in sorted(run_time_names(args.top, sources) & params.keys()):
        if WHOLE_NUMBER.match(params[name]):
            plusargs.append(f"+{name}={params.pop(name)}")
    for top, _, assignment in (text.partition(":") for text in args.default_param):
        if top == args.top:
            params.setdefault(*parse_param(assignment))
    params = [f"{name}={value}" for name, value in sorted(params.items())]

    key = "\n".join([args.build_command, args.top] + params + sources)
    digest = hashlib.sha1(key.encode() + source_digest(sources)).hexdigest()[:12]
    build_dir = Path(args.builds) / f"{args.top}_{digest}"
    build_dir.mkdir(parents=True, exist_ok=True)

    # The first test that needs a build makes it under a lock while the others
    # wait. A failed build leaves no stamp, so the next test tries again.
    with open(build_dir / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (build_dir / "built").exists():
            jobs = args.top_build_jobs if top_level else args.build_jobs
            build(shlex.split(args.build_command) + ["-j", str(jobs), "-Mdir", str(build_dir / "obj"),
                  "--top-module", args.top] + [f"-G{p}" for p in params] + sources, build_dir, args.top)

    data = Path(args.work) / "coverage.dat"
    data.parent.mkdir(parents=True, exist_ok=True)
    data.unlink(missing_ok=True)
    command = [str(build_dir / "obj" / f"V{args.top}"), f"+verilator+seed+{args.seed}",
               f"+verilator+rand+reset+{args.rand_reset}", f"+verilator+coverage+file+{data}"] + plusargs
    print(shlex.join(command), flush=True)
    os.execv(command[0], command)


if __name__ == "__main__":
    main()
