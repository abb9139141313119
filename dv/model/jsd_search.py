from typing import NamedTuple

from jsd_desc import BUDGET_LIMIT, QAM_BITS
from jsd_qr import METRIC_MAX, cmul, metric_add, residual_cost


def gray(level):
    return level ^ (level >> 1)


def symbol_index(levels, code):
    half = QAM_BITS[code] // 2
    return gray(levels[0]) << half | gray(levels[1])


def pam_value(level, count):
    return 2 * level - (count - 1)


# SLICE AND ZIG-ZAG

def slice_level(a, c, count):
    return min(range(count), key=lambda p: (abs(a - c * pam_value(p, count)), p))


def zigzag(a, c, count):
    """PAM levels of one dimension in rank order."""
    start = slice_level(a, c, count)
    step = 1 if a - c * pam_value(start, count) >= 0 else -1
    order = [start]
    distance = 1
    while len(order) < count:
        for level in (start + distance * step, start - distance * step):
            if 0 <= level < count:
                order.append(level)
        distance += 1
    return order


# ONE LEVEL OF THE TREE

PHASE_D, PHASE_I, PHASE_Q, PHASE_DONE = "D", "I", "Q", "done"
NEXT_PHASE = {PHASE_D: PHASE_I, PHASE_I: PHASE_Q, PHASE_Q: PHASE_DONE}


