#!/usr/bin/env python3
"""Build a top-level test of the mm or the stream build from a scenario.

Usage: gen_test.py SCENARIO -o TEST_FILE [--seed N] [--set KEY=VALUE ...] [--build mm|stream]

Scenario
--------
A scenario is a text file, one statement per line, '#' starts a comment.
``${KEY}`` is replaced by the value given with ``--set KEY=VALUE``.

``seed N``
    Seed of the channels, symbols, noise, addresses and of the testbench's
    random ready and latency streams. ``--seed`` overrides it.
``ready_low PCT`` / ``latency MAX LONG_PCT [MIN]``
    Share of ready-low cycles on every ready the memory drives (default 25),
    and the read latency spread: most reads take MIN to MAX cycles, LONG_PCT
    percent take MAX+1 to MAX+120 (default 200, 10 and 1). MIN equal to MAX
    with LONG_PCT 0 gives a fixed latency. In the stream build ready_low
    applies to the output sink and latency has no effect.
``valid_gap PCT``
    Stream build: share of idle cycles the input source leaves between beats
    (default 20).
``write_latency N``
    mm build: every write response is due N cycles after the last beat of
    its burst (default 1 to 16 at random). 1 is the shortest.
``first_reset EDGES``
    The reset at the start is sampled low at exactly EDGES rising edges
    (default: the 9 edges of ``reset 8`` from time zero).
``job KEY=VALUE ...``
    One descriptor in the firmware syntax of the model (nt, nr, qam, out,
    budget, clip, llr_shift, sigma2inv, nsc, reuse, irq), plus:
    ``snr=DB`` (default 12), ``sigma2inv=auto`` (the default: 1/sigma^2 and
    llr_shift from the noise, 1 LLR LSB = 0.5 natural units; with
    ``sigma2inv=per_sc`` every subcarrier gets its own noise level and value),
    ``edge=zero_col|weak_col|corner`` (column 0 of group 0 zero, column 0 of
    group 0 at +-1, or symbols on the constellation corners), and the
    model's ``lookahead=0|1``.
    Addresses are chosen by the generator unless given (h, y, o).
    ``count=N`` gives N jobs of the same fields, each with its own draws.
``job same=K [lookahead=0|1] [budget=B] [out=MODE] [clip=C] [irq=I]``
    A job on the H and y regions of the earlier job K (counted from 0 in
    scenario order), so it detects the same vectors, with only the given
    fields changed and an output region of its own. When the two differ only
    in ``lookahead`` and the budget is unbounded, the generator requires the
    model to give both the same output and the look-ahead job no more visits
    in any vector. The visits of both are printed.
``random [count=N] [max_nt=K] [max_nsc=S] [lookahead=0|1|mix]``
    N good jobs (default 8) of random shape, orders, mode, budget, clip,
    reuse, SNR and noise mode, with Nt up to K (default 4) and up to S
    subcarriers (default 16). ``lookahead`` sets the bit of every job, or
    draws it for each job with ``mix``. Without it the bit stays clear and
    nothing more is drawn.
``bad RULE [KEY=VALUE ...]``
    A descriptor that breaks one rule, built from a small good one. RULE is
    one of BAD_RULES below.
``end_run count=N [kinds=bad,killed]``
    N jobs without vectors in a row, taken in turn from the kinds given
    (default both, bad first). A bad job takes the next rule of
    END_RUN_RULES. A killed job is a 2x2 4-QAM job of one subcarrier, killed
    in the mm build by an error on its first H beat and in the stream build
    by tlast on its first input beat.
``rderr job=I stream=h|y beat=K [resp=slverr|decerr]``
``wrerr job=I beat=K [resp=slverr|decerr]``
    mm build: error response on beat K (16 bytes) of job I's region. Jobs
    count from 0 in scenario order over the whole test.
``malform job=I kind=KIND [beat=K]``
    Stream build: one malformed record in job I's input, at input beat K or a
    random one. KIND is kind (wrong kind), sc (wrong subcarrier), early (tlast
    on beat K, the rest not sent), late (tlast missing on the last beat, one
    to three filler beats follow up to a tlast), missing (beat K not sent) or
    extra (the last beat of a record sent twice). The job is killed with
    BUS_ERR, and the model's discard rule must end its input exactly at its
    last beat.
``abort disp=N [delay=C]`` / ``abort at=C [from=ring|abort|start] [outcome=aborted]``
    Ring the jobs so far, wait until N vectors were dispatched since the last
    reset and then C more cycles (default 0), then write ABORT. With ``at``
    the ABORT write completes exactly C cycles after the rising edge that
    completed the last doorbell (``ring``, the default), the last ABORT
    write (``abort``) or time zero (``start``). Jobs rung before it retire
    with their own outcome or ABORTED, and at least one must be aborted.
    With ``outcome=aborted`` every one of them must retire with ABORTED. A job whose input is held
    back by ``defer`` cannot finish, so it must retire with ABORTED, and it is
    registered like a bad job, which must dispatch nothing and send no beat.
``defer`` / ``send``
    Stream build: the input of the jobs rung after ``defer`` is held back by
    the generator, and ``send`` queues it in the source in ring order. Such a
    job must be aborted before any ``wait`` or the end of the scenario that
    comes ahead of its ``send``, and no reset may come between the two.
``reset disp=N``
    Ring the jobs so far, wait for N dispatches, then reset the block and the
    memory's AXI state. Those jobs are abandoned. The ring restarts at 0. In
    the stream build both streams are reset with the block, and the input of
    the jobs up to the next event is queued behind a hold mark first, so its
    first beat is offered during the reset.
``reset_access write=0|1 entry=E word=W lead=L hold=H [edges=N] [disp=D]``
    Write a random value to descriptor word W of ring entry E, ring the jobs
    so far (and wait for D dispatches if given), then start a read or a write
    of another random value to it whose setup phase begins L cycles before
    the cycle in which the reset falls. The requester keeps the access up for
    H cycles from that cycle unless it completes first, and the reset lasts N
    rising edges (default 4). E must not be an entry of a job rung before the
    reset, and the old value is written before the jobs are rung, so that the
    access meets the descriptor reads. The testbench checks that the access completes
    at the first edge in reset or not at all, and reads the word back after
    the reset: the new value exactly when a write completed. Everything else
    is as for ``reset``.
``wait``
    Ring the jobs so far, wait until all have retired and check them. A wait
    is implied at the end.
``ring [at=C] [from=ring|abort|start]``
    Write and ring the jobs so far without waiting for them. With ``at`` the
    doorbell write completes exactly C cycles after the edge named by
    ``from``, as for ``abort``.
``tready_low from=F to=T [ref=ring|abort|start]``
    Stream build: tready of the output is low at every rising edge from F
    to T-1 cycles after the edge named by ``ref`` (default ``ring``, the
    last doorbell), and follows ``ready_low`` again from T on. It replaces
    any ``stall`` stretches.
``irq_enable MASK``
    Write IRQ_ENABLE (hexadecimal). The interrupt checks follow it.
``raw COMMAND ...``
    One line of the test file, copied as it is (register checks).
``cover NAME=LEAST ...``
    Testbench figures that must reach at least LEAST by the end of the test:
    inflight (vectors dispatched and not yet left), out_rd and out_wr (AXI
    bursts outstanding), slow_reads (over the latency spread), id_switches
    (read beats of one ID after the other), rd_err and wr_err (error beats and
    bursts sent), aborted (jobs), apb_waits (APB wait states),
    reset_access_held (accesses up in the cycle the reset fell and in the one
    after), reset_access_waiting (accesses in their access phase waiting for
    PREADY when the reset fell), end_run (the longest run of jobs without
    vectors, bad or killed before any, between two jobs whose vectors were in
    flight together), end_run_checked (first vectors queued behind a run
    of two or more, with no held cycle in their window), end_run_open (the
    longest such run ahead of a first vector dispatched with no vector
    unreleased ahead of it, while the last output beat of the job before
    the run had not been taken at the port), end_run_open_checked (the
    longest of those runs whose first vector had no held cycle in its
    window) and abort_staged (ABORT writes while a write beat waits for wready,
    or in the stream build an output beat for tready). The stream build has
    inflight, aborted, apb_waits, abort_staged and both
    reset_access and every end_run point, and also null_close (packets closed by a null beat), in_stalls
    and out_stalls (cycles with a beat offered and not taken), reset_in_busy
    and reset_out_busy (resets inside a job's input or an open packet) and
    held_in_reset (cycles an input beat was offered in reset).
``stall period=P length=L count=N [hold=w|b|wb|wdata]``
    Ring the jobs so far and hold the output path in the first L cycles of
    each of N periods of P cycles, from the next aligned block of four. P and
    L are multiples of four. In the mm build hold names what is held: w keeps
    awready and wready low (the default), b keeps write responses back, and
    wdata keeps wready alone low, so that beats wait behind a taken address. In the
    stream build tready of the output is held low. The latency bound is not
    checked for a vector whose window up to its bound meets a held cycle.
``need_reentry_cut N``
    At least N vectors of the test's look-ahead jobs must have their ML path
    through a pair that an earlier entry of the same level had cut, by the
    model's trace. Such a vector needs the cuts reset at every entry of a
    level. The generator fails otherwise, so the test keeps the case.
``check_pairs``
    Also read PAIRS at every wait where VECTORS is read and compare it with the
    node pairs the model visited for the jobs checked since reset.
``measure util from=N to=M [min=PCT]``
    Ring the jobs so far and count engine utilization with the performance
    counters between dispatch N and dispatch M. Below PCT (default 90) the
    test fails.

Jobs between two events are written to the ring and rung with one doorbell
write.

Test file
---------
Plain text read by the testbench (dv/tb/jsd_tb_top.sv, or
dv/tb/jsd_tb_stream_top.sv for the stream build), one command per line, every
number hexadecimal without a prefix, '#' starts a comment. Commands run in
order.

=========================================  =====================================
command                                    meaning
=========================================  =====================================
seed S / timeout CYCLES                    random streams; watchdog limit
ready_low PCT / latency MAX LONG_PCT [MIN] memory backpressure and latency
wlatency CYCLES                            fixed write response latency
m ADDR WORD                                32-bit little-endian memory word
region ADDR LEN                            bytes the block may write
rderr ADDR LEN RESP / wrerr ADDR LEN RESP  error response on beats in the range
e JOB ADDR BYTE                            expected output byte of job JOB
job JOB ENTRY BUDGET NSC H HLEN Y YLEN     registers a job for the trace, read
    O OLEN BAD                             and output checks, in ring order
wr ADDR DATA STRB ERR                      APB write, PSLVERR must equal ERR
rd ADDR DATA MASK ERR                      APB read, checked under MASK
poll ADDR DATA MASK CYCLES                 APB reads until the masked value
                                           matches, at most CYCLES cycles
idle CYCLES                                wait
at MARK CYCLES                             wait so that the next access
                                           completes CYCLES after the mark (0
                                           time zero, 1 the last doorbell, 2 the
                                           last ABORT write)
waitdisp COUNT CYCLES                      wait for COUNT dispatches since reset
reset CYCLES                               reset block and memory, then read ID
                                           in the first cycle after reset
reset_edges EDGES                          the same, with the reset sampled low at
                                           exactly EDGES edges since it fell
rstacc WRITE ADDR NEW OLD LEAD HOLD EDGES  reset during an access to ADDR (see
                                           reset_access), then read ID and ADDR
stat JOB STATUS ALT                        JOB_STAT must be STATUS or ALT (ALT 0:
                                           none); then the job's trace, reads and
                                           output bytes are checked
need COUNT                                 at least COUNT jobs must be aborted
cover NAME LEAST                           a testbench figure must reach LEAST
util PCT                                   engine utilization from the counters
                                           must be at least PCT
irq LEVEL                                  o_irq must be LEVEL
stall PERIOD LENGTH COUNT MASK             output held LENGTH cycles of every
                                           PERIOD, COUNT times (mm MASK: bit 0
                                           write readies, bit 1 responses, bit 2
                                           wready alone)
end                                        last line
=========================================  =====================================

The stream build has no memory commands (m, region, rderr, wrerr, e,
latency) and adds these:

=========================================  =====================================
command                                    meaning
=========================================  =====================================
valid_gap PCT                              source idle share between beats
ib JOB TDATA TUSER TLAST                   input beat of job JOB, queued in the
                                           source in order
ob JOB TDATA TKEEP TLAST                   expected output beat of job JOB, in
                                           packet order; tuser is its entry
hold                                       input beats queued from here wait
                                           for the next reset
window                                     start of the utilization window for
                                           the stream rates printed by util
outlow MARK FROM TO                        tready low at the edges FROM to TO-1
                                           after the mark, as for at
=========================================  =====================================

Expected values come from the bit-exact model in dv/model. For unbounded
budgets the model's hard decision and metric are also compared with the
exhaustive fixed-point search of dv/model/jsd_exhaustive.py.
"""

