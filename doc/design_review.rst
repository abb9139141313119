Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later on the same terms. Each
row below is a case that failed on the plan as first written, its severity,
the fix that the design now carries, and the test or run that covers it.
A cover that has not run yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - R1. 4x4 16-QAM at reuse 4 with H and y in one read buffer: a y waiting
       for its group's Q^H holds the next group's H back, so only one matrix
       is ever in the QR and throughput falls to about 0.1 to 0.2 vectors
       per cycle against the 0.34 that 90% utilization needs.
     - high
     - H and y are separate streams with separate buffers and credits. y
       waits in the y buffer of ``jsd_qhy``. H runs ahead by as many groups
       as there are free slots.
     - ``top_util_4x4_16`` measures 94.6% engine utilization at the
       operating point. ``unit_qrd_rate4x4`` keeps several matrices in the
       QR at once at one per 8 cycles.
   * - R2. The same job with one burst per record: H and y of a group sit at
       different addresses, so bursts are 4 beats and 16 outstanding bursts
       hold only 64 beats, 0.32 beat per cycle at 200-cycle latency against
       0.8 needed.
     - high
     - Each stream issues full 16-beat bursts that span records, with its
       own ID and credits, giving about 170 beats in flight.
     - ``unit_dma_rate`` measures 0.95 read beats per cycle at a fixed
       200-cycle latency, all bursts 16 beats. ``top_util_4x4_16`` as
       above.
   * - R3. Per-engine staging: at budget 32 a vector staged behind full
       searches starts at about cycle 132 while the next one, staged on an
       engine with a short search, starts at about 53 and must then wait
       past its bound. Across jobs, a budget-32 vector behind a budget-1024
       or unbounded one waits thousands of cycles.
     - high
     - No staging. The oldest vector goes to the first context that frees,
       and only when no older unreleased vector has a later deadline.
     - The latency-bound checker runs on every vector of every top-level
       test. ``top_back_to_back`` puts a budget-1024 job ahead of a
       budget-32 job. ``a_disp_alloc_in_order`` and
       ``a_disp_grant_in_order`` of ``jsd_disp`` are proved to depth 18
       (``make formal_disp_bmc18``) and run in ``sva_disp``.
   * - R4. nt=2 nr=2 4096-QAM LLR output, budget 2, reuse 16: the output runs
       at about 0.44 to 0.59 vectors per cycle and the ROB fills, so a new
       vector has about 63 records ahead of it, 107 to 143 cycles of output
       against a bound of 72.
     - high
     - ``jsd_disp`` also admits a vector only when the output queued ahead
       of it drains within its window at the assumed output rate.
     - ``top_bound_small_budget`` (2x2 4096-QAM LLR, budget 2, reuse 16,
       25% ready low) passes with a largest latency of 55 cycles against 72.
   * - R5. Jobs A and B in flight, A gets SLVERR: clearing everything loses
       B, and clearing A alone leaves its slot counts and ROB entries stuck,
       so a few errors hang the block.
     - high
     - Errors and abort act per job. Every record carries its ring index,
       killed records pass through and release their resources in order, an
       end-of-job marker frees the rest and retires the job.
     - ``top_err_h_read``, ``top_err_y_read`` and ``top_err_write`` (the
       job after the failing one checked bit-exact), ``top_err_many``
       (twelve failing jobs of eight matrices, past 64 slots, then two good
       jobs) and ``top_abort_full`` (abort with 48 searches in flight).
   * - R6. nt=2 nr=2 4096-QAM hard, unbounded: a small nonzero diagonal
       saturates a fixed-point reciprocal, the slice lands several levels off
       and the staircase removes the ML point.
     - medium
     - The reciprocal is normalized (mantissa and shift) and the slice is
       corrected exactly, so rank order is metric order. A zero diagonal
       makes every level tie, with p0 = 0.
     - ``top_singular`` and ``top_corner_4096`` with unbounded budgets,
       hard decisions checked against the exhaustive search. The engine
       tests ``unit_eng_edge`` and ``eng_bringup_edge`` add zero diagonals.
   * - R7. nt=8 nr=9 passed every listed check, and ``budget=inf`` failed the
       range check under any encoding.
     - high
     - nr must lie in nt to 8, every field is checked against its datapath,
       and 0xFFFF encodes an unbounded budget, exempt from the range check.
     - ``top_bad_<rule>``, one test per rule with a bad descriptor between
       two good jobs, and unbounded jobs in ``top_nt2_unbounded`` and
       ``model_llr_accuracy``.
   * - R8. One 16-QAM level with (1,0) over the level radius: the first mask
       rule kept (1,1), (1,2) and (1,3) alive, spending budget on pairs that
       the staircase removes.
     - medium
     - next[i] = A(i) and A(i-1) with off-grid neighbours alive, in the RTL,
       the model and the proofs.
     - The hand-worked level in ``model_selftest`` and in ``unit_eng``
       and ``sva_eng`` (corner cases of their small set), the simulation
       assertion ``a_removed_not_returned`` of ``jsd_pen``, and
       ``a_pen_staircase_safe`` and ``a_pen_next_pair``, proved in full at
       4-QAM (``make formal_pen_qam4``), to depth 20 at 16-QAM (``make
       formal_pen_bmc20_qam16``) and to depth 12 at mixed orders (``make
       formal_pen_bmc12_mixed``).
   * - R9. The stream build carries at most one 64-bit beat per cycle, 0.25
       vectors per cycle at 4x4 reuse 4, so it can never queue 48 vectors at
       the operating point.
     - medium
     - Utilization is measured on the mm build. The stream build's figure is
       reported beside it as ingress-limited, in the known-issues list.
     - The mm figure comes from ``top_util_4x4_16``. The stream figure,
       70.8% with an input beat taken every cycle, comes from
       ``stream_util_4x4_16`` (a known issue).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - S1. A is killed while some of its matrices are still in staging or in
       the QR. Its end marker passes ``jsd_disp`` and frees its slots, B gets
       slot 5, and A's old matrix then lands in slot 5, so B is detected
       with A's channel and reports success.
     - high
     - The end marker travels on the H path too. ``jsd_hbuf`` frees a
       killed job's slots only after that marker has left ``jsd_qrd``, and
       the job's entry in the reorder buffer, and so its retirement, waits
       for that.
     - ``unit_hbuf_kills`` and ``unit_hbuf_slow_qr`` kill jobs while their
       matrices are in staging or in a slow QR and check that no slot is
       freed early. ``top_err_h_read`` and ``top_err_many`` check the next
       jobs bit-exact.
   * - S2. A killed job retires while write bursts it sent with strobes on
       are still unanswered. Firmware reuses the buffer and the late writes
       land in it.
     - high
     - A killed job retires only after every write burst it issued has its
       response, like a normal job.
     - ``unit_dma_kill`` and ``unit_dma_random_kill`` fail a retirement
       with any write response outstanding. ``top_err_write`` and
       ``top_abort_mid`` run it at the top level.
   * - S3. Stream build: a job aborted mid-input leaves the source still
       sending its beats, so either the next job is killed by the order
       check or its beats are discarded, and the killed job's packet never
       gets TLAST.
     - high
     - Every job's input ends with TLAST, a killed or malformed job's input
       is discarded through it, and a partly sent packet is closed by one
       beat with TKEEP 0 and TLAST.
     - ``stream_abort_input``, ``stream_abort_mid`` and
       ``stream_abort_full`` abort inside a job's input and check that the
       input is taken through ``tlast`` and the next job is bit-exact.
       ``stream_malformed_<kind>``, ``stream_malformed_all`` and
       ``stream_malformed_many`` kill only the malformed job.
       ``stream_null_close`` closes a started packet with a null beat.
       ``unit_sif_malformed`` and ``unit_sif_abort`` check the same rules at
       the data mover's ports.
   * - S4. Reset with 16 read bursts outstanding: the old beats come back
       after reset with the same IDs and are taken as the new job's H and y.
     - high
     - The specification requires the reset to be asserted with the reset
       of the attached AXI path, or the block to be idle (abort, then BUSY
       low) before a reset of the block alone.
     - ``top_reset_mid`` and ``top_reset_full`` reset the block and the
       memory model together in mid-traffic and then check new jobs
       bit-exact. ``unit_dma_reset`` does the same at the unit.
   * - S5. A fixed binary point for the 18-bit R: full-scale 4-QAM columns
       need every bit as integer, while correctly scaled 8x8 4096-QAM
       channels (components about 32) leave R rounded at 2^-7 relative, far
       over the 2^-12 residual target.
     - high
     - Every matrix is normalized by a power of two before the QR (the
       matrix exponent). R and ybar are held at that scale, and the exponent
       goes to the LLR scaling, where it cancels.
     - ``model_selftest`` measures a worst residual of 0.38 x 2^-12 over
       random, full-scale and small-scale (components about 32) channels.
       ``unit_qrd``, ``unit_qrd_s2``, ``unit_qrd_rate4x4``,
       ``unit_qrd_rate8x8`` and ``unit_qrd_reset`` fail on a residual of
       the RTL's own R and Q^H above 2^-12, and measured 2^-13.4.
   * - S6. 8x8 4096-QAM LLR, budget 128, 48 idle contexts: the 48th vector
       is granted at about cycle 141 with 282 output beats ahead, which fit
       its window if draining started at the grant. Nothing can leave before
       the first vector's search ends at 512, so it leaves at about 800,
       past its deadline of 717.
     - high
     - A grant is made only if the latest search end among the vector and
       every older unreleased one, plus the transfer of every unsent result
       up to and including its own, falls within its deadline.
     - ``unit_disp_burst`` runs the directed case and fails any vector
       past its bound. Every vector leaves at least 21 cycles inside its
       bound, while the same test with admission switched off in a copy
       misses by up to 154 cycles.

