#!/usr/bin/env python3
"""Find search vectors for the look-ahead cases of the model self-test.

Usage: lookahead_cases.py [--seed N] [--tries N]

Each finder draws random vectors until the model's trace shows its case
and prints the vector as a Python literal. test_model.py keeps the
printed vectors as fixed cases and checks every property again with the
functions below.
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from jsd_exhaustive import fixed_point_exhaustive  # noqa: E402
from jsd_model import METRIC_MAX, q_h_y, search, sorted_qr  # noqa: E402
from jsd_stimulus import (channel_amplitude, noise_power, random_channel, random_levels,  # noqa: E402
                          received, symbols_of)


# TRACE HELPERS

def entries(trace, nt):
    """Visits grouped by level entry, as (level, [visits]) in entry order, and
    the index of every visit's entry."""
    groups = [(nt, [])]
    current = {nt: 0}
    owner = []
    for visit in trace:
        owner.append(current[visit.level])
        groups[current[visit.level]][1].append(visit)
        if visit.outcome == "descend":
            current[visit.level - 1] = len(groups)
            groups.append((visit.level - 1, []))
    return groups, owner


def cuts_of(visits, count):
    """Diagonal cut, in-phase limit and quadrature limit after the visits."""
    cut = {"D": count, "I": count, "Q": count}
    for visit in visits:
        if visit.probe_over:
            rank_i, rank_q = visit.probe
            cut[visit.probe_phase] = min(cut[visit.probe_phase], max(rank_i, rank_q))
    return cut["D"], cut["I"], cut["Q"]


def outside(cuts, rank_i, rank_q):
    cut_d, cut_i, cut_q = cuts
    return rank_i >= cut_i or rank_q >= cut_q or (rank_i >= cut_d and rank_q >= cut_d)


def probes_of(visits):
    return [(visit.probe, visit.probe_over) for visit in visits if visit.probe is not None]


# A CUT MADE AT THE LAST PAIR OF A DIAGONAL

def last_pair_shown(case):
    """Index of the entry where (0,1) probes (1,1) over in a 16-QAM level, or None."""
    result = run(case, lookahead=True)
    for index, (level, visits) in enumerate(entries(result.trace, len(case["ybar"]))[0]):
        if case["codes"][level - 1] != 2:
            continue
        pairs = [(visit.rank_i, visit.rank_q) for visit in visits]
        for position, visit in enumerate(visits):
            if (visit.rank_i, visit.rank_q) == (0, 1) and visit.probe == (1, 1) and visit.probe_over:
                # the level must go on to diagonal 2 and would visit (1,1) without the cut
                if any(rank_i + rank_q == 2 for rank_i, rank_q in pairs[position + 1:]):
                    return index
    return None


def find_last_pair(rng, tries):
    for _ in range(tries):
        c = rng.randint(200, 3000)
        case = dict(R=[[(c, 0)]], ybar=[(rng.randint(-4 * c, 4 * c), rng.randint(-4 * c, 4 * c))],
                    codes=[2], perm=[0], hard=False, C=rng.randint(1, 4000))
        if last_pair_shown(case) is not None:
            plain = run(case, lookahead=False)
            if (1, 1) in [(visit.rank_i, visit.rank_q) for visit in plain.trace]:
                return case
    return None


# CUTS OF AN EARLIER ENTRY

def reentry_shown(case):
    """(level, earlier entry, ML entry, ML pair ranks) where an earlier entry's cuts
    cover the pair that the ML path takes at that level, or None."""
    nt = len(case["ybar"])
    result = run(case, lookahead=True)
    groups, owner = entries(result.trace, nt)
    ml_entry = {}
    path = [None] * nt
    for visit, index in zip(result.trace, owner):
        level = visit.level
        if visit.outcome in ("descend", "leaf") and visit.levels == result.x_levels[level - 1] \
                and path[level:] == result.x_levels[level:]:
            ml_entry[level] = (index, visit.rank_i, visit.rank_q)
        if visit.outcome == "descend":
            path[level - 1] = visit.levels
    for level, (index, rank_i, rank_q) in ml_entry.items():
        count = 1 << case["codes"][level - 1]
        for earlier in range(index):
            if groups[earlier][0] == level and outside(cuts_of(groups[earlier][1], count), rank_i, rank_q):
                return level, earlier, index, (rank_i, rank_q)
    return None


def find_reentry(rng, tries):
    codes = [3, 3, 3]
    for _ in range(tries):
        H = random_channel(rng, 3, 3, channel_amplitude(codes))
        y = received(rng, H, symbols_of(random_levels(rng, codes), codes),
                     noise_power(H, codes, rng.choice([0, 2, 4, 6])))
        qr = sorted_qr(H)
        ybar = q_h_y(qr.QH, y, qr.exponent)
        case = dict(R=qr.R, ybar=ybar, codes=[codes[stream] for stream in qr.perm], perm=qr.perm,
                    hard=True, C=METRIC_MAX)
        if reentry_shown(case) is not None:
            return case
    return None


# BOTH AXIS PHASES START FROM T

AXIS_PROBES = [((4, 4), True), ((2, 2), True), ((1, 1), False), ((4, 0), False), ((6, 0), False),
             ((7, 0), False)]


def axis_shown(case):
    """Probes of the first 64-QAM entry that starts with AXIS_PROBES, or None."""
    result = run(case, lookahead=True)
    for level, visits in entries(result.trace, len(case["ybar"]))[0]:
        probes = probes_of(visits)
        if case["codes"][level - 1] == 3 and probes[:len(AXIS_PROBES)] == AXIS_PROBES \
                and len(probes) > len(AXIS_PROBES):
            return probes
    return None


def find_axis(rng, tries):
    for _ in range(tries):
        c = rng.randint(20, 400)
        edge = 7 * c
        ybar = [(rng.randint(-edge, edge), rng.choice([-1, 1]) * rng.randint(edge, 40 * edge))]
        case = dict(R=[[(c, 0)]], ybar=ybar, codes=[3], perm=[0], hard=False,
                    C=rng.randint(1, 20000))
        if axis_shown(case) is not None:
            return case
    return None


# COMMON

def run(case, lookahead, budget=None):
    return search(case["R"], case["ybar"], case["codes"], budget, case["hard"], case["C"],
                  case["perm"], trace=True, lookahead=lookahead)


def matches_exhaustive(case, result):
    reference = fixed_point_exhaustive(case["R"], case["ybar"], case["codes"], case["perm"])
    if result.x_levels != reference.x_levels or result.lam_ml != reference.lam_ml:
        return False
    if case["hard"]:
        return True
    ceiling = min(METRIC_MAX, reference.lam_ml + case["C"])
    return result.lam_bar == [[min(value, ceiling) for value in level] for level in reference.lam_bar]


def main():
    parser = argparse.ArgumentParser(description="find the look-ahead cases of the model self-test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tries", type=int, default=20000)
    args = parser.parse_args()

    missing = 0
    for name, finder in (("LAST_PAIR_CASE", find_last_pair), ("REENTRY_CASE", find_reentry),
                         ("AXIS_CASE", find_axis)):
        case = finder(random.Random(args.seed), args.tries)
        if case is None:
            print(f"{name}: no case in {args.tries} tries")
            missing += 1
            continue
        agrees = matches_exhaustive(case, run(case, lookahead=True))
        print(f"{name} = {case!r}")
        print(f"{name} agrees with the exhaustive search: {agrees}")
        missing += not agrees
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
