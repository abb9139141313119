Search engine (jsd_eng)
=======================

Each engine runs the search of the interface specification (sections
"Metric" and "Search") for four vectors at once. The four contexts take
fixed turns on one 4-stage pipeline, so a context issues every fourth cycle
and its next visit sees every effect of the previous one. There is no
forwarding and no hazard between contexts, because each stage holds a
different context. A context without a vector leaves its slot empty.

.. code-block:: text

   load bus --> vector slots (R RAM, diagonals, reciprocals, ybar, codes, header)
                    |
      S1 issue --> S2 residuals --> S3 costs --> S4 decision
        ^  jsd_pen     products      partial      radii, leaf (jsd_llr),
        |  jsd_llr     stack read    sums         stack write, entry
        +----------------- next turn of the context ---+
                                                       |
                               result buffer (jsd_eng_res) --> result bus

Structure
---------

================  ============================================================
module            contents
================  ============================================================
``jsd_eng``       vector slots, R RAM, context states, issue rotation, S1 to
                  S4, stack of partial sums, exact slice
``jsd_eng_calc``  S2 and S3 arithmetic: residuals, interference products,
                  costs, child partial sums and u
``jsd_pen``       per context and level: diagonal, alive mask, cursor, slice
                  and direction, pairs-left flag; next pair; staircase step
``jsd_llr``       per context: x_ML, λ_ML, tie key, λ̄ of every bit; level
                  and candidate radii; leaf update with clipping
``jsd_eng_res``   one result, its beats and lane packing
================  ============================================================

Pipeline
--------

=====  =====================================================================
stage  work
=====  =====================================================================
S1     Deepest level with pairs left (lowest set flag). Next pair from
       ``jsd_pen`` with its zig-zag levels, or on a level's first visit the
       exact slice (below). Stack read of the level's partial sums and R read
       of the level's column. The diagonal and code of the level are
       registered for S2. ``jsd_llr``: bits where the path differs from x_ML.
       Budget and kill checks.
S2     x = 2p - (L-1). Residuals b - c x by shift and add. Interference
       products R[l][k] x for the rows below. ``jsd_llr``: bits where the
       pair differs from x_ML, and the maximum λ̄ of each level over the
       differing bits and over all its bits.
S3     Costs of both residuals (one 15 x 15 square each). Child partial sums
       P - R x, and u = b_child + c_child (L_child - 1) for the child slice.
       ``jsd_llr``: level radius and candidate radius.
S4     Tc = sat(T + d_I + d_Q), the two compares, removal or skip, descent
       (stack write, parent metric, path, level entry, slice estimate) or
       leaf (x_ML, λ_ML and the per-bit compares), and the enumerator step of
       the visited level.
S5     λ̄ of every bit after a leaf, with clipping. This stage overlaps S1 of
       the next turn of the same context, which reads no metric.
=====  =====================================================================

The stack holds, per context and level below ``nt``, the partial sums of
the rows at and below the level before its symbol was chosen. It is a
32 x 420 1R1W RAM (``jsd_ram_2p``, register-file macros) with one read in S1
and at most one write in S4 per cycle. Level ``nt`` reads its partial sums
straight from ybar. The parent metric, the chosen pair and the pending slice
are flops.

R above the diagonal is kept in a 16 x 504 1R1W RAM (``jsd_ram_2p``,
register-file macros). A word holds the columns 2q and 2q+1 of one context,
seven rows each, so the read in S1 returns the column of the visited level in
S2. The load bus brings two rows per beat, and the beat of pair q is the one
that completes columns 2q and 2q+1, so every beat writes exactly one word. The
rows of earlier beats that a later word still needs (rows 0 to 5, 24 elements)
are staged in flops. This relies on the beats of one vector arriving in pair
order with no beat for another context of the engine in between, which the
dispatcher guarantees and the engine asserts. A context is never read while it
is loaded, so the RAM's read-during-write case does not arise.

The diagonal of R stays in flops next to c (L-1), because the exact slice in
S1 needs it in the same cycle as the level is chosen. The root turn also
reads the RAM, which keeps the column data defined for the arithmetic of that
turn.

Slice
~~~~~

