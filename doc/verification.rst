Jungfrau-SD verification
========================

The block is checked at the top level of the mm build by a directed
SystemVerilog testbench (``dv/tb``) that runs tests written by a Python
generator (``dv/gen/gen_test.py``). The generator takes a short scenario from
``dv/tests/cases``, draws channels, symbols and noise, lays out the memory,
and asks the bit-exact transaction-level model (``dv/model``) for every
output byte, status word and interrupt bit. The testbench reads the result as
a line-oriented test file, drives the block and compares. Neither the
generator nor the testbench looks at the RTL, and no expected value comes
from the design.

Reference model
---------------

The model in ``dv/model`` is written from the specification alone.
``make model_selftest`` checks it against hand-worked levels, small jobs and
the exhaustive fixed-point search of ``dv/model/jsd_exhaustive.py``. Both
test lists run it.

Look-ahead
~~~~~~~~~~

``search(..., lookahead=True)`` adds the probe of the specification's section
"Look-ahead". Every entry of a level builds a new level state, which holds the
probe phase, the bounds, the phase-D result and the three cuts beside the
staircase. A probe's cut is cleared from the alive mask of the current
diagonal when it is made, and the step to the next diagonal drops the pairs
outside the cuts. The model asserts that every pair it selects is inside the
cuts and that a cut never rises within one entry. Each visit in the trace
carries its probe (phase, ranks, levels, metric and outcome), and the result
counts probes apart from visits. The descriptor field ``lookahead`` (word 0
bit 11, ``lookahead=1`` in a job line) reaches the search through
``run_job``.

``make model_selftest`` adds these checks:

* The bisection order on one level state: a 64-QAM level whose phase D ends
  at t = 1 probes (4,0), (6,0), (7,0) and then (0,4), a 16-QAM level with
  t = L-1 goes from D to done in one update, and 4-QAM makes one probe per
  phase.
* The assertion itself: a pair left alive outside a cut trips it.
* Three fixed vectors that ``dv/model/lookahead_cases.py`` found by search
  (the cases are in the table below). The script's finder must still
  return the re-entry vector from its seed.
* With an unbounded budget, look-ahead on and off give the same x_ML, λ_ML and
  λ̄ and never more visits with it on. This runs on both workloads at 0, 6
  and 12 dB, hard and soft with clip 127, each also checked against the
  exhaustive search, and on 96 vectors over Nt 1 to 8 with every QAM order
  alone and mixed, hard and soft, at an SNR that rises with the order so
  that unbounded searches stay short.
* With a bounded budget the look-ahead changes the result of at least one
  vector, every result keeps the metric of its own x_ML, and no search goes
  over its budget.
* ``run_job`` passes the bit: the random jobs alternate it and every vector
  equals a direct search with the same bit.

====================  ==========================================  ==========================================
case                  vector                                      check
====================  ==========================================  ==========================================
last pair             Nt = 1, 16-QAM, soft. The visit of (0,1),   (1,1) is never visited, the trace with
                      the last pair of diagonal 1, probes (1,1)   look-ahead equals the trace without it
                      and it is over.                             less (1,1), and there is one visit less.
re-entry              3x3 64-QAM, hard, unbounded. Level 2 is     Result equal to the exhaustive ML and to
                      entered again, and the ML path takes a      the search without look-ahead.
                      pair there that an earlier entry's cuts
                      exclude.
axis                  Nt = 1, 64-QAM, soft. Probes (4,4) and      The next probe is (0,4) in phase Q.
                      (2,2) over, (1,1), (4,0), (6,0) and (7,0)
                      within.
====================  ==========================================  ==========================================

``make lookahead-figures`` (outside CI) runs 1,000 vectors per workload and
SNR at 0 to 12 dB in steps of 2, with the channels and noise of
``dv/model/llr_accuracy.py`` (ten vectors per channel, clip 127, one LSB
equal to 0.5 LLR units, soft output). Every vector is searched with an
unbounded budget with look-ahead off and on, and the run fails on any vector
whose result differs or whose visits rise. The same vectors at budget 32
give the share of unclipped LLRs within 1 LSB of the floating-point max-log
reference, as ``llr_accuracy.py`` counts it. The table goes to
``lookahead/lookahead_figures.txt`` in the build folder. ``JOBS`` sets the
number of processes and ``LOOKAHEAD_VECTORS`` the vectors per point.

Results of ``make lookahead-figures JOBS=4`` (seed 1, 34 min on the shared
machine). Visits and probes are means per vector at an unbounded budget.
The LLR columns are the shares of unclipped LLRs within 1 LSB at budget 32.

==========  ======  =======  ==========  =========  =======  =========  ================  ===============
workload    SNR dB  vectors  visits off  visits on  saved %  probes on  LLR off % (b=32)  LLR on % (b=32)
==========  ======  =======  ==========  =========  =======  =========  ================  ===============
4x4 16-QAM  0       1000     1746.3      1660.6     4.91     778.6      68.29             68.21
4x4 16-QAM  2       1000     1494.4      1415.9     5.25     693.4      56.26             56.06
4x4 16-QAM  4       1000     1276.7      1203.2     5.76     622.0      49.20             49.04
4x4 16-QAM  6       1000     979.9       920.4      6.07     487.0      43.50             43.12
4x4 16-QAM  8       1000     926.4       870.6      6.03     453.3      36.98             36.60
4x4 16-QAM  10      1000     785.1       735.4      6.32     403.3      35.81             35.37
4x4 16-QAM  12      1000     744.8       698.3      6.25     372.5      32.47             31.94
4x4 16-QAM  all     7000     1136.2      1072.1     5.65     544.3      46.04             45.69
3x3 64-QAM  0       1000     5191.3      4860.5     6.37     2186.5     80.30             80.32
3x3 64-QAM  2       1000     4051.8      3787.6     6.52     1731.7     73.78             73.78
3x3 64-QAM  4       1000     3520.9      3281.9     6.79     1565.9     69.44             69.49
3x3 64-QAM  6       1000     3131.7      2906.4     7.19     1459.7     64.32             64.34
3x3 64-QAM  8       1000     2324.8      2158.7     7.14     1095.5     57.89             57.99
3x3 64-QAM  10      1000     2399.3      2223.7     7.32     1132.1     51.26             51.43
3x3 64-QAM  12      1000     1902.9      1763.4     7.33     921.2      44.67             44.93
3x3 64-QAM  all     7000     3217.5      2997.5     6.84     1441.8     62.97             63.05
==========  ======  =======  ==========  =========  =======  =========  ================  ===============

Every one of the 14,000 vectors gave the same result with the look-ahead on
and off, and none made more visits with it on. The look-ahead saves 4.9% to
7.3% of the visits, more for 64-QAM than for 16-QAM and more at high SNR
than at low. At budget 32 many bits have no counter-hypothesis or a poor
one, so the LLR shares are far below the 99% of the accuracy target, which
applies at an unbounded budget. The look-ahead moves them by at most 0.53
points, down for 4x4 16-QAM at every SNR and up or level for 3x3 64-QAM.

Testbench
---------

The testbench top (``jsd_tb_top``) instantiates ``jsd_top`` with its default
engine count and the components below. The clock runs at 360 MHz. A
sequencer executes the test file line by line. The file format is given in
the docstring of the generator. The sequencer, the watchdog and the reset
checks are in ``jsd_tb_seq.svh``, which both testbench tops include. Each top
adds its own commands (memory and AXI settings here, stream beats in the
stream build).

Scenarios give a few commands that the generator does not know as raw
lines, with hexadecimal numbers:

* ``rate FIRST LAST MAX_CYCLES LIMIT`` waits for dispatch FIRST and then
  LAST, at most LIMIT cycles in all, prints the vectors per cycle between
  them and for each half of the window, and fails when they are more than
  MAX_CYCLES apart.
* ``hwait BASE FIRST LAST EXTRA`` (mm top) prints, for the jobs FIRST to
  LAST in scenario order, the cycles from the doorbell that rang each job
  to its first H read address and how many of them had all 16 read bursts
  in flight. It fails when one of them exceeds the delay of job BASE plus
  EXTRA.
* The cover figures ``apb_max_waits`` (most wait states of one APB
  access), ``abort_half`` (aborts written with at least half of the
  contexts and not all of them holding a vector, mm top) and
  ``h_wait_full`` (most of those cycles of one job).

=======================  ======================================================
component                function
=======================  ======================================================
``jsd_tb_apb``           APB4 requester. It drives on the falling edge and
                         samples just before the rising edge, owns the reset,
                         and reads ``ID`` with its setup phase in the first
                         cycle after every reset.
``jsd_tb_axi_mem``       Behavioral AXI4 memory slave, 128 bits. Read latency
                         is 1 to 200 cycles, with 10% of the bursts 201 to 320,
                         unless the scenario sets another range or a fixed
                         latency. Any number of reads can be outstanding, and
                         beats of the two read IDs interleave at random. Every
                         ready and the ``rvalid`` and ``bvalid`` timing are low
                         25% of the cycles from a fixed seed. Writes are
                         committed per strobe. Address ranges can answer
                         SLVERR or DECERR. Its AXI state is reset with the
                         block. With ``+dump=FILE`` it logs every committed
                         write beat.
``jsd_tb_axi_check``     Master-side protocol checker (see below).
``jsd_tb_kill_check``    Follows the ABORT write and the error responses and
                         fails on a transfer that a killed job starts after
                         its kill took effect (see below).
``jsd_tb_trace``         Trace port and read-order checker.
``jsd_tb_eng_mon``       Bound into every engine. It follows each context from
                         the load bus, the kill bits and ``o_perf_visit``, and
                         counts the busy issue slots (see below).
``jsd_tb_perf_window``   Follows the ``PERF_CTRL`` writes and gives the range
                         that ``BUSY`` and ``CYCLES`` may read.
``jsd_tb_cover``         Covergroups of the cover points, sampled at the
                         block's ports.
``jsd_tb_pkg``           Register map, status bits, random streams, the memory
                         image with its expected bytes, and the job registry.
``jsd_tb_port_log``      With ``+port_log=FILE``, one line per cycle with the
                         valid and ready of every AXI channel, the APB
                         handshake and the trace port, to compare the traffic
                         of two simulators line by line.
=======================  ======================================================

``wready`` and ``awready`` are low in exactly one random cycle of every
aligned block of four. The latency bound assumes that the output path accepts
data at least three cycles in four, and a purely random 25% would break that
assumption over short windows. The other readies are low at random in 25% of
the cycles.

Every random stream of the testbench is an xorshift generator seeded from the
test seed, so a run repeats in either simulator. The memory, the stream
source and the sink take a default seed only if the test file's seed line has
not run yet, because both run at time 0 and the simulators order the two
initial blocks differently. Before this was fixed, every mm test drew its
memory traffic from seed 1 in the simulator of ``make test`` and from its own
seed in Verilator. With the fix, ``top_random_mix`` gives the same port log
in both, line for line over all 14,588 cycles of the 2-engine build.

Checks
~~~~~~

* Every output byte of a job that retired without a kill equals the model's
  byte, and every byte of its region was written. A killed job may leave
  bytes unwritten, but every byte it wrote must equal the model's.
* No byte outside a registered output region is written. Bad jobs write
  nothing.
* ``JOB_STAT`` of every job, ``LAST_STAT``, ``CONS_IDX``, ``IRQ_STATUS``,
  ``o_irq`` before and after a write-one-to-clear, and ``VECTORS`` where no job
  was killed.
* Dispatches follow the job order and subcarrier order, and every release
  matches the oldest unreleased dispatch, so every vector leaves exactly once
  and in order. A job that retires without a kill dispatched and released all
  its vectors.
* Every vector of a bounded budget leaves within 4 x ``budget`` + 64 cycles of
  its dispatch. The trace checker prints the worst latency of each budget at
  the end of the run.
* H reads use ID 0 and y reads ID 1. Each ID reads the regions of the jobs in
  ring order, each from its start, in consecutive whole beats, never past the
  last beat of the region. A job that retires without a kill read both
  regions completely.
* AXI rules: ``AxSIZE`` 4, INCR, ``AxLEN`` at most 15, 16-byte aligned
  addresses, no burst across 4 KB, fixed ``AxCACHE``, ``AxPROT`` and IDs, at
  most 16 read and 16 write bursts outstanding, ``wlast`` on the last beat, no
  write data ahead of its address, valid held with a stable payload until
  ready (concurrent assertions), and no write burst left without a response
  at the end.
* Kills, from the interface specification (Errors, abort and kill): a kill
  takes effect within two cycles of the ABORT write or of the error
  response. The kill checker takes the cycle in which an ABORT write
  completes as the kill of every rung job, and the cycle of an R or B
  handshake with SLVERR or DECERR as the kill of that burst's job, unless
  the job was killed before. From the third cycle after the kill, a newly
  presented AR or AW burst of the job fails, and so does a newly presented
  W beat of it with any ``WSTRB`` bit set. Bursts belong to the job whose registered region holds their
  address, W beats to the oldest write burst whose data is not complete,
  and read errors to the oldest burst of their ID. A region shared by two
  jobs (``same=``) lets a burst pass while one of them is alive. A job that
  retired with ABORTED while no ABORT write was seen also fails. The check
  was run once in a scratch copy against three deliberately wrong
  expectations (no W beat at all after a kill, in ``top_kill_held_random``,
  a kill at every doorbell, in ``top_abort_mid``, and no null beat, in
  ``stream_abort_input``), and it failed each run.
* Reset: while the reset has been low for more than a cycle, every AXI valid
  and ready, ``PREADY``, ``o_irq`` and both trace valids are low. After reset,
  none of them is unknown.
* Where a scenario asks for it, engine utilization from the performance
  counters (``BUSY / (CYCLES x engines)``) over a window of dispatches.
* ``BUSY`` and ``CYCLES``, read after every utilization window and at the end
  of every top-level test, agree with the testbench's own count (below).
* A cycle watchdog ends the test as failed when the test file's limit is
  reached, and every poll has its own limit.

The generator also checks the model. For an unbounded budget every vector's
hard decision and metric must equal the exhaustive fixed-point search of
``dv/model/jsd_exhaustive.py``, and a scenario whose constellation is too
large for that search is refused.

Engine busy count
~~~~~~~~~~~~~~~~~

