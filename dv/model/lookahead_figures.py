#!/usr/bin/env python3
"""Mean visits per vector and LLR accuracy with the look-ahead off and on.

Usage: lookahead_figures.py [--seed N] [--vectors N] [--jobs N] [--out FILE]

Every vector is searched with an unbounded budget with the look-ahead off
and on, and the script fails when the two results differ or the look-ahead
makes more visits. The same vectors searched at budget 32 give the share of
unclipped LLRs within 1 LSB of the floating-point max-log reference.
"""
import argparse
import os
import random
import sys
from multiprocessing import Pool

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from jsd_exhaustive import float_maxlog_many  # noqa: E402
from jsd_model import run_job  # noqa: E402
from llr_accuracy import WORKLOADS, make_job, score  # noqa: E402

SNRS = list(range(0, 13, 2))
BOUNDED = 32
PER_CHANNEL = 10


def same(first, second):
    return (first.x_levels, first.lam_ml, first.lam_bar) == (second.x_levels, second.lam_ml, second.lam_bar)


def channel(task):
    """One channel of PER_CHANNEL vectors at one SNR; sums per setting."""
    seed, name, nt, code, snr, index = task
    rng = random.Random(f"{seed} {name} {snr} {index}")
    desc, read_mem, H, ys, codes, units = make_job(rng, nt, code, snr, PER_CHANNEL, 0.5)
    sums = {"vectors": len(ys), "errors": []}

    plain = run_job(desc.to_words(), read_mem)
    desc.lookahead = 1
    probing = run_job(desc.to_words(), read_mem)
    sums["visits_off"] = sum(vector.visits for vector in plain.vectors)
    sums["visits_on"] = sum(vector.visits for vector in probing.vectors)
    sums["probes_on"] = sum(vector.result.probes for vector in probing.vectors)
    for off, on in zip(plain.vectors, probing.vectors):
        if not same(off.result, on.result) or off.record != on.record:
            sums["errors"].append(f"{name} {snr} dB channel {index} vector {off.sc}: results differ")
        if on.visits > off.visits:
            sums["errors"].append(f"{name} {snr} dB channel {index} vector {off.sc}: "
                                  f"{on.visits} visits on, {off.visits} off")

    references = float_maxlog_many(H, ys, codes, units)
    desc.budget = BOUNDED
    for lookahead in (0, 1):
        desc.lookahead = lookahead
        job = run_job(desc.to_words(), read_mem)
        compared, hits = score(job, references, snr, [])
        sums[f"compared_{lookahead}"] = compared
        sums[f"hits_{lookahead}"] = hits
    return name, snr, sums


def add(total, part):
    for key, value in part.items():
        total[key] = total.get(key, 0 if key != "errors" else []) + value


def table(totals):
    rows = []
    header = ("workload", "SNR dB", "vectors", "visits off", "visits on", "saved %", "probes on",
              f"LLR off % (b={BOUNDED})", f"LLR on % (b={BOUNDED})")
    for name, _, _ in WORKLOADS:
        for snr in SNRS + ["all"]:
            if snr == "all":
                part = {}
                for each in SNRS:
                    add(part, totals[name, each])
            else:
                part = totals[name, snr]
            vectors = part["vectors"]
            off = part["visits_off"] / vectors
            on = part["visits_on"] / vectors
            rows.append((name, str(snr), str(vectors), f"{off:.1f}", f"{on:.1f}",
                         f"{100 * (off - on) / off:.2f}", f"{part['probes_on'] / vectors:.1f}",
                         f"{100 * part['hits_0'] / part['compared_0']:.2f}",
                         f"{100 * part['hits_1'] / part['compared_1']:.2f}"))
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip() for row in rows]
    lines.append(rule)
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="look-ahead figures of the model")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors", type=int, default=1000, help="vectors per workload and SNR")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--out", help="file for the table")
    args = parser.parse_args()

    channels = -(-args.vectors // PER_CHANNEL)
    tasks = [(args.seed, name, nt, code, snr, index)
             for name, nt, code in WORKLOADS for snr in SNRS for index in range(channels)]
    totals = {(name, snr): {} for name, _, _ in WORKLOADS for snr in SNRS}
    with Pool(max(1, args.jobs)) as pool:
        for name, snr, sums in pool.imap_unordered(channel, tasks, chunksize=2):
            add(totals[name, snr], sums)

    errors = [error for part in totals.values() for error in part["errors"]]
    text = table(totals)
    text += (f"\nUnbounded budget for the visits, budget {BOUNDED} for the LLR shares, "
             f"{channels * PER_CHANNEL} vectors per workload and SNR, seed {args.seed}.\n")
    print(text, end="")
    if args.out:
        with open(args.out, "w") as out:
            out.write(text)
    for error in errors[:20]:
        print(f"FAIL {error}")
    if errors:
        print(f"FAIL lookahead_figures ({len(errors)} vectors)")
        return 1
    print("PASS lookahead_figures: results identical and visits never higher on every vector")
    return 0


if __name__ == "__main__":
    sys.exit(main())
