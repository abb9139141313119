Known issues
============

Each line is a missed target, a feature not built yet, a failing test or a
weakness found by reasoning or review, with its reason. Each figure names
the make target that measured it.

Targets missed
--------------

* Timing at 360 MHz is not met by the full builds in synthesis. ``make
  synth`` on the 1.1 RTL reports -468.9 ps in the mm build and ``make synth
  VARIANT=stream`` -358.6 ps, in every engine, on the path from the S4
  context (``s4_ctx_r``) through the enumerator's state write into
  ``u_pen.level_r`` and ``u_pen.left_r``. With the look-ahead the state
  write picks among four outcomes of the level read at the S4 context. The
  same path meets by +48.1 ps in the engine's own synthesis and by
  +248.1 ps in its layout, which is the timing sign-off. The full run's
  report gives each net a wire that grows with the area of the whole
  netlist, which costs the engine's wide context selects several hundred
  picoseconds against the unit run (Jungfrau-SD implementation, sections
  Synthesis and layout timing, and Release 1.1). Release 1.0 missed by
  -160.6 ps (mm) and -91.3 ps (stream) on other engine paths. The next
  change is to write the level state from the outcome registered in S3
  with one select in S4, which must be written into the engine notes and
  reviewed first, and which changes the timing that the enumerator's
  proofs assume.
* ``jsd_disp`` misses the clock alone in synthesis (``make synth-units
  UNIT=jsd_disp``, as run by ``make pnr``): -75.3 ps in the mm build and
  -185.4 ps in the stream build on the 1.1 RTL (-33.6 ps and -213.7 ps on
  the release 1.0 RTL, at 2 and 5 endpoints), on the path from the
  ``i_rel_tag`` input through the 64-entry cost lookup of the admission
  into ``u_adm.backlog_r``. The mm miss was already there before this
  release (-31.2 ps on the same path). The stream miss grew with the wider backlog that
  charges every end marker of a run. Both layouts meet the path (WC setup
  +127.0 ps and +151.1 ps, ``make pnr``). The fix is to look up the
  released cost one cycle after the tag arrives, which keeps the backlog
  one cycle longer on the safe side. It was found on the release RTL after
  its layout had started and is not made in this release.
* ``jsd_qrd`` misses the clock alone in synthesis by 109.2 ps at 3
  endpoints (``make synth-units UNIT=jsd_qrd`` on the release RTL), in one
  CORDIC column of step 0 (``g_layer[2]``, ``col_r[16]`` to ``col_r[17]``,
  35 cells deep). The previous unit run gave +58.0 ps. Every QR part meets
  the clock in layout, and the QR meets it in both full runs (+103.6 ps
  and +36.3 ps). The path has not been traced further.
* The stream build's full synthesis (``make synth VARIANT=stream``) on the
  release RTL reports -91.3 ps at 324 endpoints, in nine engines on the
  same paths as the mm build and in ``u_disp`` (-91.3 ps from the head's
  record into the release bound of its admission, which meets in layout by
  +151.1 ps at WC). ``u_sif`` and ``u_qrd`` meet the clock in this run.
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

* On the 1.1 RTL only the changed units were laid out and proved again
  (``jsd_eng``, ``jsd_csr``, ``jsd_dma``, ``jsd_sif``, ``jsd_qhy`` and
  ``jsd_disp``, both builds). ``make pnr-netlist``, the top-level test and
  reset check of the routed netlist of the whole top, needs every unit and
  QR part laid out in one call and was not run on the 1.1 RTL. Its last
  pass was on the release 1.0 RTL.
* The engine's clock tree came out at 55.0 ps when built to 40 ps once the
  look-ahead was added, over the 50 ps bound, and is now built to 30 ps
  (33.7 ps in its layout).

* The hold slack at BC is small in several layouts of the release calls:
  0.9 ps in ``jsd_hbuf``, 2.0 to 5.0 ps in QR steps 0 to 2 with the larger
  margin, 1.8 ps in ``jsd_rob`` and 2.1 ps in the QR's top. In ``jsd_hbuf``
  and step 2 these are paths from input ports into macro data pins, whose
  hold time is 50 ps, and they depend on the 30 ps minimum input delay of the SDC. The
  others were not traced.