import argparse
import math
import random
import re
import struct
import sys
from pathlib import Path

MODEL_DIR = Path(__file__).resolve().parent.parent / "model"
sys.path.insert(0, str(MODEL_DIR))

from jsd_model import (QAM_BITS, STAT_ABORTED, STAT_BUS_ERR, STAT_DONE, STAT_SINGULAR,  # noqa: E402
                       Descriptor, bad_reasons, decode_descriptor, is_bad, run_job,
                       stream_consume, stream_input_beats, stream_output_beats)
from jsd_exhaustive import fixed_point_exhaustive  # noqa: E402
from jsd_search import search  # noqa: E402

# REGISTERS
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_PROD_IDX = 0x010
REG_CONS_IDX = 0x014
REG_ABORT = 0x018
REG_LAST_STAT = 0x01C
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_PERF_CTRL = 0x030
REG_PAIRS_LO = 0x044
REG_PAIRS_HI = 0x048
REG_VECTORS = 0x04C
REG_RING = 0x800

ID_VALUE = 0x4A534400
RESP = {"slverr": 2, "decerr": 3}
MARKS = {"start": 0, "ring": 1, "abort": 2}  # edges an access or window is timed from
EXHAUSTIVE_LIMIT = 1 << 22
COVER_POINTS = ("inflight", "out_rd", "out_wr", "slow_reads", "id_switches", "rd_err", "wr_err",
                "aborted", "apb_waits", "reset_access_held", "reset_access_waiting", "end_run",
                "end_run_checked", "end_run_open", "end_run_open_checked", "abort_staged")
STREAM_COVER_POINTS = ("inflight", "aborted", "apb_waits", "null_close", "in_stalls",
                       "out_stalls", "reset_in_busy", "reset_out_busy", "held_in_reset",
                       "reset_access_held", "reset_access_waiting", "end_run", "end_run_checked",
                       "end_run_open", "end_run_open_checked", "abort_staged")
MALFORM_KINDS = ("kind", "sc", "early", "late", "missing", "extra")
# Fields a same= job may change, with their names in the model's descriptor
SAME_FIELDS = {"lookahead": "lookahead", "budget": "budget", "out": "out_mode", "clip": "clip",
               "irq": "irq"}
Y_RMS = 4096  # rms of y per component, 18 dB below full scale

