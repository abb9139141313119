from typing import NamedTuple

import numpy as np

METRIC_MAX = (1 << 24) - 1
R_W = 18
QH_W = 18
YBAR_W = 28
WORK_W = 28  # every QR intermediate is a signed value of this width
CORDIC_STEPS = 18
CORDIC_GAIN = 159188  # inverse gain, 18 fraction bits
SINGULAR_LIMIT = 16
NORM_SHIFT = 10


class QrBoundError(AssertionError):
    pass


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return min(high, max(low, value))


def metric_add(*terms):
    total = 0
    for term in terms:
        total = min(METRIC_MAX, total + term)
    return total


def residual_cost(error):
    q = min(32767, (abs(error) + 8) >> 4)
    return (q * q) >> 8


def as_pair(value):
    if isinstance(value, complex):
        assert value.real == int(value.real) and value.imag == int(value.imag)
        return int(value.real), int(value.imag)
    re, im = value
    return int(re), int(im)


def cmul(a, b):
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


# MATRIX EXPONENT

def matrix_exponent(H):
    """Exponent E of one channel matrix.

    H is a list of ``nr`` rows of ``nt`` elements, H[i][j] the path from
    stream j to antenna i. An element is an (re, im) tuple of signed 16-bit
    integers. A Python complex with integral parts is accepted as well.
    """
    largest = 0
    for row in H:
        for element in row:
            re, im = as_pair(element)
            largest = max(largest, abs(re), abs(im))
    if largest == 0:
        return 15
    exponent = 0
    while exponent < 15 and largest << (exponent + 1) <= 32768:
        exponent += 1
    return exponent


# CORDIC

def _check_bound(*values):
    limit = 1 << (WORK_W - 1)
    for value in values:
        if isinstance(value, np.ndarray):
            if value.size and (value.max() >= limit or value.min() < -limit):
                raise QrBoundError("QR value outside 28 bits")
        elif not -limit <= value < limit:
            raise QrBoundError(f"QR value {value} outside 28 bits")


def _gain(value):
    return (value * CORDIC_GAIN + (1 << 17)) >> 18


def _vector(x, y):
    x, y = int(x), int(y)
    negate = x < 0
    if negate:
        x, y = -x, -y
    _check_bound(x, y)
    directions = []
    for step in range(CORDIC_STEPS):
        up = y >= 0
        if up:
            x, y = x + (y >> step), y - (x >> step)
        else:
            x, y = x - (y >> step), y + (x >> step)
        _check_bound(x, y)
        directions.append(up)
    x = _gain(x)
    _check_bound(x)
    return negate, directions, x


def _rotate(u, v, negate, directions):
    if negate:
        u, v = -u, -v
    _check_bound(u, v)
    for step, up in enumerate(directions):
        if up:
            u, v = u + (v >> step), v - (u >> step)
        else:
            u, v = u - (v >> step), v + (u >> step)
        _check_bound(u, v)
    u, v = _gain(u), _gain(v)
    _check_bound(u, v)
    return u, v


# SORTED QR

class QrResult(NamedTuple):
    R: list  # nt x nt of (re, im), zero below the diagonal
    QH: list  # nt x nr of (re, im), 16 fraction bits
    perm: list  # perm[k-1] is the stream at level k
    exponent: int
    singular: list  # singular[k-1] for level k


def _norm_term(value):
    return int(value >> NORM_SHIFT) ** 2


