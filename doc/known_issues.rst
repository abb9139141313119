Known issues
============

Each line is a missed target, a feature not built yet, a failing test or a
weakness found by reasoning or review, with its reason. Each figure names
the make target that measured it.

Targets missed
--------------

* Engine utilization in the stream build is 70.8% at the operating point
  (``make test VARIANT=stream TESTS=stream_util_4x4_16``, listed as known).
  The 64-bit input carries 16 beats per 4 vectors at 4x4 reuse 4, so at
  most 0.25 vectors per cycle reach the engines, and the input is now taken
  in every cycle of the window with no stall (a 64-entry y queue in
  ``jsd_sif_in``, 32 before). The mm build reaches the target (94.6%).
  With the look-ahead on, the stream build measures 70.7% (``make test
  VARIANT=stream TESTS=stream_lookahead_util_4x4_16``, listed as known) and
  the mm build 96.5%.
* ``top_rate_r1_2x2`` and ``top_rate_r1_2x2_steady`` (both listed as
  known) measure 0.176 vectors per cycle at 2x2 4-QAM reuse 1 against the
  pass mark of 95% of the QR's nominal rate of one matrix per nt + nr
  cycles (0.2375). At 4x4 the steady window of ``top_rate_r1_4x4_steady``
  reads 0.1250, one matrix per 8 cycles.

Layout
------

* ``make pnr`` of both builds writes about 57 GB under ``build``, since
  the flow keeps every stage of every layout. One call on the current RTL
  failed in the stream build when the disk filled, and passed when run
  again.
* The engine's clock tree came out at 55.0 ps when built to 40 ps once the
  look-ahead was added, over the 50 ps bound, and is now built to 30 ps
  (32.3 ps in both builds in ``make pnr``).
* The hold slack at BC is small in several current layouts (``make
  pnr``): 0.7 ps in ``jsd_hbuf``, 5.6 ps in ``jsd_rob`` and 3.5 to 7.3 ps
  in QR steps 0 to 2 and the QR top. In ``jsd_hbuf`` and ``jsd_rob`` these
  were paths from a register into the data pins of a macro, whose hold
  time is 50 ps, in earlier layouts. The paths of this run were not
  traced.
* ``jsd_qrd`` is laid out by part (its loader, its four column steps and
  the rest of the unit cut out as its top), not whole. The whole unit was
  taken to global routing once, with no negative slack there.
* The engines are laid out and proved with the default ``ENGINE_ID``
  only.
* With its parts kept as modules (``make qrd-synth``) the QR meets the
  clock in synthesis by only 48.2 ps, in the header queue of step 3, and
  alone and flat (``make synth-units UNIT=jsd_qrd``) by 57.4 ps, on the
  active flag of a lane at the head of a 28-bit carry chain in a layer of
  step 0. The carry chains of the layers are still ripples of full adders,
  which the change of the norm sums did not touch.
* Each macro has one Liberty view, which both corners read, so the macros
  are timed the same at WC and BC.

Proofs
------

* The enumerator proofs are slow. On the RTL with the carried state write
  ``formal_pen_qam4`` (full proof, in CI) took 1,644 s of process time,
  ``formal_pen_bmc20_qam16`` 1,279 s and ``formal_pen_bmc12_mixed`` 383 s
  (1,538, 1,307 and 456 s in the 1.1 CI run), all passing. Their proof file
  gives each one hour of wall time, which also counts building the model,
  so on a heavily loaded machine they time out (and fail) before the
  proof ends. The mutant miters now build their models outside their
  limit, and the proofs of ``make formal`` do not yet. They still run the enumerator at its
  full size (four contexts, eight levels, 64 mask positions). Size
  parameters of ``jsd_pen`` (contexts, levels, mask positions) are in the
  RTL, but a harness at the sizes that the requirements name (Nt up to 2,
  4- and 16-QAM) has not been landed, so the proofs are not yet cheaper.
  ``formal_pen_bmc20_mixed`` did not finish and is run only by name, so CI
  checks mixed orders to depth 12, which holds at most two visits of one
  context. ``.ci/run`` took 57 minutes (3,427 s) on a clean clone of the
  current RTL with an empty HOME, while ``make pnr`` shared the machine
  for all of it, and 40 minutes (2,399 s) in the run before, when layouts
  shared it for part of it, against the 30-minute aim. A run of the CI targets side by
  side was tried and not kept (Jungfrau-SD verification, section CI run).
