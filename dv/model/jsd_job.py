import struct
from typing import NamedTuple

from jsd_desc import QAM_BITS, decode_descriptor, bad_reasons
from jsd_qr import METRIC_MAX, clip_metric, llr_shift_total, q_h_y, rnd, sorted_qr
from jsd_search import search

# STATUS WORD AND IRQ BITS
STAT_DONE = 1 << 8
STAT_ABORTED = 1 << 9
STAT_BAD_DESC = 1 << 10
STAT_SINGULAR = 1 << 11
STAT_BUS_ERR = 1 << 12
IRQ_DONE = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_SINGULAR = 1 << 2

KIND_H = 0
KIND_Y = 1
KIND_SIGMA = 2


# OUTPUT RECORDS

def llr_record(result, perm, qam, exponent, clip, llr_shift, sigma2inv):
    """LLR bytes of one vector, streams in original order, bit b-1 first."""
    shift = llr_shift_total(llr_shift, exponent)
    level_of = {stream: k for k, stream in enumerate(perm)}
    record = bytearray()
    for stream in range(len(perm)):
        k = level_of[stream]
        count = QAM_BITS[qam[stream]]
        for position, lam in enumerate(result.lam_bar[k]):
            n = count - 1 - position
            if lam == METRIC_MAX:
                magnitude = clip
            else:
                magnitude = min(clip, rnd((lam - result.lam_ml) * sigma2inv, shift))
            value = -magnitude if (result.symbols[k] >> n) & 1 else magnitude
            record.append(value & 0xFF)
    return bytes(record)


def hard_record(result, perm, exponent):
    nt = len(perm)
    indices = [0] * nt
    for k, stream in enumerate(perm):
        indices[stream] = result.symbols[k]
    if nt % 2:
        indices.append(0)
    return struct.pack(f"<I{len(indices)}H", result.lam_ml | exponent << 24, *indices)


def vector_record(result, perm, qam, hard, exponent, clip=0, llr_shift=0, sigma2inv=0):
    """Output record of one vector; qam holds the codes in stream order."""
    if hard:
        return hard_record(result, perm, exponent)
    return llr_record(result, perm, qam, exponent, clip, llr_shift, sigma2inv)


# MEMORY IMAGES

def word_sample(word):
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    return (re - 0x10000 if re & 0x8000 else re), (im - 0x10000 if im & 0x8000 else im)


def sample_word(sample):
    return (sample[0] & 0xFFFF) | (sample[1] & 0xFFFF) << 16


def read_words(read_mem, addr, count):
    data = read_mem(addr, 4 * count)
    assert len(data) == 4 * count
    return list(struct.unpack(f"<{count}I", data))


def job_inputs(desc, read_mem):
    """H matrices (nr x nt of (re, im)) and y records (samples, sigma) of a job."""
    matrices = []
    size = desc.nr * desc.nt
    for group in range(desc.groups):
        words = read_words(read_mem, desc.h_addr + 4 * size * group, size)
        matrices.append([[word_sample(words[j * desc.nr + i]) for j in range(desc.nt)]
                         for i in range(desc.nr)])
    records = []
    per_record = desc.y_record_bytes // 4
    for sc in range(desc.nsc):
        words = read_words(read_mem, desc.y_addr + desc.y_record_bytes * sc, per_record)
        y = [word_sample(word) for word in words[:desc.nr]]
        sigma = words[desc.nr] & 0xFFFF if desc.per_sc_sigma else desc.sigma2inv
        records.append((y, sigma))
    return matrices, records


# JOBS

class VectorResult(NamedTuple):
    sc: int
    group: int
    exponent: int
    perm: list
    qam_per_level: list
    ybar: list
    sigma2inv: int
    clip_metric: int
    result: object  # SearchResult
    record: bytes

    @property
    def visits(self):
        return self.result.visits


class JobResult(NamedTuple):
    """Expected outcome of one job.

    out_bytes is the output region (mm) or packet payload (stream) of a job
    that runs to the end. For a killed job it is what the job would have
    written; every byte the block writes for it must match it, and the block
    may leave any byte unwritten. status holds status word bits 8 to 12 and
    irq the IRQ_STATUS bits the retirement sets.
    """

    out_bytes: bytes
    status: int
    irq: int
    flags: dict
    bad_reasons: list
    vectors: list
    matrices: list  # QrResult per group

    @property
    def status_flags(self):
        return self.flags

    def status_word(self, entry):
        return self.status | (entry & 0x3F)


def _flags(status):
    return {
        "done": bool(status & STAT_DONE),
        "aborted": bool(status & STAT_ABORTED),
        "bad_desc": bool(status & STAT_BAD_DESC),
        "singular": bool(status & STAT_SINGULAR),
        "bus_err": bool(status & STAT_BUS_ERR),
    }


