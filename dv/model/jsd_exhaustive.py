from typing import NamedTuple

import numpy as np

METRIC_MAX = (1 << 24) - 1
BITS_OF_CODE = {1: 2, 2: 4, 3: 6, 4: 8, 5: 10, 6: 12}
MAX_POINTS = 1 << 22


def _cost(error):
    q = np.minimum(32767, (np.abs(error) + 8) >> 4)
    return (q * q) >> 8


def _gray(levels):
    return levels ^ (levels >> 1)


class _Lattice(NamedTuple):
    p_i: list  # per level, PAM level of every candidate vector
    p_q: list
    index: list  # per level, symbol index of every candidate vector


def _enumerate(qam_per_level):
    halves = [BITS_OF_CODE[code] // 2 for code in qam_per_level]
    counts = [1 << half for half in halves]
    total = 1
    for count in counts:
        total *= count * count
    assert total <= MAX_POINTS, "too many vectors for an exhaustive search"
    flat = np.arange(total, dtype=np.int64)
    p_i, p_q, index = [], [], []
    for count, half in zip(counts, halves):
        p_q.append(flat % count)
        flat = flat // count
        p_i.append(flat % count)
        flat = flat // count
        index.append(_gray(p_i[-1]) << half | _gray(p_q[-1]))
    return _Lattice(p_i, p_q, index), counts


class ExhaustiveResult(NamedTuple):
    x_levels: list  # ML (pI, pQ) per level, level 1 first
    symbols: list  # ML symbol index per level
    lam_ml: int
    lam_bar: list  # per level, bit b-1 first: best metric with that bit flipped
    metric: np.ndarray  # metric of every vector, for further checks


def fixed_point_exhaustive(R, ybar, qam_per_level, perm=None):
    """Exhaustive search over the fixed-point R and ybar of one vector.

    Every vector's metric is the sum of d() over both dimensions of every
    level. The block adds these terms one at a time with saturation at MAX,
    level nt first. All terms are non-negative, so any order of saturating
    adds gives min(MAX, exact sum), which is what is computed here. Ties on
    the ML metric go to the lowest symbol indices in stream order (stream 0
    most significant); perm[k-1] is the stream of level k.
    """
    nt = len(ybar)
    perm = list(range(nt)) if perm is None else list(perm)
    lattice, counts = _enumerate(qam_per_level)
    x_re = [2 * lattice.p_i[k] - (counts[k] - 1) for k in range(nt)]
    x_im = [2 * lattice.p_q[k] - (counts[k] - 1) for k in range(nt)]

    metric = np.zeros_like(x_re[0])
    for k in range(nt - 1, -1, -1):
        b_re = np.full_like(metric, ybar[k][0])
        b_im = np.full_like(metric, ybar[k][1])
        for j in range(k + 1, nt):
            r_re, r_im = R[k][j]
            b_re = b_re - (r_re * x_re[j] - r_im * x_im[j])
            b_im = b_im - (r_re * x_im[j] + r_im * x_re[j])
        c = R[k][k][0]
        metric = metric + _cost(b_re - c * x_re[k]) + _cost(b_im - c * x_im[k])
    metric = np.minimum(metric, METRIC_MAX)

    lam_ml = int(metric.min())
    ties = np.flatnonzero(metric == lam_ml)
    level_of = {stream: k for k, stream in enumerate(perm)}
    keys = [lattice.index[level_of[stream]][ties] for stream in range(nt)]
    best = int(ties[np.lexsort(keys[::-1])[0]])

    symbols = [int(lattice.index[k][best]) for k in range(nt)]
    x_levels = [(int(lattice.p_i[k][best]), int(lattice.p_q[k][best])) for k in range(nt)]
    lam_bar = counter_metrics(metric, qam_per_level, symbols, lattice)
    return ExhaustiveResult(x_levels, symbols, lam_ml, lam_bar, metric)


def counter_metrics(metric, qam_per_level, symbols, lattice=None):
    """Best metric per bit over the vectors that differ from symbols in that bit.

    symbols holds one symbol index per level; the result is per level, bit
    b-1 first.
    """
    if lattice is None:
        lattice, _ = _enumerate(qam_per_level)
    result = []
    for k, code in enumerate(qam_per_level):
        per_level = []
        for n in range(BITS_OF_CODE[code] - 1, -1, -1):
            flipped = ((lattice.index[k] >> n) & 1) != ((symbols[k] >> n) & 1)
            per_level.append(int(metric[flipped].min()))
        result.append(per_level)
    return result


def metric_of(metric_table, qam_per_level, x_levels):
    """Metric of one vector from the table of fixed_point_exhaustive."""
    flat = 0
    weight = 1
    for code, (p_i, p_q) in zip(qam_per_level, x_levels):
        count = 1 << (BITS_OF_CODE[code] // 2)
        flat += (p_q + count * p_i) * weight
        weight *= count * count
    return int(metric_table[flat])


def float_maxlog(H, y, qam_per_stream, units):
    """Floating-point exhaustive max-log LLRs from H and y directly.

    H is nr x nt and y has nr entries, as (re, im) tuples or complex.
    Symbol components are the odd integers 2p-(L-1). units converts a
    difference of ||y - Hx||^2 into LLRs, which is sigma2inv 2^-(llr_shift+18)
    for the block. The result is a list in LLR record order (stream 0 first,
    bit b-1 first) of min over bit 1 minus min over bit 0, times units, so
    a positive value favours bit 0.
    """
    return float_maxlog_many(H, [y], qam_per_stream, units)[0]


def float_maxlog_many(H, ys, qam_per_stream, units):
    """float_maxlog for several vectors of one channel, sharing the lattice."""
    H = np.array([[complex(*element) if not isinstance(element, complex) else element
                   for element in row] for row in H])
    lattice, counts = _enumerate(qam_per_stream)
    nt = len(qam_per_stream)
    x = np.stack([(2 * lattice.p_i[s] - (counts[s] - 1)) + 1j * (2 * lattice.p_q[s] - (counts[s] - 1))
                  for s in range(nt)])
    products = H @ x
    ones = []
    for s in range(nt):
        for n in range(BITS_OF_CODE[qam_per_stream[s]] - 1, -1, -1):
            ones.append(((lattice.index[s] >> n) & 1) == 1)

    result = []
    for y in ys:
        y = np.array([complex(*sample) if not isinstance(sample, complex) else sample
                      for sample in y])
        residual = y[:, None] - products
        distance = np.sum(residual.real ** 2 + residual.imag ** 2, axis=0)
        result.append([(distance[one].min() - distance[~one].min()) * units for one in ones])
    return result
