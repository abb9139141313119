#!/usr/bin/env python3
import os
import random
import struct
import subprocess
import sys
import tempfile
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from jsd_exhaustive import counter_metrics, fixed_point_exhaustive, metric_of  # noqa: E402
from jsd_stimulus import (channel_amplitude, llr_scaling, noise_power, random_levels,  # noqa: E402
                          symbols_of)
from jsd_stimulus import random_channel as stimulus_channel  # noqa: E402
from jsd_stimulus import received as stimulus_received  # noqa: E402
from lookahead_cases import (AXIS_PROBES, axis_shown, entries, find_reentry, last_pair_shown,  # noqa: E402
                             matches_exhaustive, reentry_shown, run)
from jsd_model import (METRIC_MAX, STAT_BAD_DESC, STAT_DONE, STAT_SINGULAR, STAT_ABORTED,  # noqa: E402
                       IRQ_DONE, IRQ_ERROR, IRQ_SINGULAR, Descriptor, LevelState, QrBoundError, bad_reasons,
                       clip_metric, decode_descriptor, gray, hard_record, is_bad, llr_record,
                       matrix_exponent, q_h_y, residual_cost, run_job, sample_word, search,
                       sorted_qr, stream_consume, stream_input_beats, stream_input_places,
                       stream_output_beats, symbol_index, zigzag)

QR_RESIDUAL_LIMIT = 2.0 ** -12
failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print(f"FAIL {message}")


# HELPERS

class Memory:
    def __init__(self):
        self.data = {}

    def write_words(self, addr, words):
        for index, word in enumerate(words):
            for byte in range(4):
                self.data[addr + 4 * index + byte] = (word >> (8 * byte)) & 0xFF

    def read(self, addr, nbytes):
        return bytes(self.data.get(addr + offset, 0) for offset in range(nbytes))


def load_job(desc, matrices, y_records, sigmas=None):
    memory = Memory()
    for group, H in enumerate(matrices):
        words = [sample_word(H[i][j]) for j in range(desc.nt) for i in range(desc.nr)]
        memory.write_words(desc.h_addr + 4 * desc.nr * desc.nt * group, words)
    for sc, y in enumerate(y_records):
        words = [sample_word(sample) for sample in y]
        if desc.per_sc_sigma:
            words.append(sigmas[sc] | 0xABCD0000)
        memory.write_words(desc.y_addr + desc.y_record_bytes * sc, words)
    return memory


def random_channel(rng, nr, nt, amplitude):
    return [[(int(rng.gauss(0, amplitude)), int(rng.gauss(0, amplitude))) for _ in range(nt)]
            for _ in range(nr)]


def received(rng, H, x, noise):
    y = []
    for row in H:
        re = sum(h[0] * s[0] - h[1] * s[1] for h, s in zip(row, x)) + round(rng.gauss(0, noise))
        im = sum(h[0] * s[1] + h[1] * s[0] for h, s in zip(row, x)) + round(rng.gauss(0, noise))
        y.append((max(-32768, min(32767, re)), max(-32768, min(32767, im))))
    return y


def random_symbols(rng, codes):
    symbols = []
    for code in codes:
        count = 1 << code
        symbols.append((2 * rng.randrange(count) - count + 1, 2 * rng.randrange(count) - count + 1))
    return symbols


def qr_residual(H, qr):
    Q = np.array([[complex(*q) for q in row] for row in qr.QH]) / 2 ** 16
    R = np.array([[complex(*r) for r in row] for row in qr.R]) / 2.0 ** (qr.exponent - 1)
    Hn = np.array([[complex(*h) for h in row] for row in H])
    return np.linalg.norm(Q.conj().T @ R - Hn[:, qr.perm]) / np.linalg.norm(Hn)


def clipped(exhaustive_lam_bar, lam_ml, C):
    ceiling = min(METRIC_MAX, lam_ml + C)
    return [[min(value, ceiling) for value in level] for level in exhaustive_lam_bar]


# DESCRIPTOR