def run_job(words, read_mem, build="mm", kill=None):
    """Run one job as the block does.

    read_mem(addr, nbytes) returns the bytes of the H and y regions (in the
    stream build the same image stands for the input beats, see
    stream_input_beats). kill is None, "abort" or "bus_err" and names the
    first cause that killed the job; the testbench decides it from its own
    scenario. A bad descriptor killed by an abort before it was checked is
    passed with kill="abort".
    """
    desc = decode_descriptor(words)
    reasons = bad_reasons(words, build)
    irq = IRQ_DONE if desc.irq else 0

    if kill is not None:
        cause = {"abort": STAT_ABORTED, "bus_err": STAT_BUS_ERR}[kill]
        status = STAT_DONE | cause
    elif reasons:
        status = STAT_DONE | STAT_BAD_DESC
    else:
        status = STAT_DONE

    vectors = []
    matrices = []
    out = bytearray()
    if not reasons:
        stream_qam = desc.stream_qam
        h_list, y_list = job_inputs(desc, read_mem)
        matrices = [sorted_qr(H) for H in h_list]
        for sc, (y, sigma) in enumerate(y_list):
            group = sc // desc.reuse
            qr = matrices[group]
            qam_per_level = [stream_qam[stream] for stream in qr.perm]
            ybar = q_h_y(qr.QH, y, qr.exponent)
            C = clip_metric(desc.clip, desc.llr_shift, qr.exponent, sigma)
            result = search(qr.R, ybar, qam_per_level, desc.budget, desc.hard, C, qr.perm,
                            lookahead=bool(desc.lookahead))
            record = vector_record(result, qr.perm, stream_qam, desc.hard, qr.exponent,
                                   desc.clip, desc.llr_shift, sigma)
            out += record
            vectors.append(VectorResult(sc, group, qr.exponent, qr.perm, qam_per_level,
                                        ybar, sigma, C, result, record))
        if kill is None and any(any(qr.singular) for qr in matrices):
            status |= STAT_SINGULAR

    if status & (STAT_ABORTED | STAT_BAD_DESC | STAT_BUS_ERR):
        irq |= IRQ_ERROR
    if status & STAT_SINGULAR:
        irq |= IRQ_SINGULAR
    return JobResult(bytes(out), status, irq, _flags(status), reasons, vectors, matrices)


# STREAM BUILD

def stream_input_beats(words, read_mem, filler=None):
    """Input beats of one job as (tdata, tuser, tlast), from the same memory image.

    A bad job consumes no input, so it has no beats. Unused words of a
    record's last beat are 0, or filler() when it is given.
    """
    if bad_reasons(words, "stream"):
        return []
    desc = decode_descriptor(words)
    h_list, y_list = job_inputs(desc, read_mem)
    beats = []

    def add(kind, tag, samples):
        words_out = [sample_word(sample) if isinstance(sample, tuple) else sample
                     for sample in samples]
        if len(words_out) % 2:
            words_out.append(filler() if filler else 0)
        for index in range(0, len(words_out), 2):
            beats.append([words_out[index] | words_out[index + 1] << 32, tag | kind << 16, 0])

    for group, H in enumerate(h_list):
        column_major = [H[i][j] for j in range(desc.nt) for i in range(desc.nr)]
        add(KIND_H, group * desc.reuse, column_major)
        for sc in range(group * desc.reuse, min(desc.nsc, (group + 1) * desc.reuse)):
            y, sigma = y_list[sc]
            add(KIND_Y, sc, y)
            if desc.per_sc_sigma:
                add(KIND_SIGMA, sc, [sigma & 0xFFFF])
    beats[-1][2] = 1
    return [tuple(beat) for beat in beats]


def stream_output_beats(out_bytes):
    """Output packet of one job as (tdata, tkeep, tlast); empty for no bytes."""
    beats = []
    for start in range(0, len(out_bytes), 8):
        chunk = out_bytes[start:start + 8]
        last = start + 8 >= len(out_bytes)
        beats.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, int(last)))
    return beats


def stream_input_places(words):
    """(kind, tuser[15:0]) of every beat place of a job's input, in order."""
    if bad_reasons(words, "stream"):
        return []
    desc = decode_descriptor(words)
    h_beats = (desc.nr * desc.nt + 1) // 2
    y_beats = (desc.nr + 1) // 2
    places = []
    for group in range(desc.groups):
        places += [(KIND_H, group * desc.reuse)] * h_beats
        for sc in range(group * desc.reuse, min(desc.nsc, (group + 1) * desc.reuse)):
            places += [(KIND_Y, sc)] * y_beats
            if desc.per_sc_sigma:
                places.append((KIND_SIGMA, sc))
    return places


def stream_consume(words, beats):
    """Walk the beats that a source sends for one job, as the block must.

    Returns (malformed, taken): the index of the first malformed beat or
    None, and the number of beats the job takes. A malformed beat kills the
    job, which then discards beats up to and including the next beat with
    tlast, the malformed beat itself counted. Raises ValueError when the
    beats end before the job's input does.
    """
    places = stream_input_places(words)
    for index, (_, tuser, tlast) in enumerate(beats):
        kind, tag = places[index]
        last = index == len(places) - 1
        if (tuser >> 16, tuser & 0xFFFF) != (kind, tag) or bool(tlast) != last:
            for end in range(index, len(beats)):
                if beats[end][2]:
                    return index, end + 1
            raise ValueError("no tlast after the malformed beat")
        if last:
            return None, index + 1
    raise ValueError("the beats end before the job's input")
