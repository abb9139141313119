Search engine (jsd_eng)
=======================

Each engine runs the search of the interface specification (sections
"Metric" and "Search") for four vectors at once. The four contexts take
fixed turns on one 4-stage pipeline, so a context issues every fourth cycle
and its next visit sees every effect of the previous one. There is no
forwarding and no hazard between contexts, because each stage holds a
different context. A context without a vector leaves its slot empty.

.. code-block:: text

   load bus --> load register --> vector slots (R RAM, diagonals, codes, ybar, header)
                                       |
      S1 issue --> S2 residuals --> S3 costs, slice --> S4 decision
        ^  turn      child sums      estimate           compare, exact slice,
        |  registers pen: update     pen: selection     next pair, leaf (jsd_llr)
        |            llr: maxima     llr: radii             |
        +----------------- turn registers ------------------+
                                                            |
                                 result buffer (jsd_eng_res) --> result bus

Structure
---------

=================  ===========================================================
module             contents
=================  ===========================================================
``jsd_eng``        context states, visit counts, path and parent metrics,
                   issue rotation, kill register, S1 checks, stage registers
                   and probe flags, stack of partial sums, requests
``jsd_eng_load``   load register, vector slots, their prefetch for S1 (the
                   ``lookahead`` bit included), R RAM
``jsd_eng_turn``   S4 decision and probe compare, turn registers, pair above,
                   level, pair and digits of S1, digits of the probe, RAM
                   read address copies
``jsd_eng_calc``   S2 and S3 arithmetic: digit copies and row gates,
                   residuals and costs of the pair and the probe, child
                   partial sums, child u
``jsd_eng_slice``  slice estimate of the child in S3 and S4, and its exact
                   choice in the next S1
``jsd_pen``        per context and level: diagonal, alive mask, limit, code,
                   slice and direction, pairs-left flag, probe phase, bounds
                   and cuts; the probe pair and the candidate next pairs of a
                   visit
``jsd_llr``        per context: x_ML, λ_ML, tie key, λ̄ of every bit; the parts
                   of the two radii; leaf update with clipping
``jsd_eng_out``    result queue and capture into the result buffer
``jsd_eng_res``    one result, its beats and lane packing
=================  ===========================================================

Pipeline
--------

Every stage holds at most about two 24-bit adds. A sum of several terms is
written as one expression, which synthesis builds as one carry-save tree with
a single carry-propagate adder at its end, so it counts as one add however
many terms it has.

=====  ===================================================================
stage  work
=====  ===================================================================
S1     Context checks: state, kill, budget and the pairs-left flag of the
       turn registers. Level, pair and ranks come from the turn registers,
       and on a level's first visit the exact slice is chosen from the
       estimate (below). R RAM and stack read at the level. The pair is
       recoded into signed digits (a 6-bit add). Gates for the rows of S2
       are formed. ``jsd_pen``: the visited level's state and the lowest
       level above it with pairs left, and on a horizontal visit of a
       look-ahead context the stored levels of the probe pair, which are
       recoded into digits like the pair's. ``jsd_llr``: the two radius
       masks.
S2     Residuals of both dimensions, as e, e + 8 and 8 - e (three trees
       per dimension), for the pair and again for the probe from the same
       b and diagonal. Child partial sums P - R[l][k] x of the rows below
       the level (one carry-save tree per component, without its final
       add). Child u (one tree per component, also without its final
       add). ``jsd_pen``: the visited
       level's next state for the four outcomes of the two compares, with
       the probe state after each, and the open
       mask and highest-set search of the level above, which give the
       in-phase rank of its next pair. ``jsd_llr``: λ̄ of
       the context, masked, and the first two levels of both maxima (96 to
       24 values).
