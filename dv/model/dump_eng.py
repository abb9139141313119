#!/usr/bin/env python3
"""Write search vectors and their expected results for the engine testbench.

Usage: dump_eng.py OUT [--seed N] [--count N] [--check] [--lookahead off|alternate|on]

The file holds one record per vector. Every line starts with a one-letter
tag, and every number is hexadecimal without a prefix. Values per level go
level 1 first. The lines of one record come in this order:

  v NT HARD UNBOUNDED BUDGET C   header; BUDGET is 0 when UNBOUNDED is 1,
                                 C is the metric clip of the vector
  o LOOKAHEAD                    1 when the search makes the look-ahead
                                 probe, the descriptor bit of the same name
  a P0 ... P(nt-1)               perm, the stream at level k+1 in position k
  k Q1 ... Qnt                   QAM code per level
  r V ...                        R row by row, nt x nt values including the
                                 zeros below the diagonal, 9 digits each,
                                 {im[17:0], re[17:0]} of jsd_rval_t
  c Z M S ...                    per level the reciprocal of the diagonal:
                                 zero flag, mantissa, shift (a test input
                                 within the slot contract; the result must
                                 not depend on it)
  y V ...                        ybar per level, 14 digits each,
                                 {im[27:0], re[27:0]} of jsd_yval_t
  x PI PQ ...                    expected ML PAM levels per level
  m LAM                          expected ML metric
  l V ...                        soft mode only, one value per bit in the
                                 order of the result bus (level 1 first,
                                 bit b-1 first within a level), 7 digits
                                 each, {no_counter, delta[23:0]} of
                                 jsd_lane_t; delta is the counter-hypothesis
                                 metric minus the ML metric and no_counter is
                                 set where that metric is MAX; in hard mode
                                 the line is "l" alone
  p VISIT LEVEL RI RQ PI PQ OVER  only when probes are asked for, one line
                                 per look-ahead probe in search order:
                                 the number of the visit that carries it
                                 (1 for the first visit of the vector), its
                                 level, ranks, PAM levels, and 1 when its
                                 metric is over the level radius
  n VISITS                       expected visited node pairs

The last line of the file is "z COUNT". Lines starting with # are comments.
Expected values come from the transaction-level model. With --check every
unbounded vector small enough for the exhaustive search is also checked
against it before it is written. --lookahead sets the bit on no vector, on
every other vector or on all of them.
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from jsd_exhaustive import MAX_POINTS, fixed_point_exhaustive  # noqa: E402
from jsd_model import (METRIC_MAX, clip_metric, q_h_y, reciprocal, search,  # noqa: E402
                       sorted_qr)
from jsd_stimulus import (channel_amplitude, llr_scaling, noise_power, pam_count,  # noqa: E402
                          random_channel, random_levels, received, symbols_of)


class Case:
    def __init__(self, R, ybar, perm, codes_per_level, budget, hard, C, lookahead=False):
        self.R = R
        self.ybar = ybar
        self.perm = perm
        self.codes = codes_per_level
        self.budget = budget
        self.hard = hard
        self.C = C
        self.lookahead = lookahead

    def search(self, trace=False):
        return search(self.R, self.ybar, self.codes, self.budget, self.hard, self.C, self.perm,
                      trace=trace, lookahead=self.lookahead)


def packed(value, width):
    mask = (1 << width) - 1
    return (value[1] & mask) << width | (value[0] & mask)


def channel_case(rng, H, codes, snr_db, budget, hard, clip):
    qr = sorted_qr(H)
    levels = random_levels(rng, codes)
    n0 = noise_power(H, codes, snr_db)
    y = received(rng, H, symbols_of(levels, codes), n0)
    sigma, shift = llr_scaling(n0)
    C = clip_metric(clip, shift, qr.exponent, sigma)
    per_level = [codes[stream] for stream in qr.perm]
    return Case(qr.R, q_h_y(qr.QH, y, qr.exponent), qr.perm, per_level, budget, hard, C)


def exhaustive_size(codes):
    size = 1
    for code in codes:
        size *= pam_count(code) ** 2
    return size


def random_case(rng):
    nt = rng.randint(1, 8)
    nr = rng.randint(nt, 8)
    if rng.random() < 0.5:
        codes = [rng.randint(1, 6)] * nt
    else:
        codes = [rng.randint(1, 6) for _ in range(nt)]
    hard = rng.random() < 0.3
    small = exhaustive_size(codes) <= 1 << 16
    budget = rng.choice([nt, nt + 1, 32, 100, 1024] + ([None] * 2 if small else []))
    H = random_channel(rng, nr, nt, channel_amplitude(codes))
    return channel_case(rng, H, codes, rng.uniform(0, 30), budget, hard, rng.choice([1, 8, 32, 127]))


def corner_cases(rng):
    # staircase level and single streams
    yield Case([[(1000, 0)]], [(-3000, 0)], [0], [2], None, True, METRIC_MAX)
    yield Case([[(1000, 0)]], [(-3000, 0)], [0], [2], None, False, METRIC_MAX)
    yield Case([[(1000, 0)]], [(700, -1500)], [0], [1], None, False, 66)

    # 4096-QAM edges and a zero diagonal
    for ybar in ([(6340, -7200)], [(6110, 6303)], [(-6270, 5000)]):
        for hard in (True, False):
            yield Case([[(100, 0)]], ybar, [0], [6], None, hard, METRIC_MAX)
    yield Case([[(0, 0)]], [(12345, -5)], [0], [6], 64, False, 5000)

    # budget of nt: no counter-hypothesis at all
    R = [[(1000, 0), (100, 50)], [(0, 0), (1200, 0)]]
    yield Case(R, [(-1700, 2900), (400, -1100)], [0, 1], [2, 2], 2, False, METRIC_MAX)
    yield Case(R, [(-1700, 2900), (400, -1100)], [0, 1], [2, 2], 3, False, METRIC_MAX)
    yield Case(R, [(-1700, 2900), (400, -1100)], [1, 0], [2, 2], 2, False, 500)

    # zero column, the test workloads, full size
    H = random_channel(rng, 3, 3, 2000)
    for row in H:
        row[2] = (0, 0)
    yield channel_case(rng, H, [2, 2, 2], 12, None, False, 32)
    for snr in (0, 6, 12):
        H = random_channel(rng, 4, 4, channel_amplitude([2] * 4))
        yield channel_case(rng, H, [2] * 4, snr, 32, False, 12)
        H = random_channel(rng, 3, 3, channel_amplitude([3] * 3))
        yield channel_case(rng, H, [3] * 3, snr, None, False, 12)
    codes = [6, 6, 5, 4, 4, 3, 2, 1]
    H = random_channel(rng, 8, 8, channel_amplitude(codes))
    yield channel_case(rng, H, codes, 30, 1024, False, 127)
    yield channel_case(rng, H, codes, 30, 1024, True, 127)


def set_lookahead(cases, share):
    for number, case in enumerate(cases):
        case.lookahead = share == "on" or (share == "alternate" and number % 2 == 1)


def check_case(case, result):
    if case.budget is not None or exhaustive_size(case.codes) > MAX_POINTS:
        return True
    reference = fixed_point_exhaustive(case.R, case.ybar, case.codes, case.perm)
    if result.x_levels != reference.x_levels or result.lam_ml != reference.lam_ml:
        return False
    if not case.hard:
        ceiling = min(METRIC_MAX, reference.lam_ml + case.C)
        expected = [[min(value, ceiling) for value in level] for level in reference.lam_bar]
        return expected == result.lam_bar
    return True


def check_lookahead(case, result):
    # An unbounded search gives the same result with the look-ahead, in no
    # more visits.
    if not case.lookahead or case.budget is not None:
        return True
    plain = search(case.R, case.ybar, case.codes, None, case.hard, case.C, case.perm)
    return (result.x_levels == plain.x_levels and result.lam_ml == plain.lam_ml
            and result.lam_bar == plain.lam_bar and result.visits <= plain.visits)


def probe_trace(result):
    """Look-ahead probes of a traced search as the fields of the p lines."""
    return [(number, visit.level, visit.probe[0], visit.probe[1], visit.probe_levels[0],
             visit.probe_levels[1], int(visit.probe_over))
            for number, visit in enumerate(result.trace, 1) if visit.probe is not None]


def write_record(out, case, result, probes=None):
    nt = len(case.ybar)
    budget = 0 if case.budget is None else case.budget
    out.write(f"v {nt:x} {int(case.hard):x} {int(case.budget is None):x} {budget:x} {case.C:x}\n")
    out.write(f"o {int(case.lookahead):x}\n")
    out.write("a " + " ".join(f"{stream:x}" for stream in case.perm) + "\n")
    out.write("k " + " ".join(f"{code:x}" for code in case.codes) + "\n")
    out.write("r " + " ".join(f"{packed(case.R[i][j], 18):09x}" for i in range(nt) for j in range(nt)) + "\n")
    recips = [reciprocal(case.R[k][k][0]) for k in range(nt)]
    out.write("c " + " ".join(f"{zero:x} {mant:x} {shift:x}" for zero, mant, shift in recips) + "\n")
    out.write("y " + " ".join(f"{packed(value, 28):014x}" for value in case.ybar) + "\n")
    out.write("x " + " ".join(f"{p_i:x} {p_q:x}" for p_i, p_q in result.x_levels) + "\n")
    out.write(f"m {result.lam_ml:06x}\n")
    lanes = []
    if not case.hard:
        for level in result.lam_bar:
            for value in level:
                lanes.append(int(value == METRIC_MAX) << 24 | (value - result.lam_ml))
    out.write(" ".join(["l"] + [f"{lane:07x}" for lane in lanes]) + "\n")
    for probe in probes or []:
        out.write("p " + " ".join(f"{value:x}" for value in probe) + "\n")
    out.write(f"n {result.visits:x}\n")


def main():
    parser = argparse.ArgumentParser(description="search vectors for the engine testbench")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--lookahead", choices=("off", "alternate", "on"), default="off")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = list(corner_cases(rng)) + [random_case(rng) for _ in range(args.count)]
    set_lookahead(cases, args.lookahead)
    mismatches = 0
    with open(args.out, "w") as out:
        out.write(f"# engine vectors, seed {args.seed}\n")
        for case in cases:
            result = case.search()
            if args.check and not check_case(case, result):
                mismatches += 1
                print(f"model and exhaustive search disagree on vector {cases.index(case)}")
            if args.check and not check_lookahead(case, result):
                mismatches += 1
                print(f"the look-ahead changes the unbounded search of vector {cases.index(case)}")
            write_record(out, case, result)
        out.write(f"z {len(cases):x}\n")
    print(f"{args.out}: {len(cases)} vectors")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
