#!/usr/bin/env python3
"""Search vectors and their expected results for the jsd_eng unit testbench.

Usage: eng_cases.py OUT [--seed N] [--set SET] [--jitter] [--lookahead off|alternate|on]
                      [--probes]
       eng_cases.py --find l1|l2|l3 OUT [--seed N] [--count N]

Records use the format of dv/model/dump_eng.py, with expected values from
the model's search. The sets:

  small   Nt 1 to 4 at 4-, 16- and 64-QAM, hard and soft, unbounded, budget
          Nt and budget 32, metric clip small and MAX, and the corner cases
          of dump_eng.py (the staircase level, 4096-QAM edges, a zero
          diagonal, budgets that end before a counter-hypothesis exists)
  wide    Nt 5 to 8 and mixed orders up to 4096-QAM, bounded budgets
  edge    4096-QAM edge points at Nt 1 and 2, zero diagonals, and budgets
          that leave some bits of a vector without a counter-hypothesis
  radius  a leaf lowers λ_ML, and the next visit is removed or skipped
          although its metric is within the radius before that leaf
  backtrack  the search climbs two or more levels between two visits
  single  a level whose first pair is removed, which leaves the level no
          other pair
  ties    a metric equal to a radius, or saturated at MAX against a radius
          of MAX
  review  a 2x2 4-QAM case whose second diagonal is reached from below, and
          vectors that climb two levels onto a new diagonal
  masks   an 8x8 vector, then a small soft vector with a pair removed
          between its level radius and λ_ML + C, in turn
  drain   8x8 4096-QAM soft vectors of equal budget, whose results queue at
          the result buffer
  limit   Nt 1 at 4096-QAM with a diagonal of 1 and ybar 307, whose
          staircase reaches diagonal 64 (129 visits in hard output at
          budget 256), and with a zero diagonal and ybar 0, which visits all
          4096 pairs; then soft vectors in which a later leaf replaces x_ML
          at a lower metric
  lookahead  every vector with the look-ahead: both test workloads at 0 to
          12 dB, hard and soft, budgets Nt, 32 and unbounded; Nt 1 to 8 at
          every QAM order, hard and soft, budgets Nt and 32, and unbounded
          where the exhaustive search takes at most 2^16 points; then mixed
          orders at Nt 2 to 8 with budgets Nt, 32 and 1024. The script fails
          unless the probes reach every combination of phase, probe over,
          visited pair removed, and last visit of its diagonal
  l1      16-QAM levels whose visit of (0,1), the last pair of diagonal 1,
          probes (1,1) over the radius after (1,0) probed (2,2) over, with
          (1,0) and (0,1) kept, and whose next visits are (2,0) within the
          radius and one more, where a visit of (1,1) would show; the
          search ends before its budget
  l2      3x3 64-QAM, hard, unbounded, where a pair on the ML path lies
          outside the cuts that the first entry of its level made
  l3      64-QAM levels whose phase D ends at t = 1, whose phase I probes
          (4,0), (6,0) and (7,0) within, and whose phase Q starts with (0,4)

The sets l1, l2 and l3 are the fixed vectors of dv/tests/cases/eng, which
--find wrote, and the script stops if the model's trace of one of them no
longer shows its event. The other sets take the look-ahead bit from
--lookahead: off, on every other vector, or on every vector. --probes adds
the model's probe trace to every record.

With --jitter every reciprocal is replaced by another one within the slot
contract, because the search must not depend on the reciprocal. Every
unbounded vector small enough for the exhaustive search is checked against
it, and the script fails on a disagreement.
"""
import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from dump_eng import (Case, channel_case, check_case, check_lookahead, corner_cases,  # noqa: E402
                      exhaustive_size, probe_trace, set_lookahead, write_record)
from jsd_exhaustive import MAX_POINTS  # noqa: E402
from jsd_model import METRIC_MAX, QAM_BITS, search, symbol_index  # noqa: E402
from jsd_stimulus import channel_amplitude, random_channel  # noqa: E402
from lookahead_cases import AXIS_PROBES, cuts_of, outside  # noqa: E402
from lookahead_cases import entries as level_entries  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases", "eng")

RECIP_TOLERANCE = 2.0 ** -12