S3     Final adds of the child partial sums and their stack write. Rounded
       magnitudes q of the residuals and costs d = q^2 >> 8 (one 15 x 15
       square each, four with the probe's). Final add of the child u, and
       its product with the reciprocal (24 x 9).
       Parent metric T of the level. ``jsd_pen``: open mask and highest-set
       search for the four variants, each followed by the quadrature rank
       of its next pair, and beside them the spans of both dimensions. The
       quadrature rank of the pair above (the diagonal less the in-phase
       rank, a 7-bit subtraction) and its zig-zag levels. The zig-zag
       levels of the next probe pair for both outcomes of the probe.
       ``jsd_llr``: two more levels of both maxima (24 to 6 values), the
       parts of the two radii.
S4     s = T + d_I + d_Q, compared with every part of both radii (one tree
       per part), and Tc = min(s, MAX). The probe's sum compared with every
       part of the level radius in the same way. Slice estimate of the child (a shift
       and a 7-bit increment). Turn registers, picked by the compares from
       the next turns of every outcome, which are formed from registers.
       Path, parent metric and context state by the outcome. ``jsd_pen``:
       zig-zag levels of the four variants' next pairs from registered
       ranks and spans, the level's new state picked from four states
       carried from S2, entry of the child. ``jsd_llr``: leaf decision.
S5     λ̄ of every bit after a leaf, compared with Tc and with the clip
       level at once. This stage overlaps S1 of the next turn of the same
       context, which reads no λ̄.
=====  ===================================================================

The stages come to about two adds as follows.

* S1 reads nothing through a context mux of its own: the slot of the
  context is copied into prefetch registers in the cycle before its turn
  (below). The exact slice takes five compares that share one carry-save
  tree of u (clamped to 25 bits) and the six rows of 2cp. Each compare adds
  its multiple of c as one more carry-save row and ends in a carry chain
  for the sign, split in two halves, the upper one formed for both carries
  in. Written as operators, synthesis built each compare as one ripple
  chain of about 23 full adders, which its report timed up to 70 ps slower
  than its own estimate. A 3-to-1 choice follows the compares. The levels,
  signed digits and Gray codes of the three candidates are formed beside
  the compares, and ``jsd_llr`` compares the Gray code of every candidate
  with x_ML before the choice, so the choice is the last select of each
  path that it starts. The probe's digits are formed from the levels that
  ``jsd_pen`` gives for the probe pair, with the same 6-bit add as the
  pair's, and go only into registers of S2.
* S2: every tree is one carry-propagate add behind at most 16 operands
  (six levels of full adders), and the child partial sums stop before the
  add, as a sum and a carry for S3. The residual is formed three times in
  parallel, as e, e + 8 and 8 - e, so that the magnitude of e plus 8
  costs no second add.
  The residuals are written out as carry-save trees that end in a
  carry-select add of 8-bit blocks, each block above the lowest formed for
  both carries in. Written as operators, synthesis built each of them with
  one ripple chain of up to 30 bits. The child u is the same kind of tree
  and leaves S2 as a sum and a carry, like the child partial sums, because
  its rows start at the R RAM read. The product rows enter each tree first.
  In the residuals b from the stack read joins at the last level, and in
  the child u the rows from registers (c L, -c and the ones of the inverted
  rows) take two levels of their own.
  The probe's residuals are the same three trees per dimension as the
  pair's, behind their own copies of the digits, of the diagonal and of the
  gates of the level row, so the pair's nets carry no more load than
  without the probe. Only the gated rows of the stack read drive one more
  gate per bit.
  The λ̄ maxima take two compare levels behind an AND-OR context select.
  Each compare is formed from two 12-bit halves, a compare and an equality
  each, instead of one 24-bit chain.
* S3: the squares are one tree and one add each, and the partial sums one
  add. The child u takes the carry-select add of 8-bit blocks that it had
  in S2, and the estimate product follows it, so this path holds two adds
  in series, within the budget of the stage. The product is written out as
  nine rows u m_j 2^j, a carry-save tree of four levels and a carry-select
  add of 8-bit blocks, because written as operators its add was one ripple
  chain. The rows take the bits of each 8-bit part of u from their own copy
  of the mantissa. The lowest part of u is ready first, and the highest
  part meets the product rows of the top bits, whose carries come last
  anyway. The maxima take two more compare levels. ``jsd_pen`` forms the
  quadrature rank of the pair above, a 7-bit subtraction, ahead of its
  zig-zag levels. It forms the quadrature rank of the next pair of each
  variant behind its highest-set search, so that chain holds one 7-bit
  subtraction after six select levels. The levels of those pairs are left
  to S4, and S3 forms beside the searches the span of each dimension (the
  number of levels on the nearer side of p0) and the side with more, which
  depend on p0, the direction and the order alone.
* S4: every compare of s with a part is one tree of four operands, and the
  compares are combined by an AND of at most seven terms. Tc is a tree of
  three operands beside them. The probe's compares are the same trees,
  with a copy of T of their own, and run beside the pair's. The next turn
  of every outcome is formed while the compares run, from registers and
  from the zig-zag levels that ``jsd_pen`` forms from its registered ranks
  and spans (per level a 7-bit compare, an increment and a subtraction side
  by side, and one add of 6 bits), and the compares then make only the last three
  selects into the turn registers, with no add behind them (see Next
  pair). The level's new
  state is picked by two of the compares from registers, and S4 reads no
  level state. The estimate's shift and increment are narrow.
* S5: every λ̄ of the context is compared with Tc and with the clip level
  in parallel, and Tc and the old λ_ML are clipped apart, so the new value
  is one select among clipped values and no compare waits for another.

Fan-out
~~~~~~~

Synthesis leaves wide fan-out trees to the layout, and its timing report
times such a net with a wire load per reader, so a select that reaches
hundreds of flops costs several hundred picoseconds there. The engine
therefore keeps such selects out of long paths:

* The slot data that S1 needs (header fields, codes, diagonals, c L, the
  path) is copied from the slot of the context in S4 in the cycle before its
  turn, with that cycle's load beat and descent taken in.
* Rows in S2 are chosen by AND and OR with per-row gates from S1, not by
  muxes on the level.
* Each row of R has its own copy of the digit registers, gated by the row's
  use so that synthesis keeps the copies apart.
* The radius masks are registered once per context, each zero but for the
  visited one, so λ̄ is taken by AND and OR.
* S5 selects the λ̄ of its context, and writes them back, through a one-hot
  copy of the context and of the write enable per level, so that no select
  reaches all 96 values of a context.
* The copies of the issue counter in S2 to S4 carry no reset. With one,
  synthesis proves them equal to the counter and reads every stage from it.
* Registers that are equal by design and split a fan-out carry ``keep``, so
  that synthesis does not join them: the signs of the digits (one copy for
  e and e + 8, one per six bits of the factor for 8 - e, one per product
  and six bits of the factor for the child u, with the signs of the 2v
  terms apart), the diagonal of 8 - e, the row gates of the level per
  component, the half select of the R word per row and component, the
  gates of the child's element of R (one per six bits), the mantissa per
  part of u and dimension, the slice estimate for the candidates, and the
  context select and write enable of S5 per level. The probe has the same
  copies of its digits, its two diagonals and gates of the level row, and
  a copy of T in S4.
* The read addresses of the R RAM and the stack come from their own copies
  of the issue counter and the level, because the macro pins would else
  load the registers that S1 reads (-178 ps in one run).
* The three compares of S4 (the pair against the level and the candidate
  radius, and the probe against the level radius) each end in seven
  compare bits, which carry ``keep``. The turn registers take their AND
  from five copies, one for the level, child and flags of the next turn
  and one for each half of its pair and of its ranks. Synthesis joins
  equal wires under ``keep``, so the copies carry ``dont_touch``, which
  gives each copy gates of its own back to the kept compare bits. A wire
  under ``dont_touch`` gets no buffers, so the enumerator's state write
  and the descent and leaf decisions, which drive many loads, read one
  plain AND of each compare, which synthesis may buffer.
* ``o_perf_busy`` and ``o_perf_visit`` leave through flops, one cycle after
  the issue slot.

Level values in sums
~~~~~~~~~~~~~~~~~~~~

A level value x = 2p - (L-1) is odd and at most 63 in magnitude. With
B = p + 32 - L/2, x = 2B - 63, so the three base-4 digits b_j of B give
x = d_0 + 4 d_1 + 16 d_2 with d_j = 2 b_j - 3 in {-3, -1, 1, 3}. A product
R x is then three shifted terms of R or 3R, and 3R enters the same tree as
R and 2R. No multiplier is built for the interference update. A negative
term is R inverted at its own width and shifted, plus a one at its lowest
place. The ones of a product fall on distinct places and fill one narrow
operand, and no sign reaches the extended bits of a term.

Loop of one context
-------------------

A context issues in cycle t (S1) and reaches S4 in cycle t+3. Its next turn
is in cycle t+4. The context in S4 is the one that issues in the next
cycle, so S4 writes one set of turn registers (level, pair, ranks, pairs
left) that S1 reads in the following cycle. No per-context copy of the next
pair is kept.

=============================  =================  ==============
state of the context           written in         read in
=============================  =================  ==============
turn registers                 S4                 S1 (next cycle)
pen level states, left flags   S4                 S1, S2
stack row k-1                  S3                 S1
path                           S4                 S4 (prefetch), S2
parent metrics                 S4                 S3
x_ML, λ_ML, tie key            S4                 S1, S3, S4
λ̄                              S5                 S2, S5
=============================  =================  ==============

Every read is at least one cycle after the write of the previous turn of
the same context, so the loop closes in four cycles. The one forward is the
prefetch, which copies the path in the cycle of S4 and takes the descent of
that cycle in.
The stack is written in S3, before the outcome is known. This is safe
because during a visit at level k no level below k has pairs left, so row
k-1 is not read until the visit's own S4 enters level k-1. When the outcome
is not a descent, the row is dead, and any later entry of level k-1 comes
from another visit at level k, which writes the row again.

A context in SEARCH always issues in the cycle after its own S4 (a visit or
the root turn), because a turn that does not visit ends the search. The
turn registers are therefore always fresh when S1 uses them, and the engine
asserts that they were written for the issuing context.

Next pair
---------

S4 picks the next turn's level and pair from four cases, in this order:

1. Descent or root turn: the child level with ranks (0, 0), whose levels
   are the exact slice, chosen in S1 of the next turn from the estimate
   that S4 registers.
2. The visited level still has a pair after the outcome: that pair. The
   pen has computed it in S2 and S3 for the four outcomes of the visited
   pair (removed or kept) and the probe (a cut made or not), and the two
   compares pick one. Without a probe the variants of a cut equal the
   others.
3. Otherwise the lowest level above the visited one with pairs left: its
   next pair from its stored state, found in S1 to S3.
4. Otherwise none, and the next turn ends the search.

The choice among the cases waits for the three compares of S4, so it is
made the other way round. From registers alone S4 forms one next turn per
variant v, which is case 2 when the pen found a pair for v and case 3
otherwise, and the turn of case 1. The turn registers of a slot without a
visit (a root turn or an empty slot) take the same value for every outcome.
The compares then pick, with the probe's compare making the last select:

* the visited pair over the level radius: the turn of variant {probe cut
  made, 1};
* the pair under the level radius, and over the candidate radius or at
  level 0: the turn of variant {probe cut made, 0};
* otherwise a descent, case 1.

The pen gives the ranks of every variant from registers formed in S3, and
their levels from those registers in S4. Each variant's two levels are
kept as nets of their own in synthesis, so that no adder is shared among
the variants behind a select that waits for a compare. The compares pass
only selects on their way into the turn registers and the RAM read
address.

A level's stored state is always on the diagonal of its next pair. Its
limit is the highest in-phase rank still to visit on that diagonal, which
is the diagonal less the cursor of the specification, so the open mask is
the alive mask up to the limit and needs no subtraction. The limit has 7
bits and runs from 0 to 126, because the staircase step of a 64-PAM level
reaches diagonal 64 and above. A visit that leaves an alive pair below its
in-phase rank i sets the limit to i - 1, and every other visit, including
each with i = 0, takes the staircase step, so i - 1 is never stored for
i = 0. When an outcome leaves no alive pair at or below the limit, S4
writes the staircase step in the same write: diagonal s+1, its mask, the
limit at s+1, and the pairs-left flag from that mask. This matches the
specification, because the mask of a diagonal cannot change once the
cursor is past its last alive pair. The level above therefore needs only
the open mask and the highest-set search on its stored diagonal, and the
enumerator asserts that every level with pairs left has an open position.

The quadrature rank of the pair above is formed in S3 from registered
copies of its in-phase rank and diagonal. ``jsd_pen`` still gives the rank
of the selection cycle (``o_sel_rank_q``) for its own checker and formal
harness. The checker compares every selection with its model in that
cycle, and the harness takes the ranks of a visit from it in S1 and
returns them with the outcome three cycles later. The engine reads it only
in an assertion that the S3 rank equals it.

The state of the levels above the visited one cannot change between S1 and
S4, since only S4 of the same context writes it. This includes the probe
phase, bounds and cuts of every level. The visited level's state is
likewise fixed from S1 to S4, and the pen's state write relies on it (see
State write under Look-ahead in the enumerator).

A backtrack over several levels needs no extra turn. The levels between
the visited one and the next level up with pairs left have their flags
clear, and the priority pick in S1 passes over them, as the model returns
to a parent without a visit.

A level can have a single pair: when its first pair (0, 0) is over the
level radius, the staircase step leaves diagonal 1 empty and the level is
exhausted after one visit. S4 then takes case 3 or 4 in the same cycle as
it removes the pair.

Radius changes and kills
~~~~~~~~~~~~~~~~~~~~~~~~

A prepared pair depends only on the enumerator's state, never on a radius.
The radii are formed in S1 to S3 of the visit that uses the pair, from λ̄ and
λ_ML as the earlier turns left them. A leaf that lowers λ_ML in S4 and λ̄ in
S5 is therefore seen by the compare of the next turn, also when S4 of the
leaf has just prepared the next pair of level 1 or of a level above.

