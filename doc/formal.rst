Jungfrau-SD formal proofs
=========================

We prove with SymbiYosys the properties that random simulation reaches
least often: the staircase of the pair enumerator, the radius, progress of
a search context within its bound, the ordering of dispatch and release,
exclusive ownership of the matrix slots, and the order of doorbell, launch
and retirement on the descriptor ring. Each unit is read by Yosys through
its SystemVerilog frontend with its own assertions left out, and is placed
in a proof harness (``dv/formal/jsd_<unit>_formal.sv``) next to a checker
(``dv/formal/jsd_<unit>_check.sv``). The harness drives the unit's inputs
within the environment that the rest of the block gives it, through
``assume`` statements. The checker holds a shadow model and the assertions.

The checker is written once and used twice. Its assertions are clocked
``assert property`` statements of one expression, which the proof flow
accepts and which run as concurrent assertions in simulation. A bind file
(``dv/formal/jsd_<unit>_bind.sv``) places the same checker, at full size,
inside every instance of the unit in a unit testbench.

The checkers read only the ports of their unit, with three exceptions. The
slot checker also reads the reference counter of ``jsd_hbuf`` (``busy_r``,
``refs_r``, ``rq_pop`` and ``rq``), which the proof script brings out as
ports with ``expose`` and the bind file connects by name. The engine
progress checker (``jsd_eng_flow``) reads the context state of
``jsd_eng`` and the state of its result queue and result buffer (see
Engine progress). The proof script brings out the signals of ``jsd_eng``
with ``expose`` and joins those of ``jsd_eng_out`` and ``jsd_eng_res`` to
the harness with ``connect`` after flattening, and the bind file names
them hierarchically. The row checker of the reorder buffer
(``jsd_rob_rows``) reads the entry state, the parameter stages and the
scaling stages of ``jsd_rob`` and the slot state of ``jsd_rob_out`` in the
same way (see Reorder buffer rows).

Running
-------

``make formal`` runs the ``dv_formal`` rule of ``dv/dv.mk`` with ``JOBS``
jobs in parallel (all cores by default) and is part of CI, ahead of the
test run. It runs every job of the results table and fails if any proof
fails, is left undecided, runs past the time limit of its sby file or stops
with an error. Each job prints one line with its result, its depth (the
depth set in its sby file, or ``full proof`` for a job in prove mode, with
the length of its induction where it is a k-induction) and its wall time
in seconds, as in ``formal csr:bmc28: PASS, depth 28, ...``. A
single job runs as ``make formal_<file>_<task>`` (for example
``make formal_pen_qam16``), with its log in ``build/formal/<file>_<task>.log``
and the sby work folder beside it.

Sizes
-----

The proofs run at Nt up to 2 with 4- and 16-QAM.

* ``jsd_pen`` and ``jsd_llr`` take the QAM code of each level as an input,
  so the harness constrains the code (1 for 4-QAM, 2 for 16-QAM) and drives
  two contexts and two levels. The other contexts and levels are tied off
  and removed by the frontend. The ``jsd_pen`` harness also drives the
  look-ahead request and the probe's outcome freely.
* ``jsd_rob`` is read with two engines. Results are one beat long, which is
  what Nt up to 2 with 16-QAM gives.
* ``jsd_disp`` is read with two engines of four contexts, all eight
  requesting or only two of them.
* ``jsd_eng`` is read with its four contexts, issue rotation, stage valids,
  turn registers, load register, result queue and result buffer. The
  datapath (``jsd_eng_calc``, ``jsd_eng_slice``), the enumerator, the soft
  output and both RAMs are read as black boxes whose outputs are free in
  every cycle. Its vectors have Nt of 1 or 2, so each is one load beat and
  one result beat, with a code of 1 or 2 per level, a budget from Nt to
  16 or unbounded and the look-ahead bit free. Kill bits and the result
  ready are free.
* ``jsd_hbuf`` is read with its 64 slots and its staging RAM. The R and
  Q^H macros are read as black boxes whose read data is free, because no
  property reads matrix data. The environment uses two job indices, groups
  of one or two vectors, and matrices of Nt and Nr of 1 or 2, which are one
  H beat each.
* ``jsd_csr`` is read whole, with the ring macro read as a black box whose
  read data is free, so every descriptor (bad ones included) can be
  launched. The induction jobs also leave free the descriptor checks and
  region sizes of the launcher, the performance counters, the interrupt
  registers and the per-job causes, none of which a ring property reads.
* Package sizes (64 reorder-buffer entries, 64 ring entries, 64 PAM levels
  of register width) stay as shipped, because the package is not
  parameterized.

Properties
----------