Landing buffer change
---------------------

The read landing buffer of ``jsd_dma`` was later changed from a fixed
split to shared blocks. Rows L1 to L4 were worked through while the
change was designed. Rows D1 to D6 come from an outside review that
worked on the requirements, the specification and the unit documents
only, without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - L1. 8x8 reuse 1 at a fixed 200-cycle latency with 128 beats per
       stream: H alone keeps at most 8 bursts in flight and reads 0.625 beat
       per cycle, against the 16 bursts that the requirements size for
       that latency.
     - high
     - Shared blocks of one burst, so one stream can hold 16.
     - ``unit_dma_h_rate`` requires 16 H bursts in flight and at least 0.9
       beat per cycle. The 0.625 was measured with the same job on the
       earlier buffer.
   * - L2. One pool of 16 blocks with no reserve: y runs ahead and its
       data waits for the H of its groups. Once y holds every block, no H
       can land and the mover stops.
     - high
     - Each stream can always take 8 blocks. H is read only for groups
       that hold a slot, so its data can always leave, and y keeps its own
       8 blocks to catch up.
     - Not covered: no test drives y to the full pool, so the reserve of
       8 blocks for H is never what lets H land. ``unit_dma_stress`` (one
       slot, 40% ready) and the top-level tests run with y ahead of H.
   * - L3. 8 reserved and 8 shared blocks taken first come: at the start
       of a 4x4 reuse-4 job y takes the shared blocks before H has its
       first groups, then waits, and H stays at 8 blocks until y drains.
       The read rate fell from 0.953 to 0.92.
     - medium
     - A stream that holds 32 unread beats takes no shared block, and a
       busy stream takes one only while it holds no more than the other.
     - ``unit_dma_rate`` requires 0.8 and measures 0.953.
   * - L4. 16 H bursts in flight fill 256 beats, so with any y data
       waiting the H stream can never reach 16 in a buffer of that size.
     - medium
     - The buffer has 24 blocks (384 beats, two more register-file tiles).
     - ``unit_dma_h_rate`` as in L1.
   * - D1. A job is killed with 16 read bursts in flight. If it retired
       before they returned, a reset of the block alone (allowed once
       ``BUSY`` is 0) would land the old beats in the next job's blocks.
     - none in the RTL
     - Each packer ends a killed job only after discarding the last beat
       of every burst its fetcher issued, and the eoj chunk waits for both
       packers, so the job cannot retire with a read in flight. The
       specification now states this in the rule for killed jobs.
     - ``unit_dma_kill_reads`` kills a job with 16 bursts in flight, checks
       that none is left at its retirement, resets the mover alone and
       runs the mixed jobs. Every unit test of the mover checks at each
       retirement that no read burst of the job is in flight.
   * - D2. A job is killed while y is parked 64 groups ahead of an H that
       waits for its slot, with another job behind it. No written rule
       read out the parked y without its H.
     - none in the RTL, document gap
     - A killed job's packers discard its landed and arriving beats
       without waiting for H. The y eoj follows the H eoj of the job and
       no further y record is sent. The microarchitecture note now says so.
     - ``unit_dma_kill_parked`` kills job 0 once y holds 32 unread beats
       and 8 blocks, checks job 1's records and that all 24 blocks are
       free at the end. Every unit test of the mover now checks the free
       mask at its end.
   * - D3. A read error on the last H burst of job 3 returns after the H
       fetcher has moved to job 4. The queue entries of the landing buffer
       hold no job.
     - none in the RTL, document gap
     - The read channel keeps the job of every burst in flight in one FIFO
       per AXI ID and reports the error for the job of the burst. The
       memories note now says where the job is kept.
     - ``unit_dma_rd_err_next`` and ``unit_dma_rd_err_next_y`` return
       SLVERR on the last H (y) beat of job 0 while job 1 is reading and
       require that only job 0 is reported and job 1's records match.
   * - D4. 2x8 4-QAM LLR at reuse 255: H waits for a slot with nothing to
       read, so it is neither idle nor parked, and y stays at its reserve
       of 8 blocks.
     - medium
     - H that waits for a slot grant with all its granted H issued counts
       as idle for the shared blocks. H restarts into its own reserve.
     - ``unit_dma_y_rate`` (16 groups of 255 vectors, the stub store holds
       a slot until its y has left) requires 0.8 beat per cycle of y. It
       measured 0.634 before the fix and 0.892 after.
   * - D5. With H idle, y can hold all 16 AXI read credits, so the first H
       burst of the next job waits up to one read latency for a credit.
     - low, open
     - Not changed. The loss is at most one read latency at the wake-up of
       an idle stream. A cap of 14 bursts per stream would break the 16 H
       bursts that ``unit_dma_h_rate`` requires. The arbitration is now
       stated.
     - ``top_h_wait_behind_y`` measures the wait against a limit derived
       from the read rates: 208 cycles behind a y-heavy job against 29 into
       an idle block, limit 277.
   * - D6. The read-rate table gives no pass mark, sink conditions or
       window, and its second empty-start cap (0.977) does not follow the
       first one's rule.
     - document gap
     - The note gives the marks the tests require, the full-rate sinks,
       the window from the first address to the last beat, and the cap
       0.979.
     - ``unit_dma_rate``, ``unit_dma_h_rate`` and ``unit_dma_y_rate``
       assert these marks.

