#!/usr/bin/env python3
"""Channel matrices, end-of-job markers and expected sorted QR for the jsd_qrd testbench.

Usage: qrd_cases.py OUT [--seed N] [--mode mix|rate4|rate8] [--count N]

Every matrix is written in the record format of dv/model/dump_qrd.py, with
expected values from the model's sorted_qr. Two tags are added:

  j JOB SLOT      job and slot of the matrix record that follows
  x JOB SLOT      an end-of-job marker of job JOB

The last line is "z RECORDS", matrices and markers together. Matrices whose
working array leaves 28 bits in the model are not written and are counted in
a comment line.
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from dump_qrd import corner_matrices, write_record  # noqa: E402
from jsd_model import QrBoundError  # noqa: E402
from jsd_stimulus import random_channel  # noqa: E402


def shape_sweep(rng):
    # every legal shape at a few scales
    for nt in range(1, 9):
        for nr in range(nt, 9):
            for amplitude in (20000, 3000, 200):
                yield random_channel(rng, nr, nt, amplitude)


def special_matrices(rng):
    # small 8x8 channels with components about 32
    for _ in range(6):
        yield random_channel(rng, 8, 8, 32)

    # full-scale samples with no clamping in the generator
    for nt, nr in ((8, 8), (4, 4), (2, 8), (8, 8)):
        yield [[(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(nt)]
               for _ in range(nr)]

    # zero and near-singular columns at every position
    for nt in (2, 4, 8):
        for column in range(nt):
            H = random_channel(rng, nt, nt, 5000)
            near = rng.random() < 0.5
            for row in H:
                row[column] = (rng.randint(-1, 1), rng.randint(-1, 1)) if near else (0, 0)
            yield H

    # two equal columns, an almost rank-deficient pair
    for nt in (2, 3, 8):
        H = random_channel(rng, 8, nt, 4000)
        for row in H:
            row[nt - 1] = row[0]
        yield H
        H = random_channel(rng, nt, nt, 4000)
        for row in H:
            row[nt - 1] = (row[0][0] + rng.randint(-2, 2), row[0][1] + rng.randint(-2, 2))
        yield H


def random_matrices(rng, count):
    for _ in range(count):
        nt = rng.randint(1, 8)
        nr = rng.randint(nt, 8)
        yield random_channel(rng, nr, nt, rng.choice([25, 300, 2000, 8000, 30000]))


def main():
    parser = argparse.ArgumentParser(description="sorted QR cases for the jsd_qrd testbench")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=("mix", "rate4", "rate8"), default="mix")
    parser.add_argument("--count", type=int, default=100)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    if args.mode == "mix":
        matrices = (list(corner_matrices(rng)) + list(shape_sweep(rng)) + list(special_matrices(rng))
                    + list(random_matrices(rng, args.count)))
    else:
        size = 4 if args.mode == "rate4" else 8
        matrices = [random_channel(rng, size, size, rng.choice([300, 3000, 20000]))
                    for _ in range(args.count)]

    records = 0
    skipped = 0
    job = rng.randrange(64)
    left_in_job = rng.randint(1, 6)
    with open(args.out, "w") as out:
        out.write(f"# sorted QR cases, mode {args.mode}, seed {args.seed}\n")
        for H in matrices:
            # Markers go between jobs only in the mixed run, so the rate
            # runs see back-to-back matrices.
            if args.mode == "mix" and left_in_job == 0:
                out.write(f"x {job:x} {rng.randrange(64):x}\n")
                records += 1
                job = (job + 1) % 64
                left_in_job = rng.randint(1, 6)
            try:
                lines = []

                class Capture:
                    def write(self, text):
                        lines.append(text)

                write_record(Capture(), H)
            except QrBoundError:
                skipped += 1
                continue
            out.write(f"j {job:x} {rng.randrange(64):x}\n")
            out.write("".join(lines))
            records += 1
            left_in_job -= 1
        if args.mode == "mix":
            out.write(f"x {job:x} {rng.randrange(64):x}\n")
            records += 1
        out.write(f"# {skipped} matrices left 28 bits in the model and were not written\n")
        out.write(f"z {records:x}\n")
    print(f"{args.out}: {records} records, {skipped} matrices skipped")


if __name__ == "__main__":
    main()