# Each bad rule edits the fields of a small good descriptor.
BAD_RULES = {
    "nt_zero": dict(nt=0),
    "nt_high": dict(nt=9, nr=8),
    "nr_low": dict(nt=2, nr=1),
    "nr_high": dict(nt=2, nr=9),
    "qam_zero": dict(qam=[1, 0]),
    "qam_high": dict(qam=[1, 7]),
    "qam_unused": dict(qam=[1, 1, 2]),
    "budget_low": dict(budget=1),
    "budget_high": dict(budget=1025),
    "clip_zero": dict(clip=0),
    "nsc_zero": dict(nsc=0),
    "reuse_zero": dict(reuse=0),
    "reserved0": dict(reserved=(0, 1 << 12)),
    "reserved0_high": dict(reserved=(0, 1 << 30)),
    "reserved0_mid": dict(reserved=(0, 1 << 23)),
    "reserved2": dict(reserved=(2, 1 << 24)),
    "reserved7": dict(reserved=(7, 1 << 31)),
    "h_align": dict(h_offset=4),
    "y_align": dict(y_offset=8),
    "o_align": dict(o_offset=12),
    "h_end": dict(h_addr=(1 << 40) - 16),
    "y_end": dict(y_addr=(1 << 40) - 16),
    "o_end": dict(o_addr=(1 << 40) - 16, nsc=8),
}


# Bad rules of an end_run, in turn. They change descriptor fields only, so
# they are bad in both builds.
END_RUN_RULES = ("nt_zero", "nt_high", "nr_low", "nr_high", "qam_zero", "qam_high", "qam_unused",
                 "budget_low", "budget_high", "clip_zero", "nsc_zero", "reuse_zero", "reserved0",
                 "reserved0_high", "reserved0_mid", "reserved2", "reserved7")
END_RUN_KILLED = ["nt=2", "nr=2", "qam=4", "out=llr", "budget=8", "clip=12", "nsc=1", "reuse=1",
                  "snr=12"]


class ScenarioError(Exception):
    pass


# MEMORY IMAGE

class Memory:
    def __init__(self):
        self.bytes = {}

    def write_word(self, addr, word):
        for i in range(4):
            self.bytes[addr + i] = (word >> (8 * i)) & 0xFF

    def read(self, addr, nbytes):
        return bytes(self.bytes.get(addr + i, 0) for i in range(nbytes))


class Allocator:
    """Hands out 16-byte aligned regions, some of them close to a 4 KB boundary."""

    def __init__(self, rng, base):
        self.rng = rng
        self.next = base

    def take(self, nbytes):
        addr = self.next + 16 * self.rng.randrange(0, 256)
        if self.rng.random() < 0.5:
            page_end = (addr | 0xFFF) + 1
            addr = page_end - 16 * self.rng.randrange(1, 8)
        self.next = (addr + nbytes + 15) & ~15
        return addr


# CHANNELS AND SYMBOLS