The slice of a level is computed when it is entered. In S4 of the parent visit
the estimate p = round(u mant / 2^(shift+1)) is taken from the normalized
reciprocal and clamped to the grid. With u = a + c (L-1) the residual at
level p is u - 2 c p, so the slice is the number of decision bounds c (2p+1)
that u exceeds, clamped to the grid. The estimate is within one level of the slice for every reciprocal that meets the
slot contract. On the level's first visit, S1 compares u with the two bounds
c (2p-1) and c (2p+1) around the estimate, which settles p0 exactly, and the
direction is u >= 2 c p0. A zero diagonal gives p0 = 0 and the direction of
the sign of a. The first visit is always rank (0, 0), so p0 is used directly
and written to ``jsd_pen`` in S4.

Radii and leaf update
~~~~~~~~~~~~~~~~~~~~~

The radii are computed again for every visit from the state of the context,
which only changes in S4 and S5 of its own previous visit. λ̄ is kept per level and
bit (8 x 12 x 24 bits in flops, bits past a level's b masked). The level
radius is the maximum over the levels up to k and the differing bits of the
ancestors, and the candidate radius adds λ_ML and the bits where the pair
differs from x_ML at level k. In hard mode both radii are λ_ML.

A leaf decides in S4 whether it replaces x_ML, updates x_ML and λ_ML there,
and compares every λ̄ with Tc. The clip level min(MAX, λ_ML + C) is formed
from Tc + C and the old λ_ML + C in parallel. S5 then writes every λ̄ at
once. The tie key is the symbol indices in original stream order, 12 bits per
stream, stream 0 most significant.

Contexts
--------

=========  ==================================================================
state      meaning
=========  ==================================================================
FREE       no vector, ``o_ctx_req`` high (low in reset and the cycle after)
LOAD       first load beat taken, waiting for the last
ROOT       loaded; its first turn enters level ``nt`` with parent metric 0
SEARCH     one visit per turn
DONE       search over, waiting for the result buffer
=========  ==================================================================

A search ends at the turn where no level has pairs left, the budget is spent,
or the vector's job is killed. The kill input is registered before S1, so a
kill is seen one cycle after it is raised and ends the vector at its next
turn. The context then frees and requests its next vector. The result is
copied into the result buffer in one cycle, in the cycle after the end is
found, when the last S5 has landed. A killed vector leaves one beat with
``killed`` set and no data. The buffer holds one result. It drains ceil(B/16)
beats for soft output and one for hard output, with the lanes in level-major
order, through an output register. If it is still busy when another context
ends, that context waits in DONE and retries at its next turn.

``o_perf_busy`` is high when the issue slot belongs to a context in ROOT or
SEARCH, and ``o_perf_visit`` when S1 issues a visit.

Cycle accounting
----------------

A vector takes ceil(``nt``/2) load beats, one turn for the root, one turn per
visited pair and one turn to end, so a context holds a vector for
4 (visits + 2) cycles plus the load. The last beat of the result leaves
ceil(B/16) cycles later when the result bus is ready. A budget of 32 costs
at most 136 cycles of search.

``make test TESTS=eng_bringup_rate`` measures issue slots of busy contexts per
visit over 200 vectors of every size, and prints cycles per visit per
context. It reads 4.07 at full load and result-bus rate (seed 8), where the
extra 0.07 is the root turn and the end turn of each vector. The bring-up
tests without kills or reset also check that the busy turns are exactly the
visits plus two per vector.

Verification
------------

The bring-up testbench (``dv/unit/eng_bringup``) loads vectors straight into
one engine and compares every result beat with the transaction-level model.
Cases are lattice vectors (small, mid, full range and edge sizes, with small,
zero and full-scale diagonals and reciprocals anywhere within the contract)
and the model's own channel-based cases. Runs add random load gaps, result
ready low, kills at random times and a reset in mid-traffic. The visit count
of the engine must equal the model's.

Known weaknesses
----------------

* The engine has not been through the project's synthesis and layout
  targets yet. The stage contents above follow the two-add rule except where
  noted here.
* S2 of ``jsd_llr`` holds a 4-to-1 context mux of the 96 λ̄ values and a
  12-input maximum per level, which is the deepest logic of the engine.
* The slice correction in S1 (an 18 x 6 product, an add and a compare) sits
  in front of the pair mux on a level's first visit.
* The engine keeps λ̄ and the result in flops, so it is large. The R RAM
  takes eleven 32-word macros for 16 words, half of each macro unused.
* The R read address comes from the level choice in S1 (lowest level with
  pairs left), which now ends at a macro address pin instead of a flop.
