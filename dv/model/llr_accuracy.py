#!/usr/bin/env python3
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from jsd_exhaustive import float_maxlog_many  # noqa: E402
from jsd_model import Descriptor, run_job, sample_word  # noqa: E402
from jsd_stimulus import (channel_amplitude, llr_scaling, noise_power, random_channel,  # noqa: E402
                          random_levels, received, symbols_of)

WORKLOADS = [("4x4 16-QAM", 4, 2), ("3x3 64-QAM", 3, 3)]
SNRS = [0, 3, 6, 9, 12]
CLIP = 127


def signed(byte):
    return byte - 256 if byte & 0x80 else byte


def make_job(rng, nt, code, snr_db, vectors, lsb, budget=None, lookahead=0):
    """One channel and its vectors as a job image; returns the job's pieces."""
    codes = [code] * nt
    H = random_channel(rng, nt, nt, channel_amplitude(codes))
    n0 = noise_power(H, codes, snr_db)
    sigma, shift = llr_scaling(n0, lsb)
    desc = Descriptor(nt=nt, nr=nt, clip=CLIP, llr_shift=shift, budget=budget, sigma2inv=sigma,
                      nsc=vectors, reuse=vectors, qam=codes, lookahead=lookahead,
                      h_addr=0, y_addr=0x10000, o_addr=0x20000)
    image = {}

    def store(addr, words):
        for index, word in enumerate(words):
            image[addr + 4 * index] = word

    store(0, [sample_word(H[i][j]) for j in range(nt) for i in range(nt)])
    ys = []
    for sc in range(vectors):
        y = received(rng, H, symbols_of(random_levels(rng, codes), codes), n0)
        ys.append(y)
        store(desc.y_addr + desc.y_record_bytes * sc, [sample_word(sample) for sample in y])

    def read_mem(addr, nbytes):
        return b"".join(image.get(addr + offset, 0).to_bytes(4, "little") for offset in range(0, nbytes, 4))

    units = sigma * 2.0 ** -(shift + 18)
    return desc, read_mem, H, ys, codes, units


def score(job, references, snr_db, misses):
    compared = hits = 0
    for vector, reference in zip(job.vectors, references):
        for bit, (byte, ideal) in enumerate(zip(vector.record, reference)):
            # only unclipped LLRs count, and a hit is within 1 LSB
            value = signed(byte)
            if abs(value) >= CLIP:
                continue
            compared += 1
            if abs(value - ideal) <= 1:
                hits += 1
            else:
                misses.append((snr_db, vector.sc, bit, value, ideal))
    return compared, hits


def measure(rng, nt, code, snr_db, vectors, lsb, misses):
    desc, read_mem, H, ys, codes, units = make_job(rng, nt, code, snr_db, vectors, lsb)
    job = run_job(desc.to_words(), read_mem)
    references = float_maxlog_many(H, ys, codes, units)
    return score(job, references, snr_db, misses)


def main():
    parser = argparse.ArgumentParser(
        description="LLR accuracy of the model against a floating-point exhaustive max-log "
                    "reference, 4x4 16-QAM and 3x3 64-QAM at 0 to 12 dB, unbounded budget")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors", type=int, default=10, help="vectors per channel")
    parser.add_argument("--channels", type=int, default=2, help="channels per SNR")
    parser.add_argument("--lsb", type=float, default=0.5, help="LLR of one output LSB")
    parser.add_argument("--limit", type=float, default=99.0)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    passed = True
    for name, nt, code in WORKLOADS:
        compared = hits = 0
        misses = []
        for snr in SNRS:
            for _ in range(args.channels):
                done, good = measure(rng, nt, code, snr, args.vectors, args.lsb, misses)
                compared += done
                hits += good
        rate = 100.0 * hits / compared if compared else 0.0
        print(f"{name}: {hits} of {compared} unclipped LLRs within 1 LSB ({rate:.2f}%)")
        for snr, sc, bit, value, ideal in misses[:10]:
            print(f"  miss at {snr} dB, vector {sc}, bit {bit}: {value} against {ideal:.2f}")
        if len(misses) > 10:
            print(f"  and {len(misses) - 10} more misses")
        passed = passed and compared > 0 and rate >= args.limit
    print("PASS llr_accuracy" if passed else "FAIL llr_accuracy")
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