The kill bits are levels, set from the abort or error until the job
retires. A kill raised in cycle t is registered at t+1 and seen by the first
S1 of the context from t+1 on. A visit already in S2 to S4 completes and
updates the pen, the soft-output state and the turn registers. Nothing
reads them again: the turn registers are read once, by the turn that ends,
and the next load clears the left flags and starts the soft-output state
afresh. The next vector's load reaches the context at least two cycles
after the end turn (the request rises in the cycle after it, and the load
bus is registered), by which time the last S5 has landed.

=====================================  =======================================
kill seen                              effect
=====================================  =======================================
in LOAD                                the remaining beats are taken, and the
                                       root turn ends the vector
in S1 of a ROOT or SEARCH turn         the turn ends the vector, also when the
                                       budget or the pairs end in it
in DONE, before the result is copied   the copy is a killed beat
=====================================  =======================================

Whether the result is a killed beat is decided in the cycle the result is
copied into the result buffer. A killed root turn counts as busy.

Slice
-----

The slice of a level is computed when the level is entered, in S2 to S4 of
the parent's visit (or of the root turn) and S1 of the level's first visit.

* S2 forms u = b + c (L-1) of the child from the new path, as a sum and a
  carry.
* S3 adds them and forms the product of u and m, the top 9 bits of the
  reciprocal's mantissa. S4 shifts it into the estimate
  p = round(u m / 2^(shift-5)), clamped to the grid. u of 2^24 or more
  gives the top level and u <= 0 gives 0.
* S1 compares u with c (2p-1) and c (2p+1), which settles p0 = p - 1, p or
  p + 1, clamped to the grid, and compares u with 2c (p-1), 2cp and
  2c (p+1) for the direction u >= 2c p0. Every such bound lies in
  (-2^18, 2^24 - 128], so u is clamped to [-2^24, 2^24 - 1] when it is
  registered for S1, which changes no outcome. A zero diagonal gives
  p0 = 0 and the direction of u >= 0. A bound is met when u is strictly
  above c (2p-1) and at most c (2p+1), which gives ties to the lower level.

The slice and the direction travel with the first visit and are written
into ``jsd_pen`` in its S4.

The mantissa is in [2^15, 2^16) with a relative error below 2^-12, so the
9-bit m has a relative error below 2^-8 + 2^-12. On the grid u/(2c) is at
most 64, and the estimate is off by less than 0.27 before rounding, so it
is within one level of the slice. Past the grid both clamp to the top. The
engine asserts that the corrected p0 meets the two decision bounds.

Radii and leaf update
---------------------

In soft mode the level radius is the largest λ̄ over a mask of bits: every
bit of levels k down to 1, and the bits of the ancestors where the path
differs from x_ML. The candidate radius is the larger of λ_ML and the
largest λ̄ over another mask: every bit of levels k-1 down to 1, the same
ancestor bits, and the bits of level k where the pair differs from x_ML.
Both masks hold only bits below b of levels 1 to ``nt``. The flops of the
other positions are written by the clip like every other λ̄, so they must
never enter a radius.

S1 forms both masks. S2 and S3 reduce each masked set of λ̄ to six parts
with four levels of compares, and λ_ML is a seventh part of the candidate
radius. A radius is never formed as one value. Because Tc > max(parts)
holds exactly when Tc exceeds every part, S4 compares s = T + d_I + d_Q
with each part and takes the AND. Tc saturates, and λ̄ never exceeds MAX,
so Tc > part holds exactly when s > part and part < MAX. In hard mode the
parts are λ_ML and zeros, which makes both radii λ_ML.

A leaf decides in S4 whether it replaces x_ML, and updates x_ML and λ_ML
there. The clip level min(MAX, λ_ML + C) is chosen between Tc + C and the
old λ_ML + C. S4 passes S5 the replace flag, the old λ_ML, Tc, the clip
level and the bits of the leaf that differ from the old x_ML (formed in S1
against the x_ML of that turn). S5 reads only the λ̄ of the context itself,
which cannot change between its S4 and S5. It compares every λ̄ with Tc,
applies the leaf update and the clip, and writes every λ̄ at once. The tie
key is the symbol indices in original stream order, 12 bits per stream,
stream 0 most significant.

The tie-key compare (the leaf's 96-bit key against the key of x_ML) is made
in S3 and registered, and S4 only uses its result in the replace decision.
The key of the context is written only in S4, and the previous turn of the
same context has its S4 three cycles before this turn's S3, so S3 already
reads the key that S4 would read. A context start writes the key only while
the context has no visit in flight, and even a start between the two
stages would not change the decision, because S4 reads the context's
have-ML flag itself. The compare is written per stream's 12-bit block.
Made in S4 behind the context select, it ended in one ripple chain of about
40 cells that synthesis of the engine timed up to 208 ps over the clock.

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
or the vector's job is killed. The context then frees and requests its next
vector once its result is copied. The result is copied into the result
buffer in one cycle, at the earliest in the cycle after the end is found,
when the last S5 has landed. A killed vector leaves one beat with
``killed`` set and no data. The buffer holds one result. It drains ceil(B/16)
beats for soft output and one for hard output, with the lanes in level-major
order, through an output register.

If the buffer is busy when a context ends, the context waits in DONE. The
waiting contexts form a queue in the order of their ends, and the buffer
takes the oldest in the cycle it frees. With n beats per result and the
result bus ready, a buffer is busy for n + 2 cycles per result, so a context
with three results queued ahead of it sends its last beat at most 29 cycles
after its end turn at 8x8 4096-QAM soft output, where n = 6. The
dispatcher's admission rule allows 41 cycles for load and drain, which
covers this queue (Jungfrau-SD microarchitecture, section Admission, and
``unit_disp_drain``).

``o_perf_busy`` is high in the cycle after an issue slot that belongs to a
context in ROOT or SEARCH, and ``o_perf_visit`` in the cycle after S1 issues
a visit. A probe rides on the visit that carries it and is not a visit of
its own, so it adds nothing to the visit count, the budget check or either
output.

Broadcast inputs and RAM timing
-------------------------------

The load bus, the kill bits and the result ready reach every engine from
one driver. Each engine registers the load bus (valid and beat) before any
use, so a beat's fan-out inside the engine starts from its own flops. The
request of a context is masked by the registered first beat, so it still
drops in the cycle after the first beat is on the bus, as the load bus
contract requires. The kill bits are registered on entry as well (see
Radius changes and kills). The result bus leaves from the output register
of the result buffer, and the ready goes to that register's enable only.

The R RAM and the stack are read at ``{ctx, level}`` in S1. The context
comes from the issue counter and the level from the turn registers (or
``nt`` on the root turn, which keeps the read data defined), so the read
address is a flop and one 2-to-1 mux ahead of the macro pins. The read
enable comes from the S1 checks.

Memories
--------

The stack holds, per context and level below ``nt``, the partial sums of
the rows at and below the level before its symbol was chosen. It is a
32 x 420 1R1W RAM (``jsd_ram_2p``, register-file macros) with one read in S1
and at most one write in S3 per cycle. The write of context c-2 never meets
the read of context c. Level ``nt`` reads its partial sums straight from
ybar. The parent metric and the chosen pair are flops.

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

The diagonal of R and c (L-1) stay in flops, per context and level, because
S1 reads them for the level and for its child in the same cycle.

Cycle accounting
----------------

A vector takes ceil(``nt``/2) load beats and one cycle of the load
register, one turn for the root, one turn per visited pair and one turn to
end, so a context holds a vector for 4 (visits + 2) cycles plus the load.
With the result buffer free, the last beat of the result is on the bus
ceil(B/16) + 2 cycles after the end turn when the result bus is ready. A
budget of 32 costs at most 136 cycles of search. A probe takes no turn of its
own, so these counts hold with ``lookahead`` set as well.

``make test TESTS=eng_bringup_rate`` measures issue slots of busy contexts per
visit over 200 vectors of every size, and prints cycles per visit per
context. The bring-up tests without kills or reset also check that the busy
turns are exactly the visits plus two per vector.

Verification
------------

The bring-up testbench (``dv/unit/eng_bringup``) loads vectors straight into
one engine and compares every result beat with the transaction-level model.
Cases are lattice vectors (small, mid, full range and edge sizes, with small,
zero and full-scale diagonals and reciprocals anywhere within the contract)
and the model's own channel-based cases. Runs add random load gaps, result
ready low, kills at random times and a reset in mid-traffic. The visit count
of the engine must equal the model's.

The hazards of the partition each have a case of their own in the unit
testbench (``dv/unit/eng``): a leaf that lowers the radius while the next
pair is prepared, a backtrack over several levels, a kill in mid-visit, and
a level with a single pair. ``unit_eng_limit`` runs 64-PAM levels whose
staircase passes diagonal 63, and soft vectors in which a later leaf
replaces x_ML at a lower metric. The cases raised by the reviews of the
stage split and of the timing changes are listed with their covers in the
design review (Design review, sections Engine stage split and Engine
timing changes).

The look-ahead runs at the top level (``top_lookahead_*`` and
``stream_lookahead_*``), whose jobs set ``lookahead`` and compare every
result and the PAIRS count with the model.

Synthesis
---------

The figures below this paragraph are of the engine without the look-ahead
probe. With the probe, and with the tie-key compare in S3, the engine alone
(``make synth-units UNIT=jsd_eng``) had 183,603 cells and 31,245 registers
and met the clock by +48.1 ps, on the S4 state write of the enumerator
(``s4_ctx_r`` into ``u_pen.level_r``). Its layout met by +248.1 ps at WC
(Jungfrau-SD implementation, section Release 1.1). In the full build the
same path missed. The figures after the state write was carried from S2
are given in Enumerator state write, at the end of this section.

Each engine figure below was measured at the slow corner with the project
SDC, with the synthesis settings that read the ASAP7 technology, cell and
macro LEFs and the platform's wire RC. The flat figures come from
``make synth-units UNIT=jsd_eng``. The figures per module come from the
same synthesis script run by hand with the engine's modules kept apart,
which the make target does not offer, and differ from the flat run by a few
thousand cells. "Before" is the RTL ahead of the timing changes described
in this section (the split into modules gave the same netlist, 170,883
cells and -70.1 ps, under the earlier settings without LEF).

=================  ==============  ==============  ==============  ==============
module             cells before    registers       cells after     registers
                                   before                          after
=================  ==============  ==============  ==============  ==============
``jsd_eng``        27,973          8,062           5,700           1,482
``jsd_eng_load``                                   19,548          6,061
``jsd_eng_turn``                                   986             64
``jsd_eng_calc``   17,044          1,028           18,324          1,498
``jsd_eng_slice``  3,321           325             3,495           311
``jsd_pen``        17,544          3,405           17,630          3,405
``jsd_llr``        84,683          13,417          85,825          13,478
``jsd_eng_out``                                    294             56
``jsd_eng_res``    18,182          3,025           18,278          3,025
RAM macros         21                              21
total, kept        168,747         29,262          170,080         29,380
total, flat        169,927         29,225          166,680         29,343
=================  ==============  ==============  ==============  ==============

Before the split, ``jsd_eng`` held what is now in ``jsd_eng_load``,
``jsd_eng_turn`` and ``jsd_eng_out``, and the digit copies of S2 now in
``jsd_eng_calc``. The flat total is the limit that counts, and it stays below
the 169,927 cells of the RTL before.

=======================================  ===============  ===============
figure                                   before           after
=======================================  ===============  ===============
worst setup slack, flat                  -10.7 ps         +11.7 ps
same, by the synthesis layout estimate   +0.1 ps          +11.4 ps
worst setup slack, modules kept          -98.0 ps         -34.3 ps
endpoints with negative slack, flat      63 of 30,888     0 of 31,006
sum of negative slack, flat              -0.26 ns         0
=======================================  ===============  ===============

The engine meets 360 MHz alone. Its worst path is the child u of S2 into
the S3 register of ``jsd_eng_calc`` (+11.7 ps). The misses before, and the
paths that missed in the runs between, were closed inside their stages:

* The compares of the exact slice in S1, which ended in the candidate
  radius gates of ``jsd_llr`` (-10.7 ps, and -70.1 ps without LEF), are one
  shared carry-save tree with split carry chains (see Pipeline). The slice
  paths now have +368.6 ps or more.
* The λ̄ update of S5 (-29.2 to -42.5 ps in the runs between) takes its
  context by per-level copies and compares with the metric and the clip in
  parallel. It has +674.7 ps.
* The residual 8 - e and the child u of S2 (-57.6 and -28.0 ps in the runs
  between) take their digit signs from one copy per six bits of the factor.
* The enumerator's mask of the positions below the visited rank in S2 is a
  compare per position instead of a 64-bit decrement. Alone this path had
  +1,256.7 ps before and has +1,197.7 ps after, so the change is aimed at
  the full build, where it was the worst path.
* The S4 compare into the enumerator's level state (-7.7 ps before, -41.9 ps
  without LEF) and the result buffer's beat counter (-5.8 ps without LEF)
  pass without a change of their own (+193.2 ps and +70.1 ps).