def sorted_qr(H):
    """Sorted CORDIC QR of one channel matrix, exactly as specified.

    H uses the element form of ``matrix_exponent``. R and ybar come out at
    2^(E-1) times the scale of H and y. Raises QrBoundError when a value of
    the working array or of a CORDIC step leaves 28 signed bits.
    """
    nr = len(H)
    nt = len(H[0])
    assert 1 <= nt <= nr <= 8
    exponent = matrix_exponent(H)
    columns = nt + nr

    # working array [H' | I]
    re = np.zeros((nr, columns), dtype=np.int64)
    im = np.zeros((nr, columns), dtype=np.int64)
    for i in range(nr):
        for j in range(nt):
            h_re, h_im = as_pair(H[i][j])
            re[i, j] = h_re << (exponent + 8)
            im[i, j] = h_im << (exponent + 8)
        re[i, nt + i] = 1 << 24
    _check_bound(re, im)

    norms = [sum(_norm_term(re[i, j]) + _norm_term(im[i, j]) for i in range(nr))
             for j in range(nt)]
    streams = list(range(nt))

    for k in range(nt):
        # pivot on the smallest norm
        pick = min(range(k, nt), key=lambda j: (norms[j], streams[j]))
        re[:, [k, pick]] = re[:, [pick, k]]
        im[:, [k, pick]] = im[:, [pick, k]]
        norms[k], norms[pick] = norms[pick], norms[k]
        streams[k], streams[pick] = streams[pick], streams[k]

        # phase rotation per row
        for i in range(k, nr):
            negate, directions, x = _vector(re[i, k], im[i, k])
            re[i, k + 1:], im[i, k + 1:] = _rotate(re[i, k + 1:], im[i, k + 1:],
                                                   negate, directions)
            re[i, k], im[i, k] = x, 0

        # real rotation tree
        rows = nr - k
        level = 0
        while (1 << level) < rows:
            stride = 1 << level
            for offset in range(0, rows, 2 * stride):
                if offset + stride >= rows:
                    continue
                p, q = k + offset, k + offset + stride
                negate, directions, x = _vector(re[p, k], re[q, k])
                assert not negate
                re[p, k + 1:], re[q, k + 1:] = _rotate(re[p, k + 1:], re[q, k + 1:],
                                                       negate, directions)
                im[p, k + 1:], im[q, k + 1:] = _rotate(im[p, k + 1:], im[q, k + 1:],
                                                       negate, directions)
                re[p, k], re[q, k] = x, 0
                im[q, k] = 0
            level += 1

        # norm downdate
        for j in range(k + 1, nt):
            norms[j] = max(0, norms[j] - _norm_term(re[k, j]) - _norm_term(im[k, j]))

    R = [[(0, 0)] * nt for _ in range(nt)]
    for i in range(nt):
        for j in range(i, nt):
            R[i][j] = (sat(rnd(int(re[i, j]), 9), R_W), sat(rnd(int(im[i, j]), 9), R_W))
    QH = [[(sat(rnd(int(re[i, nt + a]), 8), QH_W), sat(rnd(int(im[i, nt + a]), 8), QH_W))
           for a in range(nr)] for i in range(nt)]
    singular = [R[k][k][0] < SINGULAR_LIMIT for k in range(nt)]
    return QrResult(R, QH, streams, exponent, singular)


# Q^H y AND THE METRIC CLIP

def q_h_y(QH, y, exponent):
    """ybar of one vector; y holds nr samples in the element form of matrix_exponent."""
    shift = 17 - exponent
    ybar = []
    for row in QH:
        acc_re = acc_im = 0
        for q, sample in zip(row, y):
            prod = cmul(q, as_pair(sample))
            acc_re += prod[0]
            acc_im += prod[1]
        ybar.append((sat(rnd(acc_re, shift), YBAR_W), sat(rnd(acc_im, shift), YBAR_W)))
    return ybar


def llr_shift_total(llr_shift, exponent):
    return llr_shift + 2 * exponent


def clip_metric(clip, llr_shift, exponent, sigma2inv):
    if sigma2inv == 0:
        return METRIC_MAX
    scaled = clip << llr_shift_total(llr_shift, exponent)
    return min(METRIC_MAX, -(-scaled // sigma2inv))


def reciprocal(diagonal):
    """A reciprocal within the slot contract (mant in [2^15, 2^16), error below 2^-12).

    The engine must give the same result for any reciprocal within the
    contract, so this is a test input, not an expected value.
    """
    if diagonal == 0:
        return 1, 0, 0
    shift = diagonal.bit_length() + 15
    mant = min((1 << 16) - 1, rnd((1 << (shift + 1)) // diagonal, 1))
    return 0, mant, shift