The monitor in each engine sees only the engine's ports. A context holds a
vector from its last load beat. Its first turn after that beat is the root
turn, every later turn with a visit is busy, and the first turn without a
visit ends the search and is busy too. A kill seen at the root turn ends the
search there. The monitor relies on the turns rotating from context 0 after
reset and on the kill bits taking effect one cycle late, as described in
"Search engine (jsd_eng)", section Radius changes and kills. In every slot
it checks that ``o_perf_busy`` equals its own count, that a visit comes only
from a searching context, and that no context requests a vector while it
holds one.

The testbench follows ``PERF_CTRL`` writes (``EN`` and ``CLEAR``) to know the
counting window. The specification does not fix the counters' pipeline, so
``BUSY`` may differ from the monitors' sum by the busy slots within four
cycles of each window edge, and ``CYCLES`` by eight cycles per window. With
the engines idle at both edges, as at the end of a test, the two must be
equal.

Abort and reset
~~~~~~~~~~~~~~~

An abort is written after a chosen number of dispatches. Jobs rung before it
may retire with their own outcome or with ``ABORTED``, because the exact
cycle of the abort against each retirement is not fixed by the test. At
least one must be aborted, and jobs rung after it must run normally.

An abort can also be placed to the cycle. ``abort at=C`` completes the
ABORT write exactly C cycles after the edge that completed the last
doorbell (or the last ABORT write, or time zero), and ``ring at=C`` does
the same for a doorbell. ``tready_low`` holds the stream output low over
exact edges, and ``hold=wdata`` of a ``stall`` holds ``wready`` alone, so
that write beats wait behind an accepted address. With ``outcome=aborted``
every job rung before the abort must retire with ABORTED. The kill checker
prints the cycle of each ABORT write and whether an output or write beat
was waiting then, and the cover point ``abort_staged`` counts those aborts.

A reset in mid-traffic is applied to the block and to the memory's AXI state
together, as the specification requires. The jobs in flight are abandoned
without checks, the ring restarts at index 0, and the jobs rung after the
reset use fresh output regions and are checked in full.

Every reset ends with a read of ``ID`` whose setup phase is sampled at the
first edge that sees the reset high. A scenario can shorten the first reset
with ``first_reset EDGES``, which holds the reset input low at exactly that
many rising edges from time zero (``reset 8`` at the start is low at 9).
``top_first_reset_short`` and ``stream_first_reset_short`` use one edge and
run only from a random or an all-ones start (see Start state).

``reset_access`` lets the reset fall while a ring window access is up, which
is where the reset input and the units' reset copies differ by a cycle. The
access starts its setup phase 0 to 4 cycles before the cycle of the fall
(cycle 0) and is kept up to cycle 1 by a requester that has a reset of its
own, or dropped in cycle 0 or 1 by a requester reset with the block. From
the interface specification (Reset behaviour) we check:

* The access completes at the first edge that samples the reset low or not
  at all. PREADY is low from the second edge in reset, as for every reset.
* A read that completes returns the word it addressed.
* After the reset, the word reads back as the written value exactly when
  the write completed, and as its old value otherwise, since the ring is
  not reset. The old value is written before the jobs of the scenario are
  rung, so some trials run while the block reads descriptors.

The specification does not say in words what a write that never completed
does. We read its rule that no transfer is accepted in reset, and its rule
that a read returns the value before any update made in the cycle with
PREADY high, as saying that a write takes effect only when it completes.

``top_reset_ring_access`` and ``stream_reset_ring_access`` run 28 trials
each, 12 of them with the access up in cycles 0 and 1 and 10 with the access
waiting for PREADY at the edge before the fall (cover points
``reset_access_held`` and ``reset_access_waiting``). Both pass in the
simulator of ``make test`` (``make test TESTS=top_reset_ring_access``,
``make test VARIANT=stream TESTS=stream_reset_ring_access``). Before the
fix described under "Reset window of jsd_csr", every write that waited for
PREADY when the reset fell took effect although PREADY never rose (7 trials
of 28), and ``a_apb_setup_stable`` failed in Verilator.
``stream_reset_ring_access`` also failed in ``make coverage`` on
``a_input_held`` of ``jsd_sif_in``, because the assertion relied on its
``disable iff`` at an edge where Verilator reads the reset copy otherwise
than the standard. The assertion has since been rewritten (see Coverage,
Both builds).

Start state
~~~~~~~~~~~

Only control state is reset, so the block must leave reset correctly from
whatever its registers and memories hold at power-up. The rules
``random_<test>`` and ``ones_<test>`` run a top-level test with every
register and memory bit inside ``jsd_top`` started from a state drawn from
the list's seed, or from all ones, in place of unknown values. The simulator
of ``make test`` applies the start to the block alone, and the testbench
keeps its own initial values. Verilator starts every variable of the model
so, the testbench's included. ``make test-random-start`` runs these tests of
both lists, and ``make test`` and ``make coverage`` run them with the rest.
The coverage runs start every other test from zero (``COV_START_VALUE``,
which can also be ``random`` or ``1``), because a full coverage run from a
random start has not been made yet.

The units take their reset from registered copies in ``jsd_top``, which
follow the reset input one edge later. Until the first edge every unit can
therefore hold its start state with its reset copy high, and a concurrent
assertion of a unit would judge that state. The testbench tops turn
assertions off at time zero and on again once the reset input has been low
at two edges (``jsd_tb_seq.svh``), and the top's own checks are disabled
while either the reset input or its copy is low.

A first reset of one edge needs one more edge. The units take that reset at
the second edge, where their copies already read high again, and a
``disable iff`` on the copy reads its new value there. The first run of
``random_top_first_reset_short`` failed on 114 assertions of ``jsd_hbuf``,
``jsd_qrd``, ``jsd_fifo`` and ``jsd_skid`` at that edge and the next, all
of them judging the start state, while every check at the ports passed. The
tops now turn assertions on one edge later when the reset input is already
high at the second edge, which leaves resets of two edges or more as they
were.

A failure from such a start is judged by these rules:

* A control register that is read after reset before it is written is a
  design fault, and it gets a reset.
* A datapath register without reset is correct when the valid that covers
  it is reset. An assertion that reads it is disabled in reset and
  qualified by that valid.
* A synchronous reset takes effect at the first edge in reset, so a check
  of the reset values starts from the second edge.

Tests
-----

The tests are listed in ``dv/tests/mm.list`` and run with ``make test``
(``SIM=verilator`` for the second simulator). Each top-level test rule
generates its test file into the test's build folder with the list's seed and
then runs the testbench. The component tests check the testbench on its own.

=============================  ===============================================
test                           checks
=============================  ===============================================
``tb_apb``                     APB driver against a behavioral completer with
                               random wait states: first-cycle access after
                               reset, strobes, PSLVERR, write-one-to-clear
``tb_axi``                     AXI memory and protocol checker under a random
                               master: data, per-strobe commit, error ranges,
                               16 outstanding reads, ID interleaving, slow
                               reads
``tb_axi_faults``              protocol checker against planted faults
                               (4 KB crossing, ``AxLEN``, alignment, IDs,
                               size, burst type, 17 outstanding reads, data
                               or response with nothing outstanding, write
                               data ahead of its address, early ``wlast``,
                               valids in reset), each of which must be
                               reported
``tb_trace``                   trace and read-order checker, clean traffic and
                               nine planted faults, each of which must be
                               reported
``top_smoke_2x2_hard``         2x2 4-QAM, one job, hard output
``top_smoke_2x2_llr``          2x2 4-QAM, one job, LLR output
``top_nt1_qam4``               Nt 1, 4-QAM, hard and LLR, budget 1 (= Nt)
``top_nt1_qam16_nr4``          Nt 1, 16-QAM, nr 4 and 2
``top_nt2_qam16_b32_r4``       2x2 16-QAM, budget 32, reuse 4
``top_nt2_nr4_mixed_bnt``      nr > nt, mixed 16/4-QAM, budget Nt, reuse 1
``top_nt2_unbounded``          unbounded budget, hard and LLR
``top_sigma_per_sc``           1/σ² per subcarrier, short last group
``top_back_to_back``           six jobs in one doorbell, budget 1024 ahead of
                               budget 32, ``sigma2inv`` 0
``top_bad_<rule>``             a bad descriptor between two good jobs, one
                               test for each of the 23 rules of the generator
``top_err_h_read``             SLVERR on an H read of the middle of three jobs
``top_err_y_read``             DECERR on a y read of the middle job
``top_err_write``              SLVERR on a write of the middle job
``top_abort_mid``              abort after 30 dispatches of three jobs, then a
                               new job
``top_reset_mid``              reset after 20 dispatches, then two new jobs
``top_singular``               zero and near-zero channel column
``top_corner_4096``            4096-QAM corner symbols, unbounded budget
``top_bound_small_budget``     2x2 4096-QAM LLR, budget 2, reuse 16, where
                               the output path sets the pace
``top_workload_4x4_16``        4x4 16-QAM, unbounded and budget 32
``top_workload_3x3_64``        3x3 64-QAM, unbounded, hard and LLR
``top_csr_basic``              unmapped addresses, read-only and partial-strobe
                               writes, ``PERF_CTRL.CLEAR``, ``CTRL.ENABLE``
                               holding a rung job, ``JOB_STAT`` cleared at the
                               doorbell, illegal and unchanged ``PROD_IDX``
                               writes, ring window strobes, ``IRQ_ENABLE`` 0
``top_ring_wrap``              90 jobs of 1x1 4-QAM in three doorbells, so
                               the ring indices wrap
``top_ring_wrap_2x2``          the same with 2x2 jobs
``top_many_jobs_1x1``          56 jobs of 1x1 4-QAM in one doorbell, no
                               backpressure and a read latency of one cycle
``top_abort_full``             abort with 48 long searches in flight
``top_reset_full``             reset with 48 long searches in flight
``top_err_many``               bus errors on twelve jobs of eight matrices
                               each, then two good jobs
``top_sweep_nt``               Nt 1 to 8, every QAM order, mixed per-stream
                               orders, budgets up to 1024
``top_random_mix``             20 jobs of random shape, orders, mode, budget,
                               clip, reuse, SNR and noise mode in two
                               doorbells (also ``top_random_mix_s41`` with
                               another seed)
``top_cover_corners``          a reset and an abort with a few vectors in
                               flight, ring window reads while descriptors
                               are read, DECERR on an H read and on a write,
                               hard output at Nt 7 and 8
``top_err_write_last``         SLVERR on a write of the last job before the
                               ring goes idle, reported before the job
                               retires
``top_util_4x4_16``            engine utilization of at least 90% at 4x4
                               16-QAM LLR, budget 32, 12 dB, reuse 4, counted
                               by the performance counters from dispatch 64 to
                               dispatch 520 of 640
``top_llr_accuracy``           LLR accuracy against the floating-point
                               exhaustive max-log reference (see below)
``top_llr_accuracy_2db``       the same over 0 to 12 dB in 2 dB steps, one
                               part of ``make top_llr_accuracy_full``
``top_result_bus_8x8``         8x8 4096-QAM LLR, budget 8 between jobs of
                               budget 128 that fill all 48 contexts, read
                               latency fixed at 8, so that searches with
                               six-beat results end together
``top_rob_full_unbounded``     a long unbounded search at the head with 100
                               short vectors behind it, bounded and then
                               unbounded, so the reorder buffer fills (63
                               vectors in flight and an end marker)
``top_hard_odd_nt``            hard output with Nt 7, 5, 3 and 1 after wider
                               jobs, pad halfword checked
``random_top_<case>``          ``top_<case>`` with the block started from a
                               random state: both smoke tests (hard with seeds
                               2 and 3), ``nt2_qam16_b32_r4``, ``reset_mid``
                               and ``abort_mid``
``ones_top_<case>``            ``top_smoke_2x2_hard`` and ``top_reset_mid``
                               with every bit of the block started at one
``random_top_first_reset_*``   a first reset of one cycle from a random start
                               (``_short_s1`` and ``_short_s2``), then four
                               jobs of 2x2, 4x4 and mixed orders checked
                               against the model
``ones_top_first_reset_*``     the same from all ones (``_short``)
``top_reset_ring_access``      the reset falls during ring window reads and
                               writes (see Abort and reset), then jobs
                               checked against the model
``top_rate_r1_4x4_steady``     vector rate at 4x4 16-QAM LLR reuse 1 in steady
                               state, dispatch 400 to 1100 of 1200, at least
                               95% of one matrix per 8 cycles, with the rate of
                               each half of the window printed
``top_rate_r1_2x2_steady``     the same at 2x2 4-QAM, dispatch 600 to 1500 of
                               1600, at least 95% of one matrix per nt + nr
                               cycles
``top_apb_ring_waits``         ring window reads, four and five cycles apart,
                               while 24 small jobs launch, so that an access
                               meets a descriptor read and takes two wait
                               states
``top_abort_half``             an abort after 4 dispatches and, after a reset,
                               one after 30, so that each build sees an abort
                               with at least half of its contexts and not all
                               of them holding a vector
``top_h_wait_behind_y``        the delay from the doorbell to a job's first H
                               read address, rung 0 to 300 cycles after a 1x8
                               reuse-255 job whose y takes the read credits, at
                               a fixed read latency of 200 (below)
``top_lookahead_4x4_16``       look-ahead at 4x4 16-QAM LLR, budget 32 at 12
                               and 6 dB and unbounded at 12 and 0 dB, with
                               ``PAIRS`` against the model's visits
``top_lookahead_3x3_64``       look-ahead at 3x3 64-QAM, unbounded, hard at 12
                               and 0 dB and LLR at 6 dB, every vector also
                               against the exhaustive search, with ``PAIRS``,
                               and at least one vector whose ML path crosses
                               a cut of an earlier entry of its level (below)
``top_lookahead_alternate``    ten jobs in one doorbell, the look-ahead off
                               and on in turn over the same vectors (below),
                               budgets 16, 32 and unbounded, with ``PAIRS``
``top_lookahead_mixed_nt8``    look-ahead at Nt 8 with mixed orders per
                               stream, budgets 64, 256 and 1024, 1/σ² per
                               subcarrier, then the first job again without
                               it, with ``PAIRS``
``top_lookahead_budget_nt``    look-ahead with budgets of Nt, where no probe
                               is made, and of Nt + 1 and Nt + 2, over Nt 1 to
                               8, with ``PAIRS``
``top_lookahead_corner_4096``  look-ahead with 4096-QAM corner symbols at Nt
                               1 and 2, unbounded and budget 64, with
                               ``PAIRS``
``top_lookahead_abort``        abort after 40 dispatches of three look-ahead
                               jobs, one of them unbounded at 3 dB, then a
                               new look-ahead job