With modules kept apart one endpoint misses, the child u (-34.3 ps).
Synthesis builds each sum written as an operator with a ripple carry chain
where its own layout estimate calls the clock met, and its report times
such chains slower than that estimate, so a path within about 50 ps of the
clock can miss or pass from one run to the next. Runs on nearly the same
logic gave worst slacks from -57.6 to +11.7 ps. A first child u written
as one carry-save tree with a carry-select final add timed worse
(-66.1 ps, from the R RAM read). The form kept later is described below.

The full mm build (``make synth``, with ``SYNTH_THREADS=2``) on this RTL
gives the twelve engines -32.1 to -147.3 ps (287 endpoints, -8.7 ns in all),
against -131.0 to -309.8 ps on the RTL before. Every miss is inside the
engines. The quadrature rank of the pair above in ``jsd_pen``, the worst
path of the run before, now has +818.2 ps. The remaining misses of the full
run are the child u of S2 (down to -147.3 ps in ``g_engine[2]``), the first
two compare levels of the λ̄ maxima in S2 (-75.9 ps), the enumerator's
left flags from the S4 compare (-47.9 ps), the residual e + 8 (-44.2 ps),
the enumerator's selection of the pair above (-13.0 ps) and the clip level
of ``jsd_llr`` in S4 (-3.1 ps). The full run gives each net a wire that
grows with the area of the whole netlist, and the engines of the run before
timed at +297.4 ps or more with wires left out (Jungfrau-SD
implementation, section Synthesis and layout timing). The engine at this
point was not laid out. On the RTL before, layout kept every endpoint that
missed in synthesis at +282.7 ps or more after the clock tree, and the
engine at +230.1 ps after global routing.

Carry-select sums and split compares
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We then reworked the S2 paths that missed in the full build, each inside
its stage:

* The child u and the residuals e, e + 8 and 8 - e are carry-save trees
  with a carry-select add of 8-bit blocks (see Pipeline). Synthesis maps
  the written-out full adders to its full-adder cells and keeps the block
  structure.
* The first two compare levels of the λ̄ maxima compare 12-bit halves. With
  8-bit blocks the engine grew to 170,596 cells, past the limit.
* The gates of the child's element of R are copied per six bits.

A copy of the child's element of R per component of the child u was tried
as well. It grew the engine to 172,865 cells, so it was not kept.

The figures alone come from ``make synth-units UNIT=jsd_eng``. "Before" is
the RTL at the end of the previous section.

=============================================  ==========  ==========
endpoint, alone                                before      after
=============================================  ==========  ==========
child u (``u_calc.o_s3_child_u``)              +11.7 ps    +65.9 ps
e + 8 (``u_calc.s3_plus_r``)                   +77.8 ps    +627.7 ps
8 - e (``u_calc.s3_minus_r``)                  +132.5 ps   +151.7 ps
sign of e (``u_calc.s3_neg_r``)                +224.4 ps   +824.1 ps
λ̄ maxima after S2 (``u_llr.s3_*_part_r``)      +110.8 ps   +412.1 ps
enumerator left flags (``u_pen.left_r``)       +329.5 ps   +394.1 ps
enumerator level state (``u_pen.level_r``)     +193.2 ps   +395.8 ps
pair above (``u_pen.sel_rank_i_r``)            +158.2 ps   +330.7 ps
clip level (``u_llr.s5_clip_level_r``)         +219.0 ps   +137.7 ps
result buffer (``u_out.u_res.out_r``)          +70.1 ps    +101.2 ps
worst setup slack                              +11.7 ps    +65.9 ps
cells                                          166,680     168,641
=============================================  ==========  ==========

The child u now starts at the R RAM read, not at the gate registers. Its
slack moved between +54.5 and +223.4 ps over the runs of the intermediate
RTL, because synthesis sizes its cells to its own layout estimate, which
the worst path of each run sets. The clip level lost 81 ps alone without a
change of its own, for the same reason. It adds C to Tc after the S4 sum,
so it holds two adds in series.

The full mm build (``make synth``, with ``SYNTH_THREADS=4``, 13 minutes and
8.9 GB) on this RTL has 2,763,691 cells and a worst slack of -120.6 ps (295
endpoints, -11.5 ns in all), against -147.3 ps before. Every miss is inside
the engines, which range from -4.2 to -120.6 ps. The λ̄ maxima, the
residuals and the pair above no longer miss. The misses are:

=======================================================  ==========  =========
path in the full build                                   endpoints   worst
=======================================================  ==========  =========
child u, from the read row register of the R RAM         31          -120.6 ps
enumerator level state from the S4 compare               228         -77.8 ps
result buffer output register                            4           -41.4 ps
clip level of ``jsd_llr``                                13          -24.8 ps
x_ML of ``jsd_llr`` from the S4 context                  19          -4.2 ps
=======================================================  ==========  =========