Sorted QR on shared steps
-------------------------

The QR was later rebuilt on four shared column steps. Its plan went through
the same review, on the requirements, the specification and the unit
document only.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - Q1. nt = nr = 3, columns 0 and 1 equal, column 2 smallest. After the
       first swap stream 1 passes the pivot tracker before stream 0 with an
       equal norm, and a tracker that keeps the first of equal norms picks
       stream 1 where the specification picks stream 0.
     - medium
     - The document states the rule: a column replaces the held one on a
       smaller norm, or on an equal norm with a lower stream index, in the
       loader and in every step. The design compares (norm, stream).
     - ``qrd_bringup_mix`` runs this case and four 4x4 cases with columns
       0 and 1 equal and column 3 smallest, checked against the model.
   * - Q2. H = [[1000, 0], [0, 1000]]. The exponent rule as written (OR of
       abs(v) - 1) takes -1 for every zero component, so E comes out negative
       instead of 5.
     - medium
     - The document gives the OR of max(abs(v), 1) - 1, which is what the
       loader computes, and E = 15 for m of 0 and 1.
     - ``qrd_bringup_mix`` runs real-valued matrices, a zero entry, and m
       of 0, 1, 16384, 16385 and 32768.
   * - Q3. The window of ``top_rate_8x8_r1`` was not placed. Counted from
       the job start it includes about 390 cycles of fill, and 128 matrices
       then need about 4330 cycles against 4096.
     - low
     - The window runs from the 32nd to the 160th dispatch, which leaves
       the fill out, and the document says so.
     - ``top_rate_8x8_r1``. ``qrd_bringup_rate8x8`` measures the QR alone
       over the second half of a back-to-back run.
   * - Q4. 8x8 back to back: step 0 reads four first parts before the first
       is back, so the second buffer of step 0 holds 60 columns, not 45, and
       a first part waits up to about 90 cycles there, beyond the stated
       latency of 450 to 530 cycles.
     - low
     - The document gives four matrices (60 of 64 columns), states the
       latency of an isolated 8x8, and takes the back-to-back latency from
       the measurement. The y-buffer argument is stated for steady state
       with the output ready. The buffers were later sized at 128 columns
       and 16 headers, once the stages held one iteration ("Sorted QR
       (jsd_qrd)", section Cycle budget).
     - ``qrd_bringup_rate8x8`` checks 32 cycles per matrix back to back
       and prints the largest latency, which no test bounds. No test reads
       the buffer occupancy, which is internal.
   * - Q5. Reset one cycle into a second part on step 0: if only counters
       and tags were reset, the ten columns in the layers would still be
       written into the next buffer and into a row store at a freed tag.
     - medium
     - The document states what reset clears: the valid bit of every stage
       and pipeline together with the bank, buffer, queue, room, issue and
       tag state. Data registers are gated by those valid bits.
     - ``qrd_bringup_reset8`` resets with 8x8 second parts in flight, and
       the row and reciprocal tag assertions run in every QR test.

Q^H requests in flight
----------------------

``jsd_qhy`` was later changed from one Q^H request at a time to several in
flight. The change went through an outside review that worked on the
requirements, the specification and the unit documents only. We checked
each case against the RTL. Where the RTL already handled it, the fix is to
the document and a unit test now reaches the case.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - Q1. A killed group whose copy has landed returns its claim at the
       issue stage but never issues a last row, so its copy would stay in
       ``copy_r`` and a later live group would be computed with it.
     - high
     - None needed in the RTL. A killed owner frees a landed copy in the
       cycle it returns its claim. Only the cycle of a live group's last
       row was documented, and the document now states both.
     - ``unit_qhy_kill_landing`` reaches the case and checks every later
       live record against the model, with the claim and copy assertions.
   * - Q2. A drop mark taken by position hits a live group's response when
       the killed group's own response lands in the same cycle, or when a
       group killed before its request returns a claim it never took.
     - high
     - None needed in the RTL. A group killed at the buffer head takes no
       claim and marks nothing, and a response landing in the cycle of the
       mark is dropped directly. The document now says why the mark always
       falls on the group's own response.
     - ``unit_qhy_kill_landing`` kills each job as the store answers it and
       requires both cases to occur. The model comparison and the cycle
       watchdog are the checks.
   * - Q3. An eoj record passed ``jsd_qhy`` while responses of its killed
       groups were still to come. ``jsd_hbuf`` then frees the job's slots,
       and a request left there waits for a slot that is never ready.
     - high
     - The eoj record waits at the issue stage until no marked response is
       outstanding (``a_eoj_after_drops``).
     - ``unit_qhy_kill_flight`` fails on the earlier RTL in all three seeds
       with an eoj ahead of its own requests, and passes now.
   * - Q4. The claim could return before ``copy_r`` frees, and a response
       landing in the cycle of a last row could be lost in the move-up.
     - high
     - None needed in the RTL. The claim returns in the cycle of the last
       row, and such a response goes into ``copy_r`` directly. The
       document now says so.
     - ``unit_qhy_sweep_8x8`` and ``unit_qhy_sweep_2x2`` step the response
       gap from 0 to 12 cycles at reuse 1. The 8x8 run requires a response
       to land in the cycle of a last row. At 2x2 this cannot happen,
       because the stub answers at most every other cycle.
   * - Q5. Two limits were given for requests in flight.
     - low
     - The document gives one: two claimed and two marked, at most four.
       The counter bound in the RTL was lowered from 8 to 4 to match.
     - ``a_claims_bound``, ``a_drops_one_job`` and
       ``a_flight_claimed_or_dropped`` run in every test that contains
       ``jsd_qhy``: the ``unit_qhy`` rows of the mm list (``unit_qhy`` to
       ``unit_qhy_sweep_2x2``) and every top-level test.
   * - Q6. The 4x4 reuse-1 figure (0.129) lies above the QR rate (0.125),
       so its window was not in steady state and did not show the QR at
       8 cycles per matrix.
     - low
     - The document gives each window, the QR rate and the pass mark, and
       no longer claims the QR rate from this run. It states the Q^H round
       trip that the claim rule allows.
     - ``top_rate_r1_4x4_steady`` counts from dispatch 400 and measures
       0.1250 vectors per cycle, one matrix per 8 cycles. No count of QR
       handshakes over the window has been added.

Look-ahead plan
---------------

The look-ahead of the search (the bisecting probe of horizontal visits) was
reviewed once, before any of its design work, against the requirements, the
whole plan and the reference paper. The plan and the specification carry
each fix.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - LA1. One 16-QAM level: the visit of (0,1), the last pair of diagonal
       1, probes (1,1), which is over, so the diagonal cut falls from 2 to 1
       in S4. Diagonal 2 was built in that S4 from masks formed a stage
       earlier with the old cut, so (1,1) stayed alive and was visited two
       turns later. Applying the cuts at the next pick instead could empty
       the rest of a diagonal after S4 had decided that pairs were left.
     - high
     - ``jsd_pen`` forms the step of the visited level in four variants
       (visited pair removed or not, probe cut made or not) in S2, searches
       each in S3, and S4 picks one by the two compares. The current and
       the next diagonal's masks are cleared outside the cuts.
     - ``unit_eng_l1`` (every probe and the visit count of 8 fixed vectors
       against the model), the assertion that every selected pair is alive
       and inside the cuts in ``jsd_pen``, and the visit counts of every
       look-ahead test against the model.
   * - LA2. 3x3 64-QAM, hard, unbounded: a cut made under one root pair
       outlived the entry of its level, and the second entry, under another
       root pair, never searched the subtree of the ML path's pair.
     - high
     - The probe phase, the bounds and the three cuts are reset with the
       staircase at every entry of a level, and only fall within one entry.
     - ``unit_eng_l2`` and ``top_lookahead_3x3_64`` (vectors whose ML path
       crosses a cut of an earlier entry, against the exhaustive search),
       the model self-test's L2 case, and the pen assertion that the cuts
       only fall within one entry.
   * - LA3. 64-QAM with phase D ending at t = 1: one shared lower bound rose
       to 7 in phase I, so phase Q made no probe, although (0,2) over would
       have cut twelve pairs.
     - medium
     - The phase-D result t is kept in its own field, and both axis phases
       start from it.
     - ``unit_eng_l3`` (every probe of 8 fixed vectors against the model)
       and the model self-test's L3 case.

Engine stage split
------------------

The split of a visit across the engine's four stages was reviewed against
the requirements, the specification and the engine document, before its
RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - E1. Any soft-output vector: the λ̄ maximum trees took three compare
       levels behind the context mux in S2 and four in S3, against about
       two adds per stage, and S4 could not take a level, since it already
       holds the Tc add and the compare.
     - high
     - No radius is formed as one value. S2 and S3 reduce each masked set
       to six parts in four compare levels, and S4 compares
       s = T + d_I + d_Q with every part and with λ_ML, one tree each, and
       takes the AND. Saturation is kept exact by the rule that Tc > part
       holds when s > part and part < MAX.
     - ``make synth-units UNIT=jsd_eng`` times every path of ``jsd_llr``.
       ``unit_eng_ties`` runs vectors whose model trace has a metric equal
       to a radius, and vectors whose metrics saturate at MAX against λ̄ of
       MAX.
   * - E2. nt = 2, 4-QAM, R = diag(1000, 1000), ybar = 1000 + 1000i: if the
       level above kept its state on a finished diagonal, its next pair
       (1,0) was prepared from a state that S4 never advanced, and the
       following visit at that level read the old diagonal again, so pairs
       were visited twice and later LLRs differed under a budget.
     - high
     - A level's stored state is always on the diagonal of its next pair:
       S4 writes the staircase step in the same write as the outcome. The
       enumerator already did this, and the document now states it.
     - ``unit_eng_review`` runs this case hard and soft with budgets 6, 10,
       14 and unbounded, and vectors whose trace climbs two levels onto a
       new diagonal. ``unit_eng_backtrack`` as below.
   * - E3. 8x8 4096-QAM soft, four contexts of one engine ending in four
       consecutive cycles: the fourth context waited for three drains of
       six beats and retried only at its own turns, so its last beat left
       about 31 cycles after its end, which the document did not count.
     - medium
     - Contexts that find the buffer busy queue in the order of their ends,
       and the buffer takes the oldest in the cycle it frees. The document
       gives the worst case, 4 (n + 2) + 1 cycles from the end turn, and
       says that the dispatcher's 32-cycle allowance does not cover it. The
       allowance is now 41 cycles, which covers the queue (29 cycles after
       the end turn with three six-beat results ahead).
     - ``unit_eng_drain`` loads 8x8 4096-QAM soft vectors of equal budget
       back to back and fails any vector whose first beat comes later than
       the figure allows. ``unit_disp_drain`` builds the four-context case
       against the dispatcher's allowance and fails on the old 32 cycles.
   * - E4. A kill raised in the cycle before the end turn, while in DONE,
       in LOAD or in ROOT, or as a one-cycle pulse: the document did not
       say which beat results.
     - medium
     - The document defines the kill bits as levels held until the job
       retires, a kill seen in S1 ends the vector with a killed beat
       whatever else ends it, a kill in LOAD ends the vector at its root
       turn, and the killed flag of a result is taken when it is copied.
     - ``unit_eng_kill`` (kills at random times from the first beat on,
       including LOAD, ROOT and DONE) and ``unit_eng_kill_mid`` (kills in
       S2 to S4 of a visit, which must give a killed beat).
   * - E5. nt = 2, 4-QAM soft, C = 100: if the masks covered all 96 flops,
       the unused positions, clipped to λ_ML + C, would raise the level
       radius above the real λ̄ and keep pairs that the specification
       removes.
     - medium
     - Both masks hold only bits below b of levels 1 to nt, as the document
       now states.
     - ``unit_eng_masks`` runs 8x8 vectors and 4-QAM soft vectors with a
       pair between the real radius and λ_ML + C in one context, one after
       the other.
   * - E6. The child u sums 16 operands, which take six levels of full
       adders, not five.
     - low
     - The figure is corrected.
     - ``make synth-units UNIT=jsd_eng``.


Engine timing changes
---------------------

The recoding of the enumerator's cursor as a limit and the move of the
quadrature rank of the pair above from S2 to S3 were reviewed against the
requirements, the specification and the engine document, before the move
was written in RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - E7. Nt = 1, 4096-QAM hard, c = 1, ybar = 307, budget 256: the
       staircase step reaches diagonal 64 at visit 129. A limit held in 6
       bits wraps to 0, the open mask is empty while the pairs-left flag
       is set, and an undefined pair is taken. A stored i - 1 for i = 0
       would revisit (0,0) forever.
     - medium
     - The document gives the limit as 7 bits (0 to 126) and states that
       every visit with no alive pair below i, including each with i = 0,
       takes the staircase step. The RTL holds the limit in 7 bits, and
       ``jsd_pen`` asserts that every level with pairs left has an open
       position.
     - ``unit_eng_limit`` runs this case and a zero diagonal with ybar 0
       (4096 visits unbounded), hard and soft, against the model.
   * - E8. The checker and formal harness of ``jsd_pen`` read the rank of
       the selection cycle, not the S3 rank that the engine uses, so a
       fault in the S3 copy of the diagonal (the pair (0,1) of level 2
       taken as (0,0) again at Nt = 2, 4-QAM) would pass the proof.
     - medium
     - The engine asserts that the S3 rank of the pair above equals the
       rank of the selection cycle whenever a level above has pairs left
       (``a_up_rank_late``). The document names the selection-cycle output
       and its use.
     - ``sva_eng`` and every engine unit test run the assertion. Mutant
       M35 holds the S3 copy of the diagonal, ``unit_eng`` kills it
       (``make mutants``), and
       ``a_up_rank_late`` fires on it in both simulators (probe P6 of
       ``dv/mutants/run.py --probes``).
   * - E9. Soft output, Nt = 2, C = MAX: a leaf with T = 40 replaces x_ML
       of T = 100. If S5 took x_ML and λ_ML as S4 leaves them, the bits that
       differ would keep λ̄ = MAX or get 40, where the specification gives
       100.
     - medium
     - The document states that S4 passes S5 the replace flag, the old
       λ_ML and the bits that differ from the old x_ML, and that S5 reads
       only λ̄. The RTL already worked this way.
     - ``unit_eng_limit`` runs 40 soft vectors whose model trace has a
       later leaf that replaces x_ML at a lower metric, and compares every
       LLR with the model.


Admission release pipeline
--------------------------

The release report of end markers, the charge of every marker as an item of
its own and the one-cycle-late release in the admission of ``jsd_disp``
were reviewed against the requirements and the microarchitecture document,
before the RTL was written (rows AR1 and AR2). The one-cycle charge of an
end marker in the mm release bound was added after the RTL, when the whole
chunk cost one of the 48 vectors in flight in ``top_result_bus_8x8``, and
was reviewed on its own by reading the RTL (row AR3).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - AR1. The reorder buffer is full with 64 items, end markers counted.
       The head leaves in cycle t, its tag is allocated again in t+1, and
       the release is applied only at the end of t+2, so ``entries_r``
       reads 65 in t+2 and ``a_entries_bound`` (at most 64) fails.
     - low
     - ``a_entries_bound`` allows ``ROB_DEPTH`` + 1. A simulation-only
       queue of the charges in allocation order checks ``backlog_r``,
       ``entries_r`` and ``unbounded_count_r`` one cycle behind the
       reports (``a_shadow_backlog``), and the checks on a release moved to
       the registered report.
     - ``top_abort_full`` and ``top_rob_full_unbounded`` fill the reorder
       buffer, and every dispatcher and top-level test runs the
       assertions.
   * - AR2. mm build: the response of a live job's last write burst is
       held, and a run of 60 bad jobs follows. About 37 end chunks would
       pass the response and write-address queues and 23 wait for the
       response, so a budget-1 vector admitted behind them could leave late
       once the hold lasts more than about 35 cycles.
     - none at the top level
     - None in the RTL. A second review found that the case cannot be built
       through the block's ports. The mover launches no job while one is
       four jobs behind, and its write engine's pointer moves only on an end
       chunk, so at most three unreleased end markers are ever ahead of a
       head vector. The launcher also takes about 22 cycles per descriptor,
       so 37 passing markers would need a hold of about 800 cycles. A
       vector dispatched during a hold meets the held stretch, which the
       specification (Ordering and timing) exempts.
     - No test builds it. ``unit_disp_end_hold_mm`` drives 60 markers ahead
       of the head at the dispatcher's ports, which the top level cannot
       do, and charges an end chunk an output slot.
   * - AR3. mm build, with an end marker charged one cycle in the running
       release bound (the backlog keeps the whole chunk). Vector V searches
       up to its budget, bad jobs J2 and J3 follow, and the first vector of
       J4 waits at the head. Runs of markers behind a held write response
       were considered too.
     - none
     - None needed. A bad job's end chunk takes one input cycle and one
       address-issue cycle and no write-data place. A live job's partial
       last beat is already counted in its records' chunks, because regions
       start 16-byte aligned (an unaligned region makes the job bad). At
       most three unreleased markers are ahead of any head, as in AR2. This
       row was reviewed by reading the RTL after the charge was changed.
     - No test builds the three-marker case. ``top_result_bus_8x8`` and
       ``unit_disp_end_hold_mm`` cover the charge in part.

Enumerator state write
----------------------

The move of the enumerator's state write onto the variants carried from S2
was reviewed against the RTL of the engine and the enumerator, the
interface specification, the engine document and the enumerator's proof
files, before the RTL changed. No case was found in which the carried
select writes other than the S4 recomputation. The wording faults found in
the engine document were corrected there, and the check asked for was
added.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - W1. Any look-ahead job: an entry of level k, or a clear of context
       c, landing between the S1 read of a visit of {c, k} (cycle t) and
       its S4 write (t+3) would be undone by a state formed from the S1
       read.
     - none
     - None needed. Both S4 write addresses come from the three-cycle copy
       of the issue counter, and a clear hits only a FREE or LOAD context.
       ``jsd_pen`` asserts ``a_upd_from_s1``, ``a_write_as_recomputed``
       and ``a_no_write_in_flight``.
     - The pen proofs assume this case away. ``sva_eng``,
       ``sva_eng_lookahead`` and every ``unit_eng_*`` test run the
       assertions.

Kill release
------------

Two faults in the way a killed job gives up its work were found after
release 1.1 in top-level runs (rows K1 and K2). The same two patterns, a
count that a kill drops while another request still names its resource
and data of a killed job staged in front of a port, were then looked for
by reading the DMA, the stream input, ``jsd_qhy``, the dispatcher, the
entries of the reorder buffer, the kill paths of the engine and the
register block, and in about 340 random top-level runs with an abort, an
error response or a malformed record. No further case was found. The
scaling stages of the reorder buffer, the enumerator, the soft-output
unit and the QR's internals were not read for them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - K1. A group's Q^H request is still in ``jsd_qhy`` or pending in
       ``jsd_hbuf`` when its job is killed. The killed vectors pop their R
       requests without a read, the count of the slot reaches zero, the
       QR writes the matrix, and the slot is freed and granted to a later
       job while the request still names it. In the stream build at one
       engine the input then stops for good.
     - high
     - Every slot carries a flag that is set at its grant and cleared when
       the store answers the group's Q^H request. A slot is freed by its
       count only with the flag clear. A group killed before it sent its
       request keeps its slot until its job end.
     - ``unit_hbuf_qh_held``, ``sva_hbuf_qh_held``, ``make
       formal_hbuf_bmc15`` (``a_hbuf_qh_slot_held``), ``top_kill_slot``
       and ``stream_kill_slot_one_engine``.
   * - K2. Stream build, output held low. A job's first beat waits at the
       port and its next beat sits in the second entry of the output
       slice when the job is killed. Once the first beat is taken the
       staged data beat is presented, more than two cycles after the
       kill, and a staged ``tlast`` beat ends the packet with no null
       beat.
     - medium
     - ``jsd_sif_out`` has its own two-entry slice. A staged data beat
       whose job is dead when it moves up is presented as the null beat,
       which also closes the packet.
     - ``unit_sif_staged_kill``, ``stream_kill_staged_beat`` and its
       one-engine and random variants, and the kill check of both
       top-level testbenches.

Timing of the full builds
-------------------------

Five pipeline changes were made to meet the clock in the full builds. Each
reviewer was given the requirements, the unit document and the RTL, and
none had taken part in the change. The engine's three changes were
reviewed from their documents before their RTL was committed. For the
split of the next-pair levels the reviewer also found an uncommitted draft
of the RTL in the tree and tested it, besides the plan. The QR's norm sums
and the mover and dispatcher changes were reviewed only after their RTL
had been merged, against the rule that a restructured pipeline is reviewed
before its RTL changes. No fault was found in any of the five, and the
document faults found were corrected.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - T1. Child u in carry-save form (Search engine, section Child u in
       carry-save form): the S3 add must take exactly the registered sum
       and carry, and the child u output of the calculation unit becomes
       combinational.
     - none
     - None needed. The document now says that the output is combinational
       from the S3 registers and feeds only the slice, so no engine port
       changes.
     - The engine's unit and bring-up tests. An equivalence check of the
       calculation unit against its RTL before the change, run once and not
       kept, found them equal. The same check of the slice did not finish,
       and 50 million random products matched.
   * - T2. Turn registers from the S4 compares: a probe compare not gated by
       the probe flag in one of its copies, or a root turn that differs by
       outcome, would pick a wrong turn.
     - none
     - None needed. Every copy is gated, and the root and empty-slot turns
       are forced equal before the selects. The document's copies for the
       state write and the descent were dropped, because a net under
       ``dont_touch`` gets no buffers.
     - ``sva_eng``, ``sva_eng_lookahead`` and the ``unit_eng`` tests. A
       one-off equivalence check of the turn module against its RTL before
       the change.
   * - T3. Split of the next-pair levels: the split rule must equal the
       rank-to-level rule for every rank, p0, direction and order.
     - none
     - None needed. An exhaustive check of all 65,536 cases and a
       side-by-side run of 400,000 cycles at the pen's ports found no
       difference. Four wording points of the document were corrected.
     - The ``unit_eng`` tests and ``make formal_pen_qam4``.
   * - T4. QR norm sums: the carry-select sums must equal the sums as
       operators, modulo their widths, and the downdate's two ones must
       give norm - re^2 - im^2.
     - none
     - None needed. Exhaustive checks at reduced widths and two million
       random inputs at full width found no difference, and an
       equivalence proof of the loader's netlist against the loader's RTL
       before the change passed. The QR document's stale figures of the
       kept build were corrected.
     - ``unit_qrd``, the QR bring-up and rate tests, and ``make qrd-equiv``.
   * - T5. Mover, dispatcher and stream egress: the admission's bound from
       flops must equal the bound before, and the new registers without
       reset must be guarded.
     - none
     - None needed. A side-by-side run of the old and new admission over
       12 million cycles found no difference. The registers added without
       reset were added to the table below.
     - The ``unit_dma``, ``unit_disp`` and ``unit_sif`` tests and
       ``make formal_disp_bmc18``.

Registers without reset
-----------------------

Control state is reset and most datapath registers are not. We read every
module of the block's RTL, the common parts included, and listed each
register or group of registers that has no reset. For each we looked for a
path by which its value, before it is first written after reset, reaches a
control decision, a port while that port's valid is high, or a register that
is reset. The table gives the reset bit that guards every such use. Where no
single bit does, the verdict says what else guards it, and the notes below
the tables give one sentence each. Registers read only by assertions are
left out. RAM contents are covered at the end.

The verdicts are:

* guarded: every use is qualified by the reset bit in the third column;
* latency: the value is always written before it is read, by a fixed
  pipeline order that no bit records;
* hazard: the value can reach control before it is written.

One hazard was found (X1, ``jsd_csr``), and it is fixed. It was shown by a
run of ``jsd_csr`` alone in the simulator, with the reset copy and the port
gating of ``jsd_top`` modelled, and ``unit_csr`` now builds it. No
top-level scenario starts an APB access while the reset input is low or
keeps one up past the end of a reset.

Common parts and top level
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 35 15

   * - Module
     - Register
     - Guarded by
     - Verdict
   * - ``jsd_fifo``
     - ``mem_r``, ``out_data_r``
     - ``count_r``, ``out_count_r``, ``stored_r``
     - guarded
   * - ``jsd_skid``
     - ``out_data_r``, ``skid_data_r``
     - ``out_valid_r``, ``skid_valid_r``
     - guarded
   * - ``jsd_ram_1p``, ``jsd_ram_2p``
     - ``mem_r``, read data register (flop build)
     - the caller's read enable and the valid beside it
     - guarded
   * - ``jsd_top``
     - ``rst_n_r`` and the reset copies of every unit and engine
     - none, they follow ``i_rst_n`` one edge late (note N1)
     - guarded

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 35 15

   * - Module
     - Register
     - Guarded by
     - Verdict
   * - ``jsd_csr``
     - ``addr_r``, ``write_r``, ``whole_r``, ``prod_new_r``
     - ``setup_seen_r``, set by the setup phase that loads them (X1)
     - guarded
   * - ``jsd_csr_ring``
     - ``desc_r``
     - ``state_r`` (loaded in ``L_FETCH``, read from ``L_DIVIDE``)
     - guarded
   * - ``jsd_csr_ring``
     - record sizes, partial products, region sizes, ``bad_r``
     - ``state_r`` (written in ``L_DIVIDE`` to ``L_END``, read after)
     - guarded
   * - ``jsd_csr_ring``
     - ``launch_r``
     - ``launch_valid_r``
     - guarded

Data mover, mm build
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 35 15

   * - Module
     - Register
     - Guarded by
     - Verdict
   * - ``jsd_dma``
     - ``jobs_r``
     - ``job_wr_r``, ``job_rd_r`` (``job_valid``)
     - guarded
   * - ``jsd_dma``
     - ``bus_err_job_r``, ``retire_job_r``
     - ``bus_err_valid_r``, ``retire_valid_r``
     - guarded
   * - ``jsd_dma``
     - ``job_head_r``
     - ``job_wr_r``, ``job_rd_r`` (``job_valid``), written at the launch
       that fills an empty queue or at the pop
     - guarded
   * - ``jsd_dma_hfetch``
     - ``sc_start_r``, ``alloc_words_r``, ``alloc_beats_r``, ``issued_r``,
       ``addr_r``
     - ``active_r`` (loaded while it is low)
     - guarded
   * - ``jsd_dma_hfetch``
     - ``beats_r``, ``whole_r``
     - ``size_ok_r``, ``size_exact_r``
     - guarded
   * - ``jsd_dma_yfetch``
     - ``left_r``, ``addr_r``, ``page_next_r``
     - ``active_r`` (loaded while it is low)
     - guarded
   * - ``jsd_dma_hpack``, ``jsd_dma_ypack``
     - ``buf_r``
     - ``count_r`` and ``rd_ptr_r`` (the words from the read pointer up to
       the count)
     - guarded
   * - ``jsd_dma_hpack``, ``jsd_dma_ypack``
     - ``job_dead_r``
     - ``active_r``, since it is loaded in every cycle and ``active_r``
       rises one cycle after the job's valid
     - guarded
   * - ``jsd_dma_hpack``, ``jsd_dma_ypack``
     - ``left_r``, ``sc_r``, ``group_pos_r``, ``burst_beat_r``,
       ``slot_end_r``, ``cmd_end_r``
     - ``active_r``
     - guarded
   * - ``jsd_dma_rbuf``
     - ``out_data_r``
     - ``out_count_r``
     - guarded
   * - ``jsd_dma_rd``
     - ``arstream_r``, ``araddr_r``, ``arbeats_r``
     - ``arvalid_r``
     - guarded
   * - ``jsd_dma_rd``
     - ``err_job_r``
     - ``err_valid_r``
     - guarded
   * - ``jsd_dma_wr``
     - ``wptr_r``, ``cur_data_r``, ``cur_strb_r``
     - ``fresh_r``
     - guarded
   * - ``jsd_dma_wr``
     - ``baddr_r``
     - ``bcount_r``
     - guarded
   * - ``jsd_dma_wr``
     - ``awcur_r``; ``wdata_r``, ``wstrb_r``, ``wlast_r``
     - ``awvalid_r``; ``wvalid_r``
     - guarded
   * - ``jsd_dma_wr``
     - ``retire_job_r``, ``err_job_r``
     - ``retire_valid_r``, ``err_valid_r``
     - guarded

Data mover, stream build
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 35 15

   * - Module
     - Register
     - Guarded by
     - Verdict
   * - ``jsd_sif``
     - ``jobs_r``; ``bus_err_job_r``
     - job pointers; ``bus_err_valid_r``
     - guarded
   * - ``jsd_sif_alloc``
     - ``sc_start_r``
     - ``active_r``
     - guarded
   * - ``jsd_sif_in``
     - ``job_r``, ``sigma_r``
     - ``active_r`` (loaded while it is low)
     - guarded
   * - ``jsd_sif_in``
     - ``h_last_beat_r``, ``h_odd_r``, ``y_last_beat_r``, ``last_sc_r``,
       ``last_pos_r``, ``y_mask_r``, ``h_beat_r``, ``y_beat_r``, ``sc_r``, ``pos_r``,
       ``slot_end_r``
     - ``active_r`` and ``state_r`` (loaded in ``S_START``)
     - guarded
   * - ``jsd_sif_in``
     - ``half_r``; ``slot_r``; ``ybuf_r``
     - ``h_beat_r``; ``state_r`` (set at the group's H end); ``y_beat_r`` and
       ``y_mask_r``
     - guarded
   * - ``jsd_sif_in``
     - ``hout_r``
     - ``hout_valid_r``
     - guarded
   * - ``jsd_sif_out``
     - ``buf_r``; ``tail_r``, ``stage_r``; ``retire_job_r``
     - ``count_r``, which a dead job clears in the cycle that its bytes
       are written; ``tail_valid_r``, ``stage_valid_r``; ``retire_valid_r``
     - guarded

Channel store and QR
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 35 15

   * - Module
     - Register
     - Guarded by
     - Verdict
   * - ``jsd_hbuf``
     - ``job_r``, ``nt_r``, ``nr_r``, ``refs_r``,
       ``qh_owed_r``
     - ``busy_r``
     - guarded
   * - ``jsd_hbuf``
     - ``exp_r``
     - ``ready_r``, or the killed bit (note N2)
     - guarded
   * - ``jsd_hbuf``
     - ``qin_r``, ``qin_singular_r``
     - ``qin_valid_r``
     - guarded
   * - ``jsd_hbuf_stage``
     - ``out_entry_r``
     - ``out_count_r``
     - guarded
   * - ``jsd_qrd``
     - ``info_r``; ``out_tag_r``
     - ``used_r`` (written at allocation); ``out_valid_r``
     - guarded
   * - ``jsd_qrd``
     - ``exponent_r``
     - none (note N3)
     - latency
   * - ``jsd_qrd_load``
     - ``meta_r``, ``stage_r``, ``mag_r``, ``pos_r``
     - ``loading_r``, ``full_r``, ``place_valid_r``
     - guarded
   * - ``jsd_qrd_load``
     - ``place_*_r``; ``exp_tag_r``, ``exp_r``; ``reserve_cols_r``
     - ``place_valid_r``; ``exp_valid_r``; ``reserve_r``
     - guarded
   * - ``jsd_qrd_load``
     - ``emit_*_r``; ``pipe_r``, ``square_r``, ``partial_r``, ``norm_r``
     - ``emitting_r``; ``pipe_valid_r``
     - guarded
   * - ``jsd_qrd_load``
     - ``min_norm_r``, ``min_stream_r``, ``min_label_r``
     - ``pipe_valid_r`` and the first column of the matrix (note N4)
     - guarded
   * - ``jsd_qrd_step``
     - ``cur_r``, ``cur_buf_r``, ``cur_cols_r``, ``cur_last_r``,
       ``count_r``
     - ``busy_r``
     - guarded
   * - ``jsd_qrd_step``
     - request, read, peel, sum and downdate payload, ``reserve_cols_r``
     - ``req_valid_r``, ``rd_valid_r``, ``peel_valid_r``, ``sum_valid_r``,
       ``down_valid_r``, the reserve bits
     - guarded
   * - ``jsd_qrd_step``
     - ``row_r``
     - ``peel_valid_r`` and the pivot column, which clears it
     - guarded
   * - ``jsd_qrd_step``
     - ``min_norm_r``, ``min_stream_r``, ``min_label_r``
     - ``down_valid_r`` and column k + 1 of the matrix (note N4)
     - guarded
   * - ``jsd_qrd_buf``
     - ``rd_addr_r``; ``release_cols_r``
     - ``rd_en_r``; ``release_r``
     - guarded
   * - ``jsd_qrd_layer``, ``jsd_qrd_recip``
     - every stage register
     - ``valid_r``
     - guarded
   * - ``jsd_qrd_delay``
     - ``line_r``, ``out_r``
     - the valid of the layer or step beside it
     - guarded

Q^H y and dispatch
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 35 15

   * - Module
     - Register
     - Guarded by
     - Verdict
   * - ``jsd_qhy``
     - ``request_slot_r``
     - ``request_valid_r``
     - guarded
   * - ``jsd_qhy``
     - ``hold_tag_r``
     - ``cycle_r`` (read only after a record's first cycle)
     - guarded
   * - ``jsd_qhy``
     - ``copy_r``, ``next_copy_r``
     - ``copy_state_r``, ``next_valid_r``
     - guarded
   * - ``jsd_qhy``
     - ``join_meta_r``, ``join_clip_r``, ``join_ybar_r``
     - ``join_count_r``, ``clip_done_r``, ``ybar_done_r``
     - guarded
   * - ``jsd_qhy_mac``, ``jsd_qhy_clip``
     - every stage register
     - ``valid_r``
     - guarded
   * - ``jsd_disp``
     - ``r_hold_r``
     - ``r_hold_valid_r``
     - guarded
   * - ``jsd_disp``
     - ``alloc_r``, ``alloc_cost3_r``, ``alloc_live_r``
     - ``alloc_valid_r``, ``wait_alloc_done_r``
     - guarded
   * - ``jsd_disp``
     - ``head_vrec_r``, ``head_unbounded_r``, ``head_r_r``, ``head_prep_r``,
       ``head_tag_r``
     - ``head_valid_r``
     - guarded
   * - ``jsd_disp``
     - ``load_r``
     - ``load_valid_r``
     - guarded
   * - ``jsd_disp_adm``
     - ``cost3_r``
     - ``rel_valid_r`` (note N5)
     - guarded
   * - ``jsd_disp_adm``
     - ``rel_tag_r``
     - ``rel_valid_r``
     - guarded
   * - ``jsd_disp_adm``
     - ``alloc_tag_r``, ``alloc_charge3_r``
     - ``alloc_write_r``
     - guarded

Engines
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 35 15

   * - Module
     - Register
     - Guarded by
     - Verdict
   * - ``jsd_eng``
     - ``s2_ctx_r``, ``s3_ctx_r``, ``s4_ctx_r``
     - ``state_r`` while they converge (note N6)
     - latency
   * - ``jsd_eng``
     - ``pre_visits_r``, ``pre_path_r``
     - ``state_r`` (S1 reads them in ``CTX_ROOT`` and ``CTX_SEARCH`` only)
     - guarded
   * - ``jsd_eng``
     - S2 to S4 payload (level, child, pair, rank, directions, diagonal,
       code, parent metric)
     - ``s2_visit_r``, ``s2_root_r`` and their S3 and S4 copies
     - guarded
   * - ``jsd_eng``
     - ``path_r``, ``parent_metric_r``
     - ``state_r`` and the search order (note N7)
     - guarded
   * - ``jsd_eng_load``
     - ``load_*_r``
     - ``load_hit_r``
     - guarded
   * - ``jsd_eng_load``
     - ``hdr_r``, ``code_r``, ``recip_r``, ``ybar_r``, ``diag_r``,
       ``diag_shift_r``, ``r_stage_r``, ``pre_*_r``
     - ``state_r`` (every beat is in before ``CTX_ROOT``)
     - guarded
   * - ``jsd_eng_calc``, ``jsd_eng_slice``
     - every stage register
     - the S2 and S3 valids, ``turn_slice_r``
     - guarded
   * - ``jsd_eng_turn``
     - ``s3_up_*_r``, ``s4_up_*_r``
     - ``s4_visit_r``
     - guarded
   * - ``jsd_eng_turn``
     - ``turn_pair_r``, ``turn_rank_r``
     - ``turn_valid_r``, ``turn_slice_r`` and ``state_r``
     - guarded
   * - ``jsd_eng_out``
     - ``queue_r``; ``cap_*_r``
     - ``queue_count_r``; ``cap_valid_r``
     - guarded
   * - ``jsd_eng_res``
     - result contents and layout, ``last_beat_r``; ``out_r``
     - ``full_r``; ``out_valid_r``
     - guarded
   * - ``jsd_pen``
     - ``level_r``
     - ``left_r`` (note N8)
     - guarded
   * - ``jsd_pen``
     - ``sel_*_r`` and the S2 to S4 payload
     - ``s4_up_found_r`` of the turn; ``s2_valid_r`` to ``s4_valid_r``
     - guarded
   * - ``jsd_llr``
     - ``lml_r``, ``xml_r``, ``key_r``, ``lbar_r``
     - ``state_r`` (set by the context start), ``have_ml_r``
     - guarded
   * - ``jsd_llr``
     - S2 to S5 payload, ``s5_pick_r``
     - ``s2_valid_r`` to ``s5_valid_r``, ``s5_write_r``
     - guarded

Reorder buffer
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 35 15

   * - Module
     - Register
     - Guarded by
     - Verdict
   * - ``jsd_rob``
     - ``entry_eoj_r``, ``entry_bad_r``, ``entry_job_r``, ``entry_sc_r``
     - ``entry_valid_r``
     - guarded
   * - ``jsd_rob``
     - ``entry_nbeats_r``
     - none (note N9)
     - latency
   * - ``jsd_rob_prep``, ``jsd_rob_scale``
     - every stage register
     - the stage valids, ``wr_valid_r``, ``done_valid_r``
     - guarded
   * - ``jsd_rob_scale``
     - ``xml_store_r``
     - ``s1_valid_r`` and the first beat of the engine's result
     - guarded
   * - ``jsd_rob_out``
     - ``read_slot_r``, ``return_*_r``
     - ``reading_r``, ``return_valid_r``
     - guarded
   * - ``jsd_rob_out``
     - ``slot_info_r``, ``slot_rows_r``, ``slot_meta_r``
     - ``slot_count_r``, ``slot_ready_r``
     - guarded
   * - ``jsd_rob_out``
     - ``head_meta_r``
     - ``slot_ready_r`` of the head (note N10)
     - guarded
   * - ``jsd_rob_out``
     - ``out_*_r``; ``rel_tag_r``, ``rel_job_r``, ``rel_sc_r``
     - ``out_valid_r``; ``rel_valid_r``
     - guarded

Notes
~~~~~

* X1. An APB access phase is completed with the address, direction, strobe
  test and doorbell value held in the capture registers, which only a setup
  phase seen through PSEL gated by the reset input loads. With the access
  phase taken on PSEL and PENABLE alone, an access whose setup phase fell
  while ``i_rst_n`` was low, or that was kept up through a whole reset,
  completed at the second edge that samples ``i_rst_n`` high with the
  capture of an earlier access or of the start state. In the run, a read of
  ``ID`` set up in the last reset cycle completed as a write of its PWDATA
  to ``IRQ_ENABLE`` after a write there before the reset, and from a random
  start it was decoded at start-state addresses (unmapped, ring window
  reads and writes). A write of ``CTRL`` kept up through the reset
  completed after it, where the interface specification (Reset behaviour)
  says it never completes. The unit's assertion that an access phase
  follows a setup phase fired in both runs.
  ``jsd_csr`` now takes an access phase only after its own setup phase was
  seen. The reset register ``setup_seen_r`` is set by a setup phase and
  cleared by the reset or the completion, so an access kept up through a
  reset or set up in it never completes. The specification (Reset
  behaviour) states that an access whose setup phase falls in reset never
  completes either. ``unit_csr`` keeps a write up through a reset, which
  the unit sees as an access phase without a setup phase, as it sees one
  set up in reset, and checks that it never completes. It also checks that
  a setup phase at the last edge of the unit's reset, where ``jsd_top``
  already lets PSEL through, completes. The test failed on the earlier RTL
  ("kept access never completes: got 0x1").
* N1. Before the first edge the units see their reset copies in the start
  state and may run for one cycle, but every port handshake is gated by
  ``i_rst_n`` and all state they change is reset at the next edge (see the
  verification notes, section Start state).
* N2. For a slot whose job is killed, ``jsd_hbuf`` answers a Q^H request
  with ``exp_r`` of a slot that may never have been written, and
  ``jsd_qhy`` drops that response or uses it only for killed records.
* N3. The exponent of a tag is written one cycle after the matrix's last
  beat is placed, and the tag can leave only after every row has passed the
  column steps, tens of cycles later, while end markers never read it.
* N4. The minimum searches of the loader and of each column step take the
  first candidate column of a matrix unconditionally in the same stage as
  its valid (``tail.first``, ``cand_first``), and the columns of one matrix
  are never interleaved with another's, so the held minimum is never read
  before it is set for that matrix.
* N5. ``cost3_r`` is read at ``rel_tag_r`` only while ``rel_valid_r`` is
  set, and ``jsd_rob`` reports only entries allocated since reset, whose
  charge the delayed write put there at least two cycles before the read.
  End markers are written there too, but their release takes off
  ``COST_END`` and reads nothing.
* N6. These copies of ``issue_ctx_r`` hold stale or start values when a
  reset ends and are right from the third edge after it, and in those
  cycles every context is ``CTX_FREE`` and no load can arrive, so nothing
  indexed by them is written.
* N7. ``path_r`` is written when a level is left downwards and read only for
  the levels above the visited one, and ``parent_metric_r`` is written when
  a level is entered and read by its visits, so both are always written
  first within the vector.
* N8. A context start clears the context's ``left_r`` bits, an entry writes
  the diagonal, mask, limit and code of the level, and every visit writes
  ``p0``, ``up`` and the probe levels in S4, the first visit from the slice
  of its own S1, before any later turn reads them.
* N9. ``entry_nbeats_r`` and the two parameter RAMs of an entry are written
  four cycles after its allocation, and its first result beat comes after
  its load and search, so they are written first (the same order that the
  mutant M10 relies on).
* N10. ``head_meta_r`` is reloaded at every head drop from the next slot's
  parameters or from the row return that brings them, and by the head
  slot's own first return, so it holds the head's parameters whenever the
  head is ready (``a_head_meta_copy``).

RAM contents are not reset either. Every RAM is read only at addresses that
a valid wrote since reset, with three exceptions: the descriptor ring, which
the interface specification leaves unreset, the Q^H slot of a killed job
(note N2), and an R slot read for a killed job that was not yet written
(allowed by ``a_read_ready_or_killed`` of ``jsd_hbuf``), whose vector the
engine ends at its root turn.
