Jungfrau-SD formal proofs
=========================

We prove with SymbiYosys the properties that random simulation reaches
least often: the staircase of the pair enumerator, the radius, and the
ordering of dispatch and release. Each unit is read by Yosys through its
SystemVerilog frontend with its own assertions left out, and is placed in a
proof harness (``dv/formal/jsd_<unit>_formal.sv``) next to a checker
(``dv/formal/jsd_<unit>_check.sv``). The harness drives the unit's inputs
within the environment that the rest of the block gives it, through
``assume`` statements. The checker holds a shadow model and the assertions.

The checker is written once and used twice. Its assertions are clocked
``assert property`` statements of one expression, which the proof flow
accepts and which run as concurrent assertions in simulation. A bind file
(``dv/formal/jsd_<unit>_bind.sv``) places the same checker, at full size,
inside every instance of the unit in a unit testbench.

Running
-------

``make formal`` runs the ``dv_formal`` rule of ``dv/dv.mk``, which runs
every job of the results table and fails if any proof fails, is left
undecided or runs past its limit of 3600 s. A single job runs as
``make formal_<file>_<task>`` (for example ``make formal_pen_qam16``), with
its log in ``build/formal/<file>_<task>.log`` and the sby work folder beside
it.

Sizes
-----

The proofs run at Nt up to 2 with 4- and 16-QAM, as the requirements ask.

* ``jsd_pen`` and ``jsd_llr`` take the QAM code of each level as an input,
  so the harness constrains the code (1 for 4-QAM, 2 for 16-QAM) and drives
  two contexts and two levels. The other contexts and levels are tied off
  and removed by the frontend.
* ``jsd_rob`` is read with two engines. Results are one beat long, which is
  what Nt up to 2 with 16-QAM gives.
* ``jsd_disp`` is read with two engines of four contexts, all eight
  requesting or only two of them.
* Package sizes (64 reorder-buffer entries, 64 ring entries, 64 PAM levels
  of register width) stay as shipped, because the package is not
  parameterized.

Properties
----------

