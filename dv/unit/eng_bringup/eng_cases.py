#!/usr/bin/env python3
"""Write engine bring-up vectors as packed load beats and expected result beats.

Usage: eng_cases.py OUT --mode MODE [--seed N] [--count N]

Expected values come from the transaction-level model (dv/model). The file
starts with the vector count. Each vector is a line "V LOADS RESULTS VISITS"
followed by LOADS jsd_load_t beats and RESULTS jsd_res_t beats in hex, with
engine, context, tag and job left at 0 for the testbench to fill in.
"""
import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from dump_eng import Case, corner_cases, random_case  # noqa: E402
from jsd_model import METRIC_MAX, reciprocal, search  # noqa: E402

NT_MAX = 8
R_W = 18
YBAR_W = 28
HDR_W = 24 + 4 + 1 + 1 + 11 + 1 + 8 * 3 + 6 + 6
LEVEL_W = NT_MAX * 2 * R_W + 1 + 16 + 6 + 2 * YBAR_W + 3
LOAD_W = 4 + 2 + 2 + 1 + 1 + HDR_W + 2 * LEVEL_W
LANE_W = 25
RES_W = 6 + 6 + 1 + 1 + 1 + 3 + 24 + NT_MAX * 2 * 6 + 16 * LANE_W


def pack(fields):
    value = 0
    for field, width in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def recip_within_contract(rng, diagonal, skew):
    zero, mant, shift = reciprocal(diagonal)
    if zero or not skew:
        return zero, mant, shift
    # Any mantissa whose relative error stays below 2^-12 is legal.
    exact = (1 << shift) / diagonal
    low = max(1 << 15, int(exact * (1 - 2 ** -12)) + 1)
    high = min((1 << 16) - 1, int(exact * (1 + 2 ** -12)))
    return 0, rng.choice([low, high, rng.randint(low, high)]) if low <= high else mant, shift


def level_fields(case, row, recip):
    nt = len(case.ybar)
    if row >= nt:
        return pack([(0, LEVEL_W)])
    fields = []
    for col in reversed(range(NT_MAX)):
        re, im = case.R[row][col] if col < nt else (0, 0)
        fields += [(im, R_W), (re, R_W)]
    fields += [(recip[row][0], 1), (recip[row][1], 16), (recip[row][2], 6)]
    fields += [(case.ybar[row][1], YBAR_W), (case.ybar[row][0], YBAR_W), (case.codes[row], 3)]
    return pack(fields)


def load_beats(case, recip):
    nt = len(case.ybar)
    unbounded = case.budget is None
    perm = [case.perm[k] if k < nt else 0 for k in range(NT_MAX)]
    hdr = pack([(case.C, 24), (nt, 4), (case.hard, 1), (unbounded, 1),
                (0 if unbounded else case.budget, 11), (0, 1)]
               + [(perm[k], 3) for k in reversed(range(NT_MAX))] + [(0, 6), (0, 6)])
    beats = []
    pairs = (nt + 1) // 2
    for m in range(pairs):
        beats.append(pack([(0, 4), (0, 2), (m, 2), (m == 0, 1), (m == pairs - 1, 1), (hdr, HDR_W),
                           (level_fields(case, 2 * m + 1, recip), LEVEL_W),
                           (level_fields(case, 2 * m, recip), LEVEL_W)]))
    return beats


def result_beats(case, result):
    nt = len(case.ybar)
    bits = []
    if not case.hard:
        for per_level in result.lam_bar:
            bits += per_level
    count = 1 if case.hard else (len(bits) + 15) // 16
    xml = []
    for k in reversed(range(NT_MAX)):
        p_i, p_q = result.x_levels[k] if k < nt else (0, 0)
        xml += [(p_i, 6), (p_q, 6)]
    beats = []
    for beat in range(count):
        lanes = []
        for lane in reversed(range(16)):
            pos = 16 * beat + lane
            if pos < len(bits):
                lanes += [(bits[pos] == METRIC_MAX, 1), (bits[pos] - result.lam_ml, 24)]
            else:
                lanes += [(0, 1), (0, 24)]
        beats.append(pack([(0, 6), (0, 6), (0, 1), (beat == 0, 1), (beat == count - 1, 1), (beat, 3),
                           (result.lam_ml, 24)] + xml + lanes))
    return beats