In the full build the child u loses most of its time in full-adder cells
that drive five to seven loads with slews of 260 to 420 ps, and the read
row register of the R RAM wrapper reaches every bit of the word through one
buffer. The enumerator's level state passes alone by 395.8 ps and misses in
the full build by 77.8 ps, so its wires grow more than those of any other
engine path.

A later ``make synth`` on the final RTL, which differs from this one only
in ``jsd_hbuf``, gave -244.6 ps, with the context of S4 into the registers
of ``jsd_llr`` worst in one engine (780 endpoints) and the child u down to
-104.6 ps in nine (Jungfrau-SD implementation, section Results). The
final engine, laid out alone, meets setup and hold at WC and BC
(Jungfrau-SD implementation, section Layout results).

The R RAM has one macro row, so its wrapper's read row register selected
nothing but still drove every bit of the read word through one buffer.
The RAM wrappers now leave that register out when they have one row, which
takes it off the child u with no change of latency.

Child u in carry-save form
~~~~~~~~~~~~~~~~~~~~~~~~~~

With the synthesis built for a derated clock, the full mm build missed on
one class of path only, the child u from the R RAM read into the S3
register of ``jsd_eng_calc``, in two of the twelve engines. The path holds
the macro read, the AND-OR that takes the child's element of R from the
word, the product terms, six levels of full adders and the carry-select
add. We therefore end the child u in S2 at its carry-save tree, as the
child partial sums already end, and register the sum and the carry of each
component (128 flops where u had 64). The two lowest bits of each carry are
always zero, and synthesis drops their flops. S3 adds sum and carry with
the same carry-select add and feeds the result to the estimate product and
to the S4 register of u. The u that ``jsd_eng_slice`` receives is therefore
the value that S2 registered before, bit for bit and in the same cycle, and
so are the estimate and the slice. Note that the child u output of
``jsd_eng_calc`` (``o_s3_child_u``) is now combinational from its S3
registers. It feeds only ``jsd_eng_slice``, so no port of ``jsd_eng``
changes.

The add now lies ahead of the estimate product in S3. On the RTL before,
the product had +378.1 ps in the engine alone (``make synth-units
UNIT=jsd_eng``), and the add took about 600 ps of the S2 path, so the
product as synthesis built it (one tree and a ripple add) would not absorb
it. The product is therefore written out as described under Pipeline, and
S3 holds one add of u and one product with a carry-select add. The sum and
carry of u and the mantissa copies come from registers. No other stage
changes, the pipeline keeps its four stages and the loop of one context
its four cycles, and the stack write, the costs and every path into S4
are untouched.

The figures come from ``make synth-units UNIT=jsd_eng`` (mm build,
``SYNTH_THREADS=2``). "Before" is the RTL with the add of the child u in
S2.

=================================================  ===========  ===========
figure, alone                                      before       after
=================================================  ===========  ===========
child u into S3 (``u_calc.s3_child_u_r``)          +101.0 ps    +781.1 ps
estimate product (``u_slice.s4_prod_r``)           +378.1 ps    +356.5 ps
u into S4 (``u_slice.s4_u_r``)                     +2,423.7 ps  +1,376.6 ps
turn pair (``u_turn.turn_pair_r``)                 +298.5 ps    +169.1 ps
pair above (``u_pen.sel_rank_i_r``)                +315.0 ps    +229.9 ps
clip level (``u_llr.s5_clip_level_r``)             +277.9 ps    +308.2 ps
worst setup slack                                  +101.0 ps    +169.1 ps
same, by the synthesis layout estimate             +6.3 ps      +6.5 ps
cells                                              181,502      180,914
registers                                          32,100       32,160
=================================================  ===========  ===========

The child u now has +781.1 ps from the R RAM read to its carry-save
registers. The add and the written-out product in S3 have +356.5 ps,
against +378.1 ps for the product alone before. The worst endpoint is now
the turn pair from the S4 probe compare, whose RTL did not change. It lost
129.4 ps, and the pair above 85.1 ps, because synthesis sizes its cells
until its own estimate meets and the worst path of each run sets that.
The registers grew by the 60 flops of the carry, and the cells fell by
588.

The full mm build (``make synth VARIANT=mm``, with ``SYNTH_THREADS=2``) on
this RTL, with the turn registers as they were before the next two
sections, has 2,908,995 cells and 557,090 registers. It misses by 22.9 ps
at two endpoints, both on the turn pair from the S4 probe compare in
``g_engine[9]``, whose RTL did not change, and every other path meets. In
every engine the child u has +449.4 ps or more into its carry-save
registers, and the add and the product of S3 have +69.3 ps or more.
The stream build (``make synth VARIANT=stream``, with ``SYNTH_THREADS=2``)
misses by 79.7 ps at 12 endpoints, on the turn pair and on the enumerator's
S2 steps from the probe phase (``u_pen.s3_step_r``), both unchanged. Its
child u has +429.1 ps or more, and the add and product +150.4 ps or more.

Enumerator state write
~~~~~~~~~~~~~~~~~~~~~~

The enumerator now writes the visited level from the states carried from
S2 (see State write under Look-ahead in the enumerator). The engine alone
was synthesized on the RTL before, after the carried write, and after a
second change aimed at the two paths that missed in that run. The second
change keeps the zig-zag levels of each level's next probe pair in the
level state, formed in S3, so that the engine's digit recode of the probe
follows the S1 read of the enumerator without a rank-to-level conversion.
It also forms the difference of the result lanes with the metric in
``jsd_eng_res`` as a carry-select sum of 8-bit blocks, where it was a ripple
chain of 24 full adders behind the lane muxes.

The figures come from ``make synth-units UNIT=jsd_eng``.

=================================================  =========  =========  =========
figure                                             before     carried    second
                                                              write      change
=================================================  =========  =========  =========
cells                                              183,603    179,747    180,921
registers                                          31,245     31,692     32,100
worst setup slack                                  +48.1 ps   -18.3 ps   -65.5 ps
same, by the synthesis layout estimate             +2.1 ps    +7.7 ps    +7.8 ps
endpoints with negative slack                      0          9          24
enumerator level state (``u_pen.level_r``)         +48.1 ps   +318.9 ps  +188.9 ps
enumerator left flags (``u_pen.left_r``)           +54.1 ps   +529.8 ps  +463.5 ps
enumerator S2 steps (``u_pen.s3_step_r``)          +233.9 ps  +133.8 ps  +69.2 ps
probe digits of S2 (``u_calc.s2_probe_*``)         +144.9 ps  -14.1 ps   +683.2 ps
result buffer (``u_out.u_res.out_r``)              +77.6 ps   -18.3 ps   +257.8 ps
clip level (``u_llr.s5_clip_level_r``)             +120.4 ps  +26.4 ps   -65.5 ps
=================================================  =========  =========  =========

The carried write took the level state off the worst path and removed
3,856 cells. It added 447 registers, against the estimate of about 460,
and the stored probe levels 408 more (384 in the level state and 24 in S4).
The paths into the level state now start at the S4 compares
(``u_calc.s4_cost_r``).

Every run meets the synthesis layout estimate by 2.1 to 7.8 ps, and the
report of the last two misses on paths whose RTL did not change in that
run. Synthesis sizes the cells until its own estimate meets and builds a
sum written as an operator with a ripple carry chain, which its report
times slower than the estimate, so the worst endpoint moves among the
ripple-chain paths from run to run. The two paths of the second change
now have hundreds of picoseconds to spare. The clip level, which misses
after it, is the sum of Tc and C behind the S4 sum, two adds in series
(``jsd_llr``), and was not changed.

The full mm build (``make synth``, with ``SYNTH_THREADS=2``) on the RTL of
the second change has 2,915,865 cells and 555,999 registers, and a worst
slack of -230.4 ps at 126 endpoints (-4.6 ns in all), against -468.9 ps on
the 1.1 RTL. The enumerator's level state meets in every engine, by
+68.2 ps or more. Eleven of the twelve engines miss (``g_engine[0]`` meets
by +11.3 ps), and outside them the QR and the DMA:

==============================================================  =========  =========
path in the full build                                          endpoints  worst
==============================================================  =========  =========
turn pair from the S4 probe compare (``u_turn.turn_pair_r``)    13         -230.4 ps
pair above in the enumerator (``u_pen.sel_rank_i_r``)           11         -166.4 ps
enumerator S2 steps from the probe phase (``u_pen.s3_step_r``)  70         -88.6 ps
clip level (``u_llr.s5_clip_level_r``)                          25         -75.0 ps
child u (``u_calc.s3_child_u_r``)                               4          -46.0 ps
QR column step (``u_qrd``, ``col_r``)                           2          -45.9 ps
y fetch address of the DMA (``u_dma``)                          1          -6.4 ps
==============================================================  =========  =========