``top_lookahead_reset``        reset after 30 dispatches of look-ahead jobs,
                               one unbounded at 3 dB, then look-ahead jobs
                               and one without it on the same vectors, with
                               ``PAIRS``
``top_lookahead_kill``         a y read error in the middle of the second of
                               three look-ahead jobs, the others checked
                               bit-exact
``top_lookahead_random``       20 look-ahead jobs of random shape in two
                               doorbells, the bit drawn per job in the first,
                               with ``PAIRS``
``top_lookahead_util_4x4_16``  engine utilization of at least 90% with the
                               look-ahead on, at the point and window of
                               ``top_util_4x4_16``
``top_lookahead_one_engine``   ``top_lookahead_alternate`` on a block of one
                               engine, so that plain and look-ahead contexts
                               share one pipeline
``top_kill_slot``              four jobs (8x8 16-QAM hard and LLR, 4x5 4-QAM
                               and 5x5 16-QAM, 19 to 27 subcarriers) aborted
                               1,181 cycles after their doorbell, with reads
                               answered after 2 cycles, write responses after
                               1 and every ready high, so that a Q^H request
                               of the second job is still on its way to the
                               channel store when its group's matrix is
                               written, then a job checked bit-exact
``top_kill_held_random``       three random jobs aborted 1,400 cycles after
                               their doorbell while ``wready`` is held low
                               and a write beat waits (``abort_staged``), then
                               two random jobs checked in full, at seeds 131
                               to 133, and the same with one engine
                               (``_one_engine``)
=============================  ===============================================

The look-ahead tests set the descriptor's ``lookahead`` bit with
``lookahead=1`` on a job line, and every expected value comes from the
model's look-ahead search. A job line ``same=K`` makes a job on the H and y
regions of the earlier job K, so it detects the same vectors with a few
fields changed (``lookahead``, ``budget``, ``out``, ``clip``, ``irq``) and
writes to its own region. Where the two jobs differ only in the bit and the
budget is unbounded, the generator refuses a model that gives them different
outputs or makes more visits with the look-ahead in any vector, and it
prints the visits of both jobs in every case. ``PAIRS`` is read at every
wait of a test without a kill, as with ``check_pairs``, and must equal the
sum of the model's visits, in which a probe does not count.

A level's cuts belong to one entry of the level. A scenario line
``need_reentry_cut N`` makes the generator trace every look-ahead vector in
the model, follow the cuts of each entry, and count the vectors whose ML
path runs through a pair outside the cuts that the earlier entries of its
level had left. Generation fails below N, so the case stays in the test
whatever the draws. With the seed of the list, ``top_lookahead_3x3_64`` has
two such vectors (job 1, subcarriers 4 and 7). In a scratch copy of the
model whose levels kept their cuts across entries, subcarrier 4 came out
with another hard decision and subcarrier 7 did not.

The generator prints, for every ``same=`` job, the probes of the job and the
visits and differing output records of both jobs. In
``top_lookahead_alternate`` the look-ahead changed 8 of the 24 LLR records
at budget 32, with 491 probes, and cut the visits of the unbounded jobs from
2834 to 2730 (3x3 64-QAM) and from 6916 to 6480 (4x4 16-QAM) with the same
outputs.

Steady vector rate at reuse 1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_rate_r1_4x4`` and ``top_rate_r1_2x2`` open their window after 100
and 200 dispatches, which is before the QR has spent the lead of matrices it
finished at the start, so the 4x4 figure (0.129 vectors per cycle) lies
above the QR's own rate. The steady tests run 1200 and 1600 vectors with
the memory always ready and read latencies up to 40 cycles, and count the
dispatches of the trace port from dispatch 400 and 600 on. The pass mark is
95% of the QR rate (one 4x4 matrix per 8 cycles, one 2x2 per nt + nr = 4
cycles), as given in "Jungfrau-SD microarchitecture", section Q^H requests.

==============  ===========  ==========  ===========  ==================  ==========================================
shape           window       QR rate     pass mark    measured (halves)   make target
                (dispatch)   (vectors    (vectors
                             per cycle)  per cycle)
==============  ===========  ==========  ===========  ==================  ==========================================
4x4 16-QAM LLR  400 to 1100  0.125       0.119        0.1250 (0.1250,     ``make test TESTS=top_rate_r1_4x4_steady``
                                                      0.1250)
2x2 4-QAM LLR   600 to 1500  0.250       0.2375       0.1760 (0.1760,     ``make test TESTS=top_rate_r1_2x2_steady``
                                                      0.1761), missed
==============  ===========  ==========  ===========  ==================  ==========================================

The 4x4 run took 700 dispatches in 5600 cycles, exactly one matrix per 8
cycles. The 2x2 run misses its pass mark by the same figure as the short
window of ``top_rate_r1_2x2`` and is listed as known.

First H burst behind y
~~~~~~~~~~~~~~~~~~~~~~

