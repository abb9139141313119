#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from jsd_qr import clip_metric as model_clip_metric  # noqa: E402
from jsd_qr import q_h_y  # noqa: E402

MAX = 2**24 - 1
NT_MAX = 8
NR_MAX = 8
SLOTS = 64


def pack(fields):
    """Packs (value, width) pairs MSB first, in the field order of jsd_pkg."""
    word = 0
    width = 0
    for value, bits in fields:
        word = (word << bits) | (value & ((1 << bits) - 1))
        width += bits
    return word, width


def hexline(fields):
    word, width = pack(fields)
    return f"{word:0{(width + 3) // 4}x}"


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return min(high, max(low, value))


def clip_metric(clip, llr_shift, exponent, sigma):
    if sigma == 0:
        return MAX
    t = llr_shift + 2 * exponent
    num = clip << t
    return min(MAX, -(-num // sigma))


def pick_sigma(rng, p, exponent):
    """Favours values that divide clip 2^t exactly or sit next to such a value."""
    roll = rng.random()
    if roll < 0.4:
        t = p["llr_shift"] + 2 * exponent
        target = max(1, (p["clip"] << t) // rng.choice([1, 2, 3, 7, 2**23, 2**24 - 2, 2**24 - 1, 2**24]))
        while target > 65535:
            target >>= 1
        return max(0, min(65535, target + rng.choice([-1, 0, 0, 1])))
    return pick(rng, [0, 1, 65535], 0, 65535)


def vparams(p):
    qam = [(p["qam"][7 - s], 3) for s in range(NT_MAX)]
    return [(p["nt"], 4)] + qam + [
        (p["out_hard"], 1),
        (p["clip"], 7),
        (p["llr_shift"], 6),
        (p["unbounded"], 1),
        (p["budget"], 11),
        (p["lookahead"], 1),
    ]


def samples(values, bits):
    out = []
    for re, im in reversed(values):
        out += [(im, bits), (re, bits)]
    return out


def pick(rng, choices, low, high):
    return rng.choice(choices) if rng.random() < 0.3 else rng.randint(low, high)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rate", action="store_true",
                        help="one job of fixed shape and no kill, for the rate check")
    parser.add_argument("--antennas", type=int, default=4,
                        help="nt and nr of the rate job (default 4)")
    parser.add_argument("--reuse", type=int, default=4,
                        help="vectors per matrix of the rate job (default 4)")
    parser.add_argument("--kill-share", type=float, default=0.3,
                        help="share of jobs the testbench kills (default 0.3)")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    yrecs, vrecs, kinds = [], [], []
    qslots = [None] * SLOTS
    slot = 0
    groups = 0
    # Killed jobs are killed by the testbench at a random point of their input.
    kill_jobs = set() if args.rate else {j for j in range(args.jobs) if rng.random() < args.kill_share}
    for job in range(args.jobs):
        bad = rng.random() < 0.15 and job not in kill_jobs and not args.rate
        nr = args.antennas if args.rate else rng.randint(1, NR_MAX)
        nt = args.antennas if args.rate else rng.randint(1, nr)
        p = {
            "nt": nt,
            "qam": [rng.randint(1, 6) if s < nt else 0 for s in range(NT_MAX)],
            "out_hard": rng.randint(0, 1),
            "clip": pick(rng, [1, 127], 1, 127),
            "llr_shift": pick(rng, [0, 63], 0, 24),
            "unbounded": 0,
            "budget": rng.randint(nt, 1024),
            "lookahead": nt & 1,  # passed through untouched
        }
        per_sc = rng.random() < 0.7
        job_sigma = pick(rng, [0, 1, 65535], 0, 65535)
        nsc = 0 if bad else rng.randint(1, 12)
        reuse = rng.randint(1, 5)
        if args.rate:
            # Every group has a slot of its own, so the job fits the 64 slots.
            nsc, reuse = min(240, SLOTS * args.reuse), args.reuse
        sc = 0
        while sc < nsc:
            exponent = rng.randint(0, 15)
            qh = [[(rng.randint(-2**17, 2**17 - 1), rng.randint(-2**17, 2**17 - 1))
                   for _ in range(NR_MAX)] for _ in range(NT_MAX)]
            if rng.random() < 0.2:
                qh[0][0] = (-2**17, -2**17)
            fields = [(exponent, 4)]
            for row in reversed(range(NT_MAX)):
                fields += samples(qh[row], 18)
            qslots[slot] = hexline(fields)
            last_sc = min(nsc, sc + reuse)
            for v in range(sc, last_sc):
                y = [(rng.randint(-2**15, 2**15 - 1), rng.randint(-2**15, 2**15 - 1))
                     for _ in range(NR_MAX)]
                if rng.random() < 0.1:
                    y = [(-2**15, -2**15)] * NR_MAX
                sigma = pick_sigma(rng, p, exponent) if per_sc else job_sigma
                group_last = int(v == last_sc - 1)
                yrecs.append(hexline(
                    [(job, 6), (v, 16), (slot, 6), (0, 1), (0, 1), (group_last, 1)]
                    + vparams(p) + [(nr, 4), (sigma, 16)] + samples(y, 16)))
                ybar = []
                for i in range(NT_MAX):
                    if i >= nt:
                        ybar.append((0, 0))
                        continue
                    acc_re = sum(qh[i][a][0] * y[a][0] - qh[i][a][1] * y[a][1] for a in range(nr))
                    acc_im = sum(qh[i][a][0] * y[a][1] + qh[i][a][1] * y[a][0] for a in range(nr))
                    ybar.append((sat(rnd(acc_re, 17 - exponent), 28),
                                 sat(rnd(acc_im, 17 - exponent), 28)))
                c = clip_metric(p["clip"], p["llr_shift"], exponent, sigma)
                # The verification model must agree with the reading above.
                assert c == model_clip_metric(p["clip"], p["llr_shift"], exponent, sigma)
                model = q_h_y([row[:nr] for row in qh[:nt]], y[:nr], exponent)
                assert model == ybar[:nt], (model, ybar[:nt])
                vrecs.append(hexline(
                    [(job, 6), (v, 16), (slot, 6), (0, 1), (0, 1)] + vparams(p)
                    + [(sigma, 16), (exponent, 4), (c, 24)] + samples(ybar, 28)))
                kinds.append(1 if job in kill_jobs else 0)
            slot = (slot + 1) % SLOTS
            groups += 1
            sc = last_sc
        # end of job
        zero_p = {k: 0 for k in p}
        zero_p["qam"] = [0] * NT_MAX
        yrecs.append(hexline(
            [(job, 6), (0, 16), (0, 6), (1, 1), (int(bad), 1), (0, 1)]
            + vparams(zero_p) + [(0, 4), (0, 16)] + samples([(0, 0)] * NR_MAX, 16)))
        vrecs.append(hexline(
            [(job, 6), (0, 16), (0, 6), (1, 1), (int(bad), 1)] + vparams(zero_p)
            + [(0, 16), (0, 4), (0, 24)] + samples([(0, 0)] * NT_MAX, 28)))
        kinds.append(3 if job in kill_jobs else 2)
    assert groups <= SLOTS

    with open(f"{args.out}/yrec.hex", "w") as f:
        f.write("\n".join(yrecs) + "\n")
    with open(f"{args.out}/vrec.hex", "w") as f:
        f.write("\n".join(vrecs) + "\n")
    with open(f"{args.out}/kind.hex", "w") as f:
        f.write("\n".join(f"{k:x}" for k in kinds) + "\n")
    with open(f"{args.out}/qslot.hex", "w") as f:
        f.write("\n".join(q if q else "0" for q in qslots) + "\n")
    with open(f"{args.out}/params.txt", "w") as f:
        f.write(f"{len(yrecs)} {groups}\n")


if __name__ == "__main__":
    main()