def pam_count(code):
    return 1 << (QAM_BITS[code] // 2)


def symbol_energy(code):
    count = pam_count(code)
    return 2 * (count * count - 1) / 3


def word_of(re_part, im_part):
    return (re_part & 0xFFFF) | (im_part & 0xFFFF) << 16


def draw_channel(rng, nr, nt, amplitude):
    return [[(round(rng.gauss(0, amplitude)), round(rng.gauss(0, amplitude)))
             for _ in range(nt)] for _ in range(nr)]


def draw_levels(rng, codes, corner):
    levels = []
    for code in codes:
        count = pam_count(code)
        if corner:
            levels.append((rng.choice((0, count - 1)), rng.choice((0, count - 1))))
        else:
            levels.append((rng.randrange(count), rng.randrange(count)))
    return levels


def receive(rng, H, levels, codes, n0):
    x = [(2 * p_i - (pam_count(c) - 1), 2 * p_q - (pam_count(c) - 1))
         for (p_i, p_q), c in zip(levels, codes)]
    deviation = math.sqrt(n0 / 2)
    y = []
    for row in H:
        re_part = sum(h[0] * s[0] - h[1] * s[1] for h, s in zip(row, x))
        im_part = sum(h[0] * s[1] + h[1] * s[0] for h, s in zip(row, x))
        y.append((round(re_part + rng.gauss(0, deviation)),
                  round(im_part + rng.gauss(0, deviation))))
    return y


def fits16(values):
    return all(-32768 <= v <= 32767 for pair in values for v in pair)


def llr_scaling(n0_values):
    """llr_shift and 1/sigma^2 values for one LSB = 0.5 natural LLR units.

    One LSB is sigma2inv 2^-(llr_shift+18) per squared y unit, which must be
    2/n0. The shift is the largest that keeps every value in 16 bits.
    """
    units = [2.0 / n0 for n0 in n0_values]
    shift = 0
    while shift < 63 and max(units) * 2 ** (shift + 19) < 65536:
        shift += 1
    sigmas = [min(65535, max(1, round(u * 2 ** (shift + 18)))) for u in units]
    return shift, sigmas


# LOOK-AHEAD CUTS ACROSS ENTRIES

def outside_cuts(cuts, rank_i, rank_q):
    cut_d, cut_i, cut_q = cuts
    return not (rank_i < cut_i and rank_q < cut_q and (rank_i < cut_d or rank_q < cut_d))


def ml_path_through_stale_cut(traced, counts):
    """Whether the ML path has a pair outside the cuts of earlier entries of its level.

    counts is the PAM level count of each level, level 1 first. The cuts of
    every earlier entry are merged by their minimum, which is what a level
    would hold if its cuts outlived its entries.
    """
    nt = len(counts)
    current = {nt: [counts[nt - 1]] * 3}
    earlier = {k: [counts[k - 1]] * 3 for k in range(1, nt + 1)}
    path = {}  # level -> (levels, pair outside the earlier cuts)
    for visit in traced.trace:
        k = visit.level
        if visit.probe is not None and visit.probe_over:
            slot = {"D": 0, "I": 1, "Q": 2}[visit.probe_phase]
            current[k][slot] = visit.probe[0] if slot < 2 else visit.probe[1]
        stale = outside_cuts(earlier[k], visit.rank_i, visit.rank_q)
        if visit.outcome == "descend":
            path[k] = (visit.levels, stale)
            if k - 1 in current:
                earlier[k - 1] = [min(a, b) for a, b in zip(earlier[k - 1], current[k - 1])]
            current[k - 1] = [counts[k - 2]] * 3
        elif visit.outcome == "leaf":
            full = [(visit.levels, stale)] + [path[level] for level in range(2, nt + 1)]
            if [tuple(levels) for levels, _ in full] == [tuple(x) for x in traced.x_levels]:
                return any(flag for _, flag in full)
    return False


# SCENARIO

class Job:
    def __init__(self, seq, words, bad):
        self.seq = seq
        self.words = words
        self.bad = bad
        self.entry = None
        self.kill = None          # "bus_err" when an error is injected
        self.beats = []           # stream input as the source sends it
        self.preloaded = False    # input queued ahead of a reset
        self.deferred = False     # input held back until the next send
        self.register_at = None   # index of its job line in the test file
        self.error_line = None
        self.may_abort = False
        self.must_abort = False   # rung before an abort that every job must retire from
        self.result = None
        self.same_as = None       # earlier job whose vectors it detects again

    @property
    def desc(self):
        return decode_descriptor(self.words)


class Generator:
    def __init__(self, seed, lines, build="mm"):
        self.build = build
        self.seed = seed
        self.rng = random.Random(seed)
        self.mem = Memory()
        self.h_alloc = Allocator(self.rng, 0x00_8000_0000)
        self.y_alloc = Allocator(self.rng, 0x01_2000_0000)
        self.o_alloc = Allocator(self.rng, 0xA5_4000_0000)
        self.lines = lines
        self.out = []
        self.jobs = []
        self.batch = []
        self.rung = []            # rung and not yet checked
        self.prod = 0
        self.cycles = 20000
        self.ready_low = 25
        self.latency = (200, 10)
        self.write_latency = None
        self.need_aborted = 0
        self.irq_value = 0
        self.irq_mask = 0x7
        self.irq_enable = 0x7
        self.vectors_done = 0
        self.pairs_done = 0
        self.check_pairs = False
        self.end_run_rule = 0
        self.need_reentry_cut = 0
        self.reentry_cuts = 0
        self.counters_exact = True
        self.exhaustive_vectors = 0
        self.notes = []           # printed by main
        self.covers = []
        self.valid_gap = 20
        self.first_reset = None
        self.defer = False
        self.held = []            # jobs whose input waits for a send

    # OUTPUT
    def emit(self, text):
        self.out.append(text)

    def apb_write(self, addr, data, err=0):
        self.emit(f"wr {addr:03x} {data & 0xFFFFFFFF:x} f {err}")

    def apb_read(self, addr, data, mask=0xFFFFFFFF, err=0):
        self.emit(f"rd {addr:03x} {data & 0xFFFFFFFF:x} {mask:x} {err}")

    # JOBS
    def good_job(self, fields, seq):
        keys = dict(token.split("=", 1) for token in fields)
        if "same" in keys:
            return self.same_job(keys, seq)
        snr = float(keys.pop("snr", "12"))
        edge = keys.pop("edge", None)
        sigma_text = keys.get("sigma2inv", "auto")
        if sigma_text == "auto":
            keys.pop("sigma2inv", None)
        desc = Descriptor.from_text(" ".join(f"{k}={v}" for k, v in keys.items()))
        if "llr_shift" in keys or "shift" in keys:
            fixed_shift = desc.llr_shift
        else:
            fixed_shift = None
        codes = desc.stream_qam
        if desc.nt < 1 or desc.nr < desc.nt or desc.nr > 8 or any(c not in QAM_BITS for c in codes):
            raise ScenarioError(f"job {seq}: not a good shape, use 'bad' for bad descriptors")

        # CHANNELS
        amplitude = Y_RMS / math.sqrt(sum(symbol_energy(c) for c in codes)) / math.sqrt(2)
        energy = sum(symbol_energy(c) for c in codes) / len(codes)
        matrices = []
        for group in range(desc.groups):
            H = draw_channel(self.rng, desc.nr, desc.nt, amplitude)
            if group == 0 and edge == "zero_col":
                for row in H:
                    row[0] = (0, 0)
            if group == 0 and edge == "weak_col":
                for row in H:
                    row[0] = (self.rng.choice((-1, 0, 1)), self.rng.choice((-1, 0, 1)))
            matrices.append(H)

        # NOISE AND SYMBOLS
        records = []
        n0_values = []
        for sc in range(desc.nsc):
            H = matrices[sc // desc.reuse]
            gain = sum(h[0] ** 2 + h[1] ** 2 for row in H for h in row) / desc.nr
            n0 = max(gain * energy / 10 ** (snr / 10), 1.0)
            if desc.sigma_mode == 1:
                n0 *= 2 ** self.rng.uniform(-1, 1)
            n0_values.append(n0)
            for _ in range(100):
                y = receive(self.rng, H, draw_levels(self.rng, codes, edge == "corner"), codes, n0)
                if fits16(y):
                    break
            else:
                raise ScenarioError(f"job {seq}: y does not fit 16 bits")
            records.append(y)
        for H in matrices:
            if not fits16([h for row in H for h in row]):
                raise ScenarioError(f"job {seq}: H does not fit 16 bits")

        # LLR SCALING
        if sigma_text in ("auto", "per_sc"):
            shift, sigmas = llr_scaling(n0_values if desc.sigma_mode else
                                        [sum(n0_values) / len(n0_values)])
            if fixed_shift is not None:
                shift = fixed_shift
            desc.llr_shift = shift
            if desc.sigma_mode == 0:
                desc.sigma2inv = sigmas[0]
        else:
            sigmas = [desc.sigma2inv]

        # REGIONS
        desc.h_addr = int(keys["h"], 0) if "h" in keys else self.h_alloc.take(desc.h_bytes)
        desc.y_addr = int(keys["y"], 0) if "y" in keys else self.y_alloc.take(desc.y_bytes)
        desc.o_addr = int(keys["o"], 0) if "o" in keys else self.o_alloc.take(desc.out_bytes)
        size = desc.nr * desc.nt
        for group, H in enumerate(matrices):
            for j in range(desc.nt):
                for i in range(desc.nr):
                    self.mem.write_word(desc.h_addr + 4 * (size * group + j * desc.nr + i),
                                        word_of(*H[i][j]))
        for sc, y in enumerate(records):
            base = desc.y_addr + desc.y_record_bytes * sc
            for i, sample in enumerate(y):
                self.mem.write_word(base + 4 * i, word_of(*sample))
            if desc.sigma_mode == 1:
                sigma = sigmas[sc] if sigma_text in ("auto", "per_sc") else desc.sigma2inv
                self.mem.write_word(base + 4 * desc.nr, sigma | self.rng.randrange(1 << 16) << 16)
        words = desc.to_words()
        if is_bad(words, self.build):
            raise ScenarioError(f"job {seq}: descriptor is bad: {bad_reasons(words, self.build)}")
        return Job(seq, words, False)

    def random_fields(self, max_nt, max_nsc, lookahead=None):
        """Fields of a random good job. Unbounded budgets only where the
        exhaustive check can follow."""
        rng = self.rng
        nt = rng.randint(1, max_nt)
        nr = rng.randint(nt, 8)
        orders = [rng.choice((4, 16, 64, 256, 1024, 4096)) for _ in range(nt)]
        points = 1
        for order in orders:
            points *= order
        budgets = [str(nt), "8", "32", "128", "1024"]
        if points <= EXHAUSTIVE_LIMIT:
            budgets.append("inf")
        fields = [f"nt={nt}", f"nr={nr}", "qam=" + ",".join(str(o) for o in orders),
                  f"out={rng.choice(('llr', 'hard'))}", f"budget={rng.choice(budgets)}",
                  f"clip={rng.choice((1, 8, 12, 40, 127))}", f"nsc={rng.randint(1, max_nsc)}",
                  f"reuse={rng.choice((1, 2, 3, 4, 16))}", f"snr={rng.choice((0, 6, 12, 20, 30))}",
                  f"irq={rng.randint(0, 1)}"]
        if rng.random() < 0.3:
            fields.append("sigma2inv=per_sc")
        if lookahead == "mix":
            fields.append(f"lookahead={rng.randint(0, 1)}")
        elif lookahead is not None:
            fields.append(f"lookahead={int(lookahead)}")
        return fields

    def same_job(self, keys, seq):
        """A job on the regions of an earlier good job, with a few fields changed."""
        base_index = int(keys.pop("same"))
        if not 0 <= base_index < seq or self.jobs[base_index].bad:
            raise ScenarioError(f"job {seq}: same={base_index} is not an earlier good job")
        unknown = set(keys) - set(SAME_FIELDS)
        if unknown:
            raise ScenarioError(f"job {seq}: same= takes only {', '.join(SAME_FIELDS)}, not "
                                f"{', '.join(sorted(unknown))}")
        base = self.jobs[base_index]
        desc = decode_descriptor(base.words)
        changed = Descriptor.from_text(" ".join(f"{key}={value}" for key, value in keys.items()))
        for key in keys:
            setattr(desc, SAME_FIELDS[key], getattr(changed, SAME_FIELDS[key]))
        desc.o_addr = self.o_alloc.take(desc.out_bytes)
        words = desc.to_words()
        if is_bad(words, self.build):
            raise ScenarioError(f"job {seq}: descriptor is bad: {bad_reasons(words, self.build)}")
        job = Job(seq, words, False)
        job.same_as = base_index
        return job

    def bad_job(self, rule, fields, seq):
        if rule not in BAD_RULES:
            raise ScenarioError(f"unknown bad rule {rule}; known: {', '.join(BAD_RULES)}")
        desc = Descriptor.from_text("job nt=2 nr=2 qam=4 out=llr budget=8 clip=12 nsc=4 reuse=2 "
                                    + " ".join(fields))
        desc.h_addr = self.h_alloc.take(64)
        desc.y_addr = self.y_alloc.take(64)
        desc.o_addr = self.o_alloc.take(64)
        reserved = None
        for key, value in BAD_RULES[rule].items():
            if key == "reserved":
                reserved = value
            elif key.endswith("_offset"):
                name = key[0] + "_addr"
                setattr(desc, name, getattr(desc, name) + value)
            else:
                setattr(desc, key, value)
        words = desc.to_words()
        if reserved is not None:
            words[reserved[0]] |= reserved[1]
        if not is_bad(words, self.build):
            raise ScenarioError(f"bad rule {rule} gave a good descriptor in the {self.build} build")
        return Job(seq, words, True)

    # EXPECTED VALUES
    def expect(self, job, kill=None):
        result = run_job(job.words, self.mem.read, build=self.build, kill=kill)
        job.result = result
        if job.bad:
            return
        desc = job.desc
        if len(result.out_bytes) != desc.out_bytes:
            raise ScenarioError(f"job {job.seq}: model gave {len(result.out_bytes)} output bytes")
        if desc.budget is None:
            self.check_exhaustive(job)
        if job.same_as is not None:
            self.compare_same(job)

    def compare_same(self, job):
        """Print the visits of a job and of the job whose vectors it repeats.

        Both are run without a kill. A look-ahead that only removes pairs over
        the radius leaves an unbounded search with the same result and no more
        visits, so a model that breaks that is refused.
        """
        base = self.jobs[job.same_as]
        ours = run_job(job.words, self.mem.read, build=self.build)
        theirs = run_job(base.words, self.mem.read, build=self.build)
        ours_desc, base_desc = job.desc, base.desc
        visits = [v.visits for v in ours.vectors]
        base_visits = [v.visits for v in theirs.vectors]
        decisions = sum(a.result.symbols != b.result.symbols or a.result.lam_ml != b.result.lam_ml
                        for a, b in zip(ours.vectors, theirs.vectors))
        records = sum(a.record != b.record for a, b in zip(ours.vectors, theirs.vectors))
        probes = sum(v.result.probes for v in ours.vectors)
        self.notes.append(f"job {job.seq} (lookahead {ours_desc.lookahead}, {probes} probes) against "
                          f"job {base.seq} (lookahead {base_desc.lookahead}): {sum(visits)} against "
                          f"{sum(base_visits)} visits, of {len(visits)} vectors {decisions} with "
                          f"another decision or metric and {records} with another output record")
        only_lookahead = (ours_desc.lookahead != base_desc.lookahead
                          and ours_desc.budget is None and base_desc.budget is None
                          and ours_desc.out_mode == base_desc.out_mode
                          and ours_desc.clip == base_desc.clip)
        if not only_lookahead:
            return
        if ours.out_bytes != theirs.out_bytes:
            raise ScenarioError(f"job {job.seq}: the model's output differs from job {base.seq}'s "
                                "with only lookahead changed at an unbounded budget")
        on, off = (visits, base_visits) if ours_desc.lookahead else (base_visits, visits)
        more = [sc for sc, (a, b) in enumerate(zip(on, off)) if a > b]
        if more:
            raise ScenarioError(f"job {job.seq}: the model makes more visits with lookahead at "
                                f"an unbounded budget, subcarriers {more}")

    def check_exhaustive(self, job):
        for vector in job.result.vectors:
            points = 1
            for code in vector.qam_per_level:
                points *= 1 << QAM_BITS[code]
            if points > EXHAUSTIVE_LIMIT:
                raise ScenarioError(f"job {job.seq}: {points} points is too many for the "
                                    "exhaustive check of an unbounded budget")
            R = job.result.matrices[vector.group].R
            reference = fixed_point_exhaustive(R, vector.ybar, vector.qam_per_level, vector.perm)
            if (reference.symbols != list(vector.result.symbols)
                    or reference.lam_ml != vector.result.lam_ml):
                raise ScenarioError(
                    f"job {job.seq} subcarrier {vector.sc}: model ML {vector.result.symbols} "
                    f"metric {vector.result.lam_ml}, exhaustive {reference.symbols} metric "
                    f"{reference.lam_ml}")
            self.exhaustive_vectors += 1

    def count_reentry_cuts(self, job):
        """Vectors of a look-ahead job whose ML path runs through a stale cut."""
        desc = job.desc
        if job.bad or not desc.lookahead:
            return 0
        found = 0
        for vector in job.result.vectors:
            R = job.result.matrices[vector.group].R
            traced = search(R, vector.ybar, vector.qam_per_level, desc.budget, desc.hard,
                            vector.clip_metric, vector.perm, trace=True, lookahead=True)
            counts = [pam_count(code) for code in vector.qam_per_level]
            found += ml_path_through_stale_cut(traced, counts)
        return found

    def estimate_cycles(self, job):
        if job.bad or job.result is None:
            return 200
        desc = job.desc
        visits = sum(v.visits for v in job.result.vectors)
        cycles = 4 * visits + 50 * desc.nsc + 40 * desc.groups + 1000
        if self.build == "stream":
            cycles += 2 * len(job.beats) + 2 * desc.out_bytes // 8
        return cycles

    # BATCHES
    def ring_batch(self, at_line=None):
        if not self.batch:
            if at_line:
                raise ScenarioError("a timed ring needs jobs to ring")
            return
        if len(self.rung) + len(self.batch) > 64:
            raise ScenarioError("more than 64 jobs rung at once")
        for job in self.batch:
            job.entry = self.prod & 63
            self.prod = (self.prod + 1) & 127
            self.expect(job, job.kill)
            desc = job.desc
            if job.bad:
                self.emit(f"job {job.seq:x} {job.entry:x} 0 0 0 0 0 0 0 0 1")
            elif self.build == "stream":
                self.emit_stream_job(job)
            else:
                self.emit(f"region {desc.o_addr:x} {desc.out_bytes:x}")
                self.emit(f"job {job.seq:x} {job.entry:x} {desc.budget or 0xFFFF:x} "
                          f"{desc.nsc:x} {desc.h_addr:x} {desc.h_bytes:x} {desc.y_addr:x} "
                          f"{desc.y_bytes:x} {desc.o_addr:x} {desc.out_bytes:x} 0")
                for offset, value in enumerate(job.result.out_bytes):
                    self.emit(f"e {job.seq:x} {desc.o_addr + offset:x} {value:x}")
            for index, word in enumerate(job.words):
                self.apb_write(REG_RING + 32 * job.entry + 4 * index, word)
            self.cycles += self.estimate_cycles(job)
        if at_line:
            self.emit(at_line)
        self.apb_write(REG_PROD_IDX, self.prod)
        self.rung.extend(self.batch)
        self.batch = []

    def wait_all(self):
        self.ring_batch()
        if not self.rung:
            return
        stuck = [job.seq for job in self.rung
                 if job.deferred and not job.bad and job.kill != "abort"]
        if stuck:
            raise ScenarioError(f"jobs {stuck} wait for input that is held back")
        self.emit(f"poll {REG_CONS_IDX:03x} {self.prod:x} 7f {self.cycles:x}")
        last = None
        for job in self.rung:
            status = job.result.status | job.entry
            alt = 0
            if job.must_abort or job.may_abort:
                abort_result = run_job(job.words, self.mem.read, build=self.build, kill="abort")
                self.counters_exact = False
                if job.must_abort:
                    status = abort_result.status | job.entry
                    self.irq_value |= abort_result.irq
                else:
                    alt = abort_result.status | job.entry
                    self.irq_mask &= ~(job.result.irq ^ abort_result.irq)
                    self.irq_value |= job.result.irq & abort_result.irq
            else:
                self.irq_value |= job.result.irq
            if job.kill is not None:
                self.counters_exact = False
            if job.may_abort:
                self.irq_value |= 0x2
                self.irq_mask |= 0x2
            self.emit(f"stat {job.seq:x} {status:x} {alt:x}")
            if not job.bad and job.kill is None and not (job.may_abort or job.must_abort):
                self.vectors_done += job.desc.nsc
                self.pairs_done += sum(vector.visits for vector in job.result.vectors)
            last = (status, alt)
        if last[1] == 0:
            self.apb_read(REG_LAST_STAT, last[0])
        else:
            self.apb_read(REG_LAST_STAT, last[0], 0xFFFF_E1FF)
        self.emit(f"need {self.need_aborted:x}")
        if self.counters_exact:
            self.apb_read(REG_VECTORS, self.vectors_done)
            if self.check_pairs:
                self.apb_read(REG_PAIRS_LO, self.pairs_done & 0xFFFFFFFF)
                self.apb_read(REG_PAIRS_HI, self.pairs_done >> 32)
        self.apb_read(REG_IRQ_STATUS, self.irq_value, self.irq_mask)
        if self.irq_value & self.irq_mask & self.irq_enable:
            self.emit("irq 1")
        elif (self.irq_mask & self.irq_enable) == self.irq_enable:
            self.emit("irq 0")
        self.apb_write(REG_IRQ_STATUS, 0x7)
        self.apb_read(REG_IRQ_STATUS, 0)
        self.emit("irq 0")
        self.irq_value = 0
        self.irq_mask = 0x7
        self.rung = []

    def start(self):
        self.emit("reset 8" if self.first_reset is None else f"reset_edges {self.first_reset:x}")
        self.apb_read(REG_ID, ID_VALUE)
        self.apb_read(REG_VERSION, 0x10101 if self.build == "stream" else 0x0101, 0x1FFFF)
        self.apb_read(REG_CONS_IDX, 0)
        self.apb_write(REG_IRQ_ENABLE, 0x7)
        self.apb_write(REG_PERF_CTRL, 0x1)
        self.apb_write(REG_CTRL, 0x1)

    # PARSE
    def run(self):
        settings = []
        body = []
        for number, raw in enumerate(self.lines, 1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            if words[0] in ("seed", "ready_low", "latency", "valid_gap", "first_reset",
                            "write_latency"):
                settings.append(words)
            else:
                body.append((number, words))
        for words in settings:
            if words[0] == "ready_low":
                self.ready_low = int(words[1])
            elif words[0] == "latency":
                self.latency = tuple(int(word) for word in words[1:4])
                if len(self.latency) == 3 and self.latency[2] > self.latency[0]:
                    raise ScenarioError("the shortest read latency is above the longest")
            elif words[0] == "valid_gap":
                self.valid_gap = int(words[1])
            elif words[0] == "write_latency":
                self.write_latency = int(words[1])
                if self.write_latency < 1:
                    raise ScenarioError("a write response needs at least one cycle")
            elif words[0] == "first_reset":
                self.first_reset = int(words[1])
                if self.first_reset < 1:
                    raise ScenarioError("the first reset needs at least one edge")

        # Pass 1 creates every job, so error lines may name later jobs.
        errors = []
        malforms = []
        for number, words in body:
            try:
                if words[0] == "job":
                    fields, count = job_count(words[1:])
                    for _ in range(count):
                        self.jobs.append(self.good_job(fields, len(self.jobs)))
                elif words[0] == "bad":
                    if len(words) < 2:
                        raise ScenarioError("bad needs a rule")
                    self.jobs.append(self.bad_job(words[1], words[2:], len(self.jobs)))
                elif words[0] == "end_run":
                    for kind in end_run_kinds(words[1:]):
                        index = len(self.jobs)
                        if kind == "bad":
                            rule = END_RUN_RULES[self.end_run_rule % len(END_RUN_RULES)]
                            self.end_run_rule += 1
                            self.jobs.append(self.bad_job(rule, [], index))
                        else:
                            self.jobs.append(self.good_job(list(END_RUN_KILLED), index))
                            if self.build == "mm":
                                errors.append((number, ["rderr", f"job={index}", "stream=h", "beat=0"]))
                            else:
                                malforms.append((number, ["malform", f"job={index}", "kind=early",
                                                          "beat=0"]))
                elif words[0] == "random":
                    keys = dict(token.split("=", 1) for token in words[1:])
                    if keys.get("lookahead", "0") not in ("0", "1", "mix"):
                        raise ScenarioError("random takes lookahead=0, 1 or mix")
                    for _ in range(int(keys.get("count", "8"))):
                        fields = self.random_fields(int(keys.get("max_nt", "4")),
                                                    int(keys.get("max_nsc", "16")),
                                                    keys.get("lookahead"))
                        self.jobs.append(self.good_job(fields, len(self.jobs)))
                elif words[0] in ("rderr", "wrerr"):
                    if self.build != "mm":
                        raise ScenarioError(f"{words[0]} applies to the mm build only")
                    errors.append((number, words))
                elif words[0] == "malform":
                    if self.build != "stream":
                        raise ScenarioError("malform applies to the stream build only")
                    malforms.append((number, words))
            except (ScenarioError, KeyError, ValueError) as error:
                raise ScenarioError(f"line {number}: {error}") from error

        for number, words in errors:
            keys = dict(token.split("=", 1) for token in words[1:])
            index = int(keys["job"])
            if index >= len(self.jobs) or self.jobs[index].bad:
                raise ScenarioError(f"line {number}: job {index} is not a good job")
            job = self.jobs[index]
            desc = job.desc
            beat = int(keys.get("beat", "0"))
            resp = RESP[keys.get("resp", "slverr")]
            if words[0] == "rderr":
                stream = keys.get("stream", "h")
                base, size = ((desc.h_addr, desc.h_bytes) if stream == "h"
                              else (desc.y_addr, desc.y_bytes))
            else:
                base, size = desc.o_addr, desc.out_bytes
            if 16 * beat >= size:
                raise ScenarioError(f"line {number}: beat {beat} is past the region")
            job.error_line = f"{words[0]} {base + 16 * beat:x} 10 {resp:x}"
            job.kill = "bus_err"

        if self.build == "stream":
            self.build_stream_inputs(malforms)

        # Pass 2 writes the sequence.
        self.emit(f"# generated by dv/gen/gen_test.py, seed {self.seed}")
        if self.build == "stream":
            self.emit("# stream build")
        self.emit(f"seed {self.seed & 0xFFFFFFFF:x}")
        self.emit(f"ready_low {self.ready_low:x}")
        if self.build == "stream":
            self.emit(f"valid_gap {self.valid_gap:x}")
        else:
            self.emit("latency " + " ".join(f"{value:x}" for value in self.latency))
            if self.write_latency is not None:
                self.emit(f"wlatency {self.write_latency:x}")
        timeout_at = len(self.out)
        self.emit("timeout 0")
        self.start()
        if self.build == "mm":
            self.emit_memory()
        for job in self.jobs:
            if job.error_line:
                self.emit(job.error_line)
        next_job = 0
        for position, (number, words) in enumerate(body):
            command = words[0]
            if command == "job":
                for _ in range(job_count(words[1:])[1]):
                    self.batch.append(self.jobs[next_job])
                    next_job += 1
            elif command == "bad":
                self.batch.append(self.jobs[next_job])
                next_job += 1
            elif command == "end_run":
                for _ in end_run_kinds(words[1:]):
                    self.batch.append(self.jobs[next_job])
                    next_job += 1
            elif command == "random":
                keys = dict(token.split("=", 1) for token in words[1:])
                for _ in range(int(keys.get("count", "8"))):
                    self.batch.append(self.jobs[next_job])
                    next_job += 1
            elif command in ("rderr", "wrerr", "malform"):
                continue
            elif command == "wait":
                self.wait_all()
            elif command == "irq_enable":
                self.irq_enable = int(words[1], 16)
                self.apb_write(REG_IRQ_ENABLE, self.irq_enable)
            elif command == "ring":
                keys = dict(token.split("=", 1) for token in words[1:])
                try:
                    self.ring_batch(self.at_line(keys))
                except (KeyError, ValueError) as error:
                    raise ScenarioError(f"line {number}: ring: {error}") from error
            elif command == "tready_low":
                keys = dict(token.split("=", 1) for token in words[1:])
                if self.build != "stream":
                    raise ScenarioError(f"line {number}: tready_low applies to the stream build only")
                try:
                    first, last = int(keys["from"]), int(keys["to"])
                    mark = MARKS[keys.get("ref", "ring")]
                except (KeyError, ValueError) as error:
                    raise ScenarioError(f"line {number}: tready_low needs from=F to=T and a "
                                        "ref of ring, abort or start") from error
                if not 0 <= first < last:
                    raise ScenarioError(f"line {number}: tready_low needs 0 <= from < to")
                self.emit(f"outlow {mark:x} {first:x} {last:x}")
                self.cycles += last - first
            elif command in ("defer", "send"):
                if self.build != "stream":
                    raise ScenarioError(f"line {number}: {command} applies to the stream build "
                                        "only")
                if command == "send":
                    for job in self.held:
                        self.emit_input(job)
                        job.deferred = False
                    self.held = []
                self.defer = command == "defer"
            elif command == "cover":
                known_points = STREAM_COVER_POINTS if self.build == "stream" else COVER_POINTS
                for token in words[1:]:
                    name, least = token.split("=", 1)
                    if name not in known_points:
                        raise ScenarioError(f"line {number}: unknown cover point {name}")
                    self.covers.append(f"cover {name} {int(least):x}")
            elif command == "raw":
                self.emit(" ".join(words[1:]))
            elif command == "check_pairs":
                self.check_pairs = True
            elif command == "need_reentry_cut":
                self.need_reentry_cut = int(words[1])
            elif command == "stall":
                try:
                    self.emit(self.stall(dict(token.split("=", 1) for token in words[1:])))
                except (KeyError, ValueError) as error:
                    raise ScenarioError(f"line {number}: stall: {error}") from error
            elif command == "measure":
                keys = dict(token.split("=", 1) for token in words[2:])
                if words[1:2] != ["util"]:
                    raise ScenarioError(f"line {number}: only 'measure util' is known")
                self.ring_batch()
                self.emit(f"waitdisp {int(keys['from']):x} {self.cycles:x}")
                self.apb_write(REG_PERF_CTRL, 0x3)
                if self.build == "stream":
                    self.emit("window")
                self.emit(f"waitdisp {int(keys['to']):x} {self.cycles:x}")
                self.apb_write(REG_PERF_CTRL, 0x0)
                self.emit(f"util {int(keys.get('min', '90')):x}")
                self.counters_exact = False
            elif command in ("abort", "reset"):
                keys = dict(token.split("=", 1) for token in words[1:])
                count = int(keys.get("disp", "1"))
                self.ring_batch()
                if command == "reset" and self.held:
                    raise ScenarioError(f"line {number}: reset while input is held back")
                if command == "abort" and "at" in keys:
                    if "disp" in keys or "delay" in keys:
                        raise ScenarioError(f"line {number}: abort takes at= or disp=, not both")
                    try:
                        self.emit(self.at_line(keys))
                    except (KeyError, ValueError) as error:
                        raise ScenarioError(f"line {number}: abort: {error}") from error
                else:
                    self.emit(f"waitdisp {count:x} {self.cycles:x}")
                if keys.get("outcome", "any") not in ("any", "aborted") or (
                        command == "reset" and "outcome" in keys):
                    raise ScenarioError(f"line {number}: abort takes outcome=aborted only")
                if command == "abort":
                    delay = int(keys.get("delay", "0"))
                    if delay:
                        self.emit(f"idle {delay:x}")
                    self.apb_write(REG_ABORT, 1)
                    for job in self.rung:
                        if job.deferred and not job.bad:
                            job.kill = "abort"
                            self.expect(job, "abort")
                            self.register_without_data(job)
                        elif keys.get("outcome") == "aborted":
                            job.must_abort = True
                        else:
                            job.may_abort = True
                    self.need_aborted += 1
                else:
                    if self.build == "stream":
                        self.preload(self.jobs[next_job:next_job + self.jobs_ahead(body, position)])
                    self.emit("reset 8")
                    self.after_reset()
            elif command == "reset_access":
                if self.held:
                    raise ScenarioError(f"line {number}: reset while input is held back")
                try:
                    line = self.reset_access(dict(token.split("=", 1) for token in words[1:]))
                except (KeyError, ValueError) as error:
                    raise ScenarioError(f"line {number}: reset_access: {error}") from error
                if self.build == "stream":
                    self.preload(self.jobs[next_job:next_job + self.jobs_ahead(body, position)])
                self.emit(line)
                self.after_reset()
            else:
                raise ScenarioError(f"line {number}: unknown statement {command}")
        self.wait_all()
        if self.held:
            raise ScenarioError("input held back by defer is never sent")
        if self.need_reentry_cut:
            self.reentry_cuts = sum(self.count_reentry_cuts(job) for job in self.jobs)
            self.notes.append(f"{self.reentry_cuts} vectors with the ML path through a pair "
                              "that an earlier entry of its level cut")
            if self.reentry_cuts < self.need_reentry_cut:
                raise ScenarioError(f"{self.reentry_cuts} vectors with the ML path through a stale "
                                    f"cut, {self.need_reentry_cut} needed")
        self.out.extend(self.covers)
        self.emit("end")
        self.out[timeout_at] = f"timeout {2 * self.cycles + 50000:x}"
        return "\n".join(self.out) + "\n"

    # TIMED ACCESSES
    def at_line(self, keys):
        """The at line of a statement with at=C and from=MARK, or None."""
        if "at" not in keys:
            if "from" in keys:
                raise ValueError("from= needs at=")
            return None
        mark = keys.get("from", "ring")
        if mark not in MARKS or int(keys["at"]) < 2:
            raise ValueError("at= is at least 2 cycles after a mark of ring, abort or start")
        return f"at {MARKS[mark]:x} {int(keys['at']):x}"

    # OUTPUT STALLS
    def stall(self, keys):
        """Ring the jobs so far and return the stall line."""
        period, length, count = int(keys["period"]), int(keys["length"]), int(keys["count"])
        if period <= 0 or length <= 0 or length > period or period % 4 or length % 4 or count < 1:
            raise ValueError("period and length are positive multiples of four, length at most "
                             "the period, count at least 1")
        hold = keys.get("hold", "w")
        masks = {"w": 1, "b": 2, "wb": 3, "wdata": 4}
        if hold not in masks or (self.build == "stream" and hold != "w"):
            raise ValueError(f"hold {hold} is not w, b, wb or wdata, and the stream build holds "
                             "tready only")
        self.ring_batch()
        self.cycles += count * length
        return f"stall {period:x} {length:x} {count:x} {masks[hold]:x}"

    # RESETS
    def reset_access(self, keys):
        """Write the old value of the ring word and return the rstacc line."""
        entry, word = int(keys["entry"]), int(keys["word"])
        if not (0 <= entry < 64 and 0 <= word < 8):
            raise ValueError(f"no ring word {entry}.{word}")
        write, lead, hold = int(keys["write"]), int(keys["lead"]), int(keys["hold"])
        edges = int(keys.get("edges", "4"))
        if write not in (0, 1) or lead < 0 or hold < 0 or edges < 1 or lead + hold == 0:
            raise ValueError("write is 0 or 1, lead and hold are not both 0, edges at least 1")
        busy = {job.entry for job in self.rung} | {(self.prod + i) & 63 for i in range(len(self.batch))}
        if entry in busy:
            raise ValueError(f"ring entry {entry} belongs to a job rung before the reset")
        addr = REG_RING + 32 * entry + 4 * word
        old, new = self.rng.randrange(1 << 32), self.rng.randrange(1 << 32)
        self.apb_write(addr, old)
        self.ring_batch()
        if "disp" in keys:
            self.emit(f"waitdisp {int(keys['disp']):x} {self.cycles:x}")
        return f"rstacc {write} {addr:03x} {new:x} {old:x} {lead:x} {hold:x} {edges:x}"

    def after_reset(self):
        self.rung = []
        self.prod = 0
        self.irq_value = 0
        self.vectors_done = 0
        self.pairs_done = 0
        self.apb_read(REG_ID, ID_VALUE)
        self.apb_read(REG_CONS_IDX, 0)
        self.apb_read(REG_PROD_IDX, 0)
        self.apb_read(REG_IRQ_STATUS, 0)
        self.apb_write(REG_IRQ_ENABLE, 0x7)
        self.irq_enable = 0x7
        self.apb_write(REG_PERF_CTRL, 0x1)
        self.apb_write(REG_CTRL, 0x1)

    # STREAM BUILD
    def emit_stream_job(self, job):
        desc = job.desc
        job.register_at = len(self.out)
        self.emit(f"job {job.seq:x} {job.entry:x} {desc.budget or 0xFFFF:x} {desc.nsc:x} "
                  "0 0 0 0 0 0 0")
        for tdata, tkeep, tlast in stream_output_beats(job.result.out_bytes):
            self.emit(f"ob {job.seq:x} {tdata:x} {tkeep:x} {tlast}")
        if job.preloaded:
            return
        if self.defer:
            job.deferred = True
            self.held.append(job)
        else:
            self.emit_input(job)

    def register_without_data(self, job):
        """Register a job that can move no data as the testbench registers a bad one.

        The trace and the sink then fail on any vector or beat of it, and do not
        take it for a later job that reuses its ring entry.
        """
        fields = self.out[job.register_at].split()
        fields[-1] = "1"
        self.out[job.register_at] = " ".join(fields)

    def emit_input(self, job):
        for tdata, tuser, tlast in job.beats:
            self.emit(f"ib {job.seq:x} {tdata:x} {tuser:x} {tlast}")

    def jobs_ahead(self, body, position):
        """Jobs created by the statements after position, up to the next event."""
        count = 0
        for _, words in body[position + 1:]:
            if words[0] == "job":
                count += job_count(words[1:])[1]
            elif words[0] == "bad":
                count += 1
            elif words[0] == "random":
                count += int(dict(token.split("=", 1) for token in words[1:]).get("count", "8"))
            elif words[0] in ("wait", "ring", "measure", "abort", "reset", "reset_access",
                              "stall"):
                break
        return count

    def preload(self, jobs):
        """Queue the input of the jobs after a reset behind a hold mark.

        The source drops the beats ahead of the mark when the reset starts and
        presents the first beat after it while the block is still in reset, so
        the input port sees a transfer offered in the first cycle after reset.
        """
        self.emit("hold")
        for job in jobs:
            if not job.bad:
                self.emit_input(job)
                job.preloaded = True

    def build_stream_inputs(self, malforms):
        for job in self.jobs:
            job.beats = stream_input_beats(job.words, self.mem.read,
                                           filler=lambda: self.rng.randrange(1 << 32))
        for number, words in malforms:
            keys = dict(token.split("=", 1) for token in words[1:])
            index = int(keys["job"])
            if index >= len(self.jobs) or self.jobs[index].bad:
                raise ScenarioError(f"line {number}: job {index} is not a good job")
            kind = keys.get("kind", "sc")
            if kind not in MALFORM_KINDS:
                raise ScenarioError(f"line {number}: unknown malform kind {kind}; known: "
                                    f"{', '.join(MALFORM_KINDS)}")
            job = self.jobs[index]
            try:
                job.beats = self.malform(job, kind, keys.get("beat"))
            except ValueError as error:
                raise ScenarioError(f"line {number}: {error}") from error
            job.kill = "bus_err"
        for job in self.jobs:
            if job.bad:
                continue
            malformed, taken = stream_consume(job.words, job.beats)
            if taken != len(job.beats) or (malformed is None) != (job.kill is None):
                raise ScenarioError(f"job {job.seq}: the block would take {taken} of its "
                                    f"{len(job.beats)} input beats, malformed at {malformed}")

    def malform(self, job, kind, beat_text):
        """The job's input with one fault of the given kind.

        A fault never completes a record with wrong data, because the block
        may send the result of such a record before the fault shows.
        """
        beats = list(job.beats)
        last = len(beats) - 1
        record_ends = [i for i in range(last) if beats[i][1] != beats[i + 1][1]]
        if kind == "extra":
            choices = record_ends
        elif kind in ("early", "missing"):
            choices = list(range(last))
        elif kind == "late":
            choices = [last]
        else:
            choices = list(range(len(beats)))
        if not choices:
            raise ValueError(f"job {job.seq} has no beat for a fault of kind {kind}")
        beat = int(beat_text) if beat_text is not None else self.rng.choice(choices)
        if beat not in choices:
            raise ValueError(f"beat {beat} cannot take a fault of kind {kind}")
        tdata, tuser, tlast = beats[beat]
        if kind == "kind":
            wrong = self.rng.choice([k for k in range(4) if k != tuser >> 16])
            beats[beat] = (tdata, (tuser & 0xFFFF) | wrong << 16, tlast)
        elif kind == "sc":
            tag = tuser & 0xFFFF
            wrong = (tag + self.rng.choice((1, 2, 0xFFFF))) & 0xFFFF
            beats[beat] = (tdata, (tuser & 0x30000) | wrong, tlast)
        elif kind == "early":
            beats = beats[:beat] + [(tdata, tuser, 1)]
        elif kind == "late":
            beats[beat] = (tdata, tuser, 0)
            for extra in range(self.rng.randint(1, 3), 0, -1):
                beats.append((self.rng.randrange(1 << 64), self.rng.randrange(1 << 18),
                              int(extra == 1)))
        elif kind == "missing":
            del beats[beat]
        else:
            beats.insert(beat + 1, (tdata, tuser, 0))
        return beats

    def emit_memory(self):
        words = sorted({addr & ~3 for addr in self.mem.bytes})
        for addr in words:
            value = int.from_bytes(self.mem.read(addr, 4), "little")
            self.emit(f"m {addr:x} {value:x}")


def job_count(fields):
    """The fields of a job statement without count=, and the count."""
    rest = [token for token in fields if not token.startswith("count=")]
    counts = [int(token.split("=", 1)[1]) for token in fields if token.startswith("count=")]
    if len(counts) > 1 or (counts and counts[0] < 1):
        raise ScenarioError("a job takes one count of at least 1")
    return rest, counts[0] if counts else 1


def end_run_kinds(fields):
    """The kind of every job of an end_run statement, in order."""
    keys = dict(token.split("=", 1) for token in fields)
    if set(keys) - {"count", "kinds"} or "count" not in keys:
        raise ScenarioError("end_run takes count=N and kinds=bad,killed")
    kinds = keys.get("kinds", "bad,killed").split(",")
    if not kinds or set(kinds) - {"bad", "killed"} or int(keys["count"]) < 1:
        raise ScenarioError("end_run needs a count of at least 1 and kinds from bad and killed")
    return [kinds[i % len(kinds)] for i in range(int(keys["count"]))]


def load_scenario(path, settings):
    text = Path(path).read_text()
    for key, value in settings.items():
        text = text.replace("${" + key + "}", value)
    missing = re.findall(r"\$\{(\w+)\}", text)
    if missing:
        raise ScenarioError(f"no value for {', '.join(sorted(set(missing)))}")
    return text.splitlines()


def main():
    parser = argparse.ArgumentParser(description="Build a top-level test from a scenario.")
    parser.add_argument("scenario")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--set", action="append", default=[], metavar="KEY=VALUE")
    parser.add_argument("--build", choices=("mm", "stream"), default="mm")
    args = parser.parse_args()

    try:
        settings = dict(item.split("=", 1) for item in args.set)
        lines = load_scenario(args.scenario, settings)
        seed = args.seed
        if seed is None:
            seeds = [line.split()[1] for line in lines if line.split()[:1] == ["seed"]]
            seed = int(seeds[-1]) if seeds else 1
        generator = Generator(seed, lines, args.build)
        text = generator.run()
    except (ScenarioError, OSError, ValueError, KeyError) as error:
        print(f"gen_test: {args.scenario}: {error}", file=sys.stderr)
        return 1

    output = Path(args.output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text(text)
    jobs = len(generator.jobs)
    print(f"gen_test: {output}: {jobs} jobs, {generator.exhaustive_vectors} vectors checked "
          f"against the exhaustive search")
    for note in generator.notes:
        print(f"gen_test: {note}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