The turn pair misses in one engine only. Its path runs from the probe's
compare in S4 through the select of the enumerator's variants, which
drives about 50 loads, and a carry chain into the turn registers. The pair
above starts at the S2 context, which selects the read of the 32 level
entries, as the level state did before. The enumerator's S2 steps run from
the registered probe phase through the cut masks and the staircase step.
Those registers now also feed the two bisection steps of the state write,
and the same path fell from +233.9 to +69.2 ps in the engine alone over
the two changes, so the added load is the likely cause. It was not traced
further. Only the level state was aimed at by this change. The engine
alone has since been laid out on this RTL, and every path in it meets
setup at WC by 322.9 ps or more (Jungfrau-SD implementation, section
Layout after release 1.1).

The stream build's full synthesis (``make synth VARIANT=stream``) has not
been completed on this RTL. Its one run was stopped by the kernel for lack
of memory on a shared machine.

Turn registers from the S4 compares
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis now builds the paths between registers for a clock derated by
10% (``SYNTH_DERATE``), and its report still times them at the clock of the
SDC. With the derate, the full stream build (``make synth
VARIANT=stream``) misses on the turn pair from the probe's compare
(``u_turn.turn_pair_r``) by 20.6 ps in one engine, and the full mm build
(``make synth VARIANT=mm``) meets it by 194.6 ps or more. Without the
derate the same path had -26.2 ps (mm) and -128.2 ps (stream).

The path ran from the probe's compare through a gate with over 80 loads,
the selects of the cut and uncut variants and the last select by the
pair's compare, and then through about six full adders and an XNOR gate
into the register. Synthesis had moved the select of the variants ahead of the
zig-zag levels that the pen formed in S4, and shared one adder among the
four variants, so the adds waited for the compare. The pen now forms those
levels and the quadrature ranks in S3, S4 forms the next turn of every
outcome from registers, and the compares reach the turn registers through
copies of their own and three selects (see Pipeline, Next pair and
Fan-out).

Synthesized alone (``make synth-units VARIANT=stream UNIT=jsd_eng``), the
engine gave these figures before and after the change.

===================================  ==========  ==========
figure                               before      after
===================================  ==========  ==========
worst slack of the unit              101.0 ps    49.5 ps
slack into ``u_turn.turn_pair_r``    298.5 ps    978.7 ps
worst slack into a turn register     298.5 ps    805.5 ps
worst slack into ``u_pen``           220.6 ps    163.5 ps
cells                                181,502     181,139
registers                            32,100      32,145
===================================  ==========  ==========

The worst path of the unit is in both runs the child u of ``jsd_eng_calc``
from the R RAM, which the change does not touch, so its move from 101.0 ps
to 49.5 ps comes from synthesis placing the whole unit anew. The slowest
turn register is now ``turn_child_r``, from the pair's cost. The worst
path of the pen now ends in the zig-zag levels of the next pairs, which S3
forms behind its highest-set search.

The full builds on this RTL (``make synth VARIANT=mm`` and ``make synth
VARIANT=stream``, with the child u of "Child u in carry-save form") gave
+69.3 ps in the mm build, where every path met, and -119.8 ps in the stream
build, at seven endpoints in four engines, all on the new chain of the pen
in S3 (``u_pen.s3_step_r`` to ``u_pen.s4_pam_q_r``, 49 cells deep). That
chain held the open mask, the highest-set search, the subtraction of the
quadrature rank and the two adds of the zig-zag level in series. The
levels therefore moved to S4 (see Split of the next-pair levels).

The turn module was checked equal to its form before the change by an
equivalence check in Yosys (``equiv_struct``, ``equiv_simple`` and
``equiv_induct``, with the registers matched by name), which is not one of
the make targets.

On this RTL we ran the engine's unit, assertion and bring-up tests and the
one-engine and look-ahead top tests of the mm list, and the engine tests of
the stream list (``make test`` with ``TESTS``), and all passed. So did
``make formal_pen_qam4`` (1,222 s), ``formal_pen_bmc20_qam16`` (814 s),
``formal_pen_bmc12_mixed`` (202 s), ``formal_pen_bmc24_qam4`` (975 s) and
``formal_eng_flow_k12`` (81 s), in wall time at a load of 4 to 15. The full
proofs ``formal_pen_qam16`` and ``formal_pen_mixed`` reached their limit of
an hour undecided, as before the change, and ``formal_pen_bmc20_mixed`` was
not run.

Split of the next-pair levels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The zig-zag level of rank r on one dimension is p0 for r = 0. Otherwise,
with b the span (the number of levels on the nearer side of p0, that is
the smaller of p0 and L-1-p0) it is p0 plus or minus (r+1) >> 1 while
r <= 2b, by the parity of r and the direction, and beyond that p0 plus or
minus r - b, towards the far side. b and the far side depend only on p0,
the direction and the order, which S3 holds in registers from the start
of the stage.

S3 now ends each variant's chain at its quadrature rank (the diagonal less
the in-phase rank of the search) and registers both ranks. Beside the searches it forms
b and the far side of each dimension and registers them. S4 forms the two
levels of each variant from those registers: the compare of r with 2b, the
increment and the subtraction r - b side by side, and one add of 7 bits
into p0, with the result picked by the compare, r = 0 and the parity. The
levels of each variant are marked to be kept, so that synthesis cannot
share one adder among the variants behind the select of the compares,
which was the fault of the turn pair before (see Turn registers from the
S4 compares). The turn module takes the levels as before, now from these
nets, and its selects by the compares follow them.

The levels of the probe pairs and of the pair above are unchanged. The
values at every port of ``jsd_pen`` are unchanged in every cycle, and so
are the engine's ports. The S3 chain loses the two adds of the level, and
the S4 path of a level (the compare, the increment and the subtraction
side by side, one add and the select) runs beside
the S4 compares of the engine, which are trees of four 24-bit operands.

On this RTL the engine alone (``make synth-units VARIANT=stream
UNIT=jsd_eng``, ``SYNTH_THREADS=3``) meets by 177.9 ps, on the residuals of
``jsd_eng_calc`` (``s2_minus_diag_r`` to ``s3_minus_r``), with 181,437
cells and 32,195 registers. The pen's S3 chain has +358.1 ps into
``u_pen.s4_rank_q_r``, and every turn register more than +534 ps. The full
builds (``make synth VARIANT=mm`` and ``VARIANT=stream``, with
``SYNTH_THREADS=4``) meet by 92.8 ps (mm) and 68.7 ps (stream), with no
path missing in either (Jungfrau-SD implementation, section Full builds).

We ran the 46 engine and look-ahead tests of the mm list named under Turn
registers from the S4 compares and the 30 engine, kill and stream tests of
the stream list (``make test`` with ``TESTS``). All passed but
``stream_lookahead_util_4x4_16``, which is a listed known issue. ``make
formal_pen_qam4`` passed its full proof (1,243 s) and
``formal_pen_bmc12_mixed`` its bounded one (326 s). The other pen proofs
were not run on this RTL before ``make formal`` in CI. Mutants M13, M35,
M36 and M38 moved with their lines and are killed by ``unit_eng``.

Known weaknesses
----------------

* The look-ahead probe adds six residual trees, two squares, seven compare
  trees and their copies of digits and gates to every engine, and neither
  its area nor its timing has been measured (see Synthesis).
* The engine keeps λ̄ and the result in flops, so it is large. The R RAM
  takes eleven 32-word macros for 16 words, half of each macro unused.
* The timing of the S4 turn registers rests on the keep and
  ``dont_touch`` marks on the compare bits, their copies and the pen's
  level nets (see Fan-out and Split of the next-pair levels). A flow that
  drops them can share the level adders among the variants behind the
  compares again, which missed by up to 128.2 ps in the full stream build.
* The full builds meet by 92.8 ps (mm) and 68.7 ps (stream) in synthesis,
  and copies of the same engine logic have differed by about 150 ps
  between the twelve engines of one run, so the margin is not large.
* Four contexts of one engine that end close together with long results
  queue at the result buffer, as described under Contexts. The 29-cycle
  worst case was worked out by hand, and no proof covers six-beat results.

Look-ahead in the enumerator
----------------------------

Every level of ``jsd_pen`` carries the bisection of the specification
(section "Look-ahead") beside its staircase. The engine asks for a probe in
S1 of each horizontal visit of a job with ``lookahead`` set
(``i_s1_probe``). The pen answers in the same cycle with ``o_s1_probe`` and
the zig-zag levels of the probe pair, and the engine returns the probe's
compare with the outcome of the visit in S4 (``i_upd_probe``,
``i_upd_probe_over``). With ``i_s1_probe`` held low no probe is made, every
cut stays at L, and the enumerator works as it did before the look-ahead.

State per level
~~~~~~~~~~~~~~~