* ``jsd_qrd`` is laid out by part (its loader, its four column steps and
  the rest of the unit cut out as its top), not whole. The whole unit was
  taken to global routing once, with no negative slack there.
* The engines are laid out and proved with the default ``ENGINE_ID``
  only.
* ``jsd_qrd_load`` misses by 67.2 ps on its norm sum when the QR is
  synthesized with its parts kept as modules (``make qrd-synth``). The
  loader's layout meets that path with +254.7 ps.
* Each macro has one Liberty view, which both corners read, so the macros
  are timed the same at WC and BC.

Proofs
------

* With the look-ahead the enumerator proofs grew much slower.
  ``formal_pen_qam4`` (full proof, in CI) takes about 31 minutes of CPU
  (62 s before) and ``formal_pen_bmc20_qam16`` about 21 minutes.
  ``formal_pen_bmc20_mixed`` did not finish (18 of 20 steps in 2,376 s,
  about 10 minutes per step) and is run only by name, so CI checks mixed
  orders to depth 12 (``formal_pen_bmc12_mixed``), which holds at most two
  visits of one context. ``make formal`` no longer fits the half hour that
  CI aims at, and ``.ci/run`` on a clean clone of the 1.1 tree took 77
  minutes (4,646 s, the formal step about 26 minutes of it), against the
  30-minute aim.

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

``make mutants`` (in CI) kills 31 of the 38 mutants of the mutant table
("Mutants", in ``dv/mutants``), which are deliberate test bugs applied to
copies. M07, M08, M10, M12, M18 and M29 are proved equivalent at their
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
* The reorder buffer reports no release for an end marker, so the
  admission cannot tell when a run of them has left. While an entry is
  ahead of the head, its backlog charges every marker of the run, which
  ``unit_disp_end_run`` checks at the dispatcher's ports (runs of twelve
  bad jobs behind held output; it failed with the earlier charge of three
  markers). With no entry ahead, a run whose charge exceeds the head's
  deadline by itself leaves only the running bound to decide, and the
  bound falls during an output hold. In the stream build such a run (at
  least 25 markers at budget 1, 31 with 96-byte records at budget 8) can
  therefore let a vector leave late if the output is held while the run
  waits. This was found by reasoning, and no test builds it. Closing it
  needs the reorder buffer to report end-marker releases to the dispatcher.
* At the top level, the tests with runs of bad and killed jobs under a
  held output (Jungfrau-SD verification, section Runs of jobs without
  vectors) meet the bound in both builds, but in them a job's first vector
  was never queued behind a run of three or more, so the case has not been
  reached through the block's ports. ``stream_result_bus_hold_end_run_long``
  asks for it and is listed as known.
* The mm build's admission charges no end markers. Its write engine still
  takes a cycle and a write-address queue place for each end chunk, so a
  long run of end markers may be uncharged time there too. This was found
  by reasoning and has not been worked through or tested.
* ``jsd_disp`` was split this release, with its input queue, R request,
  job end and waiting queue moved into ``jsd_disp_intake``. A proof of the
  old dispatcher's synthesized netlist against the new RTL ended
  undecided (the checker paired none of the renamed registers), so the
  split is checked by the dispatcher's unit tests and proofs, the
  top-level tests of both builds and the proofs of the new dispatcher's
  own netlists in ``make pnr``, not by an equivalence proof with the old
  RTL.
* A damaged line in one test's coverage data does not fail ``make
  coverage``, because the merge step accepts it and leaves the figures
  unchanged. A damaged or missing merged report, and a test that left no
  data, do fail it.
* The 300 s limit of a mutant equivalence row includes building its
  model, so on a heavily loaded machine M21 and the M10-scale check can end
  undecided before the proof starts. Such a run fails, and both passed
  when run again on a quieter machine (``make mutants_equiv IDS=...``).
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