def lattice_case(rng, mode):
    """Random R and ybar on the lattice, with small, zero and full-scale diagonals."""
    if mode == "small":
        nt = rng.choice([1, 2])
        codes = [rng.choice([1, 2]) for _ in range(nt)]
    elif mode == "mid":
        nt = rng.randint(1, 4)
        codes = [rng.choice([1, 2, 3]) for _ in range(nt)]
    else:
        nt = rng.randint(1, 8)
        codes = [rng.randint(1, 6) for _ in range(nt)]
    edge = mode == "edge"
    R = [[(0, 0)] * nt for _ in range(nt)]
    for i in range(nt):
        for j in range(i, nt):
            if i == j:
                c = rng.randint(1, 1 << rng.randint(4, 16))
                if edge and rng.random() < 0.5:
                    c = rng.choice([1, 2, 3, 4, 5, 7, 8, 15, 16, 17, (1 << 17) - 1, 1 << 16])
                if rng.random() < (0.1 if edge else 0.03):
                    c = 0
                R[i][j] = (c, 0)
            else:
                span = (1 << 17) - 1 if edge and rng.random() < 0.3 else 1 << 15
                R[i][j] = (rng.randint(-span, span), rng.randint(-span, span))
    x = [(2 * rng.randrange(1 << c) - ((1 << c) - 1), 2 * rng.randrange(1 << c) - ((1 << c) - 1))
         for c in codes]
    noise = 1 << rng.randint(4, 27 if edge else 14)
    ybar = []
    for i in range(nt):
        re = sum(R[i][j][0] * x[j][0] - R[i][j][1] * x[j][1] for j in range(i, nt))
        im = sum(R[i][j][0] * x[j][1] + R[i][j][1] * x[j][0] for j in range(i, nt))
        re += rng.randint(-noise, noise)
        im += rng.randint(-noise, noise)
        limit = 1 << (YBAR_W - 1)
        ybar.append((max(-limit, min(limit - 1, re)), max(-limit, min(limit - 1, im))))
    hard = rng.random() < 0.3
    budget = None if rng.random() < 0.4 else rng.randint(nt, 64)
    if budget is None and 2 * sum(codes) > 12:
        budget = rng.choice([nt, rng.randint(nt, 300), 1024])
    C = rng.choice([METRIC_MAX, rng.randint(0, 1 << 20), rng.randint(0, 5000)])
    perm = list(range(nt))
    rng.shuffle(perm)
    return Case(R, ybar, perm, codes, budget, hard, C)


def main():
    parser = argparse.ArgumentParser(description="engine bring-up vectors")
    parser.add_argument("out")
    parser.add_argument("--mode", choices=["small", "mid", "full", "edge", "model"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    if args.mode == "model":
        cases = list(corner_cases(rng)) + [random_case(rng) for _ in range(args.count)]
    else:
        cases = [lattice_case(rng, args.mode) for _ in range(args.count)]

    lines = [str(len(cases))]
    visits = 0
    for case in cases:
        skew = args.mode in ("edge", "model")
        recip = [recip_within_contract(rng, case.R[k][k][0], skew) for k in range(len(case.ybar))]
        result = search(case.R, case.ybar, case.codes, case.budget, case.hard, case.C, case.perm)
        loads = load_beats(case, recip)
        results = result_beats(case, result)
        visits += result.visits
        lines.append(f"V {len(loads)} {len(results)} {result.visits}")
        lines += [f"{beat:0{(LOAD_W + 3) // 4}x}" for beat in loads]
        lines += [f"{beat:0{(RES_W + 3) // 4}x}" for beat in results]
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"{args.out}: {len(cases)} vectors, {visits} visits")


if __name__ == "__main__":
    main()
