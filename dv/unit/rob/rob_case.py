#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from jsd_job import hard_record, llr_record  # noqa: E402

MAX = 2**24 - 1
NT_MAX = 8
LANES = 16
CHUNK = 16


def pack(fields):
    """Packs (value, width) pairs MSB first, in the field order of jsd_pkg."""
    word, width = 0, 0
    for value, bits in fields:
        word = (word << bits) | (value & ((1 << bits) - 1))
        width += bits
    return f"{word:0{(width + 3) // 4}x}"


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def gray(p):
    return p ^ (p >> 1)


def robmeta(e):
    return pack([(e["job"], 6), (e["sc"], 16), (e["eoj"], 1), (e["bad"], 1), (e["killed"], 1),
                 (e["nt"], 4)] + [(e["qam"][7 - s], 3) for s in range(NT_MAX)]
                + [(e["perm"][7 - k], 3) for k in range(NT_MAX)]
                + [(e["hard"], 1), (e["clip"], 7), (e["llr_shift"], 6), (e["sigma"], 16),
                   (e["exp"], 4), (0, 1), (e["nt"], 11)])


def beat(tag, job, killed, first, last, index, metric, xml, lanes):
    fields = [(tag, 6), (job, 6), (killed, 1), (first, 1), (last, 1), (index, 3), (metric, 24)]
    for k in reversed(range(NT_MAX)):
        fields += [(xml[k][0], 6), (xml[k][1], 6)]
    for j in reversed(range(LANES)):
        no_counter, delta = lanes[j] if j < len(lanes) else (0, 0)
        fields += [(no_counter, 1), (delta, 24)]
    return pack(fields)


def chunk(job, eoj, killed, bad, vec_last, data):
    padded = list(data) + [0] * (CHUNK - len(data))
    fields = [(job, 6), (eoj, 1), (killed, 1), (bad, 1), (vec_last, 1), (len(data), 5)]
    fields += [(b, 8) for b in reversed(padded)]
    return pack(fields)


