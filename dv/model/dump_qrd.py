#!/usr/bin/env python3
"""Write channel matrices and their expected sorted QR for the jsd_qrd testbench.

Usage: dump_qrd.py OUT [--seed N] [--count N]

The file holds one record per matrix. Every line starts with a one-letter
tag, and every number is hexadecimal without a prefix. The lines of one
record come in this order:

  m NT NR                 shape of the matrix
  h W0 W1 ...             the nr x nt words of H in column-major order
                          (word j*nr+i is row i, column j), 8 digits each,
                          real part in [15:0]
  e E                     matrix exponent
  p P0 ... P(nt-1)        perm, the stream at level k+1 in position k
  s MASK                  singular flags, bit k for level k+1
  r V ...                 R row by row, nt x nt values including the zeros
                          below the diagonal, 9 digits each, the 36-bit
                          value {im[17:0], re[17:0]} of jsd_rval_t
  q V ...                 Q^H row by row, nt x nr values, 9 digits each,
                          {im[17:0], re[17:0]} of jsd_qval_t

The last line of the file is "z COUNT". Lines starting with # are comments.
Expected values come from the transaction-level model.
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from jsd_model import sorted_qr  # noqa: E402
from jsd_stimulus import channel_amplitude, random_channel  # noqa: E402


def packed(value, width):
    mask = (1 << width) - 1
    return (value[1] & mask) << width | (value[0] & mask)


def word(sample):
    return packed(sample, 16)


def corner_matrices(rng):
    yield [[(0, 0)]]
    yield [[(-32768, -32768)] * 8 for _ in range(8)]
    yield [[(32767, -32768) if (i + j) % 2 else (-32768, 32767) for j in range(8)] for i in range(8)]
    yield [[(1, 0)]]
    yield [[(0, 0)] * 4 for _ in range(4)]

    # zero and near-zero columns, equal norms, small 8x8 at 4096-QAM
    zero = random_channel(rng, 4, 3, 2000)
    for row in zero:
        row[1] = (0, 0)
    yield zero
    tiny = random_channel(rng, 8, 8, 3000)
    tiny[0][5] = (3, -2)
    for row in tiny[1:]:
        row[5] = (0, 0)
    yield tiny
    column = [(rng.randint(-900, 900), rng.randint(-900, 900)) for _ in range(4)]
    yield [[column[i]] * 4 for i in range(4)]
    yield random_channel(rng, 8, 8, 32)
    yield random_channel(rng, 8, 1, 20000)
    identity = [[(0, 0)] * 6 for _ in range(6)]
    for i in range(6):
        identity[i][i] = (1000, 0)
    yield identity


def random_matrices(rng, count):
    for _ in range(count):
        nt = rng.randint(1, 8)
        nr = rng.randint(nt, 8)
        codes = [rng.randint(1, 6) for _ in range(nt)]
        amplitude = channel_amplitude(codes) * rng.choice([0.25, 0.5, 1.0, 2.0])
        yield random_channel(rng, nr, nt, amplitude)


def write_record(out, H):
    qr = sorted_qr(H)
    nr, nt = len(H), len(H[0])
    out.write(f"m {nt:x} {nr:x}\n")
    out.write("h " + " ".join(f"{word(H[i][j]):08x}" for j in range(nt) for i in range(nr)) + "\n")
    out.write(f"e {qr.exponent:x}\n")
    out.write("p " + " ".join(f"{stream:x}" for stream in qr.perm) + "\n")
    mask = sum(1 << k for k, flag in enumerate(qr.singular) if flag)
    out.write(f"s {mask:02x}\n")
    out.write("r " + " ".join(f"{packed(qr.R[i][j], 18):09x}" for i in range(nt) for j in range(nt)) + "\n")
    out.write("q " + " ".join(f"{packed(qr.QH[i][a], 18):09x}" for i in range(nt) for a in range(nr)) + "\n")


def main():
    parser = argparse.ArgumentParser(description="sorted QR vectors for the jsd_qrd testbench")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    written = 0
    with open(args.out, "w") as out:
        out.write(f"# sorted QR vectors, seed {args.seed}\n")
        for H in list(corner_matrices(rng)) + list(random_matrices(rng, args.count)):
            write_record(out, H)
            written += 1
        out.write(f"z {written:x}\n")
    print(f"{args.out}: {written} matrices")


if __name__ == "__main__":
    main()