class LevelState:
    """Enumeration state of one entry of a level.

    Besides the zig-zag orders and the staircase it holds the look-ahead
    state, which an entry resets with the staircase: the probe phase, the
    bisection bounds lo and hi, the phase-D result t and the three cuts.
    """

    def __init__(self, code, b, c, parent_metric):
        self.code = code
        self.count = 1 << (QAM_BITS[code] // 2)
        self.b = b
        self.c = c
        self.parent_metric = parent_metric
        self.order_i = zigzag(b[0], c, self.count)
        self.order_q = zigzag(b[1], c, self.count)
        self.diagonal = 0
        self.alive = [rank == 0 for rank in range(self.count)]
        self.cursor = 0
        self.exhausted = False
        self.visited = False

        # look-ahead
        self.phase = PHASE_D
        self.low = 0
        self.high = self.count - 1
        self.diagonal_result = None
        self.cut_d = self.count
        self.cut_i = self.count
        self.cut_q = self.count

    def on_grid(self, diagonal, rank_i):
        return 0 <= rank_i < self.count and 0 <= diagonal - rank_i < self.count

    def inside(self, rank_i, rank_q):
        return (rank_i < self.cut_i and rank_q < self.cut_q
                and (rank_i < self.cut_d or rank_q < self.cut_d))

    def next_pair(self):
        while not self.exhausted:
            last_q = min(self.diagonal, self.count - 1)
            for rank_q in range(self.cursor, last_q + 1):
                rank_i = self.diagonal - rank_q
                if rank_i < self.count and self.alive[rank_i]:
                    # the cuts reach the mask when they are made, so the
                    # mask alone must never offer a pair outside them
                    assert self.inside(rank_i, rank_q), "selected pair outside the cuts"
                    self.cursor = rank_q + 1
                    return rank_i, rank_q
            self.next_diagonal()
        return None

    def next_diagonal(self):
        diagonal = self.diagonal
        if diagonal + 1 > 2 * (self.count - 1):
            self.exhausted = True
            return

        def alive_or_off(rank_i):
            if not self.on_grid(diagonal, rank_i):
                return True
            return self.alive[rank_i] and self.inside(rank_i, diagonal - rank_i)

        following = [alive_or_off(rank_i) and alive_or_off(rank_i - 1)
                     and self.on_grid(diagonal + 1, rank_i)
                     and self.inside(rank_i, diagonal + 1 - rank_i)
                     for rank_i in range(self.count)]
        if not any(following):
            self.exhausted = True
            return
        self.diagonal = diagonal + 1
        self.alive = following
        self.cursor = 0

    def remove(self, rank_i):
        self.alive[rank_i] = False

    def levels(self, rank_i, rank_q):
        return self.order_i[rank_i], self.order_q[rank_q]

    def metric(self, levels):
        x_i = pam_value(levels[0], self.count)
        x_q = pam_value(levels[1], self.count)
        return metric_add(self.parent_metric,
                          residual_cost(self.b[0] - self.c * x_i),
                          residual_cost(self.b[1] - self.c * x_q))

    # LOOK-AHEAD

    def probe_pair(self):
        """Probe of a horizontal visit from the state before it, or None."""
        if self.phase == PHASE_DONE:
            return None
        middle = (self.low + self.high + 1) >> 1
        return {PHASE_D: (middle, middle), PHASE_I: (middle, 0), PHASE_Q: (0, middle)}[self.phase]

    def probe_update(self, over):
        assert self.phase != PHASE_DONE
        middle = (self.low + self.high + 1) >> 1
        assert self.low < middle <= self.high
        if over:
            self.high = middle - 1
            cuts = (self.cut_d, self.cut_i, self.cut_q)
            if self.phase == PHASE_D:
                self.cut_d = middle
            elif self.phase == PHASE_I:
                self.cut_i = middle
            else:
                self.cut_q = middle
            assert all(new <= old for new, old in zip((self.cut_d, self.cut_i, self.cut_q), cuts)), \
                "a cut rose within one entry"
            # the current diagonal loses its pairs outside the new cut at once
            for rank_i in range(self.count):
                rank_q = self.diagonal - rank_i
                if self.on_grid(self.diagonal, rank_i) and not self.inside(rank_i, rank_q):
                    self.alive[rank_i] = False
        else:
            self.low = middle

        while self.phase != PHASE_DONE and self.low == self.high:
            if self.phase == PHASE_D:
                self.diagonal_result = self.low
            self.phase = NEXT_PHASE[self.phase]
            if self.phase != PHASE_DONE:
                self.low = self.diagonal_result
                self.high = self.count - 1


# SEARCH

class Visit(NamedTuple):
    level: int
    rank_i: int
    rank_q: int
    levels: tuple
    metric: int
    outcome: str  # removed, skipped, descend or leaf
    probe_phase: str | None = None  # D, I or Q; None without a probe
    probe: tuple | None = None  # (rank_i, rank_q)
    probe_levels: tuple | None = None
    probe_metric: int | None = None
    probe_over: bool | None = None


class SearchResult(NamedTuple):
    x_levels: list  # (pI, pQ) per level, level 1 first
    lam_ml: int
    lam_bar: list | None  # per level, bit b-1 first; None in hard mode
    visits: int
    symbols: list  # symbol index per level, level 1 first
    trace: list | None
    probes: int = 0


def search(R, ybar, qam_per_level, budget, hard, C, perm=None, trace=False, lookahead=False):
    """Depth-first search of one vector.

    R is nt x nt of (re, im) with row k-1 for level k, ybar one (re, im) per
    level, qam_per_level the QAM code of each level (level 1 first). budget
    is None for unbounded. perm (default identity) maps level k to stream
    perm[k-1] and only matters for the tie rule, which compares symbol
    indices in stream order. With trace set, every visit is recorded with
    its probe. lookahead is the descriptor bit of the same name.
    """
    nt = len(ybar)
    perm = list(range(nt)) if perm is None else list(perm)
    assert budget is None or nt <= budget <= BUDGET_LIMIT
    bits = [QAM_BITS[code] for code in qam_per_level]

    # result state, indexed by level - 1; lam_bar[k][n] is bit n
    ml_levels = None
    ml_symbols = None
    lam_ml = METRIC_MAX
    lam_bar = None if hard else [[METRIC_MAX] * count for count in bits]

    path_levels = [None] * nt
    path_symbols = [None] * nt
    states = [None] * nt
    visits = 0
    probes = 0
    record = [] if trace else None

    def enter(k, parent_metric):
        row = R[k - 1]
        b_re, b_im = ybar[k - 1]
        for j in range(k + 1, nt + 1):
            count = 1 << (bits[j - 1] // 2)
            x = (pam_value(path_levels[j - 1][0], count), pam_value(path_levels[j - 1][1], count))
            prod = cmul(row[j - 1], x)
            b_re -= prod[0]
            b_im -= prod[1]
        states[k - 1] = LevelState(qam_per_level[k - 1], (b_re, b_im), row[k - 1][0], parent_metric)

    def differing_max(k, symbol):
        # largest lam_bar over the bits of level k where symbol differs from x_ML
        if ml_symbols is None:
            return max(lam_bar[k - 1])
        diff = symbol ^ ml_symbols[k - 1]
        return max((value for n, value in enumerate(lam_bar[k - 1]) if diff >> n & 1), default=0)

    def radii(k, symbol):
        below = max((max(lam_bar[j - 1]) for j in range(1, k)), default=0)
        ancestors = max((differing_max(j, path_symbols[j - 1]) for j in range(k + 1, nt + 1)),
                        default=0)
        own = max(lam_bar[k - 1])
        return max(below, own, ancestors), max(lam_ml, below, ancestors, differing_max(k, symbol))

    def stream_key(symbols):
        key = [0] * nt
        for k in range(nt):
            key[perm[k]] = symbols[k]
        return key

    def leaf(metric, leaf_levels, leaf_symbols):
        nonlocal ml_levels, ml_symbols, lam_ml
        replace = (ml_symbols is None or metric < lam_ml
                   or (metric == lam_ml and stream_key(leaf_symbols) < stream_key(ml_symbols)))
        if replace:
            if lam_bar is not None and ml_symbols is not None:
                for k in range(nt):
                    diff = leaf_symbols[k] ^ ml_symbols[k]
                    for n in range(bits[k]):
                        if diff >> n & 1:
                            lam_bar[k][n] = lam_ml
            lam_ml = metric
            ml_levels = list(leaf_levels)
            ml_symbols = list(leaf_symbols)
        elif lam_bar is not None:
            for k in range(nt):
                diff = leaf_symbols[k] ^ ml_symbols[k]
                for n in range(bits[k]):
                    if diff >> n & 1 and lam_bar[k][n] > metric:
                        lam_bar[k][n] = metric
        if lam_bar is not None:
            ceiling = min(METRIC_MAX, lam_ml + C)
            for per_level in lam_bar:
                for n, value in enumerate(per_level):
                    per_level[n] = min(value, ceiling)

    k = nt
    enter(nt, 0)
    while budget is None or visits < budget:
        state = states[k - 1]
        pair = state.next_pair()
        if pair is None:
            if k == nt:
                break
            k += 1
            continue

        visits += 1
        levels = state.levels(*pair)
        metric = state.metric(levels)
        symbol = symbol_index(levels, qam_per_level[k - 1])
        if hard:
            level_radius = candidate_radius = lam_ml
        else:
            level_radius, candidate_radius = radii(k, symbol)


        # probe of a horizontal visit, compared with the same level radius
        probe = probe_phase = probe_levels = probe_metric = probe_over = None
        if lookahead and state.visited:
            probe = state.probe_pair()
        state.visited = True
        if probe is not None:
            probes += 1
            probe_phase = state.phase
            probe_levels = state.levels(*probe)
            probe_metric = state.metric(probe_levels)
            probe_over = probe_metric > level_radius

        if metric > level_radius:
            state.remove(pair[0])
            outcome = "removed"
        elif metric > candidate_radius:
            outcome = "skipped"
        elif k > 1:
            outcome = "descend"
        else:
            outcome = "leaf"
        if probe is not None:
            state.probe_update(probe_over)

        if outcome == "descend":
            path_levels[k - 1] = levels
            path_symbols[k - 1] = symbol
        elif outcome == "leaf":
            path_levels[0] = levels
            path_symbols[0] = symbol
            leaf(metric, path_levels, path_symbols)
        if record is not None:
            record.append(Visit(k, pair[0], pair[1], levels, metric, outcome, probe_phase, probe,
                                probe_levels, probe_metric, probe_over))
        if outcome == "descend":
            k -= 1
            enter(k, metric)

    assert ml_levels is not None, "no leaf reached"
    lam_out = None
    if lam_bar is not None:
        lam_out = [list(reversed(per_level)) for per_level in lam_bar]
    return SearchResult(ml_levels, lam_ml, lam_out, visits, ml_symbols, record, probes)
