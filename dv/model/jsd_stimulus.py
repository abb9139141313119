import math

from jsd_desc import QAM_BITS

Y_RMS = 4096  # received rms per component, 18 dB below full scale


def pam_count(code):
    return 1 << (QAM_BITS[code] // 2)


def symbol_energy(code):
    count = pam_count(code)
    return 2 * (count * count - 1) / 3


def channel_amplitude(codes):
    """Per-component rms of H that puts y at Y_RMS, as a channel estimator scales it."""
    energy = sum(symbol_energy(code) for code in codes)
    return Y_RMS / math.sqrt(energy)


def clamp16(value):
    return max(-32768, min(32767, int(round(value))))


def random_channel(rng, nr, nt, amplitude):
    return [[(clamp16(rng.gauss(0, amplitude)), clamp16(rng.gauss(0, amplitude)))
             for _ in range(nt)] for _ in range(nr)]


def random_levels(rng, codes):
    return [(rng.randrange(pam_count(code)), rng.randrange(pam_count(code))) for code in codes]


def symbols_of(levels, codes):
    return [(2 * p_i - (pam_count(code) - 1), 2 * p_q - (pam_count(code) - 1))
            for (p_i, p_q), code in zip(levels, codes)]


def noise_power(H, codes, snr_db):
    """Complex noise power per antenna for an SNR per receive antenna."""
    gain = sum(h[0] ** 2 + h[1] ** 2 for row in H for h in row) / len(H)
    energy = sum(symbol_energy(code) for code in codes) / len(codes)
    return gain * energy / 10 ** (snr_db / 10)


def received(rng, H, x, n0):
    component = math.sqrt(n0 / 2)
    y = []
    for row in H:
        re = sum(h[0] * s[0] - h[1] * s[1] for h, s in zip(row, x)) + rng.gauss(0, component)
        im = sum(h[0] * s[1] + h[1] * s[0] for h, s in zip(row, x)) + rng.gauss(0, component)
        y.append((clamp16(re), clamp16(im)))
    return y


def llr_scaling(n0, lsb=0.5):
    """sigma2inv and llr_shift for max-log LLRs of n0, in units of lsb.

    sigma2inv 2^-(llr_shift+18) is the LLR per squared y unit, 1/(n0 lsb).
    The result keeps sigma2inv in [2^15, 2^16) where llr_shift allows.
    """
    units = 1 / (n0 * lsb)
    shift = 0
    while shift < 63 and units * 2 ** (shift + 19) < 65536:
        shift += 1
    sigma = min(65535, max(1, int(round(units * 2 ** (shift + 18)))))
    return sigma, shift