===============  =====  ======================================================
field            bits   contents
===============  =====  ======================================================
``phase``        2      ``PROBE_D``, ``PROBE_I``, ``PROBE_Q`` or ``PROBE_DONE``
``lo``           6      lower bound of the bisection
``t``            6      result of phase D
``rank``         6      rank d of the next probe
``m_d``          7      diagonal cut m_D, L when nothing is cut
``m_i``          7      in-phase limit m_I
``m_q``          7      quadrature limit m_Q
``probe_pam``    12     zig-zag levels of the next probe pair
===============  =====  ======================================================

We keep no hi. In every phase hi equals the cut of that phase less one,
because both start at L-1 and L and a probe over sets both from d, so the
bisection takes its upper bound from the cut and d = (lo + hi + 1) >> 1
becomes (lo + m) >> 1.

* The rank of the next probe and the zig-zag levels of its pair are worked
  out before the state is written. S3 turns the rank of each carried probe
  state into levels with the slice and direction of the visit, and S1 only
  reads the levels. The pair is (d, d), (d, 0) or (0, d) by phase, and rank
  0 is the slice itself.
* Entry sets phase D, lo = 0, the rank to L/2 and the three cuts to L
  together with the staircase. It leaves the probe levels, like the slice
  and direction, to the first visit, which makes no probe and writes all
  three. Like the rest of the level, the fields carry no reset and have a
  meaning only while the level's pairs-left flag is set.
* A probe update chains the phase moves in one write, so a stored level in
  phase D, I or Q always has lo < hi, and its probe rank lies above lo and
  at most hi.
* The alive mask of the current diagonal always lies inside the cuts. The
  update that makes a cut applies it to that mask, and every new diagonal
  is cleared outside the cuts. The staircase step alone would keep
  (m_D, m_D), whose two lower neighbours are inside the diagonal cut, and
  (m_I, 0) and (0, m_Q), which have one lower neighbour off the grid and
  the other inside the limit. The
  open mask, the selection of the pair above and the pairs-left flag
  therefore need nothing new, and a cut that empties a level clears its
  flag in the update that makes it.

Outcome variants
~~~~~~~~~~~~~~~~

The next pair of the visited level depends on two compares of S4: the
visited pair against the level radius, which removes it, and the probe,
which can make a cut. The pen forms the step of the level for all four
outcomes and the engine picks one with the index {probe cut made, pair
removed}.

=======  =========  =======  ================================================
variant  probe cut  removed  formed
=======  =========  =======  ================================================
0        no         no       step in S2, highest-set search and ranks in S3,
                             levels in S4
1        no         yes      as variant 0
2        yes        no       as variant 0, from the alive mask with the
                             probe's cut and the next diagonal inside it
3        yes        yes      as variant 2
=======  =========  =======  ================================================

S2 forms the cuts that the probe would make from the registered phase and
rank, one mask of the current diagonal with them, and the masks of the next
diagonal inside the old and the new cuts. A visit without a probe gives
variants 2 and 3 equal to 0 and 1, which the pen asserts.

Before the look-ahead the removal entered the alive mask ahead of the
staircase step, so the compare passed a 64-bit OR and the step's selects on
its way into the level state. It now passes one 4-to-1 select.

State write
~~~~~~~~~~~

The visited level's new state is formed in S2 together with the four
variants and carried to S4 in registers, so S4 reads no level state. The two
compares pick one of the four carried states by the index {probe cut made,
pair removed}, which also picks the next pair, and the state is written at
``{i_upd_ctx, i_upd_level}``.

* S1 reads the visited level once (``s1_level``), the read that the probe
  pair already takes. On the level's first visit S2 takes the slice and the
  direction from ``i_s1_p0`` and ``i_s1_up`` instead of the stored fields,
  which entry leaves undefined.
* S2 forms the four staircase steps (diagonal, alive mask, limit) and the
  probe state after both outcomes of the probe. The state without a cut is
  the bisection step of a probe under the radius, or the stored state when
  the visit makes no probe. The state with a cut is the step of a probe over
  the radius. For this S2 takes lo and t from the S1 read, besides the
  phase, rank and cuts that it takes already.
* S3 holds the four steps, which its highest-set searches read already, and
  the two probe states, and forms the levels of the next probe pair of each
  probe state from the slice and direction that S2 holds.
* S4 holds the alive mask and the limit of each step next to the diagonal,
  rank and found bit that it holds already, the two probe states and their
  probe levels, the quadrature rank of each step's next pair and the span
  and far side of each dimension.

================  =========================================  ================
field             written from                               picked by
================  =========================================  ================
diagonal, alive   step of the variant, S4 registers          cut made, pair
mask, limit                                                  removed
probe state       state after the probe's outcome, S4        cut made
                  registers
probe levels      levels of that state's next probe, S4      cut made
                  registers
p0, up            S4 copy of the S2 value, which is the      none
                  slice from the S1 ports on a first visit
                  and the stored fields otherwise
code              not written
pairs-left flag   found bit of the variant, S4 register      cut made, pair
                                                             removed
================  =========================================  ================

The cut-made bit of the index stays ``i_upd_probe && i_upd_probe_over``.
p0, up and the probe levels are written on every visit. On a horizontal
visit the S4 copy of p0 and up equals the stored value by the argument
below, so the slice gate of the write goes away.

The pairs-left flag takes the found bit of S3 instead of a test of the
written alive mask. A step has an open position exactly when its alive mask
has a bit set. A step that stays on its diagonal keeps an alive position
below the visited rank, which is its limit plus one, and a step to the next
diagonal sets the limit to that diagonal, at or above every position of its
grid.

Accesses to a level
^^^^^^^^^^^^^^^^^^^

The table lists every access to the level state of context c around a visit
of level k whose S1 is in cycle t. A write in cycle n is seen by reads from
cycle n+1 on.

=======================  =============  ========================  ===========
access                   entries        fields                    cycle
=======================  =============  ========================  ===========
S4 write and entry of    any level of   as below                  t-1
the previous turn of c   c
S1 read of the visit     {c, k}         all but the limit         t
selection of the pair    {c, j}, j > k  diagonal, alive mask,     t+1
above (S2)                              limit, code, p0, up
outcome and entry of     {c', any}      as below                  t, t+1, t+2
the other contexts c'
S4 write of the visit    {c, k}         diagonal, alive mask,     t+3
                                        limit, probe state and
                                        levels, p0, up,
                                        pairs-left flag
entry of the child on a  {c, k-1}       all but p0, up and the    t+3
descent                                 probe levels, and the
                                        flag set
entry on a root turn     {c, nt-1}      as for the child          S4 of a
                                                                  root turn
clear at the last load   every level    pairs-left flags only     last load
beat                     of c                                     beat
=======================  =============  ========================  ===========

The values formed from the S1 read are still exact at the S4 write because
nothing writes entry {c, k} in cycles t to t+2. The pen writes a level in
two ways only, by the outcome of a visit at ``i_upd_ctx``/``i_upd_level``
and by an entry at ``i_enter_ctx``/``i_enter_level``. The clear at
``i_clear_ctx`` changes pairs-left flags only, which neither the S2
variants nor the write read. The argument rests on this engine behaviour:

* Both write addresses take their context from ``s4_ctx_r``, the copy of
  the issue counter three cycles late. The counter steps in every cycle and
  the engine has four contexts, so c is in S4 only in t-1 and t+3, and a
  context never has two visits in S2 to S4 (``a_one_stage_per_ctx``). The
  argument needs at least as many contexts as stages.
* In t+3 the outcome writes level k, and an entry writes the child
  ``s4_child_r``, which is k-1 on a descent (``next_child`` of
  ``jsd_eng_turn``). ``a_enter_other_level`` asserts that the two never
  meet.
* A root turn is a turn of its own, made in ROOT, and a visit is made only
  in SEARCH (``s1_root`` and ``s1_visit``). The root's entry of level nt-1
  therefore never lands in the S4 of a visit, and the root's S4 comes
  without ``i_upd_valid``.
* The clear comes from the last load beat (``load_done``), and a context is
  loaded only in FREE or LOAD (``a_load_to_waiting_ctx``). A context with a
  visit in S2 to S4 stays in SEARCH until its next S1 at t+4, because
  SEARCH is left only by an end turn in the context's own S1 (``s1_end``,
  which the result buffer can take in the same cycle). A clear that met
  the visit anyway would change no carried value. A clear in t to t+2
  would be undone by the S4 write, which sets the flag of the visited
  level from its variant, as before the change. A clear in t+3 wins over
  the write, because the clear is applied last.
* The outcome ports carry the S1 values three cycles late through the
  engine's stage registers, which have no enable. ``s4_visit_r``,
  ``s4_ctx_r``, ``s4_level_r``, ``s4_rank_r``, ``s4_slice_r``,
  ``s4_pair_r``, ``s4_up_r`` and ``s4_probe_r`` are the copies of
  ``s1_visit``, ``issue_ctx_r``, ``s1_level``, ``turn_rank``,
  ``turn_slice``, ``s1_pair``, ``s1_up`` and ``s1_probe``. The valids of the
  engine's and the pen's stages are reset, so a visit in S2 or S3 when a
  reset starts writes nothing. A visit in S4 in the first reset cycle still
  writes its level, because the valid clears only at the end of that
  cycle. This is harmless, before the change and after it, since
  ``left_r`` is cleared at the same edge. A kill seen after S1 does not
  stop the visit, which writes as before.

