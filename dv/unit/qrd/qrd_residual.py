#!/usr/bin/env python3
"""QR residual ||QR - HP||_F / ||H||_F of the R and Q^H that jsd_qrd produced.

Usage: qrd_residual.py CASES OUTPUTS [--limit-log2 -12]

CASES is the file of qrd_cases.py, OUTPUTS the lines the testbench wrote for
every matrix it received. R is taken at 2^(E-1) and Q^H at 2^16 times the
scale of H. A matrix with H = 0 has no residual and is counted apart. The
check fails when a matrix of the cases has no output line, or when the
worst residual is above the limit.
"""
import argparse
import sys

import numpy as np


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def read_cases(path):
    matrices = []
    nt = nr = 0
    with open(path) as cases:
        for line in cases:
            fields = line.split()
            if not fields or fields[0] in ("#", "j", "x", "z"):
                continue
            if fields[0] == "m":
                nt, nr = int(fields[1], 16), int(fields[2], 16)
            elif fields[0] == "h":
                words = [int(word, 16) for word in fields[1:]]
                H = np.zeros((nr, nt), dtype=complex)
                for j in range(nt):
                    for i in range(nr):
                        word = words[j * nr + i]
                        H[i, j] = complex(signed16(word & 0xFFFF), signed16(word >> 16))
                matrices.append(H)
    return matrices


def read_outputs(path):
    outputs = []
    with open(path) as lines:
        for line in lines:
            fields = [int(value) for value in line.split()[1:]]
            nt, nr, exponent = fields[1:4]
            perm = fields[4:4 + nt]
            values = iter(fields[4 + nt:])
            R = np.zeros((nt, nt), dtype=complex)
            for i in range(nt):
                for j in range(i, nt):
                    R[i, j] = complex(next(values), next(values))
            QH = np.zeros((nt, nr), dtype=complex)
            for i in range(nt):
                for a in range(nr):
                    QH[i, a] = complex(next(values), next(values))
            outputs.append((nt, nr, exponent, perm, R, QH))
    return outputs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases")
    parser.add_argument("outputs")
    parser.add_argument("--limit-log2", type=int, default=-12)
    args = parser.parse_args()

    matrices = read_cases(args.cases)
    try:
        outputs = read_outputs(args.outputs)
    except (OSError, ValueError, StopIteration) as error:
        print(f"cannot read the outputs: {error}")
        print("TEST FAILED")
        return 1
    if len(outputs) != len(matrices):
        print(f"{len(outputs)} outputs for {len(matrices)} matrices")
        print("TEST FAILED")
        return 1

    worst = 0.0
    worst_index = None
    zero = 0
    for index, (H, (nt, nr, exponent, perm, R, QH)) in enumerate(zip(matrices, outputs)):
        if H.shape != (nr, nt) or sorted(perm) != list(range(nt)):
            print(f"matrix {index}: shape or permutation of the output is wrong")
            print("TEST FAILED")
            return 1
        norm = np.linalg.norm(H)
        if norm == 0:
            zero += 1
            continue
        Q = QH.conj().T / 2.0 ** 16
        product = Q @ (R / 2.0 ** (exponent - 1))
        residual = np.linalg.norm(product - H[:, perm]) / norm
        if residual > worst:
            worst, worst_index = residual, index

    limit = 2.0 ** args.limit_log2
    print(f"QR residual: worst {worst:.3e} (2^{np.log2(worst) if worst else float('-inf'):.2f}) "
          f"on matrix {worst_index}, limit 2^{args.limit_log2}, {len(matrices) - zero} matrices, "
          f"{zero} zero matrices without a residual")
    if worst > limit:
        print("QR residual above the limit")
        print("TEST FAILED")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