The specification bounds the read bursts in flight (16) but not how they are
shared between H and y, so nothing in it is broken when a job's first H
burst waits for a credit. ``top_h_wait_behind_y`` measures the wait and
checks it against a limit derived from the read side's rates: the oldest of
16 bursts in flight was sent before the doorbell, so at a fixed latency of
200 cycles it has its last beat within 200 + 32 cycles (its 16 beats, at
worst interleaved one for one with the other ID's), and one more burst of
16 beats allows for a freed credit taken by y first. The limit is the delay
of the same job rung into an idle block plus 248 cycles.

With 12 engines the idle-block delay was 29 cycles. Rung right behind the
y-heavy job, the next job's first H read came 208 cycles after its doorbell,
179 beyond the idle block, and all 16 read bursts were in flight in 190 of
those cycles. With 16, 48, 96, 150 and 200 more cycles between the two
doorbells the delay was 190, 159, 112, 74 and 29 cycles, and 29 again after
300 (``make test TESTS=top_h_wait_behind_y``). The worst is within the limit
of 277 cycles, so the test passes.

Look-ahead results
~~~~~~~~~~~~~~~~~~

The 12 look-ahead tests of the mm list and the 11 of the stream list were
run with ``make test VARIANT=mm JOBS=2`` and ``make test VARIANT=stream
JOBS=2`` and the tests named, on the RTL after the enumerator's last
change, together with ``top_smoke_2x2_hard``, ``top_util_4x4_16`` and
``stream_smoke_2x2_hard``. Every one passed but
``stream_lookahead_util_4x4_16``, which is listed as known. ``PAIRS`` equalled the model's visits at every wait of the tests
that read it, which is every look-ahead test but the abort, the kill and
the utilization runs, whose counters are not exact. On the first RTL with
the look-ahead, one merge earlier, the same tests but the reset and
one-engine runs had passed, with ``top_smoke_2x2_llr``, ``top_abort_mid``,
``top_random_mix``, ``top_workload_3x3_64``, ``stream_smoke_2x2_llr`` and
``stream_abort_mid``.

Engine utilization with the look-ahead on, at the operating point and
window of ``top_util_4x4_16``:

======  ======  ============  ===============================================================
build   target  measured      make target
======  ======  ============  ===============================================================
mm      90%     96.5%         ``make test TESTS=top_lookahead_util_4x4_16``
stream  90%     70.7%, known  ``make test VARIANT=stream TESTS=stream_lookahead_util_4x4_16``
======  ======  ============  ===============================================================

The mm run measured 94.6% without the look-ahead in the same tree
(``top_util_4x4_16``). The stream figure is set by the 64-bit input, as for
``stream_util_4x4_16``.

Extra seeds were run by hand. On the first merged RTL with the look-ahead
``top_lookahead_random`` passed with seeds 150 to 155,
``top_lookahead_one_engine`` with 103 to 105, ``stream_lookahead_random``
with 161 and 162 and ``stream_lookahead_alternate`` with 170 and 171. On
the RTL after the enumerator's last change one more seed of each of these
passed: ``top_lookahead_budget_nt`` 180, ``_corner_4096`` 183,
``_mixed_nt8`` 185, ``_abort`` 187, ``_kill`` 188, ``_reset`` 189 and
``_4x4_16`` 190, and ``stream_lookahead_mixed_nt8`` 186 and
``stream_lookahead_reset`` 191. On an RTL snapshot a few commits before the
merged one these passed: ``top_lookahead_random`` with seeds 110 to 113,
``top_lookahead_alternate`` with 120 to 122, ``top_lookahead_3x3_64`` with
130 and 131, and ``stream_lookahead_random`` with 140 and 141. With seed
132 the generator refused ``top_lookahead_3x3_64``, because no vector of
those draws had its ML path through a cut of an earlier entry.

The look-ahead tests ran in Verilator in the ``make coverage`` of the 1.1
RTL, where every one passed and every look-ahead bin of ``cg_job`` was hit
(section Both builds below).

On the RTL before the look-ahead, which accepted descriptors with bit 11 of
word 0 set, ``top_lookahead_alternate`` failed on 9 output bytes of each
look-ahead job at budget 32 and on ``PAIRS`` (22,956 read against the
model's 22,416). ``top_lookahead_budget_nt`` passed there, since at budgets
of Nt to Nt + 2 the few probes changed no output and no visit count.

LLR accuracy
~~~~~~~~~~~~

``dv/gen/llr_sweep.py`` measures the LLR accuracy target through the block.
It writes one unbounded LLR job for each workload (4x4 16-QAM and 3x3
64-QAM) and SNR, with clip 127 and one LSB equal to 0.5 natural LLR units.
Each job has a number of channels of four subcarriers each. The script
computes the reference of every bit by a floating-point exhaustive max-log
search over the job's own H and y. The testbench runs the jobs with its
usual checks against the model and logs the write beats, and the script then
compares every written LLR with its reference.

* A bit is compared unless both its output and its reference are at or
  beyond the clip, and it is a hit when it lies within 1 LSB of the
  reference clipped to the same range.
* The figures are printed per workload and SNR, with the largest error in
  LSB, and every miss is listed with workload, SNR, seed, subcarrier, byte,
  output and reference.
* A run fails when either workload is below 99% over all its SNRs, when any
  output byte was not written or differs from the model, or when a log line
  does not parse.

===================================  ================  ===========  ========
run                                  SNRs (dB)         vectors per  in CI
                                                       workload
===================================  ================  ===========  ========
``top_llr_accuracy``                 0, 3, 6, 9, 12    20           yes
``top_llr_accuracy_2db``             0 to 12, step 2   28           yes
``make top_llr_accuracy_large``      0, 3, 6, 9, 12    80           no
``make top_llr_accuracy_full``       0 to 12, step 2   1120         no
===================================  ================  ===========  ========

The full run is eight parts of the rule ``top_llr_accuracy_part``, each
with five channels per job (140 vectors per workload) and its own seed (301
to 308). It runs them side by side, ``JOBS`` at a time, and ``llr_sweep.py
merge`` then adds up their figures and refuses a repeated seed. A part fails
the run when its simulation or its check fails. ``LLR_FULL_PARTS``,
``LLR_FULL_CHANNELS`` and ``LLR_FULL_SEED`` change its size and seeds.
``top_llr_accuracy_2db`` is the same check at one channel per job, with seed
51.

Before sizing the full run we timed one part of 280 vectors in the
simulator: 5 min 11 s on the shared machine at a load average of about 22,
about 80 s of it in the model and the reference (0.3 s per vector) and the
rest in the simulator (about 0.8 s per vector, 224,764 cycles). The full
run then took 37 min 23 s with ``JOBS=2`` at a load average of 26 to 38
(475 to 629 s per part, 1,942,982 cycles in all), which does not fit the
ten minutes that CI aims at. CI keeps ``top_llr_accuracy`` and
``top_llr_accuracy_2db``.

Results of ``make top_llr_accuracy_full JOBS=2`` (2240 vectors). The
largest error was printed by a later ``llr_sweep.py check`` and ``merge`` of
the same parts, after the script gained that figure.

==========  ====  ========  ================  ============  ===========
workload    SNR   vectors   unclipped LLRs    within 1 LSB  largest
            (dB)                                            error (LSB)
==========  ====  ========  ================  ============  ===========
4x4 16-QAM  0     160       2560              100.00%       0.50
4x4 16-QAM  2     160       2560              100.00%       0.50
4x4 16-QAM  4     160       2560              100.00%       0.50
4x4 16-QAM  6     160       2560              100.00%       0.50
4x4 16-QAM  8     160       2560              100.00%       0.51
4x4 16-QAM  10    160       2560              100.00%       0.51
4x4 16-QAM  12    160       2560              100.00%       0.52
4x4 16-QAM  all   1120      17920             100.00%       0.52
3x3 64-QAM  0     160       2880              100.00%       0.50
3x3 64-QAM  2     160       2880              100.00%       0.50
3x3 64-QAM  4     160       2880              100.00%       0.50
3x3 64-QAM  6     160       2880              100.00%       0.50
3x3 64-QAM  8     160       2880              100.00%       0.50
3x3 64-QAM  10    160       2880              100.00%       0.50
3x3 64-QAM  12    160       2880              100.00%       0.50
3x3 64-QAM  all   1120      20160             100.00%       0.50
==========  ====  ========  ================  ============  ===========

There were no misses. Every bit was compared: no bit had both its output
and its reference at the clip, although some outputs reached it. The
largest errors are about half an LSB, the rounding of the output.

``top_llr_accuracy_2db`` put all 448 bits of 4x4 16-QAM and all 504 of
3x3 64-QAM within 1 LSB, with no misses, at every SNR (``make test
TESTS=top_llr_accuracy_2db``).

Result-bus contention
~~~~~~~~~~~~~~~~~~~~~

The admission check of ``jsd_disp`` expects the last result beat of a
vector in the reorder buffer within 4 x budget + 41 cycles of its grant.
``top_result_bus_8x8`` loads the result bus with 96-byte LLR records (six
result beats each) at budget 8, which is the smallest for Nt 8, and at
budget 128. At budget 8 the admission check keeps at most 8 vectors in
flight, so a full set of contexts is reached only by the budget-128 jobs,
and the budget-8 jobs follow each of them. The test checks the
specification's bound of 4 x budget + 64 cycles from dispatch to release for
every vector. The contract of the admission check itself is internal and is
not observed.

Output held in stretches
~~~~~~~~~~~~~~~~~~~~~~~~

The admission check assumes that the output path takes data three cycles in
four, and the load and drain allowance of ``jsd_disp`` assumes that the
result bus is not oversubscribed (see the known issues). The tests below
hold the output off for long stretches under the heaviest result traffic
the specification allows: 8x8 4096-QAM LLR output with 96-byte records (six
16-byte write beats in the mm build, twelve 8-byte output beats in the
stream build), one matrix per 255 subcarriers so that the input does not
set the pace, and budgets 8 (the smallest for Nt 8), 128 and 1024 mixed in
one doorbell. The ``jobs`` tests run forty jobs of 16 subcarriers at budget
8 instead, one matrix each, so that a job starts every few hundred cycles.
The ``hold_w``, ``hold_b``, ``hold_short`` and ``hold_long`` tests each have
one job with 1024-QAM on its last stream, whose 94-byte records do not fill
whole beats.

A scenario line ``stall period=P length=L count=N`` holds the output in the
first L cycles of each of N periods of P cycles. The stretches start on an
aligned block of four and are whole blocks long, so every block outside
them keeps the usual pattern of one low cycle. In the mm build ``hold=w``
keeps ``awready`` and ``wready`` low, and ``hold=b`` keeps write responses
back, so that the block runs out of its 16 write bursts with ``wready``
still at its usual pattern. In the stream build the sink holds ``tready``
low. The testbench sets no limit of its own on a stall. The generator adds
the held cycles to its poll limits, and the watchdog is twice those. The
longest stall in the lists is 16,384 cycles. Stalls of 32,768 cycles from
the first job, with ``awready``, ``wready`` and the responses held in the
mm build and ``tready`` in the stream build, were run by hand. Both drained
and met every check, apart from a cover figure of 16 write bursts
outstanding that the mm run asked for by mistake and that cannot be reached
with ``awready`` low.

The interface specification (Ordering and timing) gives the latency bound
only while the output path accepts data at least three cycles in four, and
says that a vector is dispatched only when its bound can be met. We read
the rate per aligned block of four, as everywhere in the testbench. The
trace checker therefore checks the bound for every vector whose window from
its dispatch to dispatch + 4 x budget + 64 holds no held cycle, which
includes the vectors dispatched right after a stretch, behind the backlog
it left. A vector with a held cycle in its window is not checked against
any bound, and the checker counts such vectors that left late and prints
their worst latency. Every other check is unchanged: output bytes against
the model, status words, ``LAST_STAT``, ``IRQ_STATUS`` and ``o_irq``,
dispatch and release order with every vector leaving exactly once,
``VECTORS``, ``BUSY`` and ``CYCLES`` at the end, the watchdog, and every
assertion of the block and the testbench. These scenarios also read
``PAIRS`` (``check_pairs``) and compare it with the node pairs that the
model visited. An expected ``PAIRS`` value raised by one in a generated test
file made the run fail.

==================================  =====================================  =======
test                                output held (cycles of each period     vectors
                                    and periods)
==================================  =====================================  =======
``top_result_bus_hold_w``           write readies: 128 of 256 x 40,        1350
                                    768 of 1024 x 12, 48 of 64 x 100,
                                    3072 of 4096 x 3
``top_result_bus_hold_b``           responses: 1536 of 2048 x 6, then      871
                                    responses and write readies: 768 of
                                    1024 x 12
``top_result_bus_hold_max``         responses: 16,384 once, from the       606
                                    64th dispatch
``top_result_bus_hold_gap``         write readies: 128 of 256 x 100        885
``top_result_bus_hold_jobs``        write readies: 128 of 256 x 60         640
``stream_result_bus_hold_short``    12 of 16 x 800, 8 of 32 x 300,         504
                                    48 of 64 x 150
``stream_result_bus_hold_long``     128 of 256 x 70, 768 of 1024 x 16,     847
                                    3072 of 4096 x 3
``stream_result_bus_hold_max``      16,384 once, from the 64th dispatch    606
``stream_result_bus_hold_gap``      128 of 256 x 100                       885
``stream_result_bus_hold_jobs``     128 of 256 x 60                        640
==================================  =====================================  =======

Results, each from ``make test TESTS=<test>`` or ``make test VARIANT=stream
TESTS=<test>`` with the seed of its list, on the tree before and after the
last merge of the main line, with the same figures. The checked vectors are
those with no held cycle in their window, and the worst latency is taken
over them. With ``JOBS=2`` on the shared machine, at a load average of 25
to 40, each test took 46 to 152 s after the merge (410 s for the five of
the mm list, 568 s for the five of the stream list).

==================================  ======  =======  =======  ===============  ======
test                                seed    cycles   checked  worst, budget 8  result
                                                     vectors  (bound 96)
==================================  ======  =======  =======  ===============  ======
``top_result_bus_hold_w``           90      43,890   575      78               pass
``top_result_bus_hold_b``           91      26,632   420      78               pass
``top_result_bus_hold_max``         92      24,694   496      75               pass
``top_result_bus_hold_gap``         82      19,900   144      79               pass
``top_result_bus_hold_jobs``        96      13,537   118      79               pass
``stream_result_bus_hold_short``    93      30,510   0        none             pass
``stream_result_bus_hold_long``     94      43,386   333      95               pass
``stream_result_bus_hold_max``      95      27,456   539      95               pass
``stream_result_bus_hold_gap``      82      29,980   282      95               pass
``stream_result_bus_hold_jobs``     96      19,351   218      95               pass
==================================  ======  =======  =======  ===============  ======

What they showed:

* No test deadlocked. After a stall of 16,384 cycles with as many vectors
  in flight as the block admitted (48 in the mm build, with all 16 write
  bursts waiting for their responses, and 35 in the stream build), both
  builds drained and every job retired with its own status. Vectors held
  through the stall left up to 15,938 cycles (mm) and 16,431 cycles
  (stream) after their dispatch, which the specification allows.
* Every output byte, status word, interrupt bit and counter matched the
  model in all ten tests, ``PAIRS`` included, and no assertion fired.
* In the mm build every checked vector met the bound, with at most 79 of 96
  cycles at budget 8 and 562 of 576 at budget 128, whether the write readies
  or the write responses were held. The engine progress checker, which the
  mm top binds into every engine at the 41-cycle allowance, did not fire.
  The stream top binds it too, and it did not fire there either.
* In the stream build the bound was first missed by one or two cycles at
  the start of a job. In ``stream_result_bus_hold_gap`` subcarrier 1 of
  job 2 (budget 8) was dispatched at cycle 12,302, 18 cycles after a stretch
  ended, and left 98 cycles after its dispatch, while ``tready`` kept to
  three cycles in four up to cycle 12,411. In
  ``stream_result_bus_hold_jobs`` 28 vectors missed, 21 of them subcarrier
  1 of a job dispatched 19 or 20 cycles after a stretch, and seven after the
  last stretch, up to 599 cycles after it. One job of 1,020 subcarriers
  under the same stretches reached 95, and forty short jobs with no stretch
  reached 75, so the misses needed both a job start and an output that had
  been held. The cause was in the admission of ``jsd_disp``, which did not
  charge the end chunk of a job. That chunk takes a place in the stream
  data mover's chunk queue and holds back every release behind it, and
  after a stall the backlog test of the admission, which then holds the
  grants, had no slack left for it (Jungfrau-SD microarchitecture, section
  Admission). The admission now charges it in the stream build, and both
  tests pass with at most 95 of 96 cycles. The worst latencies and results
  in the table are those of the fixed RTL, and the cycle and vector counts
  those of the first run. ``unit_disp_stream_hold`` builds the case at the ports of
  ``jsd_disp`` with a model of the stream data mover, and failed on the old
  admission with 12 vectors at 97 cycles.
* In ``stream_result_bus_hold_short`` every window holds a held cycle, so
  only the checks other than the bound apply there.
* In the 2-engine Verilator builds of ``make coverage`` (run with
  ``COV_BUILDS=mm`` and ``COV_BUILDS=stream`` and the ten tests in
  ``TESTS``), the five mm tests and the short, long and max stream tests
  passed, with at most 79 of 96 cycles at budget 8 in the mm build and 95
  in the stream build. On the RTL before the admission fix
  ``stream_result_bus_hold_jobs`` failed there in the same way, and
  ``stream_result_bus_hold_gap`` passed with 95. ``make coverage`` runs all
  ten on the fixed RTL.

Runs of jobs without vectors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bad job, or a job killed before any of its vectors, leaves only an end
marker in the reorder buffer. The admission's backlog used to carry up to
three end markers in a row, so a run of three or more such jobs between two
jobs whose vectors are in flight together was not charged in full. It now
charges every marker of a run while an entry is ahead of the head
(Jungfrau-SD microarchitecture, section Admission), and
``unit_disp_end_run`` builds runs of twelve at the ports of ``jsd_disp``.
The trace checker looks for the case at the block's ports. At the first dispatch of a job, while a
vector of an earlier job is still unreleased, it counts the registered jobs
between the two (the run). It prints every such dispatch behind a run of
two or more with its latency, and gives the longest run (``end_run``) and
the number of those vectors with no held cycle in their window
(``end_run_checked``) as cover figures.

The tests below pair a job of 128 subcarriers with one of 32 and put a run
between them. The output is held over the first job only, so the second job
starts while its backlog drains and its first vectors are admitted behind
the last records of the first job and the end markers of the run. Runs of
two give three end markers, as many as the backlog carries, and the longer
runs give the uncharged case. The jobs are 8x8 4096-QAM LLR at budget 8, or
4x4 at budget 4 (budget Nt in both), and the killed jobs of the stream
build get ``tlast`` on their first input beat.

=======================================  ===========================  ===================================
test                                     runs                         output held (cycles of each period
                                                                      and periods)
=======================================  ===========================  ===================================
``stream_result_bus_hold_bad_run``       bad: 2, 6, 2, 8              128 of 256 x 10, 768 of 1024 x 3
``stream_result_bus_hold_killed_run``    killed, 4x4: 2, 5, 2, 5      48 of 64 x 40, 768 of 1024 x 2
``top_result_bus_hold_end_run``          bad and killed by an H read  write readies: 128 of 256 x 10,
                                         error in turn: 2, 6, 2, 10   768 of 1024 x 3
=======================================  ===========================  ===================================

Results, each from ``make test VARIANT=stream TESTS=<test>`` or ``make test
TESTS=<test>`` with the seed of its list, the same before and after the
admission's new charge. The worst latency is over the
vectors with no held cycle in their window, and the last two columns give
the first vectors queued behind a run of two or more.

=======================================  ====  ======  =======  =========  =====  ==========  ======
test                                     seed  cycles  checked  worst      run    behind a    result
                                                       vectors  (bound)           run, worst
=======================================  ====  ======  =======  =========  =====  ==========  ======
``stream_result_bus_hold_bad_run``       97    22,964  450      95 (96)    2      2, 86       pass
``stream_result_bus_hold_killed_run``    98    15,141  398      80 (80)    2      2, 78       pass
``top_result_bus_hold_end_run``          97    19,642  333      78 (96)    2      1, 74       pass
=======================================  ====  ======  =======  =========  =====  ==========  ======

In both builds a first vector was queued behind runs of two at most. After
a run of three or more, the next job dispatched its first vector only once
every vector of the job before the run had left, so the uncharged case was
never reached and no backlog stood ahead of that vector. A run of the same
kind of pairs with runs of 0 to 4 bad jobs, made by hand and not kept, gave
the same split. This fits the four launched jobs that the stream data mover
holds (Jungfrau-SD microarchitecture, section Stream data mover), but it is
a reading of these runs, not a proof. The longer runs of the next section
show the same limit at the ports. Every other check passed in all three
tests, and ``stream_result_bus_hold_killed_run`` reached the bound of 80
cycles exactly at budget 4. The tests have not been run in ``make
coverage``, whose 2-engine builds may not reach the same figures.

Long runs with no vector ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A run can also stand ahead of a first vector when no vector is ahead of
it, because every vector of the job before the run has been released while
the end markers still wait behind that job's output. The admission has to
cover those markers on its own. The trace checker counts such a first
vector when no earlier vector is unreleased and the job before the run has
not yet had its last output beat taken at the port (the ``tlast`` beat in
the stream build, the write beat that holds the last byte of its output
region in the mm build). A job's output and its end marker leave in order,
so the markers of the run are then still inside the block. The checker
prints each such vector with its latency, and gives the longest run ahead
of one (``end_run_open``) and the longest ahead of one with no held cycle
in its window (``end_run_open_checked``). ``tb_trace`` builds a run of 25
at the checker's ports and checks both figures.

The admission's charge for 25 end markers alone is above the bound of a
budget-1 vector (68 cycles), so both tests below ask for 25 in both
figures. Each pairs an 8x8 4096-QAM LLR job of 128 subcarriers at budget 8
with a 1x1 4-QAM LLR job of 16 subcarriers at budget 1, with a run of
thirty between them (``end_run count=30``), bad descriptors and killed
jobs in turn. The killed jobs get ``tlast`` on their first input beat in
the stream build and an error on their first H read in the mm build. The
output is held over the first job of each pair, from its first or its
96th dispatch.

=======================================  ===================================================
test                                     output held (cycles of each period and periods)
=======================================  ===================================================
``stream_result_bus_hold_end_run_long``  3072 once, 2048 once, 12 of 16 x 150,
                                         128 of 256 x 12
``top_result_bus_hold_end_run_long``     write readies: 3072 once, 2048 once, then write
                                         readies and responses: 768 of 1024 x 3
=======================================  ===================================================

Results, each from ``make test VARIANT=stream TESTS=<test>`` or ``make
test TESTS=<test>`` with the seed of its list, on the RTL before the
reorder buffer reported end-marker releases (before) and after it (after).
The worst latencies are over the vectors with no held cycle in their
window.

=======================================  ======  ====  ======  =======  ========  ========  ========  ======
test                                     RTL     seed  cycles  checked  worst,    worst,    end_run   result
                                                               vectors  budget 8  budget 1  _open
                                                                        (96)      (68)
=======================================  ======  ====  ======  =======  ========  ========  ========  ======
``stream_result_bus_hold_end_run_long``  before  99    26,369  427      95        32        0         known
``stream_result_bus_hold_end_run_long``  after   99    26,257  428      94        32        0         known
``top_result_bus_hold_end_run_long``     before  99    21,881  367      78        31        0         known
``top_result_bus_hold_end_run_long``     after   99    21,881  367      77        31        0         known
=======================================  ======  ====  ======  =======  ========  ========  ========  ======

No first vector was dispatched behind a run still inside, in either build.
In every pair the first vector of the budget-1 job was dispatched only
after the last output beat of the long job had been taken, 705 or 706
cycles later in the stream build and 1,411 to 1,641 cycles later in the mm
build, whatever the hold and on both RTLs. A run of the first mm pair on
the earlier RTL with the testbench's port log (made by hand, not kept)
shows the cause. The H read of job 2, the first killed job, was issued at
cycle 937, but that of job 4, the next killed job, only at cycle 6,217,
four cycles after the long job's last write address. This fits a mover that
launches no job while one is four jobs behind, in both builds (Jungfrau-SD
microarchitecture, section Admission). At most three end markers can then
be ahead of a first vector, and a run of 25 still inside cannot be built at
the block's ports in either build. Both tests are listed as known for that
reason. The long runs are built at the ports of ``jsd_disp`` instead, by
``unit_disp_end_run``, ``unit_disp_end_hold`` and
``unit_disp_end_hold_mm``. Every other check passed, and every checked
vector met its bound.

Engine unit tests of the look-ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine unit testbench (``dv/unit/eng``) loads vectors into one
``jsd_eng`` and compares every result, and the sum of the visits, with the
model's search. Each record carries the ``lookahead`` bit, which the
testbench drives into the load header. The random sets of ``unit_eng``,
``unit_eng_wide``, ``unit_eng_edge``, ``unit_eng_junk``, ``unit_eng_stream``,
``unit_eng_reset``, ``unit_eng_kill``, ``unit_eng_reset_idle`` and
``unit_eng_kill_mid`` have the bit set on every other vector, so that vectors
with and without the probe share the engine's contexts and a kill in
mid-visit also meets a probe in flight.

With ``+probes=1`` a monitor on the ports of ``u_pen`` compares every probe
with the model's probe trace: the visit that carries it, its level, the PAM
levels of the probe pair (``o_s1_probe_pam``) and its outcome
(``i_upd_probe_over``). It also counts the visits of each vector at
``i_upd_valid``, so that the visit count is checked per vector. The monitor
needs searches that run to their end, so it is off in the tests with resets
and kills.

The vectors of ``unit_eng_l1``, ``unit_eng_l2`` and ``unit_eng_l3`` are fixed
in ``dv/tests/cases/eng``. They were found by ``dv/unit/eng/eng_cases.py
--find`` with seed 1 among random vectors, and each file names its command.
Each time the test writes its expected values, the script checks that the
model's trace of every fixed vector still shows its case, and stops if not.

======================  ============================================  ===========================================
test                    vectors                                       checks
======================  ============================================  ===========================================
``unit_eng_lookahead``  297 vectors, all with the probe: both test    results and visit sum against the model;
                        workloads at 0, 4, 8 and 12 dB, hard and      every unbounded vector against the
                        soft, budgets Nt, 32 and unbounded; Nt 1 to   exhaustive search, and against the model's
                        8 at every QAM order, hard and soft,          search without the probe (same result, no
                        budgets Nt and 32, and unbounded where the    more visits)
                        exhaustive search has at most 2^16 points;
                        mixed orders at Nt 2 to 8, budgets Nt, 32
                        and 1024; the probes reach every phase with
                        the probe over and not, the visited pair
                        removed and not, at the end of a diagonal
                        and before it (24 bins)
``unit_eng_l1``         8 vectors at Nt 2 with a 16-QAM level whose   every probe and the visits of each vector;
                        visit of (1,0) probes (2,2) over and whose    a visit of (1,1) adds one visit
                        visit of (0,1) probes (1,1) over, both
                        visits kept, then (2,0) within and one more
                        visit of that entry; the search ends before
                        its budget (look-ahead review case LA1)
``unit_eng_l2``         8 vectors, 3x3 64-QAM, hard, unbounded, in    results against the model and the
                        which a pair on the ML path lies outside      exhaustive search, visit sum
                        the cuts of the first entry of its level
                        (look-ahead review case LA2)
``unit_eng_l3``         8 vectors at Nt 2 with a 64-QAM level whose   every probe and the visits of each vector
                        probes are (4,4) and (2,2) over, (1,1),
                        (4,0), (6,0) and (7,0) within, then (0,4)
                        (look-ahead review case LA3)
======================  ============================================  ===========================================

To see that the fixed vectors tell the review's faults apart, we planted each
fault in a scratch copy of the model's search, which is not kept. The LA1
fault (the next diagonal built without the turn's cut) changed the visit
count of all 8 vectors of ``unit_eng_l1``, the LA2 fault (cuts and probe
state kept into the next entry) gave a hard decision other than the
exhaustive search's on all 8 vectors of ``unit_eng_l2``, and the LA3 fault
(phase Q started from the shared lower bound) changed the probes of all 8
vectors of ``unit_eng_l3``.

The list also runs ``unit_eng_lookahead`` at seed 2
(``unit_eng_lookahead_s2``). All five passed with the seeds of the list
(``make test TESTS=unit_eng_lookahead,unit_eng_lookahead_s2,unit_eng_l1,``
``unit_eng_l2,unit_eng_l3``), with 191 probes compared in ``unit_eng_l1``
and 2120 in ``unit_eng_l3``, and so did every other engine unit test with
its look-ahead share. Outside the list we also ran the testbench with
``+probes=1`` by hand on the ``lookahead`` set at seeds 2 to 7, on the
``small`` set with the bit on every other vector at seeds 1 and 2, and on
the ``wide``, ``edge``, ``masks`` and ``limit`` sets with the bit on every
vector at seed 3. These twelve runs compared 91,144 probes with no mismatch.

Cover points
------------

The testbench prints the figures below at the end of every top-level run. A
scenario can require a figure with a ``cover`` line, and the run fails when
the figure stays below it. Each point is also a covergroup bin of
``jsd_tb_cover``, sampled at the block's ports, and ``make coverage`` reports
whether it was hit. The right-hand column names the test that requires the
figure, where one does.

=========================================  ==================================  ===================================
cover point                                covergroup bins                     required by
=========================================  ==================================  ===================================
16 read bursts outstanding                 ``cg_read_issue.cp_outstanding``    ``top_util_4x4_16``
                                           ``sixteen``
read slower than 200 cycles                ``cg_read_latency.cp_latency``      ``top_util_4x4_16``
                                           ``slow``
read beats of the two IDs interleaved      ``cg_read_beat.cp_switch``          ``top_util_4x4_16`` (100 switches)
                                           ``inside_burst``
48 vectors in flight                       ``cg_inflight.cp_fill``             ``top_util_4x4_16``,
                                           ``all_contexts``                    ``top_abort_full``,
                                                                               ``top_reset_full``
error response on an H read                ``cg_read_beat.x_id_resp``          ``top_err_h_read``
                                           ``h_x_slverr``, ``h_x_decerr``
error response on a y read                 ``cg_read_beat.x_id_resp``          ``top_err_y_read``, ``top_err_many``
                                           ``y_x_slverr``, ``y_x_decerr``
error response on a write                  ``cg_write_resp.cp_resp``           ``top_err_write``
                                           ``slverr``, ``decerr``
at least one job aborted                   ``cg_status.cp_outcome.aborted``    ``top_abort_mid``, ``top_abort_full``
APB wait states                            ``cg_apb.cp_waits`` ``one``,        ``top_csr_basic``,
                                           ``several``                         ``top_apb_ring_waits`` (two in one
                                                                               access)
write bursts outstanding above 1           ``cg_write.cp_outstanding``         printed only
                                           ``several``
latency close to the bound                 ``cg_bound.cp_percent``             printed only
                                           ``near_bound`` (90% or more)
first vector queued behind a run of two    none, counted by the trace          ``stream_result_bus_hold_bad_run``,
or more jobs without vectors               checker                             ``stream_result_bus_hold_killed_run``,
                                                                               ``top_result_bus_hold_end_run``
first vector with no vector ahead behind   none, counted by the trace          ``stream_result_bus_hold_end_run_long``,
a run of 25 or more still inside           checker                             ``top_result_bus_hold_end_run_long``
                                                                               (both known, not reached)
each QAM order, Nt 1 to 8, nr above nt     ``cg_stream.cp_qam``,               scenarios (``top_sweep_nt``)
                                           ``cg_job.cp_nt``,
                                           ``cg_job.cp_nr_above``,
                                           ``cg_job.cp_mixed``
budget Nt, 32, 1024 and unbounded          ``cg_job.cp_budget``                scenarios
reuse 1, 4 and a short last group          ``cg_job.cp_reuse``,                scenarios
                                           ``cg_job.cp_short_group``
1/σ² per job, per subcarrier and 0         ``cg_job.cp_sigma``                 scenarios
look-ahead off and on, every budget kind   ``cg_job.x_lookahead_budget``       scenarios
                                                                               (``top_lookahead_*``)
every status flag and interrupt bit        ``cg_status``, ``cg_irq_status``,   status and ``IRQ_STATUS`` checks
                                           ``cg_irq_line``
abort and reset with every context full    ``cg_kill.x_kind_fill``             ``top_abort_full``,
                                                                               ``top_reset_full``
abort with half of the contexts full       ``cg_kill.x_kind_fill``             ``top_abort_half``
                                           ``abort_x_half``
=========================================  ==================================  ===================================

The job bins are sampled from the descriptors as they are rung, the status
bins from every ``JOB_STAT`` and ``LAST_STAT`` read of a retired job, and
the bound bins from every vector of a bounded budget, as a share of
4 x ``budget`` + 64 cycles.

Coverage
--------

``make coverage`` runs the unit and top-level tests of ``dv/tests/mm.list``
and ``dv/tests/stream.list`` in Verilator with line, branch and covergroup
coverage, merges the data of the tests that passed into one report and
prints the figures per unit. The simulator of ``make test`` counts no line
or branch coverage, so this is the only place where they are measured.
Tests of the model alone and of the testbench components alone are skipped,
since they simulate no RTL. A test of the stream list with the rule and
seed of an mm test (the common modules and the QR and engine bring-up) runs
once. ``COV_BUILDS=mm`` or ``COV_BUILDS=stream`` runs one list alone.

A Verilator build of the 12-engine top level took about 55 minutes, so the
top-level tests run here on builds with 2 engines (``COV_ENGINES`` for the
mm top, ``COV_STREAM_ENGINES`` for the stream top), beside the 12-engine
builds that ``make test`` runs in the simulator. In both builds the
``inflight`` cover figure asks for the 8 contexts of the 2 engines in place
of 48. ``top_one_engine`` is skipped, because it
needs a third top-level build and its scenario runs in the 2-engine build
anyway. Each testbench and parameter set is built once per run and shared
by its tests, and both top-level testbenches take their test file as a
plusarg there. The first test of each top-level build is started first, so
that the two builds run side by side from the start. Every variable starts
at zero, except in the ``random_`` and ``ones_`` tests (see Start state).

How the figures are counted:

* Lines are the source lines of the statement blocks that Verilator
  instruments, and branches are the arms of ``if``, ``case`` and ``?:``.
* Each line and branch is summed over every instance and every build, so it
  counts as hit when any test hit it in any configuration.
* The measured RTL is the union of the file lists ``rtl/jsd_mm.f`` and
  ``rtl/jsd_stream.f``. Lines that only one build compiles (the
  ``JSD_STREAM`` parts of ``jsd_top``, ``jsd_csr`` and ``jsd_csr_ring``)
  count in their unit like the others. The macro models are not part of
  it.
* A unit counts the files of its name and of its submodules (``jsd_qrd``
  holds every ``jsd_qrd_*`` file). The common modules count as one unit.
* The target is 90% of the lines and 90% of the branches, for the total
  and for each unit, and every covergroup bin of the cover points hit.

The run fails, with a line for each reason, when:

* the lines or the branches of the total or of a unit are below the target,
* a covergroup bin was never hit,
* an exclusion excludes no line or branch point of the merged data,
* a test fails that is neither a known issue of the list nor listed in
  ``dv/cov/known.txt``,
* a passed test left no data, or a module with procedural code was never
  elaborated,
* the merged data or a source line cannot be read.

A run of some tests (``TESTS=...``) is held to the same target with the
data of those tests alone, so it fails on a unit that they do not cover in
full. Only an exclusion whose file has points in that data is judged there,
and the others are printed as not judged.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/cov/exclusions.txt`` by file and code text, or
by function name, never by line number, so they follow the RTL as it
changes. An exclusion that excludes no line or branch point fails the run
and is printed with its text and reason, so that an exclusion whose reason
no longer describes the RTL is removed.

====================================  ===========================  ====================================
file                                  code                         reason
====================================  ===========================  ====================================
``rtl/common/jsd_ram_*.sv``           ``auto_macro_depth`` and     evaluated only for parameter
                                      ``auto_macro_width``         defaults at elaboration, so they
                                                                   never run in simulation
``rtl/core/jsd_csr_ring.sv``          ``default`` of the launcher  the state register is reset to
                                      state                        ``L_IDLE`` and only loaded with its
                                                                   seven named states
``rtl/core/jsd_dma_ypack.sv``         ``default`` of the state     the state register is reset to
                                                                   ``S_RUN`` and only loaded with its
                                                                   three named states
``rtl/core/jsd_qrd_recip_table.sv``   ``default``                  the table lists all 64 values of
                                                                   its 6-bit index
====================================  ===========================  ====================================

Results
~~~~~~~

The figures below were measured by ``make coverage`` over both test lists,
inside a run of ``.ci/run`` on a clean clone of the current RTL, with the
Q^H hold of the channel store and the output slice of the stream mover.
The run passed. It ran 332 tests, and 326 passed. The six that failed are
known issues of the lists, and their data is left out:

* ``top_rate_r1_2x2``, ``top_rate_r1_4x4`` and their steady versions
  stopped on their dispatch-rate checks, which are sized for 12 engines.
* ``top_result_bus_hold_end_run_long`` and
  ``stream_result_bus_hold_end_run_long`` reached 0 of the 25 required on
  their ``end_run_open`` cover figure.

==============  ============  ======  ============  ======  ========
unit            lines         %       branches      %       excluded
                                                            points
==============  ============  ======  ============  ======  ========
common          64 / 64       100.0   54 / 54       100.0   23
``jsd_csr``     172 / 172     100.0   114 / 116     98.3    1
``jsd_disp``    150 / 150     100.0   119 / 122     97.5    0
``jsd_dma``     241 / 241     100.0   234 / 234     100.0   1
``jsd_eng``     737 / 737     100.0   168 / 168     100.0   0
``jsd_hbuf``    87 / 87       100.0   80 / 80       100.0   0
``jsd_llr``     177 / 177     100.0   64 / 64       100.0   0
``jsd_pen``     227 / 234     97.0    76 / 78       97.4    0
``jsd_qhy``     170 / 172     98.8    79 / 80       98.8    0
``jsd_qrd``     412 / 419     98.3    176 / 180     97.8    1
``jsd_rob``     255 / 255     100.0   144 / 144     100.0   0
``jsd_sif``     143 / 143     100.0   134 / 134     100.0   0
``jsd_top``     18 / 18       100.0   4 / 4         100.0   0
total           2853 / 2869   99.4    1446 / 1458   99.2    26
==============  ============  ======  ============  ======  ========

Every unit is above the target, and ``jsd_pen`` is the lowest in both
lines and branches. All 126 covergroup bins were hit. Each of the five
exclusions matched (14 points in ``auto_macro_depth``, 9 in
``auto_macro_width`` and one in each ``default`` arm). The points not hit
are listed with their code in the run's report. Its 39 builds took 1,477 s
together (2,726 s of CPU), the mm top 168 s and the stream top 136 s. The
gate's own first run, on the RTL before the Q^H hold and the output slice
(``make coverage JOBS=3 COV_BUILD_JOBS=1 COV_TOP_BUILD_JOBS=1``), gave the
same total percentages over 313 tests and took 28 minutes of wall time on
the shared machine.

Earlier runs
^^^^^^^^^^^^

The figures below were measured by ``make coverage JOBS=8`` over the unit
builds and the top-level build with 2 engines. Every test passed except
``top_random_mix`` and ``top_err_write_last`` (see the status), whose data
is left out. ``top_cover_corners`` and ``top_err_write_last`` were added
after that run, run into its folder with ``make coverage TESTS=...`` and
merged again with ``REPORT_ONLY=1``.

==========  ============  ======  ============  ======  ========
unit        lines         %       branches      %       excluded
                                                        points
==========  ============  ======  ============  ======  ========
common      64 / 64       100.0   54 / 54       100.0   23
jsd_csr     156 / 156     100.0   97 / 98       99.0    1
jsd_disp    125 / 125     100.0   94 / 98       95.9    0
jsd_dma     219 / 219     100.0   222 / 222     100.0   1
jsd_eng     248 / 250     99.2    97 / 98       99.0    0
jsd_hbuf    82 / 82       100.0   70 / 70       100.0   0
jsd_llr     129 / 129     100.0   54 / 54       100.0   0
jsd_pen     70 / 74       94.6    43 / 44       97.7    0
jsd_qhy     349 / 351     99.4    85 / 86       98.8    0
jsd_qrd     330 / 332     99.4    147 / 152     96.7    1
jsd_rob     229 / 229     100.0   143 / 144     99.3    0
jsd_top     8 / 8         100.0   4 / 4         100.0   0
total       2009 / 2019   99.5    1110 / 1124   98.8    26
==========  ============  ======  ============  ======  ========

Both figures are above the 90% target. The table was taken before the
engine's new stage split landed. The run of ``.ci/run`` on the final tree
gave 99.3% of lines and 99.0% of branches in total. The points not hit are saturation
and clamp arms (``jsd_qhy_mac``, ``jsd_qrd_load``, ``jsd_qrd_step``,
``jsd_qrd_recip``, ``jsd_disp_adm``), arms of helper functions
(``cost3_of`` in ``jsd_disp``, the slice estimate in ``jsd_eng``, the rank
step in ``jsd_pen``), one arm each in ``jsd_csr``, ``jsd_qrd_layer`` and
``jsd_rob_out``. They are listed with their code in the run's report. We
have not analysed whether each of them can be reached.

112 of the 114 covergroup bins were hit, and every cover point of the
plan has at least one bin hit. The two bins missed were an APB access with
two or more wait states (``cg_apb.cp_waits.several``) and an abort with half
of the contexts full (``cg_kill.x_kind_fill.abort_x_half``). Verilator names
the bins of ``cp_nt`` by index, so ``nt[0]`` is Nt 1.

``top_apb_ring_waits`` and ``top_abort_half`` were added for the two bins.
They also require the figures ``apb_max_waits`` (2) and ``abort_half`` (1)
in every build. A later ``make coverage JOBS=2`` with the shared sequencer
and the seed fix passed 183 tests, with the four rate tests failing as known
(``top_rate_r1_2x2``, ``top_rate_r1_4x4`` and their steady versions, sized
for 12 engines). It hit all 114 bins, ``cp_waits.several`` 5 times and
``abort_x_half`` once, and measured 2160 of 2175 lines (99.3%) and 1198 of
1210 branches (99.0%). ``top_random_mix`` passed in it, with 59 cycles at
budget 1. The run took 77 minutes at a load average of 60 to 90.

On a later tree, with the random-start entries and the reset copies of
``jsd_top``, ``make coverage`` in ``.ci/run`` passed 192 tests with the
same four known failures, hit all 114 bins and measured 2325 of 2338 lines
(99.4%) and 1217 of 1228 branches (99.1%). Its 61 builds took 2,392 s
together, the top-level build 210 s.

``make coverage JOBS=8`` took 35 minutes on an 8-core machine that other
work kept at a load average of 60 to 78, with an empty compiler cache. The
51 builds took 7,800 s together and the top-level build 1,452 s of that. A
later full run of the final tree with ``JOBS=4``, on the same machine at a
load average of 50 to 73 and with the compiler cache filled by earlier
runs, took 15 minutes (top-level build 847 s) and gave the same figures,
now including ``top_cover_corners``. It has not been timed on an idle
machine or on 2 cores.

Both builds
^^^^^^^^^^^

On the 1.1 RTL, ``make coverage`` run by ``.ci/run`` on a clean clone ran
309 tests: 304 passed, and the five that failed are known (the four rate
tests of the mm list and ``stream_result_bus_hold_end_run_long``). It
measured 2816 of 2832 lines (99.4%) and 1416 of 1428 branches (99.2%) and
hit all 126 covergroup bins, the look-ahead bins included. ``jsd_pen`` is
the lowest unit, at 197 of 204 lines and 72 of 74 branches. Its 73 builds
took 3,874 s together. The paragraphs below are of earlier runs.

``make coverage`` on the final tree, run by ``.ci/run`` on a clean clone
on 8 cores, ran 275 tests: 271 passed, and the four that failed, all known,
were the four rate tests of the mm list (see the known issues). It
measured 2670 of 2683 lines (99.5%) and 1383 of 1394 branches (99.2%), with
``jsd_sif`` at 132 of 132 lines and 124 of 124 branches, and hit all 114
covergroup bins. Its 71 builds took 2,225 s together, the mm top 187 s and
the stream top 168 s. The two branches of ``jsd_sif_in`` that earlier runs
did not reach (below) are reached now, the hold in ``S_START`` by
``stream_abort_before_input`` and the wait in ``S_HEND`` by
``unit_sif_abort`` and ``unit_sif_malformed``.
The table below is from the first run with the stream list (``make coverage
JOBS=3 COV_TOP_BUILD_JOBS=1 COV_BUILD_JOBS=1``), before the engine split
and the later checks, in which ``stream_abort_full`` and
``stream_reset_full`` also failed on their ``inflight`` cover figure, since
capped. ``stream_util_4x4_16`` passes here, as 2 engines are busy in every
cycle at that input rate, but stays a known issue of its list. The stream
testbench has no covergroups.

==============  ============  ======  ============  ======  ========
unit            lines         %       branches      %       excluded
                                                            points
==============  ============  ======  ============  ======  ========
common          64 / 64       100.0   54 / 54       100.0   23
``jsd_csr``     163 / 163     100.0   108 / 110     98.2    1
``jsd_disp``    135 / 135     100.0   97 / 100      97.0    0
``jsd_dma``     237 / 237     100.0   232 / 232     100.0   1
``jsd_eng``     536 / 536     100.0   144 / 144     100.0   0
``jsd_hbuf``    82 / 82       100.0   72 / 72       100.0   0
``jsd_llr``     146 / 146     100.0   56 / 56       100.0   0
``jsd_pen``     126 / 130     96.9    59 / 60       98.3    0
``jsd_qhy``     170 / 172     98.8    79 / 80       98.8    0
``jsd_qrd``     396 / 403     98.3    170 / 174     97.7    1
``jsd_rob``     252 / 252     100.0   142 / 142     100.0   0
``jsd_sif``     129 / 129     100.0   120 / 122     98.4    0
``jsd_top``     18 / 18       100.0   4 / 4         100.0   0
total           2454 / 2467   99.5    1337 / 1350   99.0    26
==============  ============  ======  ============  ======  ========

``jsd_sif`` counts ``jsd_sif``, ``jsd_sif_alloc``, ``jsd_sif_in`` and
``jsd_sif_out``, and is above the target with no exclusion. Every other unit
measured the same as the mm data of the same run alone (``make coverage
COV_BUILDS=mm REPORT_ONLY=1``), which gave 2325 of 2338 lines and 1217 of
1228 branches, the figures of the merged tree above. The stream build's own
code in the shared units (the ``JSD_STREAM`` parts of ``jsd_top``,
``jsd_csr`` and ``jsd_csr_ring``) is port wiring and constants, which carry
no point.

In that first run, two branches of ``jsd_sif`` were not hit, both in the
state decision of ``jsd_sif_in``:

* The hold in ``S_START`` of a killed job while the skip count is at
  ``SKIP_MAX`` (127). The count rises by one for every killed or malformed
  job whose input has not ended, so it takes 127 such jobs with no input
  arriving, which no test did then. It can be reached, because a killed job may
  retire before its input is discarded and the ring can then take more.
* ``S_HEND`` waiting for the H register. The register is always free there
  after a job's last y record, so the wait needs a kill inside an H record,
  or a bad job right behind the end marker of the job before, while the
  channel store holds its ready low. The unit tests hold it low at random,
  and neither case had come up.

The run took 32 minutes with three tests at a time and one compile job per
build, on the 8-core machine under other work, and reused the stream
builds of an earlier run of the stream list. That run (``make coverage
COV_BUILDS=stream JOBS=3`` with the 54 stream tests that the mm list does
not hold) built the stream top with 2 engines in 437 s with 3 compile jobs
and an empty compiler cache, the six ``jsd_sif_tb`` configurations in 44 to
50 s each, and ran the 48 stream top-level tests in 110 s together. The mm
top took 395 s with one compile job. In ``.ci/run`` the two top-level
builds start together, each with ``COV_TOP_BUILD_JOBS`` compile jobs, and
30 tests of the stream list run once under the mm list. The stream part
has not been timed inside ``.ci/run``.

In the run of the final tree above, ``stream_reset_ring_access`` failed on
``a_input_held`` of ``jsd_sif_in`` at the first edge of every reset that
fell while an input beat waited (first at 2,682 ns). ``jsd_top`` gates the
input valid with the reset input one edge before the unit's reset copy
falls, so the waiting beat disappears at that edge while the copy still
reads high. The assertion excused that edge only through its
``disable iff`` on the copy, which the standard evaluates after the edge
has updated the copy and Verilator 5.052 before. A case of one reset copy
and one such assertion splits the two simulators in the same way. The beat
held its value, and the source and the RTL behaved as the interface
specification requires (Reset behaviour).

The assertion now judges the hold one edge late from registered values,
and only when the copy shows that the edge was not in reset.
``unit_sif_reset`` now lets its mid-traffic reset fall on a waiting beat
with the ports gated first, as ``jsd_top`` does. With the earlier form of
the assertion it failed in Verilator and passed in the simulator of
``make test``. With the new form, the 61 tests of the stream list whose
rule is a stream top-level test or a ``jsd_sif`` unit test passed in the
2-engine build (``make coverage COV_BUILDS=stream TESTS=...``),
``stream_reset_ring_access`` included. ``jsd_sif`` measured 132 of 132
lines and 124 of 124 branches there. The registers of the new check add
three lines and two branches to the unit. The full run on the final tree
is given above.

Assertions
----------

Every unit carries concurrent assertions at the end of its module, and they
run with every unit and top-level test. A few of them were
shown to fire on a deliberate test bug, each applied to a copy of the tree
by ``dv/mutants/run.py --probes``. A row of ``dv/mutants/probes.tsv``
changes one line of the copy and names the test that runs through it and the text that
only the expected failure prints, which is the path of the assertion or
the message of a testbench check. The script runs the test on an
unmutated copy, which must pass, and then on the mutated copy, which must
fail with that text in its log. A run stopped by its wall-clock limit
counts as a failed row.

.. code-block:: sh

   python3 dv/mutants/run.py --probes
   python3 dv/mutants/run.py --probes --sim verilator

=====  =============================  ===============================================  ============
probe  fires                          test bug                                         test
=====  =============================  ===============================================  ============
P1     ``a_pop_held`` of              the y port of the landing buffer moves its head  ``unit_dma``
       ``jsd_dma_rbuf``, copy 1       in every cycle with a beat, taken or not
P2     ``a_beat_held`` of             engine 1 of the testbench sends its next beat    ``unit_rob``
       ``jsd_rob_scale``, copy 1      without a ready
P3     ``a_count_step`` of            the ``BUSY`` counter loses the carry into its    ``unit_csr``
       ``jsd_csr``, copy 1            high half
P4     ``a_apb_left_for_reset`` of    the testbench leaves a waiting ring access       ``unit_csr``
       ``jsd_csr``                    without the reset that must follow
P5     ring read-back check of        a ring window write lands without its access     ``unit_csr``
       ``unit_csr``                   (the line before the fix below)
P6     ``a_up_rank_late`` of          mutant M35, the copy of the diagonal that forms  ``unit_eng``
       ``jsd_eng_turn``               the late quadrature rank keeps its old value
P7     model check of ``unit_eng``    the same as P6, default simulator only           ``unit_eng``
P8     ``a_input_held`` of            the testbench's stream source flips the last     ``unit_sif_backpressure``
       ``jsd_sif_in``                 flag of a beat while it waits for a ready
=====  =============================  ===============================================  ============

On the tree with the split engine every probe fired in both simulators,
P7 in the default one. Verilator stops at the first failed assertion,
which for M35 is ``a_up_rank_late``, so the testbench's own comparison with
the model is probed in the default simulator alone, where it reported
wrong LLR lanes, levels and visit counts of vectors 16 and 17. The default
simulator took 29 s for the seven rows and Verilator 5 min 48 s for six,
with its builds, on a machine at a load of about 40. P8 was added later,
when the earlier form of ``a_input_held`` fired in the coverage build of
``stream_reset_ring_access`` (see Both builds), and fires on the present
form in both simulators. Tests of the stream list run with ``VARIANT=stream``.

Assertions in generate loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator 5.052 shares the state of a ``|=>`` or ``$past`` property among
the copies of a generate loop. An assertion in a loop therefore reads the
earlier cycle from a register of its own copy and checks in the current
cycle. ``a_next_mask_on_grid`` of ``jsd_pen`` was the first, and
``a_pop_held`` of ``jsd_dma_rbuf``, ``a_beat_held`` of ``jsd_rob_scale``
and ``a_count_step`` of ``jsd_csr`` now have the same form. Probes P1 to
P3 break one copy of each loop only (index 1), and the path that fired is
that copy's in both simulators. The earlier form of ``a_count_step`` also
fired on P3 in Verilator, so the fault of the shared state shows as false
failures of other copies, as it did for ``a_next_mask_on_grid`` from a
random start, and not in this probe.

Reset window of ``jsd_csr``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``jsd_top`` gates ``PSEL`` and ``PREADY`` with the reset input at once, and
the units take their reset from registered copies one edge later. An APB
access that waits in the ring window when the reset input falls therefore
leaves the port of ``jsd_csr`` one cycle before the unit enters reset.
``unit_csr`` drives the unit as ``jsd_top`` does: a ring write waits for its
data cycle, ``PSEL`` and ``PENABLE`` fall, and the unit's reset follows at
the next edge. After the reset it reads the word back.

Before the fix the write landed in the ring, because the window wrote in its
data cycle without looking at the access, and ``a_apb_setup_stable`` failed
in Verilator. The default simulator did not report the assertion, because
the disable condition of a concurrent assertion reads the reset as it is
after the edge, and the unit's reset copy falls at that same edge. The
specification accepts no transfer in reset, so both the logic and the
assertion were wrong:

* the window writes a word only while its access is still on the bus;
* ``a_apb_setup_stable`` checks the held address, direction, data and
  strobes only while ``PSEL`` stays high, and ``a_apb_left_for_reset``
  allows a waiting access to leave only when the unit's reset follows at
  the next edge.

``unit_csr`` passes in both simulators after the fix, and P4 and P5 show
that each of the two checks fails on the fault that it guards.

CI run
------

``.ci/run`` installs what is missing and then runs ``make lint``, ``make
elab``, ``make mutants``, ``make formal``, ``make coverage`` and ``make
test`` for both builds one after another, each with every core, the mm
list last. A run that started the seven targets at once, each with a
share of the cores and a log of its own, was written and tried, but it was
never seen to pass: on the shared machine where it was tried, unit tests
with a 300 s limit (``eng_bringup_rate``, ``unit_sif_rate``) ran out of
time while the coverage builds and the proofs ran beside them. The
targets one after another passed in 4,209 s on the 1.1 tree, in 2,399 s
on a later one and in 3,427 s on the current one, with ``make pnr`` on the
same machine, so CI keeps that order until a parallel run is
shown to pass with its tests' limits.
The one full run of the side-by-side form (a clean clone, four cores, a
machine load of 14 to 105) was stopped after about three hours with no
summary: the three enumerator proofs reached the one-hour limit of their
proof file, whose time also counts building the model, and the test
lists and the 73 coverage builds (11,361 s of build time) took the rest.

Mutants
-------

The mutant table ("Mutants", in ``dv/mutants``) lists deliberate test
bugs, one changed line each, with the test that must catch it. ``make
mutants`` applies each to a copy of the tree and runs its test there (see
the notes of the table). A survivor is proved equivalent by ``make
mutants_equiv`` (see "Mutant equivalence"), or waived with its reason.

A mutant counts as built only when every build whose file list holds the
mutated file passes slang and elaborates in the simulator that runs its
test (``make mutant_build VARIANT=... SIM=...`` in the copy). The check
used to read the mm file list alone, so a mutant in a file of the stream
build only that broke the simulator's compile would have failed its test
and counted as a kill. A mutant that does not build fails ``make
mutants``, and by the table's rule its row then leaves the table
(``draw.py --retire``). ``make mutants_selftest``, the first step of
``make mutants``, checks the runner itself:

* a copy of ``jsd_sif_in.sv`` (stream build only) with a syntax fault must
  come out as "does not build" in the stream build, not as killed by
  ``unit_sif``, which is what the old check reported for it;
* the same for ``jsd_dma_rd.sv`` in the mm build;
* the unchanged copy must build, so that the check can also pass.

With the new check, ``make mutants JOBS=2`` passed on the 1.1 tree: 31
rows killed and the 7 recorded survivors, in 19.5 minutes at a load of
about 40, of which M02 on ``top_rob_full_unbounded`` took 612 s after the
same test had run without the bug (M02 has since left the table with its
line). The runner now starts the rows beside
the runs without a bug, the tests with the longest time limits first, so
that such a test and its row run at once.

``make mutants_equiv`` proves the survivors of the table. Its figures are
in "Mutant equivalence".

M35 was added for the copy of the diagonal in ``jsd_pen`` that forms the
quadrature rank of the pair above in S3, which no drawn row covered. No
operator of the draw script applied to that line, so the script got a
ninth operator, a register that keeps its old value, and a way to pick
a line (``draw.py --pick``), with the reason kept in the table's notes.
``unit_eng`` kills M35, and ``a_up_rank_late`` fires on it (P6).

M10 writes an index into the slot at ``nt`` of a stored hard row, which
``jsd_rob_out`` never sends, provided that a result comes after the
parameters of its entry are written. A miter at the ports of ``jsd_rob``
with free inputs stayed undecided, so M10 is proved equivalent in the
environment of the row proof instead, under the row invariant that ``make
formal_rob_rows_induction`` proves (see "Mutant equivalence"). The
release tree's run of ``run.py --ci`` killed 24 rows, and the 7 survivors
are the recorded ones (M07, M08, M10, M12, M18 and M29 proved equivalent,
M21 waived).

Status
------

What has been run so far, with ``make test`` in the default simulator
unless noted:

* With the shared sequencer and each test's own memory seed, ``make test
  VARIANT=mm JOBS=2`` passed 192 tests. ``top_rate_r1_2x2`` and
  ``top_rate_r1_2x2_steady`` failed, both listed as known. Every test that
  passed before, with the memory traffic of seed 1, passes with its own
  seed. ``top_util_4x4_16`` read 94.5% then (96.8% with seed 1).
* ``top_random_mix`` on the present RTL, with the memory's seed line set to
  1 to 12 and 2 engines, and to 1 to 6 and 12 engines, passed every time,
  with 55 to 61 cycles at budget 1 against the bound of 68.

* ``tb_apb``, ``tb_axi``, ``tb_axi_faults`` and ``tb_trace`` pass, also with
  ``SIM=verilator``.
* Every top-level test in the list passes on the current RTL.
  ``top_ring_wrap``, ``top_ring_wrap_2x2`` and ``top_many_jobs_1x1`` first
  failed: the block stopped launching after about 50 small jobs, once
  through a ring-distance compare evaluated one bit too wide in
  ``jsd_csr`` and once through end markers that were counted but never
  released in the admission check of ``jsd_disp``. Both were fixed and the
  three tests now pass.
* ``top_util_4x4_16`` measures an engine utilization of 94.6% against the
  90% target on the final RTL (``make test TESTS=top_util_4x4_16``). It
  read 94.5% on an earlier RTL and 96.8% before the seed of the memory model
  was fixed.
* Every unbounded-budget vector of the scenarios agrees with the exhaustive
  search.
* Planted changes to a generated test file (one output byte, one status
  word, an output region one byte short, a utilization limit of 99%) each
  made the run fail.
* From a random start of the block in the simulator, ``top_smoke_2x2_hard``
  failed with seeds 2, 3, 5 and 6 of 1 to 6, ``stream_smoke_2x2_hard``
  with seeds 3 and 5, and both from all ones. ``a_trace_quiet_after_reset``
  of ``jsd_top`` fired at the first clock edge, where it read the trace
  valids before the first edge in reset had cleared them. The assertion was
  at fault, not the design, and it now checks from the second edge in
  reset. The ``random_`` and ``ones_`` tests of the list fail on the tree
  before this change and pass after it.
* After that change, by hand with ``START_MODULE=jsd_top``, 75 runs passed
  and none failed: eight tests with seeds 1 to 6 from a random start (both
  smoke tests, ``nt2_qam16_b32_r4``, ``reset_mid`` and ``abort_mid`` of the
  mm build, both smoke tests and ``reset_mid`` of the stream build),
  ``top_csr_basic``, ``top_reset_full``, ``top_err_h_read``,
  ``top_random_mix``, ``stream_reset_busy`` and ``stream_reset_idle`` with
  seeds 1 and 2, and 15 runs from all ones. Four runs with the first reset
  cut to one cycle by hand also passed.
* Eleven top-level tests (both smoke tests, ``top_err_write``,
  ``top_err_h_read``, ``top_abort_mid``, ``top_reset_mid``,
  ``top_csr_basic``, ``top_sigma_per_sc``, ``top_back_to_back``,
  ``top_workload_4x4_16`` and ``top_util_4x4_16``) passed in Verilator with
  every variable started at random, from one build made by hand on an earlier
  RTL snapshot.

* ``top_llr_accuracy`` put every unclipped LLR within 1 LSB of the
  floating-point reference: 320 of 320 bits of 4x4 16-QAM and 360 of 360 of
  3x3 64-QAM, no misses, in about 4 minutes on a machine shared with other
  runs. ``make top_llr_accuracy_large`` gave 1280 of 1280 and 1440 of 1440
  (160 vectors) in about 5 minutes.
* ``top_result_bus_8x8`` met the bound for every vector. On the final RTL
  the worst latency is 76 of 96 cycles at budget 8 and 559 of 576 at budget
  128, with 48 vectors in flight (``make test TESTS=top_result_bus_8x8``).
  Run by hand with the long budget set to 16, 24, 48, 64, 96 and 256 in
  place of 128, the same scenario also ended 8 cycles inside the bound at
  every budget.
* ``top_rob_full_unbounded`` reached 63 vectors in flight behind the
  unbounded search, so every reorder-buffer entry was taken, and it kills
  mutant M02. ``top_hard_odd_nt`` passes and mutant M10 survives it.

* ``make coverage`` ran every unit and top-level test of the list in
  Verilator, with the figures given under Coverage. Every test passed but
  two. ``top_err_write_last`` failed then and was fixed later (below).
  ``top_random_mix`` failed only in the coverage build: a vector of budget 1
  left 70 cycles after its dispatch against a bound of 68, with 2 engines.
  The two simulators did not run the same traffic. The simulator of ``make
  test`` drew the memory's streams from seed 1, because the memory's default
  seed overwrote the test file's seed line there (see Testbench), while
  Verilator used the test's seed 40. Run in the simulator with seed 40 on
  the RTL of that run, with 2 engines, the test fails the same way: job 1
  subcarrier 0 leaves 70 cycles after its dispatch and subcarrier 1 after
  69. Both wait in order behind the five vectors of job 0 (budget 8), which
  are dispatched 6 to 18 cycles before them and leave 56 to 78 cycles after
  their own dispatch. No write burst was in progress between that dispatch
  and release, so the output path did not hold them back, and the block
  missed the bound of the specification. On the present RTL the same traffic
  passes in both simulators with 2 engines (59 cycles at budget 1) and with
  12 engines, and the test is no longer listed in ``dv/cov/known.txt``.
* ``top_err_write_last`` first failed: after SLVERR on the last write of
  the last job before the ring went idle, the job retired with ``DONE`` and
  without ``BUS_ERR``, because the retirement left ``jsd_dma`` in the same
  cycle as the error and overtook it. The mover now holds a retirement
  until the job's error has gone out, ``unit_dma_wr_err_late`` checks it at
  the unit, and the test passes.
* The ``BUSY`` check was shown to fail on three faults planted by hand in a
  copy of the RTL: the top's busy sum without engine 0
  (``top_smoke_2x2_llr`` and ``top_util_4x4_16``), the engine's busy output
  without the root turn (``top_smoke_2x2_llr``), and the visit output
  dropped in the slots of context 2 (``top_nt2_qam16_b32_r4``).
* From a random start in Verilator, on the 2-engine coverage build, four
  top-level runs failed before the trace fix above and 11 of 13 after it.
  There were three faults, none of them in the design:

  - ``a_trace_quiet_after_reset`` of ``jsd_top`` in ``top_reset_mid`` and
    ``top_nt2_qam16_b32_r4``, as in the simulator above.
  - ``a_next_mask_on_grid`` of ``jsd_pen`` fired for entry 2 of engine 0 in
    ``top_smoke_2x2_hard``, ``top_smoke_2x2_llr``, ``top_abort_mid`` and
    ``top_reset_mid``. A 2x2 search never enters that level, so its contents
    keep their random start, which is allowed because its left flag is
    reset. A waveform showed that the entry's step signal never rose. A small
    test of its own then showed that Verilator 5.052 checks every copy of a
    ``|=>`` or ``$past`` property in a generate loop once the antecedent of
    one copy holds. The property now reads the step from a register and
    checks in the same cycle, which Verilator evaluates correctly. It
    caused 7 of the 11 failures.
  - The reset checks of the testbench tops compared a previous-reset flag
    with low, and that flag started random, so they checked the block's
    outputs at the first edge (the other 4 failures). The flags of the tops, the AXI checker and
    the stream source and sink now start high.

  After these changes all 24 top-level runs tried passed from a random start
  in Verilator (``make coverage TESTS=...`` with a random start), among
  them the ``random_`` and ``ones_`` tests of the list.
* Every ``top_`` test of the list that the coverage run takes (64, without
  ``top_one_engine``) then ran from a random start in Verilator
  (``make coverage TESTS=... COV_START_VALUE=random``, 15 minutes). 62
  passed. ``top_rate_r1_2x2`` and ``top_rate_r1_4x4`` stopped on their
  dispatch-rate waits, and both are listed known issues of the 2-engine
  build or of the rate. ``top_random_mix``, listed in ``dv/cov/known.txt``,
  passed. The unit tests have not been run from a random start in
  Verilator, so the coverage runs still start them from zero.

What has not been run:

* No top-level test through ``make test SIM=verilator``. Every test builds
  the whole 12-engine block again there, and one build took about 55
  minutes. ``make coverage`` runs them in Verilator on the 2-engine build.
* No coverage of the 12-engine build. Hierarchical verilation of the engine
  was not tried.
* The protocol checker's concurrent assertions have not been shown to fire
  on a planted fault.

Stream build
------------

The stream build has its own testbench top (``jsd_tb_stream_top``), which
shares the APB requester, the trace checker, the sequencer and the
package with the mm top. The generator writes the same scenarios for it with ``--build
stream``. The model gives every input beat of a job, the discard rule for a
malformed record, and the expected output packet of every job. The
testbench reads the input beats and the expected beats from the test file
and never derives a value from the design.

=========================  ====================================================
component                  function
=========================  ====================================================
``jsd_tb_axis_source``     Input source. It sends the queued beats in order
                           and leaves a random idle cycle between beats 20% of
                           the time (``valid_gap``). Unused words of a record's
                           last beat carry random data. It is reset with the
                           block and then drops every queued beat ahead of the
                           hold mark.
``jsd_tb_axis_sink``       Output sink and scoreboard. ``tready`` is low in
                           one random cycle of every aligned block of four, as
                           on the write side of the mm memory, so the output
                           path accepts three beats in four as the latency
                           bound assumes.
``jsd_tb_trace``           Dispatch and release order and the latency bound,
                           as in the mm build. It sees no AXI reads here.
``jsd_tb_kill_check``      The kill check of the mm build, on the output
                           stream.
=========================  ====================================================

Checks
~~~~~~

* Every output beat is compared with the next beat of its job's expected
  packet: ``tdata`` on the bytes that ``tkeep`` marks, ``tkeep``, ``tlast``,
  and ``tuser``, which must be the job's ring entry. Packets arrive in job
  order, and a beat of another job inside an open packet fails.
* A job that retires without a kill sent its whole packet. A killed job
  sent nothing, a prefix of its packet closed by one beat with ``tkeep`` = 0
  and ``tlast``, or the whole packet. A null beat on a packet that sent
  nothing fails, and no packet may be left open at the end of the test.
  Bad jobs send nothing.
* Every input beat is taken by the end of the test, the discarded input of
  killed and malformed jobs included. Each good job after a bad, killed or
  malformed one is checked bit-exact, which fails if the block took one
  beat too many or too few for the job before.
* Status words, ``LAST_STAT``, ``IRQ_STATUS``, ``o_irq``, ``VECTORS`` and
  the build bit of ``VERSION`` as in the mm build, and the trace checks.
* Kills, as in the mm build: from the third cycle after the ABORT write, no
  output data beat of a killed job may be newly presented. The one null
  beat that closes a started packet is allowed, and a beat presented
  before and still waiting must stay unchanged, which the hold assertion
  below checks. A beat belongs to the job of the open packet, or else to
  the next job of its ``tuser`` entry, as in the sink. Kills by a malformed
  record are not checked, because the rule is stated for the ABORT write
  and the error response only.
* Concurrent assertions on the output: ``tvalid`` held and the payload
  stable while ``tready`` is low, ``tkeep`` marking the lowest bytes, a null
  beat carrying ``tlast``, no unknown ``tvalid`` or sideband out of reset.
  On the input: no unknown ``tready`` out of reset. The source also asserts
  its own hold rule.
* Reset: from the second cycle of a reset, ``o_s_axis_tready`` and
  ``o_m_axis_tvalid`` must be low, with ``PREADY``, ``o_irq`` and both trace
  valids. The first input beat of the jobs after a reset is offered from
  the second reset cycle on and in the first cycle after it, ``tready`` of
  the sink is high over the same cycles, and ``ID`` is read in the first
  cycle after reset. A reset is applied with both streams, as the
  specification requires.

Malformed records
~~~~~~~~~~~~~~~~~

A ``malform`` line of a scenario changes one job's input. The generator
asks the model where the block must stop discarding and refuses a fault
whose discard would not end at the job's last beat. No fault completes a
record with wrong data, because the block may send the result of such a
record before the fault shows.

===========  ==================================================================
kind         fault
===========  ==================================================================
``kind``     one beat with another kind, reserved kind 3 included
``sc``       one beat with a subcarrier one or two off
``early``    ``tlast`` on a beat before the last one, later beats not sent
``late``     no ``tlast`` on the last beat, then one to three filler beats, the
             last of them with ``tlast``
``missing``  one beat before the last not sent
``extra``    the last beat of a record sent twice
===========  ==================================================================

Tests
~~~~~

The stream tests are in ``dv/tests/stream.list`` beside the unit tests and
run with ``make test VARIANT=stream``. ``stream_<case>`` runs the mm
scenario ``<case>`` where it applies: the smoke tests, Nt 1, the budgets,
1/σ² per subcarrier, back-to-back jobs, singular channels, the 4096-QAM
corner, the small budget, both workloads, the register test, ring wrap, the
56 small jobs, abort and reset in mid-traffic and with 48 vectors in
flight, the Nt sweep and the random mix. The AXI error scenarios have no
stream counterpart and are replaced by malformed records. The stream
scenarios are in ``dv/tests/cases/stream``.

=============================  ===============================================
test                           checks
=============================  ===============================================
``tb_axis``                    source and sink against a behavioral partner:
                               order, gaps, reset with a hold mark, and
                               fifteen planted faults (data, ``tkeep``,
                               ``tlast``, ``tuser``, null beats, payload
                               change and ``tvalid`` drop while stalled, a
                               ``tkeep`` gap, missing and open packets,
                               ``tready`` and ``tvalid`` in reset), each of
                               which must be reported, the assertion faults
                               by their own rule
``stream_bad_all``             the 17 bad-descriptor rules of the stream
                               build between good jobs, which consume no
                               input
``stream_addr_ignored``        unaligned addresses and regions past 2^40,
                               which the stream build ignores
``stream_malformed_<kind>``    one malformed record of each kind between two
                               good jobs
``stream_malformed_all``       every kind in one doorbell, each followed by a
                               good job
``stream_malformed_many``      malformed records in twelve jobs of eight
                               matrices each, then good jobs
``stream_null_close``          a wrong subcarrier near the end of a long job
                               whose packet has started, which must close
                               with a null beat
``stream_abort_input``         abort with the source at full rate inside a
                               job's input, then a job checked bit-exact
``stream_reset_idle``          reset with nothing in flight, the next job's
                               first beat offered during the reset
``stream_reset_busy``          reset with a job's input and a packet both
                               half sent
``stream_output_overload``     one-stream 4096-QAM jobs at budget 1 with
                               reuse 255, whose input brings more output
                               than the port drains at three beats in four,
                               so the latency bound rests on the admission
``stream_abort_before_input``  136 small jobs, more than twice the ring,
                               rung and aborted in three doorbells with their
                               input held back, then good jobs rung behind
                               them and all input sent in ring order, so the
                               block owes the input of many killed jobs at
                               once (see the coverage notes). Each aborted job
                               must retire with ``ABORTED``, dispatch nothing
                               and send no beat, and the good jobs are
                               checked bit-exact
``stream_kill_h_stalled``      kills while the input port is stalled inside
                               an H record: an abort of a short job whose
                               first H beats wait behind a long search, an
                               abort in the last H record of a 2x8 reuse-1
                               job whose input outruns the QR, ``tlast`` on
                               the second beat of such a record, a wrong
                               subcarrier inside a stalled record, and bad
                               jobs right behind, with the jobs after each
                               checked bit-exact
``stream_abort_stalled_next``  an abort of a 2x2 reuse-1 job at full input
                               rate, then a job rung after it, whose first
                               vector takes the tag of the last grant 64
                               entries later
``stream_util_4x4_16``         engine utilization at 4x4 16-QAM LLR, budget
                               32, 12 dB, reuse 4, source at full rate and
                               sink ready low 25%, counted by the
                               performance counters from dispatch 64 to 520
                               of 640, against the 90% target
``random_stream_<case>``       ``stream_<case>`` with the block started from
                               a random state: both smoke tests (hard with
                               seeds 3 and 5) and ``reset_mid``
``ones_stream_<case>``         ``stream_smoke_2x2_hard`` with every bit of
                               the block started at one
``*_stream_first_reset_*``     ``first_reset_short`` from a random start
                               (seeds 1 and 2) and from all ones
``stream_reset_ring_access``   the reset falls during ring window accesses,
                               as ``top_reset_ring_access``
``stream_lookahead_<case>``    the mm look-ahead scenarios but the kill, the
                               one-engine run and the utilization
                               (``4x4_16``, ``3x3_64``, ``alternate``,
                               ``mixed_nt8``, ``budget_nt``, ``corner_4096``,
                               ``abort``, ``reset`` and ``random``), with the
                               sink's ``tready`` low one cycle in four
``stream_lookahead_kill``      a wrong subcarrier on input beat 40 of the
                               second of three look-ahead jobs, the others
                               checked bit-exact
``stream_lookahead_util_*``    engine utilization with the look-ahead on, at
                               the point of ``stream_util_4x4_16``
                               (``_4x4_16``), listed as known for the same
                               input limit
``stream_kill_slot_*``         one engine (``_one_engine``): 27 bad jobs, then
                               4x4 16-QAM LLR, 2x3 4-QAM hard with 1/σ² per
                               subcarrier and 4x4 16-QAM hard, all at reuse
                               1, at ring entries 27 to 29 with the source at
                               full rate. ``tready`` is low from 34 to 1,119
                               cycles after their doorbell, ABORT is written
                               at 871 and each must retire with ABORTED. A
                               3x3 64-QAM job of 840 subcarriers at reuse 140
                               is rung 35 cycles after the abort, so that its
                               later groups take freed matrix slots, and is
                               checked bit-exact
``stream_kill_staged_beat``    one look-ahead 2x2 16-QAM LLR job, budget 16,
                               24 subcarriers at reuse 2, with ``tready`` low
                               from reset, aborted at cycle 470 while its
                               first output beat waits, ``tready`` high 50
                               cycles later. Only the waiting beat and one
                               null beat may follow. Also with one engine
                               (``_one_engine``)
``stream_kill_held_random``    three random jobs aborted 1,400 cycles after
                               their doorbell while ``tready`` is held low
                               and an output beat waits (``abort_staged``),
                               then two random jobs checked in full, at seeds
                               130 to 132, and the same with one engine
                               (``_one_engine``)
=============================  ===============================================

Status
~~~~~~

What has been run on the stream build, with ``make test VARIANT=stream`` in
the default simulator:

* With the shared sequencer and the source and sink seeded from each test's
  own seed, ``make test VARIANT=stream JOBS=2`` passed 81 tests and
  ``stream_util_4x4_16`` failed as known. Its figure fell from 70.8% to
  62.0%, and the input was stalled in 12.3% of the window's cycles.
* The stalls came from the block. In 252 of the 258 stalled cycles of the
  window the ingress held a y record that its 32-entry y queue had no room
  for, and none waited for a slot grant or the H register. The queue was
  full because the y path waits for the Q^H of each group, and a 4x4
  matrix takes 319 cycles from its last H beat into the channel store to
  its Q^H there, 313 of them in the QR. At 4x4 and reuse 4 the input
  brings 4 y records per 16 beats, so about 80 records arrive in that time,
  and the y path itself holds about 40 of them (the 32-entry buffer of
  ``jsd_qhy`` and its 8-entry queue ahead of the multipliers). The H of the
  next groups queues behind those records at the port, so a full queue also
  delays the next QR and the stall repeats. In runs of the same test made
  by hand, the input was still stalled 3.6% of the window with a 40-entry
  queue and not at all with 48 or more, with at most 44 records queued. The
  queue now has 64 entries. ``make test VARIANT=stream
  TESTS=stream_util_4x4_16`` then gave 70.8% with 1.00 input beat per cycle
  and no stall over the window, and every other test of the stream list
  passed (``make test VARIANT=stream JOBS=3``, 86 passed and the known
  ``stream_util_4x4_16`` failed).

* ``stream_util_4x4_16`` measured an engine utilization of 70.8% against
  the 90% target (``make test VARIANT=stream TESTS=stream_util_4x4_16``).
  The block took one input beat in every cycle of the window with no
  stall, so the figure is set by the ingress. At 4x4 and reuse 4 a group is
  16 beats for 4 vectors, which is 0.25 vectors per cycle. From the measured
  figure, 90% would need about 0.32 vectors per cycle, or 1.27 input beats
  per cycle. A first run measured 47.0% with the input stalled 34% of the
  cycles, which the data mover's y queue removed.
* ``stream_malformed_all_s70`` releases the vectors of its malformed
  budget-1 job up to 93 cycles after their dispatch, against 68 for a live
  vector (``make test VARIANT=stream TESTS=stream_malformed_all_s70``).
  They are traced as dispatched after the kill, as killed entries of
  ``jsd_disp``, which the admission does not hold back, and they leave in
  order behind the vectors of a budget-32 job. The specification sets no
  bound for the vectors of a killed job, and the test passes. The
  admission charges the stream build two output beats per 16-byte chunk
  and one chunk for the end of a job (Jungfrau-SD microarchitecture,
  section Stream data mover), so the bound
  of live vectors covers the 8-byte port, and ``stream_output_overload``
  checks it under a sustained load.
* ``stream_reset_busy`` first reset after 40 dispatches. A later change of
  the data mover delays the first output beat past that point, so the
  cover of an open packet was no longer reached, and the reset now comes
  after 70 dispatches.
* ``stream_output_overload`` passes with a largest latency of 35 cycles
  against a bound of 68. The block holds the input back instead.
* Extra seeds run by hand passed, on the data mover before its last two
  changes: ``stream_random_mix`` 43,
  ``stream_malformed_many`` 72, ``stream_abort_input`` 73 and 74,
  ``stream_reset_busy`` 75 and 76, ``stream_abort_mid`` 77,
  ``stream_reset_mid`` 78, ``stream_abort_full`` 79, ``stream_reset_full``
  80, ``stream_back_to_back`` 81 and ``stream_bad_all`` 82.

* From a random start of the block, ``stream_smoke_2x2_hard`` failed with
  seeds 3 and 5 of 1 to 6 on ``a_trace_quiet_after_reset`` of ``jsd_top``,
  as in the mm build (see its status). After the fix the stream tests of
  the random-start runs there passed, and so do the ``random_stream_`` and
  ``ones_stream_`` tests of the list.

What has not been run or checked:

* The stream tests run in Verilator only in ``make coverage``, on the
  2-engine build. ``SIM=verilator`` has not been run on the stream list.
* The retirement instant of a stream job against its ``tlast`` beat is not
  observed. The status check only comes after the consumer index has moved,
  when the packet must be complete.

Specification notes
~~~~~~~~~~~~~~~~~~~

The testbench takes these readings where the specification leaves a
choice:

* A killed job may retire before its null beat is taken. The null beat is
  only required before the end of the test.
* A killed job may retire before the rest of its input has been
  discarded. The discard is only required to finish before the end of the
  test.