def small_set(rng):
    yield from corner_cases(rng)
    for nt in range(1, 5):
        for code in (1, 2, 3):
            for hard in (True, False):
                for budget in (None, nt, 32):
                    for small_clip in (True, False):
                        H = random_channel(rng, nt, nt, channel_amplitude([code] * nt))
                        case = channel_case(rng, H, [code] * nt, rng.uniform(4, 24), budget, hard, 127)
                        case.C = rng.randint(1, 400) if small_clip else METRIC_MAX
                        yield case


def wide_set(rng):
    for nt in range(5, 9):
        for _ in range(8):
            nr = rng.randint(nt, 8)
            codes = [rng.randint(1, 6) for _ in range(nt)]
            hard = rng.random() < 0.4
            budget = rng.choice([nt, 32, 100, 1024])
            H = random_channel(rng, nr, nt, channel_amplitude(codes))
            yield channel_case(rng, H, codes, rng.uniform(5, 30), budget, hard,
                               rng.choice([4, 32, 127]))


def edge_points(rng, code):
    # levels on or next to the edge of the constellation, with some noise
    count = 1 << (code if code <= 6 else 6)
    top = count - 1
    edge = rng.choice([0, top])
    other = rng.choice([0, top, rng.randrange(count)])
    return edge, other


def edge_set(rng):
    # 4096-QAM points at the edge, where the zig-zag runs out on one side
    for nt in (1, 2):
        for hard in (True, False):
            # An unbounded soft search at Nt 2 runs for about 10^5 visits.
            for budget in ((None, 64, 1024) if nt == 1 or hard else (64, 1024)):
                for _ in range(3):
                    c = rng.choice([100, 300, 1000])
                    R = [[(c if i == j else 0, 0) if j <= i else (rng.randint(-300, 300),
                                                                 rng.randint(-300, 300))
                          for j in range(nt)] for i in range(nt)]
                    R = [[R[i][j] if j >= i else (0, 0) for j in range(nt)] for i in range(nt)]
                    ybar = []
                    for _ in range(nt):
                        p_i, p_q = edge_points(rng, 6)
                        if rng.random() < 0.5:
                            p_i, p_q = p_q, p_i
                        # beyond the outer point by up to two level spacings
                        overshoot_i = rng.randint(0, 4 * c) * (1 if p_i else -1)
                        overshoot_q = rng.randint(0, 4 * c) * (1 if p_q else -1)
                        ybar.append((c * (2 * p_i - 63) + overshoot_i, c * (2 * p_q - 63) + overshoot_q))
                    C = rng.choice([METRIC_MAX, rng.randint(50, 5000)])
                    yield Case(R, ybar, list(range(nt)), [6] * nt, budget, hard, C)

    # zero diagonals at the top, the middle and the bottom level
    for nt in (2, 3):
        for zero_level in range(nt):
            for hard in (True, False):
                codes = [rng.choice([1, 2, 3]) for _ in range(nt)]
                H = random_channel(rng, nt, nt, channel_amplitude(codes))
                case = channel_case(rng, H, codes, 15, rng.choice([None, 40]), hard, 32)
                for j in range(nt):
                    case.R[zero_level][j] = (0, 0) if j >= zero_level else case.R[zero_level][j]
                yield case

    # budgets that end after the first leaf and before every bit of a vector
    # has a counter-hypothesis
    kept = 0
    while kept < 12:
        nt = rng.randint(2, 4)
        code = rng.choice([1, 2, 3])
        H = random_channel(rng, nt, nt, channel_amplitude([code] * nt))
        case = channel_case(rng, H, [code] * nt, rng.uniform(8, 20), rng.randint(nt + 1, nt + 6), False, 1)
        case.C = METRIC_MAX
        result = search(case.R, case.ybar, case.codes, case.budget, case.hard, case.C, case.perm)
        lanes = [value for level in result.lam_bar for value in level]
        if METRIC_MAX in lanes and any(value != METRIC_MAX for value in lanes):
            kept += 1
            yield case


# HAZARD SETS
# Vectors are drawn from the test workloads and kept when the model's trace
# shows the event. Each set takes its first HAZARD_COUNT vectors.
HAZARD_COUNT = 40
HAZARD_TRIES = 4000