===================================  =======  ==========================================================
assertion                            unit     property
===================================  =======  ==========================================================
``a_pen_staircase_safe``             pen      a visited pair never lies in the quadrant (i' >= i and
                                              q' >= q) of a pair removed earlier in the same level
                                              entry, whether it was removed as a visited pair or as a
                                              look-ahead probe over the level radius
``a_pen_complete``                   pen      no in-grid pair outside the removed quadrants is passed
                                              over: the pairs between two visits of one entry, and at
                                              exhaustion every pair after the last visit, lie in
                                              removed quadrants
``a_pen_order``                      pen      visits follow rank sum, then increasing q
``a_pen_next_pair``                  pen      while a level has pairs left, the selected pair is the
                                              lowest q not below the cursor on the diagonal of a
                                              reference model that steps with next[i] = A(i) and
                                              A(i-1), where A(i) also requires the pair to be inside
                                              the cuts
``a_pen_visit_is_next``              pen      every visit is the reference model's next pair
``a_pen_left``                       pen      the levels-left flags equal the reference model's
``a_pen_inside_cuts``                pen      every pair the enumerator offers (the selection, the
                                              visited pair and the next pair of the variant picked in
                                              S4) is alive and inside the reference model's cuts
``a_pen_cuts_fall``                  pen      within one level entry the reference model's cuts never
                                              rise (a property of the probe rules, stated on the model)
``a_pen_probe``                      pen      a probe is made exactly on a visit flagged for one whose
                                              level is not in phase done, and its zig-zag levels are
                                              those of the phase's pair (d, d), (d, 0) or (0, d),
                                              with d = (lo + hi + 1) >> 1
``a_pen_s4_next``                    pen      the next pair of the variant that the visit's removal and
                                              probe outcome pick in S4 (found flag, ranks and zig-zag
                                              levels) is the reference model's next pair after the
                                              visited pair's update and then the probe's
``a_llr_level_radius_never_rises``   llr      a level visited again on the same ancestor path, within
                                              one vector, never has a larger level radius
``a_llr_cand_radius_never_rises``    llr      the same pair visited again on the same path never has a
                                              larger candidate radius
``a_llr_metric_never_rises``         llr      the ML metric of a context never rises within a vector
``a_llr_lbar_never_rises``           llr      no counter-hypothesis metric of a context rises within a
                                              vector
``a_rob_release_order``              rob      every release (vector report or end-marker chunk) is the
                                              oldest held entry of a shadow queue of allocated tags
``a_rob_release_complete``           rob      an entry is released only after its result, or at once if
                                              it was allocated killed or as an end marker
``a_rob_alloc_fresh``                rob      a tag is never handed out while it is still held, so every
                                              entry is released exactly once
``a_rob_one_release``                rob      at most one release per cycle
``a_rob_result_open``                rob      results arrive only for entries that wait for them
                                              (environment check in simulation)
``a_rob_row_params``                 rob      when the release takes the parameters of a live entry,
                                              row 0 of the entry was written since its allocation,
                                              with the output mode and Nt of those parameters
``a_rob_row_written``                rob      row 0 of every complete live entry was written since
                                              its allocation, with its output mode and Nt
``a_rob_hard_row_zero``              rob      a hard row is written only to row 0 of its entry
``a_rob_write_aligned``              rob      every row write and completion is of the oldest result
                                              in the scaling stages, within the rows of its entry
``a_rob_stage_open``                 rob      a result in the scaling stages belongs to an incomplete
                                              entry whose parameters are written, and carries them
``a_rob_head_params``                rob      the release's copy of the head slot's parameters holds
                                              the output mode and Nt of the head vector once its
                                              first row is back
``a_rob_entry_window``               rob      the valid entries are exactly the ``count_r`` entries
                                              from ``head_r`` on
``a_rob_free_head``                  rob      an entry is freed only at ``head_r``, and the release
                                              slots and read pointer hold the entries from there on,
                                              in order (with ``a_rob_read_ptr``, ``a_rob_slot_tag``,
                                              ``a_rob_out_head``, ``a_rob_read_done``,
                                              ``a_rob_slot_filling``)
``a_rob_scale_params``,              rob      a parameter read returns the output mode and Nt last
``a_rob_out_params``                          written for its entry (assumption in the proof)
``a_disp_alloc_in_order``            disp     entries are allocated in the order the records arrived
``a_disp_grant_in_order``            disp     live vectors are granted (first load beat) in allocation
                                              order
``a_disp_grant_requested``           disp     a grant goes only to a context that requests and holds no
                                              other vector
``a_disp_load_once``                 disp     a granted vector is loaded once, in consecutive beats to
                                              one context
``a_disp_load_length``               disp     the last beat is beat ceil(nt/2) - 1
``a_disp_shadow_room``               disp     the shadow queues stay within their sizes
``a_eng_progress``                   eng      a bounded vector's last result beat is taken within
                                              4 x budget + 32 cycles of its first load beat, not
                                              counting cycles in which the dispatcher leaves a gap
                                              between its load beats or the result bus refuses a
                                              beat (stated as: its age plus its time left never
                                              exceeds the bound, in a context, the result buffer
                                              or the output register)
``a_eng_search_time``                eng      a context reaches its end turn within
                                              4 x budget + beats + 8 cycles of its first load beat
``a_eng_visits_in_budget``           eng      a context never visits more pairs than its budget
``a_eng_turn_used``                  eng      on its turn a searching context visits or ends, and
                                              a loaded one takes its root turn or ends
``a_eng_root_in_flight``             eng      a context whose root turn has issued leaves ROOT
                                              before its next turn
``a_eng_ctx_held``                   eng      the contexts that hold a vector are the ones the
                                              checker follows, with the header and load beats of
                                              that vector
``a_eng_queue_done``                 eng      the result queue holds exactly the contexts in DONE,
                                              each once
``a_eng_buffer_held``                eng      the result buffer is busy exactly while it holds a
                                              followed vector, and its beat counter is in range
``a_eng_buffer_beats``               eng      the buffer's last beat is that of its vector, or 0
                                              for a killed one
``a_eng_out_held``                   eng      the output register holds a last beat while the
                                              checker holds a vector there
``a_eng_buffer_tag``                 eng      the captured result carries the tag of its vector
``a_eng_result_tag``                 eng      every result beat carries the tag of the vector the
                                              checker holds in the output register or the buffer
``a_eng_formal_sizes``               eng      (harness only) every vector in the engine keeps the
                                              sizes and budget range that the harness loads
``a_eng_in_flight``                  eng      the engine holds at most two vectors more than its
                                              contexts, the ones leaving through its result buffer
                                              (simulation only)
``a_eng_result_owned``               eng      every result beat carries the tag of a loaded vector
                                              that has not left yet (simulation only)
``a_eng_tags_distinct``              eng      vectors in flight hold different tags (environment
                                              check, simulation only)
``a_hbuf_grant_free``                hbuf     a slot is granted only while nobody owns it
``a_hbuf_write_owned``               hbuf     a QR result is written only into an owned slot that
                                              waits for it, of the same job
``a_hbuf_ref_not_negative``          hbuf     the unit drops a reference only from a held slot whose
                                              count is above zero
``a_hbuf_ref_owned``                 hbuf     references are dropped only for owned slots with
                                              references left (environment check in simulation)
``a_hbuf_qh_slot_held``              hbuf     a slot stays held in the unit while a Q^H request
                                              names it, from the cycle the request is presented at
                                              the port until its response is presented
``a_hbuf_qh_one_taken``              hbuf     a Q^H request is taken only once the one before it
                                              is answered
``a_hbuf_qh_answer_taken``           hbuf     every Q^H response answers a taken request
``a_csr_doorbell``                   csr      a ``PROD_IDX`` write is refused with ``PSLVERR`` exactly
                                              when it breaks the rule of the ring indices
``a_csr_indices``                    csr      ``PROD_IDX``, ``CONS_IDX`` and ``STATUS`` read as the
                                              shadow indices
``a_csr_launch_rung``                csr      launches are in ring order, each of a rung entry that
                                              was not launched yet
``a_csr_status_done``                csr      ``JOB_STAT[n]`` shows ``DONE`` only for a retired entry
                                              that was not rung again, and ``LAST_STAT`` names the
                                              entry retired last
``a_csr_retire_launched``            csr      retirement is in ring order, of launched entries
                                              (environment check in simulation)
===================================  =======  ==========================================================

Every assertion above but ``a_eng_formal_sizes`` also runs in simulation
under the same name, in the checker that the bind files place in the unit
(see Simulation). The row checker holds a few more that only support the
induction (``a_rob_stage_aligned``, ``a_rob_read_open``,
``a_rob_prep_open``, ``a_rob_prep_distinct``, ``a_rob_meta_known``,
``a_rob_param_copy``), and the proof harness adds environment invariants
(``a_rob_env_*``) that tie its own state to the entries and run in the
proof only.

Ring invariants
~~~~~~~~~~~~~~~

The ring properties of ``jsd_csr`` are not inductive on their own, because
the checker keeps shadow indices that the unit does not show. The
induction jobs bring the ring state of the unit out as ports (``expose``)
and assert, from the second cycle on:

* the shadow producer, consumer and launch indices of the checker, and the
  launch and retire counts of the mover model, equal ``prod_r``,
  ``cons_r`` and the launch index of ``jsd_csr_ring``;
* at most 64 entries are rung, and the entry under check lies at or below
  the producer index, counted from the consumer index;
* the check index runs ahead of the launch index by exactly the pending
  launch, and the pending launch carries the job of the launch index;
* while the launcher is not idle, its entry is rung;
* during an APB transfer, the address, direction, strobes and doorbell
  value captured by the unit equal those of the transfer.

The same invariants, without the mover counts and the APB capture, which
exist only in the proof harness, run in simulation in ``jsd_csr_ring_inv``,
which the bind file of ``jsd_csr`` places beside the checker (``sva_csr``).
A planted invariant that allows no rung entry made ``sva_csr`` fail on
``a_csr_inv_rung``. ``csr_order_induction`` proves them together with the
order properties by k-induction. ``csr_status_given_order`` takes them as
assumptions, which is sound because the first job proves them in every
reachable state, and proves the status property with ``abc pdr``.

The radius is not a single number per context. The level radius at level k
covers the bits of levels k down to 1 and the relevant bits of the
ancestors, so it rises legitimately when the search backtracks to a higher
level. The property is therefore stated per level and per ancestor path,
which is how "the radius never rises" reads for a depth-first search. It
holds because every counter-hypothesis metric stays at or above the ML
metric, so a bit that becomes relevant when x_ML changes brings in the old
ML metric, which is no larger than any metric already counted.

Look-ahead of the enumerator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model in ``jsd_pen_check`` is written from the search rules
of the specification (Jungfrau-SD interface specification, sections "Pair
order and the staircase" and "Look-ahead"), not from the RTL. Besides the
staircase of each level it holds the probe phase, the bounds lo and hi,
the phase-D result t, the three cuts m_D, m_I and m_Q, and the slice and
directions of the level. An entry resets all of them with the staircase.
At every visit the model applies, in the order the specification gives,
the visited pair's removal, the probe's update of bounds, phase (with the
chained moves while lo = hi) and cut, and then the step to the next
diagonal. The removed set takes the quadrant of a probe over the radius
in the same way as that of a visited pair, so the staircase properties
cover both.

The harness leaves the probe's compare free in every visit, so the proofs
cover every sequence of probe outcomes. This includes a probe found over
after pairs of its quadrant were visited within the radius, which the
search can give because the radius falls between visits. For that reason
``a_pen_complete`` is stated as "no open pair is passed over" rather than
as a count of visits.

The checker reads only the ports of ``jsd_pen``. It does not read the
enumerator's own cut registers, so ``a_pen_cuts_fall`` is a property of the
model's rules (it fails if the probe rules let a cut rise), and its
consequence for the RTL is checked by ``a_pen_inside_cuts``,
``a_pen_next_pair`` and ``a_pen_s4_next`` against the model.

A visit takes four cycles from S1 to the next S1 of its context, so a
bounded job of 20 cycles holds four visits of one context, three of them
with a probe. At 16-QAM that ends phase D and makes the first probe of
phase I. Later phases and cuts at 16-QAM are reached only by the full
proofs, which have not closed (see Results), and by ``sva_eng``.

Environment
-----------

* ``jsd_pen``: a context has one visit in flight. The visit's pair is the
  selection of its level in S1, and its outcome reaches the enumerator in
  S4, three cycles later, as in the engine. A visit is made only to a level
  with pairs left. No level is entered, and no context cleared, while a
  visit of it is in flight. The removal bit, the look-ahead request of a
  visit and the probe's compare are free, but the first visit after an
  entry asks for no probe. The slice of a first visit is a level of the
  grid and its directions are free.
* ``jsd_llr``: two contexts, each with one turn in four cycles, a context is
  initialised only with no visit in flight, and a leaf is reported only at
  level 1. Metrics, clip, pairs, ancestor pairs, hard or soft mode and the
  permutation are free within their ranges.
* ``jsd_rob``: allocations and results are held until taken, results come
  for allocated live entries no earlier than 8 cycles after allocation, in
  one beat, at most once each. Kill bits and the output ready are free.
* ``jsd_eng``: a load beat goes only to a requesting context. Kill bits
  and the result ready are free.
* ``jsd_hbuf``: allocation requests, H beats and all other requests are
  held until taken, except an allocation of a killed job. Kill bits only
  rise. No allocation or H beat of a job follows its H end marker, which
  follows the H beat of every slot the job holds. The QR returns matrices
  and markers in the order they left staging. R requests come only for
  owned slots of jobs without a job end, while the slot has references
  left, with a read for a live job and after the matrix is written, and
  without a read for a killed job. A group raises at most one Q^H request,
  for an owned slot of a job without a job end and before any R request of
  the group. The request is then held until it is taken, while the group's
  vectors drop their references, its job is killed and its matrix is
  written. A job end comes once per job, after its H end marker, with no
  Q^H request of the job outstanding, and for a job that is not killed
  only after every reference of the job has been dropped.
* ``jsd_csr``: the APB master keeps the protocol (an access phase follows
  its setup phase with the same address, direction, data and strobes, and
  is held until ``PREADY``). The mover retires launched jobs in ring order.
  Launch ready, bus errors, singular reports and reset are free.
* ``jsd_disp``: records are held until taken with a legal budget, R
  responses come in order for requests that read, job ends are answered,
  reorder-buffer tags are consecutive with at most 8 held, vector entries
  are released in order and a live one only after its grant. A context
  requests while idle and drops its request in the cycle after its first
  beat.

Results
-------

Jobs marked full are unbounded proofs, by ``abc pdr`` or, for
``csr_order_induction``, ``eng_flow_k12`` and ``rob_rows_induction``, by
k-induction. Bounded jobs use
``abc bmc3`` and carry their depth in the task name. With ``smtbmc`` and
yices the reorder buffer and dispatch runs stalled near step 10.

CPU times are the user time of one run of the job in this tree (elaboration
included), measured while the machine ran at a load of 50 to 65 on its 8
cores, so wall times of that run were 10 to 20 times longer and are not
given. A job is single-threaded, so its CPU time is close to its wall time
on an idle core.

========================================  ============  ========  =======  ============  ========
job (``make formal_<job>``)               unit          engine    depth    result        CPU
========================================  ============  ========  =======  ============  ========
``pen_qam4``                              ``jsd_pen``   pdr       full     pass          1,878 s
``pen_bmc20_qam16``                       ``jsd_pen``   bmc3      20       pass          1,286 s
``pen_bmc12_mixed``                       ``jsd_pen``   bmc3      12       pass          see below
``pen_bmc20_mixed`` (not in CI)           ``jsd_pen``   bmc3      20       not finished
``llr_bmc12``                             ``jsd_llr``   bmc3      12       pass          72 s
``rob_bmc16``                             ``jsd_rob``   bmc3      16       pass          about 4 min
``rob_rows_induction``                    ``jsd_rob``   smtbmc    full     pass          see below
``disp_bmc18``                            ``jsd_disp``  bmc3      18       pass          168 s
``disp_bmc18_two``                        ``jsd_disp``  bmc3      18       pass          128 s
``hbuf_bmc15``                            ``jsd_hbuf``  bmc3      15       pass          61 s
``csr_bmc28``                             ``jsd_csr``   bmc3      28       pass          106 s
``csr_order_induction``                   ``jsd_csr``   smtbmc    full     pass          see below
``eng_flow_k12``                          ``jsd_eng``   smtbmc    full     pass          see below
``pen_bmc24_qam4`` (not in CI)            ``jsd_pen``   bmc3      24       pass          1,985 s
``pen_qam16`` (not in CI)                 ``jsd_pen``   pdr       full     undecided
``pen_mixed`` (not in CI)                 ``jsd_pen``   pdr       full     undecided
``llr_qam4`` (not in CI)                  ``jsd_llr``   pdr       full     undecided
``csr_order`` (not in CI)                 ``jsd_csr``   pdr       full     undecided
``csr_status`` (not in CI)                ``jsd_csr``   pdr       full     undecided
``csr_status_given_order`` (not in CI)    ``jsd_csr``   pdr       full     pass          see below
``hbuf_reach`` (not in CI)                ``jsd_hbuf``  smtbmc    15       reached       20 s
========================================  ============  ========  =======  ============  ========

The ``pen`` tasks cover codes 1 (4-QAM), 2 (16-QAM) and a mix of both per
level entry. The ``pen`` jobs and ``eng_flow_k12`` were run again, once
each and up to four at a time, on the enumerator and engine with the
look-ahead, while the
machine ran at a load of 12 to 40 from other work, and their rows give the
CPU of those runs. ``pen_qam4`` passed in 2,351 s of wall time and
``pen_bmc20_qam16`` in 1,721 s. ``pen_bmc24_qam4``, which runs by name,
passed in 2,248 s. It holds five visits of one context, four of them with a
probe. ``pen_bmc20_mixed`` had not finished when these notes were written:
its bounded check had passed 18 of its 20 steps after 2,376 s, with each
step taking about 10 minutes, so its result on the look-ahead enumerator is
open and counts as a failure until a run passes. CI runs mixed orders as
``pen_bmc12_mixed`` instead, which passed in 553 s of wall time on the
look-ahead enumerator while the machine ran the CI checks and two layouts. ``pen_qam4`` is now the
longest job of ``make formal`` at about 31 minutes of CPU, within its sby
limit of an hour. Its proof before the look-ahead, with the outcome applied
in the cycle of the selection, took 62 s.

``llr_bmc12`` has free 24-bit metrics and clips with codes 1 and 2 on the
two levels. ``csr_order`` and ``csr_status`` were stopped undecided after
about a minute of CPU each, past frame 170 and frame 60 of ``abc pdr``.

``csr_order_induction`` is a k-induction of length 3 (smtbmc with yices)
and ``csr_status_given_order`` an ``abc pdr`` proof, both unbounded, so
they cover the wrap of the ring indices. They were run one at a time on
this tree while the machine ran at a load of 60 to 80, and only their
wall times were taken: 265 s for ``csr_order_induction`` and 2,239 s for
``csr_status_given_order`` (1,600 s of that in PDR). The second does not fit
the time of CI and runs by name. On a copy of ``jsd_csr`` that refuses a
doorbell leaving exactly 64 entries rung, ``csr_order_induction`` failed in
its base case at step 2 on ``a_csr_doorbell``.

The two ``hbuf`` rows are from runs with the Q^H requests in the slot
checker and its environment, taken one at a time at a load of about 20,
with 70 s of wall time for ``hbuf_bmc15`` and 27 s for ``hbuf_reach``.

``make formal`` runs every job of the table not marked "not in CI". One
run with ``JOBS=8`` passed every job in 1,678 s of wall time and 1,044 s of
CPU, while the machine ran at a load of 35 to 77 from other work. On an idle
machine its wall time is about that of its longest job plus the share of
the cores that the others take, so we expect about 5 minutes on 8 cores and
about 10 minutes on 2. These two figures are estimates from the CPU times,
because no run on an idle machine was made. A later run of
``make formal JOBS=2``, with ``csr_order_induction`` added, passed every job
in 58 minutes of wall time, while the machine ran at a load of 45 to 80.
Its jobs took 288 s (``csr_order_induction``) to 1,114 s
(the enumerator's bounded job at 16-QAM, then of depth 10) of wall time
each. These runs predate ``eng_flow_k12`` and the look-ahead, and no run of
the whole target has been made since. With the look-ahead, ``pen_qam4``
alone takes about 31 minutes of CPU, so the target no longer fits the half
hour that CI aims at.

The bounded depths are short against the sizes of the units, so we rely on
the simulation mirrors for the deep states:

* In 12 cycles only a few visits of each context of ``jsd_llr`` reach S4,
  so the radius is compared over one or two steps. ``sva_eng`` runs the same
  checker over every visit of the engine unit test.
* In 16 cycles ``jsd_rob`` holds at most about 15 of its 64 entries, so a
  full buffer and tag reuse are not reached. ``sva_rob`` fills all 64.
* In 18 cycles ``jsd_disp`` grants a handful of vectors. With eight idle
  contexts the round-robin arbiter never returns to a context it has just
  granted within that depth, so ``disp_bmc18_two`` lets only two contexts
  request (``CONTEXTS_USED = 2``), which brings a second grant to the same
  context within reach.
* A 16-QAM level of ``jsd_pen`` holds 16 pairs, so it cannot be exhausted
  by the four visits of 20 cycles, and the bounded jobs do not reach the
  completeness property at exhaustion at 16-QAM. ``pen_qam4`` covers it at
  4-QAM.
* In 15 cycles ``jsd_hbuf`` grants, fills and frees a slot and can grant it
  again. ``hbuf_reach`` is the cover that shows this second grant within
  the depth. Reuse across many jobs, full staging and all 64 slots in use
  are left to ``sva_hbuf``.
* In 28 cycles ``jsd_csr`` takes a doorbell, launches one job (a launch
  takes about 22 cycles of descriptor checks and group count), retires it
  and rings its entry again. Ring wrap-around needs 64 retirements and is
  not reached there. ``csr_order_induction`` and ``csr_status_given_order``
  prove the same properties without a bound, with the ring invariants
  above. ``csr_order`` and ``csr_status`` state them without the
  invariants, and neither closed under ``abc pdr``. ``csr_bmc28`` and
  ``sva_csr`` were also run on the retimed register block and passed.

The full proofs of the radius (``llr_qam4``, ``llr_qam16``, ``llr_mixed``,
with leaf metrics and clips below 32 to help the engine) have not closed.
``llr_qam4`` was stopped undecided after about 26 minutes under
``abc pdr``, with one of its four assertions proved, and the other two were
not run. They stay in ``jsd_llr.sby`` and can be run by name, but
``make formal`` does not run them.

The full proofs ``pen_qam16`` and ``pen_mixed`` were run in this tree but
did not finish within the hour of their sby limit under the load above
(``pen_qam16`` had used about 7 minutes of CPU at frame 21 of ``abc pdr``).
They no longer fit the time of CI, so CI runs them as the bounded
``pen_bmc20_qam16`` and ``pen_bmc12_mixed`` instead, and they stay runnable
by name. Neither has been run on the enumerator with the look-ahead.

Engine progress
~~~~~~~~~~~~~~~

``eng_flow_k12`` proves the progress of the engine without a bound on
time, by k-induction of length 12 (smtbmc with bitwuzla) on a cut engine.
The datapath units, the enumerator, the soft output and both RAMs are
black boxes whose outputs are free in every cycle. The engine keeps its
context states, visit counts, issue rotation, stage valids, turn and
prefetch registers, load register, result queue and result buffer, which
is all that the bound depends on, because a context visits at most once
per turn and the budget check reads no datapath value. Every behaviour of
the engine is one of the cut engine, so a property proved on it holds on
the engine. Whether a search descends, finds a leaf or runs out of pairs
is free, so the proof covers every search outcome. The proof model has
1,846 register bits, the checker included.

The checker ``jsd_eng_flow`` follows each vector from its first load beat
in its context, through its capture into the result buffer, to its last
beat in the output register. For each vector it keeps an age, the cycles
since its first load beat that are counted (all but those in which the
result bus refuses a beat or the dispatcher leaves a gap between the load
beats of the vector), and it works out the time left, the counted cycles
until its last result beat if the result bus takes every beat from now on.
Here d is the number of cycles until the next turn of the context, m its
load beats and n its result beats (1 for hard output or a killed job):

===================================  ======================================
where the vector is                  time left
===================================  ======================================
first beat in the load register,     beats still to come + 8 + 4 x budget
or LOAD
ROOT, before its root turn           d + 4 + 4 x (budget - visits)
ROOT after its root turn, SEARCH     d + 4 x (budget - visits)
DONE, place k of the result queue    time of the buffer + the sum of n + 2
                                     over places 0 to k
result buffer                        n + 1 in the cycle after the capture,
                                     then the beats not yet sent
output register                      0
===================================  ======================================

``a_eng_search_time`` bounds age plus time left by 4 x budget + m + 8
while the vector is searched, and ``a_eng_progress`` by 4 x budget + 32
everywhere. Age plus time left never grows from one cycle to the next,
and the state invariants of the table of properties make both bounds
inductive. The age grows in every counted cycle, so a vector that has not
left after 4 x budget + 32 counted cycles breaks ``a_eng_progress``. At Nt
up to 2 every result is one beat, so a vector entering the queue has at most 14
cycles left (2 in the buffer and 3 for each of three results ahead and
its own), which gives 4 x budget + 23 at most.

The proof covers budgets from Nt to 16 and unbounded vectors, kill bits
that rise and fall in any cycle and a result ready that is free. It does
not cover vectors of more than one load or result beat (Nt above
2), which the same invariants check in simulation only.

``make formal_eng_flow_k12`` passed in 299 s of wall time and 242 s of CPU
time, with the machine at a load of 31 to 34 on its 8 cores. Its base case
is a bounded check of 12 steps and its induction step closes at length 12.
It adds one job of about 4 minutes of CPU time to ``make formal``, no
longer than its longest job before. With budgets up to 2 the same job
passed in 65 s, and with budgets up to 1,024 its induction step had not
closed after 8 minutes and was stopped, so the budget range stays at 16.

The engine with the look-ahead keeps the proof unchanged, because the
vectors of the harness leave the ``lookahead`` bit of the load header free
and the probe's compare reads only the black-boxed datapath and soft
output. On that engine the job passed under yices in 1,318 s of wall time
and 626 s of CPU (load 17 to 37), and under bitwuzla in 102 s of wall time
and 85 s of CPU, so the job now uses bitwuzla. ``make formal_eng_flow_k12``
then passed in 71 s. On a copy of that engine whose search is never spent
(the budget check removed, a deliberate test bug), the bitwuzla job passed
its base case and failed its induction step on ``a_eng_progress``,
``a_eng_search_time`` and ``a_eng_visits_in_budget``, as the yices job did
before.

The engine before this proof had a bounded job of depth 46 on the whole
engine and two on the cut engine, none of which finished (the depth-46
job on the cut engine passed 11 steps in 599 s). They are removed.

Reorder buffer rows
~~~~~~~~~~~~~~~~~~~

``rob_rows_induction`` proves without a bound that the reorder buffer
releases every live entry with the parameters that wrote its row 0. The
result rows of an entry are written by the scaling lanes of
``jsd_rob_scale``, which read the entry's parameters for every beat, and
are read by ``jsd_rob_out``, which reads the same parameters again from a
RAM of its own. A hard row sits in row 0 of its entry and holds the index
of each stream below the entry's Nt. The release emits the index
halfwords of the streams below the Nt it reads, so any field of a hard row
at or above the entry's Nt is never emitted as long as both reads return
the same output mode and Nt.

The checker ``jsd_rob_rows`` keeps, for every entry, the output mode and
Nt last written by the parameter stages and the mode and Nt that last
wrote row 0, the latter taken from the parameter read of the scaling
stages and carried along with them. ``a_rob_row_params`` compares the two
when the release reads the parameters of a live entry. The proof needs
the entry window, the release order, the scaling and parameter stages and
the head slot's parameter copy as invariants of their own, all of which
are in the table of properties.

The proof reads the three RAMs of ``jsd_rob`` (row store and both
parameter RAMs) as black boxes whose read data is free. The harness takes
``a_rob_scale_params`` and ``a_rob_out_params`` as assumptions, so a
parameter read returns the mode and Nt last written for its entry and
every other bit is free. In simulation the same two properties are
assertions and check the RAMs. The environment is the one of
``rob_bmc16`` (two engines, one-beat results for Nt up to 2), and the
harness adds invariants that tie its allocation ages and waiting flags to
the entries.

``make formal_rob_rows_induction`` passed in 54 s of wall time, a
k-induction of length 4 (smtbmc with bitwuzla), with the machine at a load
of about 20 on its 8 cores. With yices the induction step at lengths 4 and
10 had not closed after 10 minutes and was stopped. On the same tree
``make formal_rob_bmc16`` passed in 128 s and ``make formal_eng_flow_k12``
in 369 s of wall time. The invariant proves M10 equivalent (see the mutant
equivalence notes).

Simulation
----------

The bind files run in six tests of ``dv/tests/mm.list``. Each reuses a
unit testbench and adds the checkers. All six pass in the default
simulator. ``sva_rob`` (with the row checker) and ``sva_disp`` also pass in Verilator
(``SIM=verilator``), and the others have not been run in Verilator.

====================  ===========================  ==================================
test                  testbench                    checkers
====================  ===========================  ==================================
``sva_eng``           engine unit testbench        ``jsd_pen_check``, ``jsd_llr_check``,
                                                   ``jsd_eng_check``, ``jsd_eng_flow``
                                                   at 4 x budget + 32
``sva_rob``           reorder buffer testbench     ``jsd_rob_check``, ``jsd_rob_rows``
``sva_disp``          dispatch testbench, two      ``jsd_disp_check``
                      contexts in use
``sva_hbuf``          channel store testbench,     ``jsd_hbuf_check``
                      half of the jobs killed
``sva_hbuf_qh_held``  channel store testbench,     ``jsd_hbuf_check``
                      killed group with its Q^H
                      request held
``sva_csr``           register block testbench     ``jsd_csr_check``,
                                                   ``jsd_csr_ring_inv``
====================  ===========================  ==================================

The rule ``sva_eng_lookahead`` runs the same checkers as ``sva_eng`` in the
engine unit testbench on the model's vectors (322 at seed 1, every other
one with ``lookahead`` set), which is where the probe and cut properties
of ``jsd_pen_check`` are exercised in simulation. It is in the mm test
list (``make test TESTS=sva_eng_lookahead``). It passed in the
default simulator on the look-ahead enumerator and engine, and so did
``sva_eng``.

One bind file (``dv/formal/jsd_eng_flow_bind.sv``) places ``jsd_eng_flow``
in every engine. Its allowance is 4 x budget + ``JSD_ENG_FLOW_SLACK``
cycles, a define that defaults to 41, the dispatcher's allowance
(Jungfrau-SD microarchitecture, section Admission). ``sva_eng`` defines it as 32,
the bound proved for small vectors. The progress proof does not read the
bind file. With the default the checker runs in every engine of every
top-level test of both lists and in ``unit_disp_drain``. The testbench of
the stream build reads the bind file as well.

Every top-level test of ``dv/tests/mm.list`` was run with it in the default
simulator and passed, but for the two that are listed as known issues
(``top_rate_r1_2x2`` and ``top_rate_r1_2x2_steady``), which fail on their
rates as before and on no assertion. ``unit_disp_drain`` passes with it in
the default simulator and in Verilator. After the two bind files were made
one, ``sva_eng``, ``unit_disp_drain``, ``top_util_4x4_16`` and
``top_back_to_back`` were run again and passed. A copy of ``sva_eng`` with
the define set to 4 failed on ``a_eng_progress``, which shows that the
define reaches the checker.

In ``sva_eng`` the progress checker sees a mix of budgets, result-bus ready
low a quarter of the time and random load gaps, with vectors of up to two
load beats and two result beats.

To show that the checkers can fail, faults were planted in copies of the
RTL outside the tree (these are deliberate test bugs, not part of the
product):

* ``jsd_pen`` with the next-diagonal rule reduced to ``next = A(i)``: the
  qam4 proof failed with a counterexample of 5 steps, and ``sva_eng``
  failed on the staircase, completeness, next-pair and left-flag
  assertions.
* ``jsd_pen`` with the probe's cut left out of the cut variants of S2
  (the fault of the look-ahead plan review's L1): ``sva_eng_lookahead``
  failed on ``a_pen_s4_next``, ``a_pen_inside_cuts``,
  ``a_pen_staircase_safe``, ``a_pen_visit_is_next`` and ``a_pen_complete``.
* ``jsd_pen`` starting phase Q from the last lo of phase I instead of t
  (the fault of L3): ``sva_eng_lookahead`` failed on ``a_pen_probe``
  among others.
* ``jsd_llr`` with the ML metric replaced by every leaf metric: ``sva_eng``
  failed on the metric, counter-hypothesis and level-radius assertions.
* ``jsd_rob_out`` releasing an entry without waiting for its result:
  ``sva_rob`` failed on ``a_rob_release_complete``.
* ``jsd_rob_prep`` writing Nt + 1 into the scaling parameters and Nt into
  the release's: the reorder buffer testbench passed, because the extra
  level has no lanes and the extra index slot of a hard row is never
  emitted, and ``sva_rob`` failed on ``a_rob_param_copy``,
  ``a_rob_scale_params``, ``a_rob_stage_open``, ``a_rob_row_written`` and
  ``a_rob_row_params``.
* ``jsd_disp`` without the mask on a context just granted: with all eight
  contexts requesting, both the dispatch testbench and ``disp_bmc18``
  passed, because the round-robin arbiter moves on to another idle context.
  With two contexts in use, ``disp_bmc18_two`` failed at step 12 and
  ``sva_disp`` failed, both on ``a_disp_grant_requested``. ``sva_disp``
  therefore runs with two contexts.
* ``jsd_hbuf`` dropping a reference whenever a request waits at the head of
  its skid buffer instead of when it is taken: ``sva_hbuf`` failed on
  ``a_hbuf_ref_not_negative``.
* ``jsd_hbuf`` freeing a slot by its count before its matrix is written
  (the ready term removed): ``sva_hbuf`` failed only on the unit's own
  assertions (``a_no_free_in_flight``, ``a_qout_slot_waiting``), because no
  slot was granted again while the shadow model still held it.
  The proof ``hbuf_bmc15`` on the same copy failed at step 9 on
  ``a_hbuf_grant_free``.
* ``jsd_hbuf`` freeing a slot by its count and its write without waiting
  for the group's Q^H request (``qh_owed_r`` removed from ``ref_free``):
  ``hbuf_bmc15`` failed at step 12 on ``a_hbuf_qh_slot_held``.
  ``sva_hbuf_qh_held`` failed on ``a_hbuf_qh_slot_held`` one cycle before
  ``a_hbuf_grant_free``, and on the unit's own
  ``a_qhreq_waiting_slot_held`` and ``a_qh_pending_slot_held``, and
  ``unit_hbuf_qh_held`` failed on its grant check and its cycle watchdog.
* ``jsd_csr_ring`` launching without a rung entry (the comparison with the
  producer index removed): ``sva_csr`` failed on ``a_csr_launch_rung``.
* ``jsd_csr`` refusing a doorbell that leaves exactly 64 entries rung
  (``<=`` made ``<``): ``sva_csr`` passed, because its testbench never rings
  64 entries. The proof ``csr_bmc28`` on the same copy failed at step 2
  on ``a_csr_doorbell``.
* ``jsd_eng`` with the budget check inverted, so that a bounded search runs
  until its tree is exhausted: ``sva_eng`` failed on ``a_eng_progress``.
* ``jsd_eng`` with the budget check removed (a search is never spent):
  ``eng_flow_k12`` passed its base case of 12 steps, in which no vector
  can be late yet, and its induction step failed on ``a_eng_progress``,
  ``a_eng_search_time`` and ``a_eng_visits_in_budget``, so the job failed
  (undecided). This was run on the engine both before and after its split
  into load, turn and result-queue modules.
* ``jsd_eng_flow`` bound at the top level with a bound of 4 x budget + 12,
  which no 4x4 vector can meet: ``top_util_4x4_16`` failed on
  ``a_eng_progress`` in several engines. With 4 x budget + 32 instead,
  ``top_result_bus_8x8`` passed, because its traffic does not reach four
  six-beat results queued at one engine. ``unit_disp_drain`` builds that
  case.

Open points
-----------

* ``pen_bmc20_mixed`` has not completed a run on the enumerator with the
  look-ahead (see Results). It runs by name only, and CI checks mixed
  orders to depth 12 (``pen_bmc12_mixed``), which holds at most two visits
  of one context.
* No unbounded proof covers the slot ownership of ``jsd_hbuf``.
* The engine progress proof holds at one load beat and one result beat
  (Nt up to 2). Longer vectors and the queue of six-beat results are
  checked in simulation only.
* The row proof of ``jsd_rob`` holds at one-beat results (Nt up to 2).
  Results of several beats, where row 0 is written by the first beat
  before the entry completes, are checked in simulation only
  (``sva_rob``).
* The row proof reads the three RAMs of ``jsd_rob`` as black boxes and
  assumes that a parameter read returns the mode and Nt last written,
  which ``sva_rob`` checks in simulation.
* The engine progress checker, the row checker of ``jsd_rob`` and the ring
  invariants of ``jsd_csr`` read internal signals of their units by name,
  in the proof through ``expose`` or ``connect`` and in simulation through
  the bind files. A change of those names breaks the bind files and the
  proof scripts, and the proof of M10 takes its connections from the row
  proof's script.
* Liveness is proved only for the engine, as the bounded progress above.
  Exactly-once release is proved as no early, duplicate or out-of-order
  release, not as eventual release.
* The slot checker reads four internal signals of ``jsd_hbuf`` by name.