* The precondition of the enumerator's state write (no entry of the
  visited level and no clear of its context between its S1 and S4, and the
  outcome ports equal to the S1 inputs three cycles late) is checked only
  in simulation (``a_no_write_in_flight``, ``a_upd_from_s1``,
  ``a_one_stage_per_ctx``, ``a_load_to_waiting_ctx``). The pen proofs
  assume it, and the engine proof keeps ``jsd_pen`` as a black box.

* The engine progress proof (``make formal_eng_flow_k12``, in ``make
  formal``) is a full proof by k-induction, but only at Nt up to 2 (one load
  beat and one result beat) and budgets up to 16, on the engine with its
  datapath, enumerator, soft output and RAMs cut free. With budgets up to
  1,024 its induction step did not close in 8 minutes. Longer vectors and
  the wait behind three six-beat results are checked by the same invariants
  in simulation only.
* The status proof of ``jsd_csr`` that takes the ring invariants as
  assumptions passed in 2,239 s (``make formal_csr_status_given_order``),
  too slow for CI, so CI keeps the depth-28 bounded status proof. The full
  enumerator proofs at 16-QAM and mixed orders exceed the CI budget and run
  as depth-10 bounded proofs there.
* The row proof of ``jsd_rob`` (``make formal_rob_rows_induction``, in
  ``make formal``) is a full proof by k-induction at one-beat results (Nt
  up to 2), with the RAMs cut free and a parameter read assumed to return
  the mode and Nt last written, which ``sva_rob`` checks. Results of several
  beats are checked in simulation only.
* Every equivalence proof but the engine's treats the x of a default
  branch in the RTL as a don't-care, and every proof lets the RTL start in
  any state. ``make pnr-netlist`` runs the top of each build with one
  engine, not twelve.

Mutants
-------