def radius_event(trace):
    lam_ml = METRIC_MAX
    for visit, following in zip(trace, trace[1:]):
        if visit.outcome != "leaf":
            continue
        before = lam_ml
        lam_ml = min(lam_ml, visit.metric)
        if (visit.metric < before and following.outcome in ("removed", "skipped")
                and following.metric <= before):
            return True
    return False


def backtrack_event(trace):
    return any(following.level >= visit.level + 2 for visit, following in zip(trace, trace[1:]))


def single_event(trace):
    return any(visit.rank_i == 0 and visit.rank_q == 0 and visit.outcome == "removed"
               for visit in trace)


def hazard_set(rng, event):
    kept = 0
    for _ in range(HAZARD_TRIES):
        nt = rng.randint(2, 4)
        code = rng.choice([1, 2, 3])
        hard = rng.random() < 0.5
        # Unbounded soft searches of 4x4 64-QAM run long, so they are left out.
        budget = rng.choice([None, 32, 64] if hard else [32, 64, 200])
        H = random_channel(rng, nt, nt, channel_amplitude([code] * nt))
        case = channel_case(rng, H, [code] * nt, rng.uniform(4, 20), budget, hard, 32)
        if rng.random() < 0.5:
            case.C = METRIC_MAX
        result = search(case.R, case.ybar, case.codes, case.budget, case.hard, case.C, case.perm,
                        trace=True)
        if event(result.trace):
            kept += 1
            yield case
            if kept == HAZARD_COUNT:
                return
    raise RuntimeError(f"only {kept} vectors with the event in {HAZARD_TRIES} tries")


# RADII OF A TRACE
# The radii of every visit are replayed from the model's trace by the rules
# of the specification, only to pick vectors. A replayed outcome that
# differs from the trace stops the script.
def replayed_radii(case, result):
    nt = len(case.ybar)
    perm = list(case.perm)
    lam_ml = METRIC_MAX
    ml = None
    lam_bar = [[METRIC_MAX] * (2 * code) for code in case.codes]
    path = [0] * nt
    visits = []

    def differing_max(level, symbol):
        if ml is None:
            return max(lam_bar[level - 1])
        diff = symbol ^ ml[level - 1]
        return max((value for n, value in enumerate(lam_bar[level - 1]) if diff >> n & 1), default=0)

    def key(symbols):
        ordered = [0] * nt
        for k in range(nt):
            ordered[perm[k]] = symbols[k]
        return ordered

    for visit in result.trace:
        k = visit.level
        symbol = symbol_index(visit.levels, case.codes[k - 1])
        if case.hard:
            level_radius = cand_radius = lam_ml
        else:
            below = max((max(lam_bar[j - 1]) for j in range(1, k)), default=0)
            ancestors = max((differing_max(j, path[j - 1]) for j in range(k + 1, nt + 1)), default=0)
            level_radius = max(below, max(lam_bar[k - 1]), ancestors)
            cand_radius = max(lam_ml, below, ancestors, differing_max(k, symbol))
        unused = METRIC_MAX if ml is None or case.hard else min(METRIC_MAX, lam_ml + case.C)
        visits.append((visit, level_radius, cand_radius, unused))
        outcome = ("removed" if visit.metric > level_radius else
                   "skipped" if visit.metric > cand_radius else
                   "descend" if k > 1 else "leaf")
        if outcome != visit.outcome:
            raise RuntimeError("the replayed radii disagree with the model's trace")
        if outcome == "descend":
            path[k - 1] = symbol
        elif outcome == "leaf":
            path[0] = symbol
            metric = visit.metric
            if ml is None or metric < lam_ml or (metric == lam_ml and key(path) < key(ml)):
                if not case.hard and ml is not None:
                    for j in range(nt):
                        for n in range(2 * case.codes[j]):
                            if (path[j] ^ ml[j]) >> n & 1:
                                lam_bar[j][n] = lam_ml
                lam_ml = metric
                ml = list(path)
            elif not case.hard:
                for j in range(nt):
                    for n in range(2 * case.codes[j]):
                        if (path[j] ^ ml[j]) >> n & 1 and lam_bar[j][n] > metric:
                            lam_bar[j][n] = metric
            if not case.hard:
                ceiling = min(METRIC_MAX, lam_ml + case.C)
                lam_bar = [[min(value, ceiling) for value in level] for level in lam_bar]
    return visits


