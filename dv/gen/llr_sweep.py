#!/usr/bin/env python3
"""LLR accuracy of the block against the floating-point exhaustive max-log reference."""

import argparse
import json
import sys
from pathlib import Path

GEN_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(GEN_DIR))
sys.path.insert(0, str(GEN_DIR.parent / "model"))

from gen_test import Generator, ScenarioError  # noqa: E402
from jsd_exhaustive import float_maxlog  # noqa: E402
from jsd_model import job_inputs  # noqa: E402

WORKLOADS = [("4x4 16-QAM", 4, 16), ("3x3 64-QAM", 3, 64)]
SNRS = [0, 3, 6, 9, 12]
CLIP = 127


def scenario(channels, vectors, snrs):
    """Scenario lines and the (workload, SNR) of each job."""
    lines = []
    points = []
    for name, nt, order in WORKLOADS:
        for snr in snrs:
            lines.append(f"job nt={nt} nr={nt} qam={order} out=llr budget=inf clip={CLIP} "
                         f"nsc={channels * vectors} reuse={vectors} snr={snr}")
            points.append((name, snr))
    return lines, points


def signed(byte):
    return byte - 256 if byte & 0x80 else byte


# PREPARE

def prepare(args):
    directory = Path(args.dir)
    directory.mkdir(parents=True, exist_ok=True)
    snrs = [int(text) for text in args.snrs.split(",")] if args.snrs else SNRS
    lines, points = scenario(args.channels, args.vectors, snrs)
    generator = Generator(args.seed, lines)
    try:
        text = generator.run()
    except ScenarioError as error:
        print(f"llr_sweep: {error}", file=sys.stderr)
        return 1
    (directory / "test.tst").write_text(text)

    jobs = []
    for (name, snr), job in zip(points, generator.jobs):
        desc = job.desc
        matrices, records = job_inputs(desc, generator.mem.read)
        reference = []
        for sc, (y, sigma) in enumerate(records):
            units = sigma * 2.0 ** -(desc.llr_shift + 18)
            reference.append(float_maxlog(matrices[sc // desc.reuse], y, desc.stream_qam, units))
        jobs.append(dict(workload=name, snr=snr, o_addr=desc.o_addr,
                         record_bytes=desc.out_record_bytes, nsc=desc.nsc, clip=desc.clip,
                         model=list(job.result.out_bytes), reference=reference))
    (directory / "reference.json").write_text(json.dumps(dict(seed=args.seed, jobs=jobs)))
    vectors = sum(job["nsc"] for job in jobs)
    print(f"llr_sweep: {len(jobs)} jobs, {vectors} vectors, "
          f"{sum(job['nsc'] * job['record_bytes'] for job in jobs)} bits")
    return 0


# CHECK

def read_dump(path):
    """Bytes written by the block, from the memory's dump of committed write beats."""
    written = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 3:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        addr, strobe, data = (int(field, 16) for field in fields)
        for lane in range(16):
            if strobe >> lane & 1:
                written[addr + lane] = data >> (8 * lane) & 0xFF
    return written


def compare(reference, written):
    """Figures per workload and SNR, and the misses, of one run."""
    points = {}
    misses = []
    unwritten = 0
    model_differs = 0
    for job in reference["jobs"]:
        key = f"{job['workload']}|{job['snr']}"
        count = points.setdefault(key, dict(vectors=0, bits=0, compared=0, hits=0, worst=0.0))
        count["vectors"] += job["nsc"]
        count["bits"] += job["nsc"] * job["record_bytes"]
        for sc in range(job["nsc"]):
            for bit, ideal in enumerate(job["reference"][sc]):
                offset = sc * job["record_bytes"] + bit
                addr = job["o_addr"] + offset
                if addr not in written:
                    unwritten += 1
                    continue
                if written[addr] != job["model"][offset]:
                    model_differs += 1
                value = signed(written[addr])
                limit = job["clip"]
                if abs(value) >= limit and abs(ideal) >= limit:
                    continue
                count["compared"] += 1
                error = abs(value - max(-limit, min(limit, ideal)))
                count["worst"] = max(count["worst"], error)
                if error <= 1:
                    count["hits"] += 1
                else:
                    misses.append(dict(seed=reference["seed"], workload=job["workload"],
                                       snr=job["snr"], sc=sc, bit=bit, value=value,
                                       reference=ideal))
    return dict(points=points, misses=misses, unwritten=unwritten, model_differs=model_differs)


def add(total, count):
    for field in ("vectors", "bits", "compared", "hits"):
        total[field] += count[field]
    total["worst"] = max(total["worst"], count["worst"])


def report(figures, limit):
    """Print the figures per workload and SNR and the misses; True when the run passes."""
    workloads = {}
    for key, count in figures["points"].items():
        name, snr = key.split("|")
        workloads.setdefault(name, []).append((int(snr), count))
    passed = figures["unwritten"] == 0 and figures["model_differs"] == 0 and bool(workloads)
    for name, _, _ in WORKLOADS:
        if name not in workloads:
            continue
        total = dict(vectors=0, bits=0, compared=0, hits=0, worst=0.0)
        for snr, count in sorted(workloads[name]):
            add(total, count)
            rate = 100.0 * count["hits"] / count["compared"] if count["compared"] else 0.0
            print(f"{name} at {snr:2d} dB: {count['hits']} of {count['compared']} unclipped LLRs "
                  f"within 1 LSB ({rate:.2f}%), {count['bits']} bits of {count['vectors']} vectors, "
                  f"largest error {count['worst']:.2f} LSB")
        compared = total["compared"]
        rate = 100.0 * total["hits"] / compared if compared else 0.0
        print(f"{name}: {total['hits']} of {compared} unclipped LLRs within 1 LSB ({rate:.2f}%), "
              f"{total['bits']} bits of {total['vectors']} vectors, largest error "
              f"{total['worst']:.2f} LSB")
        passed = passed and compared > 0 and rate >= limit

    misses = sorted(figures["misses"], key=lambda m: (m["workload"], m["snr"], m["seed"], m["sc"],
                                                      m["bit"]))
    for miss in misses:
        print(f"  miss {miss['workload']} at {miss['snr']} dB, seed {miss['seed']}, subcarrier "
              f"{miss['sc']}, byte {miss['bit']}: {miss['value']} against "
              f"{miss['reference']:.2f}")
    if not misses:
        print("  no misses")
    if figures["unwritten"]:
        print(f"{figures['unwritten']} output bytes were not written")
    if figures["model_differs"]:
        print(f"{figures['model_differs']} output bytes differ from the model")
    return passed


def check(args):
    directory = Path(args.dir)
    try:
        reference = json.loads((directory / "reference.json").read_text())
        written = read_dump(directory / "writes.txt")
    except (OSError, ValueError) as error:
        print(f"llr_sweep: {error}")
        print("TEST FAILED")
        return 1
    figures = compare(reference, written)
    (directory / "figures.json").write_text(json.dumps(figures))
    passed = report(figures, args.limit)
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


# MERGE

def merge(args):
    """Sum the figures of several runs, each of which must have been checked."""
    merged = dict(points={}, misses=[], unwritten=0, model_differs=0)
    seeds = set()
    for name in args.dirs:
        path = Path(name) / "figures.json"
        try:
            figures = json.loads(path.read_text())
            seed = json.loads((Path(name) / "reference.json").read_text())["seed"]
        except (OSError, ValueError, KeyError) as error:
            print(f"llr_sweep: {error}")
            print("TEST FAILED")
            return 1
        if seed in seeds:
            print(f"llr_sweep: {name} repeats seed {seed}")
            print("TEST FAILED")
            return 1
        seeds.add(seed)
        for key, count in figures["points"].items():
            add(merged["points"].setdefault(key, dict(vectors=0, bits=0, compared=0, hits=0,
                                                      worst=0.0)), count)
        merged["misses"].extend(figures["misses"])
        merged["unwritten"] += figures["unwritten"]
        merged["model_differs"] += figures["model_differs"]
    print(f"llr_sweep: {len(args.dirs)} runs, seeds {', '.join(str(s) for s in sorted(seeds))}")
    passed = report(merged, args.limit)
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    first = commands.add_parser("prepare")
    first.add_argument("dir")
    first.add_argument("--seed", type=int, default=1)
    first.add_argument("--channels", type=int, default=2, help="channels per job")
    first.add_argument("--vectors", type=int, default=4, help="subcarriers per channel")
    first.add_argument("--snrs", help="comma-separated SNRs in dB (default 0,3,6,9,12)")
    second = commands.add_parser("check")
    second.add_argument("dir")
    second.add_argument("--limit", type=float, default=99.0)
    third = commands.add_parser("merge")
    third.add_argument("dirs", nargs="+")
    third.add_argument("--limit", type=float, default=99.0)
    args = parser.parse_args()
    return dict(prepare=prepare, check=check, merge=merge)[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