``make mutants`` (in CI) kills 28 of the 35 mutants of the mutant table
("Mutants", in ``dv/mutants``), which are deliberate test bugs applied to
copies. M02 (the admission's table write, which now waits a cycle), M37
(the diagonal cut reset at entry, whose line the enumerator's size
parameters rewrote) and M39 (the probe cut of the old S4 state write, now
a simulation-only reference) left the table because their lines are gone.
No row has been drawn on the new lines of ``jsd_disp_adm`` or on the
carried state write of ``jsd_pen`` yet. M07, M08, M10, M12, M18 and M29 are proved equivalent at their
unit's ports by ``make mutants_equiv``, which passes as a whole, and one
(M21) is waived.

* M21 (``jsd_disp``) changes the reset value of a trace field that the
  specification defines only while its valid is high.
* M10 (``jsd_rob_scale``) is proved equivalent at the ``jsd_rob`` ports
  only in the environment of the row proof (two engines, one-beat results,
  Nt up to 2, the RAMs as black boxes), under the invariant that ``make
  formal_rob_rows_induction`` proves.
* M35 was picked, not drawn, for the S3 copy of the diagonal in
  ``jsd_pen``, with an operator (hold a register) added to the draw script
  for it. ``unit_eng`` kills it, and ``a_up_rank_late`` fires on it in both
  simulators.
* M05 is killed by ``unit_rob_reset_garbage`` only through an assertion
  inside ``jsd_rob_prep``. At the ``jsd_rob`` ports the mutant cannot be
  seen under legal inputs.
* M15, M20, M22 and M27 left the table because their lines are gone
  (Mutants, section Retired rows), and M32 to M34 were drawn later.
* M36 to M42 were picked, not drawn, on lines of the look-ahead (the cut
  of the next diagonal, the cut reset at entry, the end of the probe
  phases, the cut in the state write, the probe compare and the probe's
  residual base) and on the leaf decision with the early tie-key compare.
  ``unit_eng`` kills each of them.

Weaknesses
----------

* ``jsd_pen`` is the least covered unit (233 of 240 lines and 76 of 78
  branches in ``make coverage``). Its missed lines and
  branches have not been read yet, so none is reached by a new test or
  excluded with a reason. The old S4 state write now stands in ``jsd_pen``
  as a simulation-only reference under ``ifndef SYNTHESIS``, which the
  coverage build counts as RTL lines.
* At a budget of 32 the look-ahead spends the budget on other pairs, so
  its LLRs differ from those of the plain search. On the model's figure
  run (``make lookahead-figures``) the share of unclipped LLRs within
  1 LSB of the floating-point reference at budget 32 fell from 46.04% to
  45.69% at 4x4 16-QAM (by at most 0.53 points at any SNR) and rose from
  62.97% to 63.05% at 3x3 64-QAM. The 99% target is set at an unbounded
  budget, where the look-ahead changes no result.
* ``jsd_llr`` compares the tie keys in S3 on the key that S4 would read,
  which holds because a context issues every fourth cycle with no stall
  and a context start never meets a visit in flight
  (``a_key_less_current`` checks it in simulation). A stall or a hold of
  the issue rotation would need this looked at again.

* Verilator 5.052 evaluates a ``disable iff`` with the value of its
  condition before the clock edge, where the standard takes its value after
  the edge's updates. An assertion whose reset is a registered copy of the
  reset input, and whose operands ``jsd_top`` gates with the input itself,
  must not rely on ``disable iff`` to excuse the first edge in reset.
  ``a_input_held`` of ``jsd_sif_in`` fired in the coverage build of
  ``stream_reset_ring_access`` for this reason, and now judges the hold one
  edge late from registered values (``unit_sif_reset`` builds the case).
* ``top_rate_r1_4x4`` and ``top_rate_r1_4x4_steady`` fail in ``make
  coverage`` (listed in ``dv/cov/known.txt``), because their rate checks
  are sized for the 12 engines of the shipped build and the coverage build
  has 2. Both pass in ``make test``.
* The dispatcher's load and drain allowance is 41 cycles, the worst case
  worked out by hand for one engine whose result bus takes every beat
  (three six-beat results queued ahead at 8x8 4096-QAM soft output).
  ``unit_disp_drain`` builds that case and reaches exactly 41. When the
  output refuses beats, the allowance relies on the result bus not being
  oversubscribed, which no proof bounds. The ``result_bus_hold`` tests of
  both lists hold the output off in stretches of 8 to 16,384 cycles at 8x8
  4096-QAM LLR with budgets 8 to 1024, and check the bound for every vector
  whose window holds no held cycle (Jungfrau-SD verification, section
  Output held in stretches). Both builds meet it there, with at most 79 of
  96 cycles at budget 8 in the mm build and 95 in the stream build.
* A run of end markers can stand ahead of a job's first vector only at the
  dispatcher's ports. The reorder buffer now reports each end marker's
  release and the admission counts every marker as an item of its own, and
  ``unit_disp_end_hold`` (stream) and ``unit_disp_end_hold_mm`` build a run
  of 60 behind a held output: the vector behind it leaves in 33 and 63
  cycles against the bound of 68 (81 and 91 before the report). At the top
  level a run of three or more jobs without vectors never stands ahead of a
  first vector in either build, because the mover launches no job while
  one is four jobs behind, so the first vector behind such a run is
  dispatched only after the job before the run has sent its last output
  beat. ``stream_result_bus_hold_end_run_long`` and
  ``top_result_bus_hold_end_run_long`` ask for a run of 25 or more still
  inside the block ahead of a first vector with no vector ahead (cover
  point ``end_run_open``, 0 of 25 in both) and are listed as known for that
  reason. Every vector of both with no held cycle in its window met its
  bound (at most 94 of 96 cycles at budget 8 and 32 of 68 at budget 1).
* The mm admission charges an end marker one cycle in its running release
  bound and the whole chunk (4/3 cycle) in its backlog. The whole chunk in
  the bound cost one of the 48 vectors in flight in ``top_result_bus_8x8``,
  and the one-cycle charge was reviewed by reading the write engine (Design
  review, section Admission release pipeline, row AR3). No test builds the
  case of three unreleased markers ahead of a head, which is the most the
  block allows.
* The full builds meet the clock in synthesis by 92.8 ps (mm) and 68.7 ps
  (stream) (``make synth``), and copies of the same engine logic have
  differed by about 150 ps between the twelve engines of one run. Their
  timing rests on structure that synthesis keeps only through the keep and
  ``dont_touch`` marks: the carry-select norm sums of the QR, the copied
  compare bits of the engine's S4 and the enumerator's level nets of each
  variant. A flow that drops the marks can fold them back into ripple
  chains or shared adders, which missed by up to 160 ps before.
* The estimate product of the engine's slice, now written out as rows and
  a carry-select add, was checked against the product as an operator by 50
  million random inputs in a side-by-side run. An equivalence check of the
  slice against its RTL before the change did not finish in 900 s.
* ``jsd_disp`` was split this release, with its input queue, R request,
  job end and waiting queue moved into ``jsd_disp_intake``. A proof of the
  old dispatcher's synthesized netlist against the new RTL ended
  undecided (the checker paired none of the renamed registers), so the
  split is checked by the dispatcher's unit tests and proofs, the
  top-level tests of both builds and the proofs of the new dispatcher's
  own netlists in ``make pnr``, not by an equivalence proof with the old
  RTL.
* Synthesis and layout time the same paths up to about 550 ps apart, in
  both directions (Jungfrau-SD implementation, section Synthesis and layout
  timing). Both read the same cells and agree without wires. Layout
  is the timing sign-off, and the synthesis targets still fail on a
  negative slack.
* Verilator 5.052 shares the state of a multi-cycle property among the
  copies of a generate loop. Every assertion in a generate loop now reads
  registered values, and a new one must do the same.
* The tests from a random and an all-ones start (``random_*``, ``ones_*``,
  19 entries of both lists) and the coverage runs start the block, not the
  unit testbenches, from such a state. A first reset of one cycle runs from
  a random and an all-ones start (``*_first_reset_short*``, both lists).
  Every register without reset was checked by reading (Design review,
  section Registers without reset), not by a proof. Three are guarded by
  pipeline latency rather than by a reset bit: the exponent store of
  ``jsd_qrd``, the entry parameters of ``jsd_rob`` and the stage copies of
  the issue counter in ``jsd_eng``.
* The testbench tops turn assertions off until the reset input has been
  low at two edges, and one edge later after a one-cycle first reset,
  because the reset copies of ``jsd_top`` take the reset at the first edge
  and the units may hold any state before it. Nothing is checked by
  assertion in those cycles.
* The QR is 490,749 cells (``make synth-units UNIT=jsd_qrd``), 57.9% of its
  size before the QR rework against an aim of half.
* The QR latency back to back is 320 cycles for 4x4 and 973 for 8x8
  (``make test TESTS=qrd_bringup_rate4x4,qrd_bringup_rate8x8``). The y
  buffer covers up to 992 cycles at 8x8 reuse 1, so the margin there is
  small.
* With H idle, the y stream of ``jsd_dma`` can hold all 16 read credits, so
  the first H burst of the next job waits for them. At a fixed read latency
  of 200 cycles, the first H read of a job rung right behind a y-heavy job
  came 208 cycles after its doorbell, against 29 into an idle block
  (``make test TESTS=top_h_wait_behind_y``). The specification does not
  bound this wait, and the test checks a limit derived from the read rates
  (277 cycles).
* The slot-ownership checker of ``jsd_hbuf`` reads four internal signals by
  name, and the ``jsd_csr`` unit testbench never rings 64 entries at once
  (the bounded proof covers that doorbell).
* The engine progress checker and its bind file read engine internals by
  name, so a rename in the engine breaks the proof and the top-level tests.
* The top-level tests run in the simulator with 12 engines and in Verilator
  only in the 2-engine coverage builds.
* The scripts outside the Python model, the stimulus generators and the
  testbench (make files, the synthesis, layout, equivalence, mutant and
  coverage scripts and the test runner) hold 3,975 lines, against an aim of
  about 3,500. Two passes took them from 5,049 lines without dropping a
  check. Most of what remains is the mutant draw's candidate rules and
  operators, which must keep giving the same draws, and the three proof
  methods of the mutant equivalence runner.
* ``jsd_sif`` repeats the port list and some bookkeeping of ``jsd_dma``.
  They have not been factored into shared code.
* ``stream_malformed_all_s70`` releases vectors of a killed job 93 cycles
  after their dispatch at budget 1 (``make test VARIANT=stream
  TESTS=stream_malformed_all_s70``). The specification sets no bound for
  them, and the test passes.
* A group killed before it sent its Q^H request keeps its matrix slot until
  its job end, because nothing else tells ``jsd_hbuf`` that the request
  will never come. After a kill, slots for the next job can therefore free
  later than before. No test measures the delay.
* In the mm build, after an error response in cycle c, the zero-filled last
  beat of the H packer reaches ``jsd_hbuf`` in cycle c+4, the same cycle as
  the kill bit from ``jsd_csr``, so the staging drops it with no margin. A
  register added on either path would send a zero matrix into the QR, which
  would still be freed at the job end and reach no port. Found by reading.
* The kill check of the top-level testbenches covers the ``ABORT`` write and
  AXI error responses. A kill by a malformed stream record is not checked
  for the two-cycle reach, because the specification names no cycle to
  count from for it.
* ``a_jobend_no_qh_waiting`` of ``jsd_hbuf`` has not been seen to fail on a
  planted fault.
* The scenario generator takes a stream output ``ready_low`` above 25%,
  where the output path accepts data less often than the latency bound
  assumes, yet the trace check still applies the bound. Random kill runs at
  60% and 90% failed on it.