def ties_event(case, result):
    for visit, level_radius, cand_radius, _ in replayed_radii(case, result):
        for radius in (level_radius, cand_radius):
            if visit.metric == radius:
                return True
    return False


def masks_event(case, result):
    return not case.hard and any(
        level_radius < visit.metric <= unused and visit.outcome == "removed"
        for visit, level_radius, _, unused in replayed_radii(case, result))


def climb_event(trace):
    # a climb of two or more levels to a pair on a later diagonal of its level
    last_sum = {}
    for visit, following in zip(trace, trace[1:]):
        last_sum[visit.level] = visit.rank_i + visit.rank_q
        if (following.level >= visit.level + 2
                and following.rank_i + following.rank_q > last_sum.get(following.level, 0)):
            return True
    return False


def traced_cases(rng, make_case, event, count, tries):
    kept = 0
    for _ in range(tries):
        case = make_case(rng)
        result = search(case.R, case.ybar, case.codes, case.budget, case.hard, case.C, case.perm,
                        trace=True)
        if event(case, result):
            kept += 1
            yield case
            if kept == count:
                return
    raise RuntimeError(f"only {kept} vectors with the event in {tries} tries")


def small_case(rng):
    nt = rng.randint(1, 4)
    code = rng.choice([1, 2, 3])
    hard = rng.random() < 0.4
    budget = rng.choice([None, 32, 64] if hard else [nt + 2, 32, 64])
    H = random_channel(rng, nt, nt, channel_amplitude([code] * nt))
    case = channel_case(rng, H, [code] * nt, rng.uniform(4, 20), budget, hard, 32)
    case.C = rng.choice([METRIC_MAX, rng.randint(1, 400)])
    return case


def ties_set(rng):
    # Zero diagonals make every pair of a level cost the same, and strong
    # channels with large residuals saturate the metric.
    def tied_case(rng):
        case = small_case(rng)
        nt = len(case.ybar)
        case.budget = case.budget or 64
        if rng.random() < 0.5:
            level = rng.randrange(nt)
            case.R[level] = [(0, 0) if j >= level else value for j, value in enumerate(case.R[level])]
        else:
            case.ybar = [(value[0] * 64, value[1] * 64) for value in case.ybar]
        return case
    yield from traced_cases(rng, tied_case, ties_event, HAZARD_COUNT, HAZARD_TRIES)


def review_set(rng):
    R = [[(1000, 0), (0, 0)], [(0, 0), (1000, 0)]]
    ybar = [(1000, 1000), (1000, 1000)]
    for hard in (True, False):
        for budget in (6, 10, 14, None):
            for C in (METRIC_MAX, 200):
                yield Case(R, ybar, [0, 1], [1, 1], budget, hard, C)

    def climb_case(rng):
        nt = rng.randint(3, 4)
        code = rng.choice([1, 2])
        hard = rng.random() < 0.5
        H = random_channel(rng, nt, nt, channel_amplitude([code] * nt))
        return channel_case(rng, H, [code] * nt, rng.uniform(4, 16),
                            rng.choice([None, 64] if hard else [64, 200]), hard, 32)
    yield from traced_cases(rng, climb_case, lambda case, result: climb_event(result.trace),
                            HAZARD_COUNT, HAZARD_TRIES)


def masks_set(rng):
    def masked_case(rng):
        case = small_case(rng)
        case.hard = False
        case.budget = case.budget or 64
        return case
    wide = list(wide_set(rng))
    small = traced_cases(rng, masked_case, masks_event, HAZARD_COUNT, HAZARD_TRIES)
    for number, case in enumerate(small):
        yield wide[number % len(wide)]
        yield case


def drain_set(rng):
    for _ in range(24):
        H = random_channel(rng, 8, 8, channel_amplitude([6] * 8))
        yield channel_case(rng, H, [6] * 8, rng.uniform(20, 30), 8, False, 127)


def replace_event(case, result):
    # a leaf that replaces an earlier x_ML at a lower metric
    best = None
    for visit in result.trace:
        if visit.outcome != "leaf":
            continue
        if best is not None and visit.metric < best:
            return True
        best = visit.metric if best is None else min(best, visit.metric)
    return False