===================================  =======  ==========================================================
assertion                            unit     property
===================================  =======  ==========================================================
``a_pen_staircase_safe``             pen      a visited pair never lies in the quadrant (i' >= i and
                                              q' >= q) of a pair removed earlier in the same level entry
``a_pen_complete``                   pen      when a level is exhausted, every in-grid pair outside the
                                              removed quadrants has been visited (visits minus removals
                                              equal the count of such pairs)
``a_pen_order``                      pen      visits follow rank sum, then increasing q
``a_pen_next_pair``                  pen      while a level has pairs left, the selected pair is the
                                              lowest q not below the cursor on the diagonal of a
                                              reference model that steps with next[i] = A(i) and A(i-1)
``a_pen_visit_is_next``              pen      every visit is the reference model's next pair
``a_pen_left``                       pen      the levels-left flags equal the reference model's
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
``a_disp_alloc_in_order``            disp     entries are allocated in the order the records arrived
``a_disp_grant_in_order``            disp     live vectors are granted (first load beat) in allocation
                                              order
``a_disp_grant_requested``           disp     a grant goes only to a context that requests and holds no
                                              other vector
``a_disp_load_once``                 disp     a granted vector is loaded once, in consecutive beats to
                                              one context
``a_disp_load_length``               disp     the last beat is beat ceil(nt/2) - 1
``a_disp_shadow_room``               disp     the shadow queues stay within their sizes
===================================  =======  ==========================================================

Every assertion above also runs in simulation under the same name, in the
checker that the bind files place in the unit (see Simulation).

The radius is not a single number per context. The level radius at level k
covers the bits of levels k down to 1 and the relevant bits of the
ancestors, so it rises legitimately when the search backtracks to a higher
level. The property is therefore stated per level and per ancestor path,
which is how "the radius never rises" reads for a depth-first search. It
holds because every counter-hypothesis metric stays at or above the ML
metric, so a bit that becomes relevant when x_ML changes brings in the old
ML metric, which is no larger than any metric already counted.

Environment
-----------

* ``jsd_pen``: the outcome of a visit is applied in the cycle of its
  selection. The engine applies it three cycles later, before the next
  selection of the same context, so the enumerator state seen by a
  selection is the same. A visit is made only to a level with pairs left,
  never to the level entered in the same cycle, and the removal bit is
  free.
* ``jsd_llr``: two contexts, each with one turn in four cycles, a context is
  initialised only with no visit in flight, and a leaf is reported only at
  level 1. Metrics, clip, pairs, ancestor pairs, hard or soft mode and the
  permutation are free within their ranges.
* ``jsd_rob``: allocations and results are held until taken, results come
  for allocated live entries no earlier than 8 cycles after allocation, in
  one beat, at most once each. Kill bits and the output ready are free.
* ``jsd_disp``: records are held until taken with a legal budget, R
  responses come in order for requests that read, job ends are answered,
  reorder-buffer tags are consecutive with at most 8 held, vector entries
  are released in order and a live one only after its grant. A context
  requests while idle and drops its request in the cycle after its first
  beat.

Results
-------

Jobs marked full are unbounded proofs by ``abc pdr``. Bounded jobs use
``abc bmc3`` and carry their depth in the task name. With ``smtbmc`` and
yices the reorder buffer and dispatch runs stalled near step 10.

============================  ============  ==========  =======  ==========
job (``make formal_<job>``)   unit          engine      depth    result
============================  ============  ==========  =======  ==========
``pen_qam4``                  ``jsd_pen``   abc pdr     full     pass
``pen_qam16``                 ``jsd_pen``   abc pdr     full     pass
``pen_mixed``                 ``jsd_pen``   abc pdr     full     pass
``llr_bmc12``                 ``jsd_llr``   abc bmc3    12       pass
``rob_bmc16``                 ``jsd_rob``   abc bmc3    16       pass
``disp_bmc18``                ``jsd_disp``  abc bmc3    18       pass
``disp_bmc18_two``            ``jsd_disp``  abc bmc3    18       pass
``llr_qam4`` (not in CI)      ``jsd_llr``   abc pdr     full     undecided
============================  ============  ==========  =======  ==========

The ``pen`` tasks cover codes 1 (4-QAM), 2 (16-QAM) and a mix of both per
level entry. ``llr_bmc12`` has free 24-bit metrics and clips with codes 1
and 2 on the two levels.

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

The full proofs of the radius (``llr_qam4``, ``llr_qam16``, ``llr_mixed``,
with leaf metrics and clips below 32 to help the engine) have not closed.
``llr_qam4`` was stopped undecided after about 26 minutes under
``abc pdr``, with one of its four assertions proved, and the other two were
not run. They stay in ``jsd_llr.sby`` and can be run by name, but
``make formal`` does not run them.

Simulation
----------

The bind files run in three tests of ``dv/tests/mm.list``. Each reuses a
unit testbench and adds the checkers. All three pass in the default
simulator, and ``sva_rob`` and ``sva_disp`` also pass in Verilator
(``SIM=verilator``). ``sva_eng`` has not been run in Verilator.

============  ===========================  ==================================
test          testbench                    checkers
============  ===========================  ==================================
``sva_eng``   engine unit testbench        ``jsd_pen_check``, ``jsd_llr_check``
``sva_rob``   reorder buffer testbench     ``jsd_rob_check``
``sva_disp``  dispatch testbench, two      ``jsd_disp_check``
              contexts in use
============  ===========================  ==================================

To show that the checkers can fail, faults were planted in copies of the
RTL outside the tree (these are deliberate test bugs, not part of the
product):

* ``jsd_pen`` with the next-diagonal rule reduced to ``next = A(i)``: the
  qam4 proof failed with a counterexample of 5 steps, and ``sva_eng``
  failed on the staircase, completeness, next-pair and left-flag
  assertions.
* ``jsd_llr`` with the ML metric replaced by every leaf metric: ``sva_eng``
  failed on the metric, counter-hypothesis and level-radius assertions.
* ``jsd_rob_out`` releasing an entry without waiting for its result:
  ``sva_rob`` failed on ``a_rob_release_complete``.
* ``jsd_disp`` without the mask on a context just granted: with all eight
  contexts requesting, both the dispatch testbench and ``disp_bmc18``
  passed, because the round-robin arbiter moves on to another idle context.
  With two contexts in use, ``disp_bmc18_two`` failed at step 12 and
  ``sva_disp`` failed, both on ``a_disp_grant_requested``. ``sva_disp``
  therefore runs with two contexts.

Open points
-----------

* ``jsd_csr`` (ring order of retirement, ``CONS_IDX`` never passing
  ``PROD_IDX``) has no proof yet.
* No liveness is proved. Exactly-once release is proved as no early,
  duplicate or out-of-order release, not as eventual release.