def test_descriptor():
    text = ("job nt=4 nr=4 qam=16 out=llr budget=32 clip=12 nsc=256 reuse=4 "
            "h=0x80000000 y=0x80100000 o=0x80200000 irq=1")
    desc = Descriptor.from_text(text)
    words = desc.to_words()
    check(words[0] == 0x000C_0444, "descriptor word 0")
    check(words[1] == 0x0000_0020, "descriptor word 1")
    check(words[2] == 0x0004_0100, "descriptor word 2")
    check(words[3] == 0x0000_2222, "descriptor word 3")
    check(words[4:] == [0x8000_0000, 0x8010_0000, 0x8020_0000, 0], "descriptor addresses")
    check(not is_bad(words), "good descriptor reported bad")
    back = decode_descriptor(words)
    check(back.to_words() == words and back.budget == 32 and back.qam[:4] == [2] * 4,
          "descriptor round trip")

    mixed = Descriptor.from_text("job nt=8 nr=8 qam=4096,4096,1024,256,256,64,16,4 out=llr "
                                 "sigma2inv=per_sc budget=inf nsc=1 reuse=1")
    words = mixed.to_words()
    check(words[3] == 0x1234_4566 and words[0] & (1 << 9) and words[1] & 0xFFFF == 0xFFFF,
          "mixed-order descriptor")
    check(decode_descriptor(words).budget is None and not is_bad(words), "unbounded budget")
    check(mixed.out_record_bytes == 12 + 12 + 10 + 8 + 8 + 6 + 4 + 2, "LLR record size")
    mixed.out_mode = 1
    check(mixed.out_record_bytes == 20, "hard record size")
    mixed.nt = 3
    check(mixed.out_record_bytes == 12, "hard record size, odd nt")

    probing = Descriptor.from_text(text + " lookahead=1")
    words = probing.to_words()
    check(words[0] == 0x000C_0C44 and not is_bad(words), "lookahead in word 0 bit 11")
    check(decode_descriptor(words).lookahead == 1 and decode_descriptor(desc.to_words()).lookahead == 0,
          "lookahead decode")
    check(Descriptor.from_text(text + " lookahead=0").to_words() == desc.to_words(), "lookahead=0")

    # one case per rule
    base = Descriptor.from_text("job nt=2 nr=3 qam=16 out=llr budget=8 clip=10 nsc=10 reuse=3 "
                                "h=0x1000 y=0x2000 o=0x3000")
    check(bad_reasons(base.to_words()) == [], "base descriptor")

    def variant(**changes):
        desc = decode_descriptor(base.to_words())
        for key, value in changes.items():
            setattr(desc, key, value)
        return desc.to_words()

    rules = {
        "nt 0": variant(nt=0, qam=[0] * 8),
        "nt 9": variant(nt=9, qam=[2] * 8),
        "nr below nt": variant(nr=1),
        "nr 9": variant(nr=9),
        "qam 0 in use": variant(qam=[2, 0]),
        "qam 7": variant(qam=[2, 7]),
        "qam beyond nt": variant(qam=[2, 2, 1]),
        "budget below nt": variant(budget=1),
        "budget 1025": variant(budget=1025),
        "budget 0": variant(budget=0),
        "clip 0": variant(clip=0),
        "nsc 0": variant(nsc=0),
        "reuse 0": variant(reuse=0),
        "h misaligned": variant(h_addr=0x1004),
        "y misaligned": variant(y_addr=0x2008),
        "o misaligned": variant(o_addr=0x3001),
    }
    for index, mask in enumerate([0xC080_F000, 0, 0xFF00_0000, 0, 0, 0, 0, 0xFF00_0000]):
        bit = 1
        while mask:
            if mask & bit:
                words = base.to_words()
                words[index] |= bit
                rules[f"reserved w{index} bit {bit.bit_length() - 1}"] = words
                mask &= ~bit
            bit <<= 1
    for name, words in rules.items():
        check(is_bad(words), f"bad rule not applied: {name}")
    check(is_bad(variant(budget=1024)) is False and is_bad(variant(budget=2)) is False,
          "budget limits")
    check(not is_bad(variant(h_addr=0x1004), build="stream"), "stream build checks addresses")
    check(is_bad(variant(clip=0), build="stream"), "stream build skips field checks")

    # regions against the top of the address space
    h_bytes = base.h_bytes
    check(h_bytes == 4 * 3 * 2 * 4, "H region size")
    top = 1 << 40
    check(not is_bad(variant(h_addr=top - h_bytes)), "H region ending at 2^40")
    check(is_bad(variant(h_addr=top - h_bytes + 16)), "H region beyond 2^40")
    check(is_bad(variant(y_addr=top - base.y_bytes + 16)), "y region beyond 2^40")
    check(is_bad(variant(o_addr=top - 16 * ((base.out_bytes + 15) // 16) + 16)),
          "output region beyond 2^40")
    check(not is_bad(variant(o_addr=top - 16 * ((base.out_bytes + 15) // 16))),
          "output region below 2^40")

    # bad job outcome
    result = run_job(variant(nr=9, irq=1), Memory().read)
    check(result.status == STAT_DONE | STAT_BAD_DESC and result.out_bytes == b""
          and result.irq == IRQ_DONE | IRQ_ERROR, "bad job status")
    check(stream_input_beats(variant(clip=0), Memory().read) == [], "bad job consumes input")


# NUMBERS

def test_numbers():
    check(matrix_exponent([[(0, 0)]]) == 15, "exponent of zero matrix")
    check(matrix_exponent([[(1, -1)]]) == 15, "exponent of unit matrix")
    check(matrix_exponent([[(-32768, 5)]]) == 0, "exponent at -32768")
    check(matrix_exponent([[(16384, 0)]]) == 1, "exponent at 16384")
    check(matrix_exponent([[(16385, 0)]]) == 0, "exponent at 16385")
    check(matrix_exponent([[(3, 100)], [(-60, 2)]]) == 8, "exponent at 100")
    check([residual_cost(e) for e in (0, 247, 248, -1000, 2000, 3000, 10 ** 9)]
          == [0, 0, 1, 15, 61, 138, 32767 * 32767 >> 8], "residual cost")
    check(clip_metric(64, 0, 5, 1000) == 66, "clip metric")
    check(clip_metric(12, 0, 0, 0) == METRIC_MAX, "clip metric with zero sigma")
    check(clip_metric(127, 63, 15, 1) == METRIC_MAX, "clip metric saturates")
    check(clip_metric(1, 2, 0, 4) == 1, "clip metric exact division")
    check([gray(p) for p in range(8)] == [0, 1, 3, 2, 6, 7, 5, 4], "Gray map")
    check(symbol_index((2, 1), 2) == 0b1101, "symbol index")

    # single-element QR, 3+4i at E = 13
    qr = sorted_qr([[(3, 4)]])
    check(qr.exponent == 13 and qr.perm == [0] and qr.singular == [False], "1x1 QR header")
    check(qr.R == [[(20480, 0)]], f"1x1 QR diagonal {qr.R}")
    qh = qr.QH[0][0]
    check(abs(qh[0] - 39322) <= 2 and abs(qh[1] + 52429) <= 2, f"1x1 Q^H {qh}")

    # equal norms go to the lowest stream, and the sort follows the norms
    identity = [[(1000 if i == j else 0, 0) for j in range(3)] for i in range(3)]
    check(sorted_qr(identity).perm == [0, 1, 2], "pivot tie to the lowest stream")
    scaled = [[(0, 0), (0, 0), (900, 0)], [(0, 0), (0, -300), (0, 0)], [(600, 0), (0, 0), (0, 0)]]
    check(sorted_qr(scaled).perm == [1, 0, 2], "pivot on the smallest norm")

    # ybar scale 2^(E-1): y = H x with x = 1 gives ybar = R
    ybar = q_h_y(qr.QH, [(3, 4)], qr.exponent)
    check(abs(ybar[0][0] - 20480) <= 2 and abs(ybar[0][1]) <= 2, f"1x1 ybar {ybar}")


# STAIRCASE

def test_staircase():
    R = [[(1000, 0)]]
    ybar = [(-3000, 0)]
    check(zigzag(-3000, 1000, 4) == [0, 1, 2, 3], "zig-zag from the lower edge")
    check(zigzag(0, 1000, 4) == [1, 2, 0, 3], "zig-zag from a tie")

    # hard: (1,0) over the radius takes (1,1), (1,2) and (1,3) with it
    result = search(R, ybar, [2], None, True, METRIC_MAX, trace=True)
    visited = [(visit.rank_i, visit.rank_q, visit.metric, visit.outcome) for visit in result.trace]
    check(visited == [(0, 0, 15, "leaf"), (1, 0, 76, "removed"), (0, 1, 15, "leaf"),
                      (0, 2, 138, "removed")], f"hard staircase trace {visited}")
    check(result.x_levels == [(0, 1)] and result.lam_ml == 15 and result.symbols == [1]
          and result.visits == 4, "hard staircase result")

    # soft, the same level
    result = search(R, ybar, [2], None, False, METRIC_MAX, trace=True)
    outcomes = [(visit.rank_i, visit.rank_q, visit.outcome) for visit in result.trace]
    check(outcomes == [(0, 0, "leaf"), (1, 0, "leaf"), (0, 1, "leaf"), (2, 0, "leaf"),
                       (1, 1, "leaf"), (0, 2, "leaf"), (3, 0, "removed"), (2, 1, "leaf"),
                       (1, 2, "skipped"), (0, 3, "leaf"), (2, 2, "removed"),
                       (1, 3, "skipped")], f"soft staircase trace {outcomes}")
    check(result.lam_ml == 15 and result.lam_bar == [[259, 76, 15, 138]] and result.visits == 12,
          f"soft staircase result {result.lam_bar}")
    exhaustive = fixed_point_exhaustive(R, ybar, [2])
    check(exhaustive.lam_bar == [[259, 76, 15, 138]] and exhaustive.x_levels == [(0, 1)],
          "soft staircase exhaustive")


# NT = 1

def test_single_stream():
    R = [[(1000, 0)]]
    ybar = [(700, -1500)]
    check(zigzag(700, 1000, 2) == [1, 0] and zigzag(-1500, 1000, 2) == [0, 1], "4-QAM zig-zag")
    hard = search(R, ybar, [1], None, True, 0)
    check(hard.x_levels == [(1, 0)] and hard.lam_ml == 4 and hard.symbols == [2], "Nt=1 hard")
    check(hard_record(hard, [0], 5) == bytes([4, 0, 0, 5, 2, 0, 0, 0]), "Nt=1 hard record")

    C = clip_metric(64, 0, 5, 1000)
    soft = search(R, ybar, [1], None, False, C, trace=True)
    check(soft.lam_bar == [[46, 70]] and soft.visits == 3, f"Nt=1 soft {soft.lam_bar}")
    check(soft.trace[-1].outcome == "removed", "Nt=1 last pair removed")
    check(llr_record(soft, [0], [1], 5, 64, 0, 1000) == bytes([0xD7, 0x40]), "Nt=1 LLR record")
    check(llr_record(soft, [0], [1], 5, 64, 0, 0) == bytes([0, 0]), "Nt=1 zero sigma")


# ZERO COLUMN

def test_zero_column():
    rng = random.Random(7)
    desc = Descriptor(nt=2, nr=2, out_mode=0, clip=100, llr_shift=4, budget=None, sigma2inv=4000,
                      nsc=4, reuse=4, qam=[2, 2], h_addr=0x1000, y_addr=0x2000, o_addr=0x3000)
    H = [[(2500, -700), (0, 0)], [(300, 1800), (0, 0)]]
    ys = [received(rng, H, random_symbols(rng, [2, 2]), 300) for _ in range(4)]
    memory = load_job(desc, [H], ys)
    job = run_job(desc.to_words(), memory.read)
    qr = job.matrices[0]
    check(qr.perm == [1, 0] and qr.R[0][0] == (0, 0) and qr.singular == [True, False],
          f"zero column QR {qr.perm} {qr.R[0][0]} {qr.singular}")
    check(job.status == STAT_DONE | STAT_SINGULAR and job.irq == IRQ_SINGULAR, "singular status")
    for vector in job.vectors:
        check(vector.record[4:] == bytes(4), f"zero stream LLRs {vector.record.hex()}")
        exhaustive = fixed_point_exhaustive(qr.R, vector.ybar, vector.qam_per_level, qr.perm)
        check(vector.result.x_levels == exhaustive.x_levels, "zero column ML")
        check(vector.result.symbols[0] == 0, "zero stream takes index 0")

    desc.out_mode = 1
    job = run_job(desc.to_words(), memory.read)
    for vector in job.vectors:
        check(struct.unpack("<H", vector.record[6:8])[0] == 0, "zero stream hard index")

    # killed jobs report their first cause and no SINGULAR
    job = run_job(desc.to_words(), memory.read, kill="abort")
    check(job.status == STAT_DONE | STAT_ABORTED and job.irq == IRQ_ERROR, "aborted status")


# 4096-QAM EDGE

def test_edge():
    c = 100
    top = c * 63
    check(zigzag(top + 5, c, 64) == list(range(63, -1, -1)), "zig-zag beyond the top edge")
    check(zigzag(top - c * 2 + 10, c, 64) == [62, 63] + list(range(61, -1, -1)),
          "zig-zag next to the top edge")
    check(zigzag(-top - 7, c, 64) == list(range(64)), "zig-zag beyond the bottom edge")
    check(zigzag(-top + 2 * c - 10, c, 64) == [1, 0] + list(range(2, 64)),
          "zig-zag next to the bottom edge")
    check(zigzag(12345, 0, 64) == list(range(64)) and zigzag(-5, 0, 64) == list(range(64)),
          "zig-zag with a zero diagonal")

    R = [[(c, 0)]]
    for ybar in ([(top + 40, -top - 900)], [(top - 2 * c + 10, top + 3)], [(-top + 30, 5000)]):
        exhaustive = fixed_point_exhaustive(R, ybar, [6])
        for hard in (True, False):
            result = search(R, ybar, [6], None, hard, METRIC_MAX)
            check(result.x_levels == exhaustive.x_levels and result.lam_ml == exhaustive.lam_ml,
                  f"4096-QAM edge ML {ybar}")
            if not hard:
                check(result.lam_bar == exhaustive.lam_bar, f"4096-QAM edge soft {ybar}")
        short = search(R, ybar, [6], 1, False, METRIC_MAX)
        check(short.visits == 1 and short.lam_ml == exhaustive.lam_ml
              and all(value == METRIC_MAX for value in short.lam_bar[0]),
              "4096-QAM edge, one visit")
    check(search(R, [(top + 40, -top - 900)], [6], None, True, 0).x_levels == [(63, 0)],
          "4096-QAM corner point")


# BUDGET

def test_budget():
    R = [[(1000, 0), (100, 50)], [(0, 0), (1200, 0)]]
    ybar = [(-1700, 2900), (400, -1100)]
    codes = [2, 2]

    # one leaf: no bit has a counter-hypothesis
    result = search(R, ybar, codes, 2, False, METRIC_MAX)
    check(result.visits == 2 and all(value == METRIC_MAX for level in result.lam_bar for value in level),
          "budget of nt leaves every bit without a counter-hypothesis")
    record = llr_record(result, [0, 1], codes, 3, 20, 0, 500)
    check(all(byte in (20, 256 - 20) for byte in record), f"no-counter bits clip {record.hex()}")

    # a finite C lowers them to lam_ml + C, which also leaves with the clip
    C = clip_metric(20, 0, 3, 500)
    result = search(R, ybar, codes, 2, False, C)
    check(all(value == result.lam_ml + C for level in result.lam_bar for value in level),
          "clip ceiling after the first leaf")
    check(llr_record(result, [0, 1], codes, 3, 20, 0, 500) == record, "ceiling gives the clip")

    # a second leaf gives counter-hypotheses for the bits where it differs
    result = search(R, ybar, codes, 3, False, METRIC_MAX, trace=True)
    leaves = [visit for visit in result.trace if visit.outcome == "leaf"]
    check(result.visits == 3 and len(leaves) == 2, "second leaf within the budget")
    second = symbol_index(leaves[1].levels, 2)
    first = result.symbols[0]
    for position, value in enumerate(result.lam_bar[0]):
        n = 3 - position
        if (first >> n) & 1 != (second >> n) & 1:
            check(value == max(leaves[0].metric, leaves[1].metric), "counter-hypothesis from the second leaf")
        else:
            check(value == METRIC_MAX, "bit left without a counter-hypothesis")
    check(all(value == METRIC_MAX for value in result.lam_bar[1]), "upper level untouched")


# RANDOM SWEEP AGAINST THE EXHAUSTIVE SEARCH

def test_sweep(seed=11, count=240):
    rng = random.Random(seed)
    searches = 0
    for trial in range(count):
        nt = rng.randint(1, 4)
        nr = rng.randint(nt, 4)
        code = rng.choice([1, 2])
        codes = [code] * nt if rng.random() < 0.7 else [rng.choice([1, 2]) for _ in range(nt)]
        amplitude = rng.choice([150, 1000, 4000])
        H = random_channel(rng, nr, nt, amplitude)
        y = received(rng, H, random_symbols(rng, codes), amplitude * rng.choice([0.05, 0.4, 1.2]))
        qr = sorted_qr(H)
        ybar = q_h_y(qr.QH, y, qr.exponent)
        per_level = [codes[stream] for stream in qr.perm]
        exhaustive = fixed_point_exhaustive(qr.R, ybar, per_level, qr.perm)
        C = rng.choice([METRIC_MAX, METRIC_MAX - 10, 5000, 300])

        for hard in (True, False):
            result = search(qr.R, ybar, per_level, None, hard, C, qr.perm)
            searches += 1
            check(result.x_levels == exhaustive.x_levels and result.lam_ml == exhaustive.lam_ml,
                  f"sweep {trial} ML, hard={hard}")
            if not hard:
                check(result.lam_bar == clipped(exhaustive.lam_bar, exhaustive.lam_ml, C),
                      f"sweep {trial} counter-hypotheses")

        # bounded budgets: consistent with the metrics, never better than exact
        budget = rng.randint(nt, 3 * nt + 4)
        result = search(qr.R, ybar, per_level, budget, False, C, qr.perm)
        searches += 1
        check(result.visits <= budget, f"sweep {trial} budget")
        lam_ml = metric_of(exhaustive.metric, per_level, result.x_levels)
        check(result.lam_ml == lam_ml and lam_ml >= exhaustive.lam_ml, f"sweep {trial} bounded ML")
        ceiling = min(METRIC_MAX, result.lam_ml + C)
        counters = counter_metrics(exhaustive.metric, per_level, result.symbols)
        for level, counter_level in zip(result.lam_bar, counters):
            for value, counter in zip(level, counter_level):
                check(value >= min(counter, ceiling), f"sweep {trial} bounded counter-hypothesis")
    return searches


# LARGE VECTORS, BOUNDED BUDGETS

def direct_metric(R, ybar, codes, levels):
    total = 0
    nt = len(ybar)
    values = [(2 * p_i - ((1 << code) - 1), 2 * p_q - ((1 << code) - 1)) for code, (p_i, p_q) in zip(codes, levels)]
    for k in range(nt):
        b_re, b_im = ybar[k]
        for j in range(k + 1, nt):
            r, x = R[k][j], values[j]
            b_re -= r[0] * x[0] - r[1] * x[1]
            b_im -= r[0] * x[1] + r[1] * x[0]
        c = R[k][k][0]
        total += residual_cost(b_re - c * values[k][0]) + residual_cost(b_im - c * values[k][1])
    return min(METRIC_MAX, total)


def test_large(seed=21, count=24):
    rng = random.Random(seed)
    for trial in range(count):
        nt = rng.randint(5, 8)
        nr = rng.randint(nt, 8)
        codes = [rng.randint(1, 6) for _ in range(nt)]
        peak = max((1 << code) - 1 for code in codes)
        amplitude = 32768 / (peak * nt ** 0.5 * 4)
        H = random_channel(rng, nr, nt, amplitude)
        y = received(rng, H, random_symbols(rng, codes), amplitude * rng.choice([0.5, 3.0]))
        qr = sorted_qr(H)
        check(all(qr.R[k][k][1] == 0 and qr.R[k][k][0] >= 0 for k in range(nt)), "real diagonal")
        ybar = q_h_y(qr.QH, y, qr.exponent)
        per_level = [codes[stream] for stream in qr.perm]
        budget = rng.choice([nt, 32, 1024])
        C = rng.choice([METRIC_MAX, 20000, 500])
        for hard in (True, False):
            result = search(qr.R, ybar, per_level, budget, hard, C, qr.perm, trace=True)
            outcomes = [visit.outcome for visit in result.trace]
            check(result.visits <= budget and len(outcomes) == result.visits, f"large {trial} budget")
            check(outcomes[:nt] == ["descend"] * (nt - 1) + ["leaf"], f"large {trial} first leaf")
            check(result.lam_ml == direct_metric(qr.R, ybar, per_level, result.x_levels),
                  f"large {trial} ML metric")

            # every leaf on the path of its visit, rebuilt from the trace
            path = [None] * nt
            leaves = []
            for visit in result.trace:
                if visit.outcome in ("descend", "leaf"):
                    path[visit.level - 1] = visit.levels
                if visit.outcome == "leaf":
                    symbols = [symbol_index(levels, code) for levels, code in zip(path, per_level)]
                    leaves.append((visit.metric, [symbols[qr.perm.index(s)] for s in range(nt)],
                                   list(path), symbols))
            best = min(leaves, key=lambda leaf: (leaf[0], leaf[1]))
            check(best[0] == result.lam_ml and best[2] == result.x_levels, f"large {trial} best leaf")
            if hard:
                continue
            ceiling = min(METRIC_MAX, result.lam_ml + C)
            for k, level in enumerate(result.lam_bar):
                bits = len(level)
                for position, value in enumerate(level):
                    n = bits - 1 - position
                    check(result.lam_ml <= value <= ceiling, f"large {trial} counter range")
                    if value < ceiling:
                        flip = [leaf for leaf in leaves
                                if (leaf[3][k] >> n) & 1 != (result.symbols[k] >> n) & 1]
                        check(flip and min(leaf[0] for leaf in flip) == value,
                              f"large {trial} counter-hypothesis from a visited leaf")


# LOOK-AHEAD

# Found by lookahead_cases.py --seed 1 --tries 3000
LAST_PAIR_CASE = dict(R=[[(2688, 0)]], ybar=[(-10683, 3842)], codes=[2], perm=[0], hard=False, C=1091)
REENTRY_CASE = dict(R=[[(11302, 0), (-4660, 10770), (5753, 10841)], [(0, 0), (7018, 0), (7361, 9470)],
                  [(0, 0), (0, 0), (10134, 0)]],
               ybar=[(-111536, -95932), (-30553, -56639), (31721, -51994)], codes=[3, 3, 3],
               perm=[2, 0, 1], hard=True, C=METRIC_MAX)
AXIS_CASE = dict(R=[[(285, 0)]], ybar=[(1189, -57843)], codes=[3], perm=[0], hard=False, C=1840)


def same_result(first, second):
    return (first.x_levels, first.lam_ml, first.lam_bar) == (second.x_levels, second.lam_ml, second.lam_bar)


def test_probe_order():
    # 64-QAM: D ends at t = 1, I finds every probe within, Q starts again from t
    state = LevelState(3, (0, 0), 100, 0)
    probes = []
    for over in (True, True, False, False, False, False, True, True):
        probes.append((state.phase, state.probe_pair()))
        state.probe_update(over)
    check(probes == [("D", (4, 4)), ("D", (2, 2)), ("D", (1, 1)), ("I", (4, 0)), ("I", (6, 0)),
                     ("I", (7, 0)), ("Q", (0, 4)), ("Q", (0, 2))],
          f"bisection order {probes}")
    check(state.phase == "done" and state.probe_pair() is None
          and (state.cut_d, state.cut_i, state.cut_q) == (2, 8, 2), "bisection cuts")

    # t = L-1 moves from D to done in one update
    state = LevelState(2, (0, 0), 100, 0)
    state.probe_update(False)
    check(state.phase == "D" and state.probe_pair() == (3, 3), "16-QAM second probe")
    state.probe_update(False)
    check(state.phase == "done" and state.cut_d == 4, "t = L-1 ends the probes")

    # 4-QAM: one probe per phase
    state = LevelState(1, (0, 0), 100, 0)
    seen = []
    while state.probe_pair() is not None:
        seen.append(state.probe_pair())
        state.probe_update(True)
    check(seen == [(1, 1), (1, 0), (0, 1)] and (state.cut_d, state.cut_i, state.cut_q) == (1, 1, 1),
          f"4-QAM probes {seen}")


def test_cut_assertion():
    # a cut applied to the mask keeps the assertion quiet
    state = LevelState(2, (0, 0), 100, 0)
    state.diagonal, state.alive, state.cursor = 2, [True, True, True, False], 0
    state.high = 2
    state.probe_update(True)
    check(state.cut_d == 1 and state.alive == [True, False, True, False], "cut clears the diagonal")
    check(state.next_pair() == (2, 0) and state.next_pair() == (0, 2), "pairs around the cut")

    # a pair left alive outside the cuts must trip it
    state = LevelState(2, (0, 0), 100, 0)
    state.diagonal, state.alive, state.cursor, state.cut_d = 2, [False, True, False, False], 0, 1
    try:
        state.next_pair()
        tripped = False
    except AssertionError:
        tripped = True
    check(__debug__ and tripped, "pair outside the cuts not caught")


def test_lookahead_last_pair():
    # (0,1), the last pair of diagonal 1, probes (1,1) over; diagonal 2 goes on without it
    check(last_pair_shown(LAST_PAIR_CASE) is not None, "last-pair case shape")
    on, off = run(LAST_PAIR_CASE, True), run(LAST_PAIR_CASE, False)
    pairs_on = [(visit.rank_i, visit.rank_q) for visit in on.trace]
    pairs_off = [(visit.rank_i, visit.rank_q) for visit in off.trace]
    check([(visit.probe, visit.probe_over) for visit in on.trace[:3]]
          == [(None, None), ((2, 2), True), ((1, 1), True)], "last-pair probes")
    check((1, 1) in pairs_off and pairs_on == [pair for pair in pairs_off if pair != (1, 1)],
          f"last-pair visits {pairs_on} against {pairs_off}")
    check(on.visits == off.visits - 1 and same_result(on, off), "last-pair visit count")
    check(matches_exhaustive(LAST_PAIR_CASE, on), "last-pair exhaustive")


def test_lookahead_reentry():
    # level entered twice; an earlier entry's cut covers the ML pair of a later one
    shown = reentry_shown(REENTRY_CASE)
    check(shown is not None and shown[1] < shown[2], f"re-entry case shape {shown}")
    on, off = run(REENTRY_CASE, True), run(REENTRY_CASE, False)
    check(matches_exhaustive(REENTRY_CASE, on) and same_result(on, off) and on.visits <= off.visits,
          "re-entry result against the exhaustive search")
    check(find_reentry(random.Random(1), 3000) == REENTRY_CASE, "re-entry generator reproduces the case")


def test_lookahead_axis():
    # phase Q starts from lo = t = 1, so (0,4) follows (7,0)
    probes = axis_shown(AXIS_CASE)
    check(probes is not None and probes[len(AXIS_PROBES)][0] == (0, 4), f"axis probes {probes}")
    groups, _ = entries(run(AXIS_CASE, True).trace, 1)
    phases = [visit.probe_phase for visit in groups[0][1] if visit.probe is not None]
    check(phases[:7] == ["D"] * 3 + ["I"] * 3 + ["Q"], f"axis phases {phases}")


def lookahead_pair(trial, R, ybar, per_level, perm, hard, C, budget=None):
    on = search(R, ybar, per_level, budget, hard, C, perm, trace=True, lookahead=True)
    off = search(R, ybar, per_level, budget, hard, C, perm)
    if budget is None:
        check(same_result(on, off), f"lookahead {trial} result, hard={hard}")
        check(on.visits <= off.visits, f"lookahead {trial} visits {on.visits} > {off.visits}")
    else:
        check(on.visits <= budget and len(on.trace) == on.visits, f"lookahead {trial} budget")
    check(on.probes == sum(visit.probe is not None for visit in on.trace), f"lookahead {trial} probes")
    groups, _ = entries(on.trace, len(ybar))
    check(all(visits[0].probe is None for _, visits in groups if visits),
          f"lookahead {trial} first visit probe")
    return on, off


def test_lookahead_workloads(seed=17):
    # both workloads over 0 to 12 dB, soft with the clip of the LLR figure and hard
    rng = random.Random(seed)
    differ = 0
    for nt, code in ((4, 2), (3, 3)):
        codes = [code] * nt
        for snr in (0, 6, 12):
            H = stimulus_channel(rng, nt, nt, channel_amplitude(codes))
            n0 = noise_power(H, codes, snr)
            y = stimulus_received(rng, H, symbols_of(random_levels(rng, codes), codes), n0)
            qr = sorted_qr(H)
            ybar = q_h_y(qr.QH, y, qr.exponent)
            per_level = [codes[stream] for stream in qr.perm]
            sigma, shift = llr_scaling(n0)
            C = clip_metric(127, shift, qr.exponent, sigma)
            case = dict(R=qr.R, ybar=ybar, codes=per_level, perm=qr.perm, C=C)
            for hard in (True, False):
                trial = f"{nt}x{nt} {1 << 2 * code}-QAM {snr} dB"
                on, _ = lookahead_pair(trial, qr.R, ybar, per_level, qr.perm, hard, C)
                check(matches_exhaustive(dict(case, hard=hard), on), f"lookahead {trial} exhaustive")
                on, off = lookahead_pair(trial, qr.R, ybar, per_level, qr.perm, hard, C, 32)
                differ += not same_result(on, off)
    return differ


def test_lookahead_sweep(seed=19, count=96):
    # Nt 1 to 8, every order alone and mixed, hard and soft; SNR rises with the
    # order so that unbounded searches stay short
    rng = random.Random(seed)
    differ = 0
    for trial in range(count):
        nt = trial % 8 + 1
        if trial % 3:
            codes = [trial // 8 % 6 + 1] * nt
        else:
            codes = [rng.randint(1, 6) for _ in range(nt)]
        H = stimulus_channel(rng, nt, nt, channel_amplitude(codes))
        n0 = noise_power(H, codes, 12 + 6 * max(codes) + rng.choice([0, 3]))
        y = stimulus_received(rng, H, symbols_of(random_levels(rng, codes), codes), n0)
        qr = sorted_qr(H)
        ybar = q_h_y(qr.QH, y, qr.exponent)
        per_level = [codes[stream] for stream in qr.perm]
        sigma, shift = llr_scaling(n0)
        C = clip_metric(rng.choice([4, 16]), shift, qr.exponent, sigma)
        points = 1 << sum(2 * code for code in codes)
        for hard in (True, False):
            on, _ = lookahead_pair(trial, qr.R, ybar, per_level, qr.perm, hard, C)
            if points <= 1 << 14:
                case = dict(R=qr.R, ybar=ybar, codes=per_level, perm=qr.perm, hard=hard, C=C)
                check(matches_exhaustive(case, on), f"lookahead sweep {trial} exhaustive")

            # bounded: the bit acts, and the result stays a consistent one
            budget = rng.randint(nt, 4 * nt + 8)
            on, off = lookahead_pair(trial, qr.R, ybar, per_level, qr.perm, hard, C, budget)
            check(on.lam_ml == direct_metric(qr.R, ybar, per_level, on.x_levels),
                  f"lookahead sweep {trial} bounded ML metric")
            differ += not same_result(on, off)
    return differ


# JOBS

def test_jobs(seed=5):
    rng = random.Random(seed)
    for trial in range(12):
        nt = rng.randint(1, 3)
        nr = rng.randint(nt, 4)
        codes = [rng.choice([1, 2]) for _ in range(nt)]
        nsc = rng.randint(1, 9)
        reuse = rng.randint(1, 4)
        desc = Descriptor(nt=nt, nr=nr, out_mode=rng.randint(0, 1), sigma_mode=rng.randint(0, 1),
                          irq=rng.randint(0, 1), clip=rng.randint(1, 127), llr_shift=rng.randint(0, 8),
                          budget=rng.choice([None, nt, 4 * nt, 1024]), sigma2inv=rng.randint(0, 65535),
                          nsc=nsc, reuse=reuse, qam=codes, lookahead=trial % 2,
                          h_addr=0x10_0000_0000, y_addr=0x20_0000_0010, o_addr=0x30_0000_0020)
        groups = -(-nsc // reuse)
        amplitude = rng.choice([300, 3000])
        matrices = [random_channel(rng, nr, nt, amplitude) for _ in range(groups)]
        ys = [received(rng, matrices[sc // reuse], random_symbols(rng, codes), amplitude * 0.3)
              for sc in range(nsc)]
        sigmas = [rng.randint(0, 65535) for _ in range(nsc)]
        memory = load_job(desc, matrices, ys, sigmas)
        job = run_job(desc.to_words(), memory.read)

        check(len(job.out_bytes) == desc.out_bytes and len(job.vectors) == nsc, f"job {trial} size")
        singular = any(any(qr.singular) for qr in job.matrices)
        check(job.status == STAT_DONE | (STAT_SINGULAR if singular else 0), f"job {trial} status")
        check(job.status_word(37) & 0x3F == 37, "status word entry")
        for sc, vector in enumerate(job.vectors):
            qr = sorted_qr(matrices[sc // reuse])
            check(vector.perm == qr.perm and vector.exponent == qr.exponent, f"job {trial} group")
            sigma = sigmas[sc] if desc.sigma_mode else desc.sigma2inv
            check(vector.sigma2inv == sigma, f"job {trial} sigma source")
            ybar = q_h_y(qr.QH, ys[sc], qr.exponent)
            check(vector.ybar == ybar, f"job {trial} ybar")
            direct = search(qr.R, ybar, vector.qam_per_level, desc.budget, desc.hard, vector.clip_metric,
                            qr.perm, lookahead=bool(desc.lookahead))
            check(vector.result == direct and (desc.lookahead or direct.probes == 0),
                  f"job {trial} search with lookahead={desc.lookahead}")
            start = sc * desc.out_record_bytes
            record = job.out_bytes[start:start + desc.out_record_bytes]
            if desc.hard:
                word, *indices = struct.unpack(f"<I{(nt + 1) // 2 * 2}H", record)
                check(word == vector.result.lam_ml | qr.exponent << 24, f"job {trial} hard word")
                for stream in range(nt):
                    check(indices[stream] == vector.result.symbols[qr.perm.index(stream)],
                          f"job {trial} hard index")
                check(nt % 2 == 0 or indices[nt] == 0, "hard pad")
            elif desc.budget is None:
                _check_llrs(trial, record, vector, qr, codes, desc, sigma)

        beats = stream_input_beats(desc.to_words(), memory.read)
        per_y = (nr + 1) // 2 + (1 if desc.sigma_mode else 0)
        expected_beats = groups * ((nr * nt + 1) // 2) + nsc * per_y
        check(len(beats) == expected_beats and beats[-1][2] == 1 and sum(b[2] for b in beats) == 1,
              f"job {trial} stream input")
        check(beats[0][1] == 0 and (beats[-1][1] >> 16) == (2 if desc.sigma_mode else 1),
              f"job {trial} stream kinds")
        out = stream_output_beats(job.out_bytes)
        packed = b"".join(tdata.to_bytes(8, "little")[:bin(tkeep).count("1")] for tdata, tkeep, _ in out)
        check(packed == job.out_bytes and out[-1][2] == 1, f"job {trial} stream output")


def test_stream_input(seed=6):
    rng = random.Random(seed)
    desc = Descriptor.from_text("job nt=2 nr=3 qam=16 out=llr budget=8 clip=12 nsc=5 reuse=2 "
                                "sigma2inv=per_sc")
    matrices = [random_channel(rng, 3, 2, 3000) for _ in range(desc.groups)]
    ys = [[(rng.randrange(-9000, 9000), rng.randrange(-9000, 9000)) for _ in range(3)]
          for _ in range(desc.nsc)]
    memory = load_job(desc, matrices, ys, [rng.randrange(1, 1 << 16) for _ in range(desc.nsc)])
    words = desc.to_words()
    beats = stream_input_beats(words, memory.read, filler=lambda: 0xDEADBEEF)
    places = stream_input_places(words)
    check([(b[1] >> 16, b[1] & 0xFFFF) for b in beats] == places, "stream places")
    check(beats[4][0] >> 32 == 0xDEADBEEF and beats[5][0] >> 32 == 0xDEADBEEF,
          "stream filler in the unused words of the y and 1/sigma^2 records")
    check(stream_consume(words, beats) == (None, len(beats)), "good input is taken whole")

    # the next job's beats follow and stay untouched
    following = [(0, 0, 0)] * 4 + [(0, 0, 1)]
    check(stream_consume(words, beats + following) == (None, len(beats)), "input ends at tlast")
    wrong_kind = list(beats)
    wrong_kind[4] = (wrong_kind[4][0], wrong_kind[4][1] ^ 3 << 16, 0)
    check(stream_consume(words, wrong_kind + following) == (4, len(beats)), "wrong kind")
    wrong_sc = list(beats)
    wrong_sc[9] = (wrong_sc[9][0], wrong_sc[9][1] ^ 1, 0)
    check(stream_consume(words, wrong_sc) == (9, len(beats)), "wrong subcarrier")
    early = beats[:6]
    early[5] = (early[5][0], early[5][1], 1)
    check(stream_consume(words, early + following) == (5, 6), "early tlast ends the input")
    late = list(beats)
    late[-1] = (late[-1][0], late[-1][1], 0)
    late += [(1, 7, 0), (2, 3 << 16, 1)]
    check(stream_consume(words, late + following) == (len(beats) - 1, len(beats) + 2),
          "missing tlast runs to the next tlast")
    missing = beats[:7] + beats[8:]
    check(stream_consume(words, missing)[1] == len(beats) - 1, "missing beat")
    extra = beats[:3] + [beats[2]] + beats[3:]
    check(stream_consume(words, extra) == (3, len(beats) + 1), "extra beat")
    check(stream_consume(words, beats[-1:]) == (0, 1), "tlast on the first beat")


def _check_llrs(trial, record, vector, qr, codes, desc, sigma):
    exhaustive = fixed_point_exhaustive(qr.R, vector.ybar, vector.qam_per_level, qr.perm)
    shift = desc.llr_shift + 2 * qr.exponent
    C = clip_metric(desc.clip, desc.llr_shift, qr.exponent, sigma)
    lam_bar = clipped(exhaustive.lam_bar, exhaustive.lam_ml, C)
    expected = bytearray()
    for stream in range(len(codes)):
        k = qr.perm.index(stream)
        bits = 2 * {1: 1, 2: 2}[codes[stream]]
        for position in range(bits):
            n = bits - 1 - position
            value = lam_bar[k][position]
            if value == METRIC_MAX:
                magnitude = desc.clip
            else:
                product = (value - exhaustive.lam_ml) * sigma
                magnitude = min(desc.clip, (product + (1 << shift >> 1)) >> shift if shift else product)
            negative = (exhaustive.symbols[k] >> n) & 1
            expected.append((-magnitude if negative else magnitude) & 0xFF)
    check(bytes(expected) == record, f"job {trial} LLR record {record.hex()} {bytes(expected).hex()}")


# QR RESIDUAL AND BOUND

def test_qr_residual(seed=3, count=400):
    rng = np.random.default_rng(seed)
    worst = (0.0, None)
    for trial in range(count):
        nt = int(rng.integers(1, 9))
        nr = int(rng.integers(nt, 9))
        # estimator scaling: the largest constellation must still fit y in 16 bits
        code = int(rng.integers(1, 7))
        peak = (1 << code) - 1
        amplitude = 32768 / (peak * np.sqrt(nt) * 4)
        amplitude *= float(rng.choice([0.25, 0.5, 1.0, 2.0]))
        values = np.clip(np.round(rng.normal(0, amplitude, (nr, nt, 2))), -32768, 32767).astype(int)
        if not values.any():
            continue
        H = [[(int(values[i, j, 0]), int(values[i, j, 1])) for j in range(nt)] for i in range(nr)]
        residual = qr_residual(H, sorted_qr(H))
        if residual > worst[0]:
            worst = (residual, f"{nr}x{nt} amplitude {amplitude:.0f}")
        check(residual <= QR_RESIDUAL_LIMIT, f"QR residual {residual:.3g} for {nr}x{nt} at {amplitude:.0f}")

    # small H at 4096-QAM, 8x8 with components about 32
    for trial in range(40):
        values = np.round(rng.normal(0, 32, (8, 8, 2))).astype(int)
        H = [[(int(values[i, j, 0]), int(values[i, j, 1])) for j in range(8)] for i in range(8)]
        residual = qr_residual(H, sorted_qr(H))
        if residual > worst[0]:
            worst = (residual, "8x8 amplitude 32")
        check(residual <= QR_RESIDUAL_LIMIT, f"QR residual {residual:.3g} for 8x8 at 32")

    # full-scale corners stay within 28 bits
    for value in [(-32768, -32768), (32767, 32767), (-32768, 32767)]:
        try:
            sorted_qr([[value] * 8 for _ in range(8)])
            sorted_qr([[value if (i + j) % 2 else (-value[0] - 1, value[1]) for j in range(8)]
                       for i in range(8)])
        except QrBoundError as error:
            check(False, f"QR bound at full scale {value}: {error}")
    extremes = np.random.default_rng(seed + 1)
    for trial in range(20):
        signs = extremes.integers(0, 2, (8, 8, 2))
        H = [[(int(-32768 if signs[i, j, 0] else 32767), int(-32768 if signs[i, j, 1] else 32767))
              for j in range(8)] for i in range(8)]
        try:
            residual = qr_residual(H, sorted_qr(H))
            if residual > worst[0]:
                worst = (residual, "8x8 full scale")
        except QrBoundError as error:
            check(False, f"QR bound at full scale: {error}")
    return worst


# DUMP FILES

def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def _complex(value, width):
    return _signed(value & ((1 << width) - 1), width), _signed(value >> width, width)


def _records(path, start):
    records, current = [], {}
    with open(path) as lines:
        for line in lines:
            if line.startswith("#"):
                continue
            tag, *fields = line.split()
            values = [int(field, 16) for field in fields]
            if tag == start and current:
                records.append(current)
                current = {}
            if tag == "z":
                records.append(current)
                check(values[0] == len(records), f"record count of {path}")
                return records
            current[tag] = values
    check(False, f"{path} has no end line")
    return records


def test_dumps():
    here = os.path.dirname(os.path.abspath(__file__))
    with tempfile.TemporaryDirectory() as folder:
        qrd_path = os.path.join(folder, "qrd.hex")
        eng_path = os.path.join(folder, "eng.hex")
        for script, path in (("dump_qrd.py", qrd_path), ("dump_eng.py", eng_path)):
            done = subprocess.run([sys.executable, "-B", os.path.join(here, script), path,
                                   "--seed", "4", "--count", "30"]
                                  + (["--check", "--lookahead", "alternate"] if "eng" in script else []),
                                  capture_output=True, text=True)
            check(done.returncode == 0, f"{script} failed: {done.stdout} {done.stderr}")

        for record in _records(qrd_path, "m"):
            nt, nr = record["m"]
            H = [[_complex(record["h"][j * nr + i], 16) for j in range(nt)] for i in range(nr)]
            qr = sorted_qr(H)
            check(record["e"] == [qr.exponent] and record["p"] == qr.perm, "QR dump header")
            check([_complex(v, 18) for v in record["r"]] == [qr.R[i][j] for i in range(nt) for j in range(nt)],
                  "QR dump R")
            check([_complex(v, 18) for v in record["q"]] == [qr.QH[i][a] for i in range(nt) for a in range(nr)],
                  "QR dump Q^H")
            check(record["s"] == [sum(1 << k for k, flag in enumerate(qr.singular) if flag)], "QR dump flags")

        probing = 0
        for record in _records(eng_path, "v"):
            nt, hard, unbounded, budget, C = record["v"]
            R = [[_complex(record["r"][i * nt + j], 18) for j in range(nt)] for i in range(nt)]
            ybar = [_complex(value, 28) for value in record["y"]]
            lookahead = bool(record["o"][0])
            result = search(R, ybar, record["k"], None if unbounded else budget, bool(hard), C, record["a"],
                            lookahead=lookahead)
            probing += lookahead
            levels = [tuple(record["x"][2 * k:2 * k + 2]) for k in range(nt)]
            check(levels == result.x_levels and record["m"] == [result.lam_ml]
                  and record["n"] == [result.visits], "engine dump result")
            if hard:
                check(record["l"] == [], "engine dump lanes in hard mode")
            else:
                lanes = [(value == METRIC_MAX) << 24 | (value - result.lam_ml)
                         for level in result.lam_bar for value in level]
                check(record["l"] == lanes, "engine dump lanes")
            for k, (zero, mant, shift) in enumerate(zip(*[iter(record["c"])] * 3)):
                c = R[k][k][0]
                if c == 0:
                    check(zero == 1, "reciprocal of a zero diagonal")
                else:
                    check(zero == 0 and 1 << 15 <= mant < 1 << 16
                          and abs(mant * c / 2 ** shift - 1) < 2 ** -12, "reciprocal contract")
        check(probing > 0, "engine dump without a look-ahead vector")


def main():
    started = time.time()
    test_descriptor()
    test_numbers()
    test_staircase()
    test_single_stream()
    test_zero_column()
    test_edge()
    test_budget()
    searches = test_sweep()
    test_large()
    test_probe_order()
    test_cut_assertion()
    test_lookahead_last_pair()
    test_lookahead_reentry()
    test_lookahead_axis()
    differ = test_lookahead_workloads() + test_lookahead_sweep()
    check(differ > 0, "look-ahead never changed a bounded search")
    test_jobs()
    test_stream_input()
    worst, where = test_qr_residual()
    test_dumps()
    print(f"sweep searches {searches}")
    print(f"bounded results changed by the look-ahead {differ}")
    print(f"worst QR residual {worst:.3g} ({worst * 4096:.3f} x 2^-12) at {where}")
    print(f"time {time.time() - started:.1f} s")
    if failures:
        print(f"FAIL test_model ({len(failures)} checks)")
        print("TEST FAILED")
        return 1
    print("PASS test_model")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