def delta_value(rng, sigma, t, room):
    """A counter-hypothesis distance that keeps the metric below MAX."""
    roll = rng.random()
    if roll < 0.1:
        value = 0
    elif roll < 0.15:
        value = room
    elif sigma and roll < 0.7:
        # Near the rounding points of the scaled value.
        llr = rng.randint(0, 130)
        base = ((2 * llr + 1) << t) // (2 * sigma) if t < 60 else 0
        value = base + rng.randint(-2, 2)
    else:
        value = rng.randint(0, MAX - 1)
    return max(0, min(room, value))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rate", action="store_true",
                        help="one 4x4 16-QAM LLR job with no kills, for the rate check")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    allocs, results, counts, chunks, rels = [], [], [], [], []
    kill_job = 63 if args.rate else rng.randrange(args.jobs)
    # A second job is killed by the testbench while its records leave.
    late_job = 62 if args.rate else (kill_job + 1 + rng.randrange(args.jobs - 1)) % args.jobs
    tag = 0
    for job in range(args.jobs):
        nt = 4 if args.rate else rng.randint(1, NT_MAX)
        qam = [(2 if args.rate else rng.randint(1, 6)) if s < nt else 0 for s in range(NT_MAX)]
        hard = 0 if args.rate else int(rng.random() < 0.3)
        clip = rng.choice([1, 127, rng.randint(1, 127)])
        llr_shift = rng.choice([0, rng.randint(0, 30), 63])
        bad = 0 if args.rate or job == late_job else int(rng.random() < 0.2)
        nsc = 0 if bad else rng.randint(1, 20)
        if args.rate:
            nsc = 400
        if job == late_job:
            nsc = 24
        for sc in range(nsc):
            perm = list(range(nt))
            rng.shuffle(perm)
            perm += [0] * (NT_MAX - nt)
            sigma = rng.choice([0, 1, 65535, rng.randint(0, 65535), rng.randint(0, 300)])
            exp = rng.randint(0, 15)
            killed = 0 if args.rate else int(rng.random() < 0.08)
            e = dict(job=job, sc=sc, eoj=0, bad=0, killed=killed, nt=nt, qam=qam, perm=perm,
                     hard=hard, clip=clip, llr_shift=llr_shift, sigma=sigma, exp=exp)
            allocs.append(robmeta(e))
            rels.append(pack([(tag, 6), (job, 6), (sc, 16)]))
            t = llr_shift + 2 * exp
            level_code = [qam[perm[k]] for k in range(nt)]
            xml = [(rng.randrange(1 << c), rng.randrange(1 << c)) for c in level_code]
            xml += [(0, 0)] * (NT_MAX - nt)
            index = [(gray(xml[k][0]) << level_code[k]) | gray(xml[k][1]) for k in range(nt)]
            metric = rng.choice([0, MAX - 1, rng.randint(0, MAX - 1), rng.randint(0, 4096)])
            bits = []  # level-major (ml bit, no_counter, delta)
            for k in range(nt):
                b = 2 * level_code[k]
                for n in reversed(range(b)):
                    no_counter = int(rng.random() < 0.1)
                    bits.append(((index[k] >> n) & 1, no_counter,
                                 delta_value(rng, sigma, t, MAX - 1 - metric)))
            beats = []
            if killed:
                counts.append(0)
            else:
                result_killed = 0 if args.rate else int(rng.random() < 0.08)
                if result_killed:
                    beats.append(beat(tag, job, 1, 1, 1, 0, 0, [(0, 0)] * NT_MAX, []))
                elif hard:
                    beats.append(beat(tag, job, 0, 1, 1, 0, metric, xml, []))
                else:
                    nbeats = (len(bits) + LANES - 1) // LANES
                    for n in range(nbeats):
                        lanes = [(nc, d) for _, nc, d in bits[LANES * n:LANES * (n + 1)]]
                        beats.append(beat(tag, job, 0, int(n == 0), int(n == nbeats - 1), n,
                                          metric if n == 0 else 0,
                                          xml if n == 0 else [(0, 0)] * NT_MAX, lanes))
                counts.append(len(beats))
                results += beats
                if not result_killed and job != kill_job:
                    if hard:
                        record = [metric & 255, (metric >> 8) & 255, metric >> 16, exp]
                        for s in range(nt):
                            k = perm.index(s)
                            record += [index[k] & 255, index[k] >> 8]
                        if nt % 2:
                            record += [0, 0]
                    else:
                        llr = []
                        for ml, nc, d in bits:
                            mag = clip if nc else min(clip, rnd(d * sigma, t))
                            llr.append((-mag if ml else mag) & 255)
                        record = []
                        offsets = [0]
                        for k in range(nt):
                            offsets.append(offsets[-1] + 2 * level_code[k])
                        for s in range(nt):
                            k = perm.index(s)
                            record += llr[offsets[k]:offsets[k + 1]]
                    # The verification model must agree with the reading above.
                    lam_bar, position = [], 0
                    for k in range(nt):
                        per_level = []
                        for _ in range(2 * level_code[k]):
                            _, nc, d = bits[position]
                            per_level.append(MAX if nc else metric + d)
                            position += 1
                        lam_bar.append(per_level)
                    result = SimpleNamespace(symbols=index, lam_ml=metric, lam_bar=lam_bar)
                    if hard:
                        model = hard_record(result, perm[:nt], exp)
                    else:
                        model = llr_record(result, perm[:nt], qam[:nt], exp, clip, llr_shift, sigma)
                    assert list(model) == record, (job, sc, list(model), record)
                    pieces = [record[i:i + CHUNK] for i in range(0, len(record), CHUNK)]
                    for i, piece in enumerate(pieces):
                        chunks.append(chunk(job, 0, 0, 0, int(i == len(pieces) - 1), piece))
            tag = (tag + 1) % 64
        e = dict(job=job, sc=0, eoj=1, bad=bad, killed=0, nt=0, qam=[0] * 8, perm=[0] * 8,
                 hard=0, clip=0, llr_shift=0, sigma=0, exp=0)
        allocs.append(robmeta(e))
        counts.append(0)
        chunks.append(chunk(job, 1, int(job == kill_job), bad, 0, []))
        tag = (tag + 1) % 64

    def write(name, lines):
        with open(f"{args.out}/{name}", "w") as f:
            f.write("\n".join(lines) + "\n")

    write("alloc.hex", allocs)
    write("count.hex", [f"{c:x}" for c in counts])
    write("result.hex", results)
    write("chunk.hex", chunks)
    write("rel.hex", rels)
    with open(f"{args.out}/params.txt", "w") as f:
        f.write(f"{len(allocs)} {len(results)} {len(chunks)} {len(rels)} {kill_job} {late_job}\n")


if __name__ == "__main__":
    main()