The write now belongs to the visit presented in S1 three cycles earlier. An
outcome with no S1 behind it would write whatever the stage registers hold,
so an outcome can no longer be applied in the selection cycle alone. The
proof harness already drives S1 and the outcome three cycles apart with one
turn per context, and it assumes no entry of the visited level and no clear
of its context while the turn is in flight. The engine enters another
level of the same context during a turn only in t+3, the child of a
descent, and never in t to t+2. The harness allows such an entry in any of
t to t+3 at any other level, which the argument allows as well.

Ports and checks
^^^^^^^^^^^^^^^^

``i_upd_valid``, ``i_upd_ctx`` and ``i_upd_level`` stay the valid and the
address of the write, and ``i_upd_remove``, ``i_upd_probe`` and
``i_upd_probe_over`` its select. ``i_upd_rank_i``, ``i_upd_rank_q``,
``i_upd_slice``, ``i_upd_p0`` and ``i_upd_up`` no longer reach the state. We
keep them for the checks, because the visit assertions of the pen and its
proof checker read them, and the engine drives them from registers that it
has anyway. Synthesis removes their logic.

* ``a_upd_from_s1``: ``i_upd_valid`` equals the pen's own S4 valid, and on
  a visit the context, level, in-phase rank, slice and probe flag of the
  outcome equal the pen's copies of its S1 inputs, and p0 and up too on a
  first visit. The copies of context, level, rank, slice and probe flag
  serve the checks only.
* ``a_no_write_in_flight``: no entry lands at the S1, S2 or S3 address of a
  valid visit, and no clear of a context with a visit in S1 to S4. With
  ``a_enter_other_level`` for the S4 address, this is the precondition of
  the argument above, written as the proof harness assumes it. It reuses
  the copies of ``a_upd_from_s1``.
* ``a_write_as_recomputed``: the state write as the pen formed it before,
  from the level read in S4 and the outcome ports, is kept as a reference.
  On every outcome the written diagonal, alive mask, limit, probe state,
  probe levels, p0, up and pairs-left flag must equal it. This tests the argument in every
  simulation that contains the pen, whereas the proof checker is bound
  only in the proofs and the ``sva_eng`` tests. It fires only where a
  carried value differs from the reference, so a clear that meets a turn,
  which changes no carried value, is caught by ``a_no_write_in_flight`` and
  ``a_sel_has_pair`` instead.
* ``a_probe_pam_stored``: on every probe the levels read in S1 equal the
  conversion of the stored rank with the stored slice and direction, as S1
  formed them before the levels were stored.
* ``a_next_pair_matches_outcome`` compared the found bit of the picked
  variant with the written flag, which now come from one register. It now
  compares the found bit with the written alive mask being non-zero. This
  holds for every input of the staircase step and the open mask, so it
  checks a fixed property of those two functions (it fails, for example,
  if the limit of a stay is set to the visited rank less two), not the
  timing of the write. In simulation ``a_write_as_recomputed`` implies it.
* The assertions that read the visited level in S4 (``a_visited_alive``,
  ``a_visited_on_diag``, ``a_visit_order``, ``a_visited_inside_cuts``,
  ``a_alive_on_grid``, ``a_probe_not_first`` and the checks of the cuts,
  phase and bounds) keep that read. The reference, the copies, the
  removed-pair tracker and every assertion that reads them sit in the part
  of the RTL that synthesis does not read (``SYNTHESIS`` defined), so that
  the synthesis, equivalence and elaboration runs see no S4 read of the
  level state and no name that they lack. The checks of the cuts, phase
  and bounds compare the written probe state with the stored one.
* The proof checker applies its model's update in S4 from the outcome ports
  and its own stored state, apart from the carried registers, so its checks
  of the pairs-left flags and of the next pairs test the new timing as they
  stand.

The pen proofs of CI pass on this RTL: ``make formal_pen_qam4`` (full
proof), ``formal_pen_bmc20_qam16`` (depth 20) and
``formal_pen_bmc12_mixed`` (depth 12), in 1,644, 1,279 and 383 s of
process time. The machine was shared in that run, so the first two took
longer than the one-hour limit of their proof file in wall time, and the
limit was raised in a copy of the file for the run.

Each of the three new checks was seen to fire in ``unit_eng_l3`` on a fault
planted in a copy of the RTL: ``a_write_as_recomputed`` at 35 ns when the
probe state without a cut was stepped on visits without a probe,
``a_upd_from_s1`` when the probe flag was copied from ``i_s1_probe``
instead of ``o_s1_probe``, and ``a_no_write_in_flight`` when the engine
cleared the context of its S1 instead of the loaded one.

The precondition is checked in simulation only on the engine's side. The
pen proofs assume it, and the engine proof keeps ``jsd_pen`` as a black box
and reads the RTL without its assertions, so ``a_one_stage_per_ctx``,
``a_load_to_waiting_ctx`` and the two pen checks above run only in the
engine and top-level simulations.

Cost and path
^^^^^^^^^^^^^

Each variant carries its alive mask (64 bits) and limit (7 bits) from S3
into S4, 284 flops for the four, because S3 holds the whole steps already
and S4 their diagonals. The two probe states take 41 bits each in S3 and in
S4, 164 flops, and S2 takes lo and t, 12 flops. This comes to about 460
flops per engine, or 5,520 for twelve engines. The change removes the S4
read of the level state (32 entries of the 115 bits that the write used,
namely diagonal, alive mask, code and probe state) and the S4 copies of
four staircase steps, three cut masks and two bisection steps. S2 gains two
bisection steps, each a 7-bit sum and compare and a halving. The engine's
synthesis counts 447 more registers and 3,856 fewer cells. The stored
probe levels add 12 bits per level and 24 in S4, 408 registers (see
Enumerator state write under Synthesis).

In both full builds the worst path starts at ``s4_ctx_r``, which selects
the read of every bit of the 32 level entries, and runs through the cut
masks, the staircase step and the 4-to-1 select into ``level_r`` and
``left_r``. After the change ``s4_ctx_r`` and ``s4_level_r`` only decode the
write enable of each entry, and the write data come from registers through
the one select. The paths that remain into the level state start at the two
compares of S4 and pass that select and the write mux of each entry. In the
engine alone they have +188.9 ps.

Stage budget
~~~~~~~~~~~~

The look-ahead adds no add wider than 8 bits to any stage of the pen, and
the selection of the pair above (``o_sel_*``) reads no look-ahead field.

* S1: the level read that S2 already takes, which gives the stored levels
  of the probe pair. The engine's digit recode follows.
* S2: two 8-bit subtractions per mask for the cut edges, a constant compare
  per position, four staircase steps side by side instead of two, and the
  two bisection steps of the state write. Each staircase step is still a
  compare per position, a 64-bit OR and two mask ANDs.
* S3: four highest-set searches of six select levels instead of two, and
  beside them four rank-to-level conversions of 6 bits for the probe levels
  of both probe states. Behind each search comes the quadrature rank of
  its next pair, and beside them the spans of both dimensions.
* S4: the eight rank-to-level conversions of the variants' next pairs,
  from registered ranks and spans. The state write is one 4-to-1 select of
  registered states by the two compares and reads no level state.

The level state grows by 53 bits (41 of probe state and 12 of probe
levels), or 1,696 flops for the 32 levels of an engine. The S2 copies of the probe state and the two extra variants of S3
and S4 add 214 flops, and carrying the state write to S4 about 460 more
(see State write). The S4 registers of the variants' quadrature ranks (6
bits each) and of the span (7 bits) and far side of both dimensions add 40
flops, of which synthesis drops the top bit of each span, which is always
0, and the S4 copy of the code goes.

Synthesized alone (``make synth-units UNIT=jsd_pen``), the pen has 30,746
cells and 4,931 registers, against 18,982 and 3,409 for the same run on
the pen without the look-ahead. A run with two steps in the state write
instead of four gave 29,561 cells. The run alone gives every port 40% of
the period, so its worst paths run from port to port (the selection into
``o_sel_rank_q``, -731.3 ps, and -473.5 ps without the look-ahead, on an
unchanged path) and say little about the engine, where these ports are
registers or short paths. Its paths into the level state from the outcome
index (``i_upd_ctx``, ``i_upd_level``) end at -414.5 ps against -189.9 ps.
In the engine that index is a register of S4 and the late inputs are the
two compares, whose paths the run alone does not single out. In the
engine's own synthesis with the look-ahead that state write was the worst
path, at +48.1 ps, until it was carried from S2 (section Synthesis). The
figures of this paragraph are of the pen before that change.