def limit_set(rng):
    for hard in (True, False):
        yield Case([[(1, 0)]], [(307, 0)], [0], [6], 256, hard, METRIC_MAX)
        yield Case([[(0, 0)]], [(0, 0)], [0], [6], None, hard, METRIC_MAX)

    def soft_case(rng):
        case = small_case(rng)
        case.hard = False
        case.budget = case.budget or 64
        return case
    yield from traced_cases(rng, soft_case, replace_event, HAZARD_COUNT, HAZARD_TRIES)


# LOOK-AHEAD
LOOKAHEAD_UNBOUNDED_POINTS = 1 << 16


def lookahead_set(rng):
    for snr in (0, 4, 8, 12):
        for nt, code in ((4, 2), (3, 3)):
            for hard in (True, False):
                for budget in (nt, 32, None):
                    H = random_channel(rng, nt, nt, channel_amplitude([code] * nt))
                    yield channel_case(rng, H, [code] * nt, snr, budget, hard, 12)
    for nt in range(1, 9):
        for code in range(1, 7):
            for hard in (True, False):
                for budget in (nt, 32, None):
                    if budget is None and exhaustive_size([code] * nt) > LOOKAHEAD_UNBOUNDED_POINTS:
                        continue
                    nr = rng.randint(nt, 8)
                    H = random_channel(rng, nr, nt, channel_amplitude([code] * nt))
                    yield channel_case(rng, H, [code] * nt, rng.uniform(0, 24), budget, hard,
                                       rng.choice([4, 32, 127]))
    for nt in range(2, 9):
        for budget in (nt, 32, 1024):
            codes = [rng.randint(1, 6) for _ in range(nt)]
            H = random_channel(rng, rng.randint(nt, 8), nt, channel_amplitude(codes))
            yield channel_case(rng, H, codes, rng.uniform(5, 30), budget, rng.random() < 0.4,
                               rng.choice([4, 32, 127]))


def probe_bins(case, result):
    # (phase, probe over, visited pair removed, last visit of its diagonal in
    # the entry) of every probe, which covers the four next-pair variants of
    # the enumerator where a diagonal ends and where it does not
    trace = result.trace
    bins = []
    for numbers in entry_visits(trace, len(case.ybar)).values():
        for number, following in zip(numbers, numbers[1:] + [None]):
            visit = trace[number]
            if visit.probe is None:
                continue
            last = following is None or (trace[following].rank_i + trace[following].rank_q
                                         > visit.rank_i + visit.rank_q)
            bins.append((visit.probe_phase, visit.probe_over, visit.outcome == "removed", last))
    return bins


def entry_visits(trace, nt):
    visits = {}
    for number, entry in enumerate(level_entries(trace, nt)[1]):
        visits.setdefault(entry, []).append(number)
    return visits


def l1_event(case, result):
    # The visit count shows a visit of (1,1) only when the budget does not
    # end the search.
    if case.budget is not None and result.visits >= case.budget:
        return False
    trace = result.trace
    for numbers in entry_visits(trace, len(case.ybar)).values():
        for position in range(2, len(numbers)):
            before = trace[numbers[position - 1]]
            visit = trace[numbers[position]]
            if (case.codes[visit.level - 1] == 2
                    and (before.rank_i, before.rank_q, before.probe) == (1, 0, (2, 2))
                    and (visit.rank_i, visit.rank_q, visit.probe) == (0, 1, (1, 1))
                    and before.probe_over and visit.probe_over
                    and "removed" not in (before.outcome, visit.outcome)
                    and position + 2 < len(numbers)):
                # (2,0) comes next and is within, so its own probe makes no cut
                # that would hide a visit of (1,1) after it, and the entry has
                # a visit after it within the budget.
                following = trace[numbers[position + 1]]
                if (following.rank_i, following.rank_q) == (2, 0) and following.outcome != "removed":
                    return True
    return False


def l2_event(case, result):
    # the pairs of the final ML path, each against the cuts of the earlier
    # entries of its level
    trace = result.trace
    nt = len(case.ybar)
    entries = level_entries(trace, nt)[1]
    by_entry = entry_visits(trace, nt)
    path = {}
    for number, visit in enumerate(trace):
        if visit.outcome in ("descend", "leaf"):
            path[visit.level] = number
        if visit.outcome != "leaf":
            continue
        if [trace[path[k]].levels for k in range(1, nt + 1)] != [tuple(x) for x in result.x_levels]:
            continue
        for k in range(1, nt):
            pair = trace[path[k]]
            count = 1 << (QAM_BITS[case.codes[k - 1]] // 2)
            earlier = sorted(set(entries[m] for m in range(path[k]) if trace[m].level == k))
            if (len(earlier) >= 2 and earlier[-1] == entries[path[k]]
                    and outside(cuts_of([trace[m] for m in by_entry[earlier[0]]], count),
                                pair.rank_i, pair.rank_q)):
                return True
    return False


def l3_event(case, result):
    trace = result.trace
    for numbers in entry_visits(trace, len(case.ybar)).values():
        probes = [(trace[number].probe, trace[number].probe_over) for number in numbers
                  if trace[number].probe is not None]
        if (case.codes[trace[numbers[0]].level - 1] == 3 and len(probes) > len(AXIS_PROBES)
                and probes[:len(AXIS_PROBES)] == AXIS_PROBES and probes[len(AXIS_PROBES)][0] == (0, 4)):
            return True
    return False


def l1_candidate(rng):
    nt = rng.randint(1, 2)
    H = random_channel(rng, nt, nt, channel_amplitude([2] * nt))
    case = channel_case(rng, H, [2] * nt, rng.uniform(0, 20), rng.choice([None, 16, 32]),
                        rng.random() < 0.5, 32)
    case.C = rng.choice([METRIC_MAX, rng.randint(1, 3000)])
    return case


def l2_candidate(rng):
    H = random_channel(rng, 3, 3, channel_amplitude([3] * 3))
    return channel_case(rng, H, [3] * 3, rng.uniform(0, 12), None, True, 32)


def l3_candidate(rng):
    # A quadrature residual far outside the constellation makes the probes
    # off the in-phase axis costly.
    nt = rng.randint(1, 2)
    H = random_channel(rng, nt, nt, channel_amplitude([3] * nt))
    case = channel_case(rng, H, [3] * nt, rng.uniform(0, 20), rng.choice([None, 32, 64]),
                        rng.random() < 0.3, 32)
    case.C = rng.choice([METRIC_MAX, rng.randint(1, 30000)])
    if rng.random() < 0.5:
        k = rng.randrange(nt)
        offset = rng.choice([-1, 1]) * rng.randint(0, 40) * max(1, case.R[k][k][0])
        case.ybar[k] = (case.ybar[k][0], case.ybar[k][1] + offset)
    return case


FIXED_SETS = {
    "l1": (l1_event, l1_candidate),
    "l2": (l2_event, l2_candidate),
    "l3": (l3_event, l3_candidate),
}


def find_cases(path, name, seed, count):
    event, candidate = FIXED_SETS[name]
    rng = random.Random(seed)
    found = []
    for tries in range(1, HAZARD_TRIES * 10 + 1):
        case = candidate(rng)
        case.lookahead = True
        if event(case, case.search(trace=True)):
            found.append({"R": case.R, "ybar": case.ybar, "perm": case.perm, "codes": case.codes,
                          "budget": case.budget, "hard": case.hard, "C": case.C})
            if len(found) == count:
                break
    if len(found) < count:
        raise RuntimeError(f"only {len(found)} vectors with the event in {tries} tries")
    # one vector a line
    generator = f"dv/unit/eng/eng_cases.py --find {name} --seed {seed} --count {count}"
    with open(path, "w") as out:
        out.write(f'{{"generator": "{generator}",\n "vectors": [\n  ')
        out.write(",\n  ".join(json.dumps(vector) for vector in found))
        out.write("\n ]}\n")
    print(f"{path}: {count} vectors in {tries} tries")


def fixed_set(name):
    event = FIXED_SETS[name][0]
    with open(os.path.join(CASE_DIR, f"{name}.json")) as source:
        vectors = json.load(source)["vectors"]
    for number, vector in enumerate(vectors):
        case = Case([[tuple(value) for value in row] for row in vector["R"]],
                    [tuple(value) for value in vector["ybar"]], vector["perm"], vector["codes"],
                    vector["budget"], vector["hard"], vector["C"], lookahead=True)
        if not event(case, case.search(trace=True)):
            raise RuntimeError(f"vector {number} of set {name} no longer shows its event")
        yield case


def jittered(rng, diagonal):
    # another reciprocal within the slot contract
    if diagonal == 0:
        return 1, 0, 0
    shift = diagonal.bit_length() + 15
    low = int((2 ** shift) * (1 - RECIP_TOLERANCE) / diagonal) + 1
    high = -int(-(2 ** shift) * (1 + RECIP_TOLERANCE) // diagonal) - 1
    low, high = max(low, 1 << 15), min(high, (1 << 16) - 1)
    mant = rng.randint(low, high)
    assert abs(mant * diagonal / 2 ** shift - 1) < RECIP_TOLERANCE
    return 0, mant, shift


class Capture:
    def __init__(self):
        self.lines = []

    def write(self, text):
        self.lines.append(text)


def main():
    parser = argparse.ArgumentParser(description="search vectors for the jsd_eng testbench")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--set", choices=("small", "wide", "edge", "radius", "backtrack", "single",
                                          "ties", "review", "masks", "drain", "limit", "lookahead",
                                          "l1", "l2", "l3"),
                        default="small")
    parser.add_argument("--jitter", action="store_true")
    parser.add_argument("--lookahead", choices=("off", "alternate", "on"), default="off")
    parser.add_argument("--probes", action="store_true")
    parser.add_argument("--find", choices=tuple(FIXED_SETS))
    parser.add_argument("--count", type=int, default=8)
    args = parser.parse_args()

    if args.find:
        find_cases(args.out, args.find, args.seed, args.count)
        return 0

    rng = random.Random(args.seed)
    sets = {
        "small": small_set,
        "wide": wide_set,
        "edge": edge_set,
        "radius": lambda rng: hazard_set(rng, radius_event),
        "backtrack": lambda rng: hazard_set(rng, backtrack_event),
        "single": lambda rng: hazard_set(rng, single_event),
        "ties": ties_set,
        "review": review_set,
        "masks": masks_set,
        "drain": drain_set,
        "limit": limit_set,
        "lookahead": lookahead_set,
        "l1": lambda rng: fixed_set("l1"),
        "l2": lambda rng: fixed_set("l2"),
        "l3": lambda rng: fixed_set("l3"),
    }
    cases = list(sets[args.set](rng))
    if args.set == "lookahead":
        set_lookahead(cases, "on")
    elif args.set not in FIXED_SETS:
        set_lookahead(cases, args.lookahead)
    mismatches = 0
    visits = 0
    probes = 0
    unchecked = 0
    bins = set()
    with open(args.out, "w") as out:
        out.write(f"# engine vectors, set {args.set}, seed {args.seed}\n")
        for number, case in enumerate(cases):
            result = case.search(trace=args.probes or args.set == "lookahead")
            if args.set == "lookahead":
                bins.update(probe_bins(case, result))
            if not check_case(case, result):
                mismatches += 1
                print(f"vector {number}: the model and the exhaustive search disagree")
            if not check_lookahead(case, result):
                mismatches += 1
                print(f"vector {number}: the look-ahead changes the unbounded search")
            if case.budget is None and exhaustive_size(case.codes) > MAX_POINTS:
                unchecked += 1
            visits += result.visits
            probes += result.probes
            capture = Capture()
            write_record(capture, case, result, probe_trace(result) if args.probes else None)
            text = "".join(capture.lines)
            if args.jitter:
                nt = len(case.ybar)
                recips = [jittered(rng, case.R[k][k][0]) for k in range(nt)]
                line = "c " + " ".join(f"{zero:x} {mant:x} {shift:x}" for zero, mant, shift in recips)
                text = "\n".join(line if row.startswith("c ") else row
                                 for row in text.split("\n"))
            out.write(text)
        out.write(f"z {len(cases):x}\n")
    print(f"{args.out}: {len(cases)} vectors, {visits} visits and {probes} probes in the model")
    if unchecked:
        print(f"{unchecked} unbounded vectors too large for the exhaustive search")
    if args.set == "lookahead":
        wanted = {(phase, over, removed, last) for phase in "DIQ" for over in (False, True)
                  for removed in (False, True) for last in (False, True)}
        print(f"{len(bins & wanted)} of {len(wanted)} probe bins (phase, over, removed, diagonal end) reached")
        if wanted - bins:
            print(f"probe bins not reached: {sorted(wanted - bins)}")
            return 1
    # Every unbounded vector of these sets must meet the exhaustive search.
    if unchecked and args.set in ("lookahead", "l2"):
        return 1
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
