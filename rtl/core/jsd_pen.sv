// Pair enumerator: rank-sum order with the staircase of removed pairs, per context and level.
module jsd_pen
  import jsd_pkg::*;
#(
    parameter int unsigned CONTEXTS = NUM_CTX,
    parameter int unsigned LEVELS   = NT_MAX,
    parameter int unsigned GRID     = PAM_MAX   // PAM levels of the largest code
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONTEXT START
    input logic             i_clear_valid,
    input logic [CTX_W-1:0] i_clear_ctx,

    // LEVEL ENTRY
    input logic               i_enter_valid,
    input logic [  CTX_W-1:0] i_enter_ctx,
    input logic [LEVEL_W-1:0] i_enter_level,
    input logic [  QAM_W-1:0] i_enter_code,

    // NEXT PAIR
    input  logic [  CTX_W-1:0] i_sel_ctx,
    input  logic [LEVEL_W-1:0] i_sel_level,
    output logic [  PAM_W-1:0] o_sel_rank_i,
    output logic [  PAM_W-1:0] o_sel_rank_q,       // for checks, in the selection cycle
    output logic [  PAM_W-1:0] o_sel_late_rank_q,  // the cycle after the selection
    output logic [  PAM_W-1:0] o_sel_pam_i,        // levels in the cycle after the selection
    output logic [  PAM_W-1:0] o_sel_pam_q,
    output logic               o_sel_found,

    // NEXT PAIRS OF A VISIT IN S1, BOTH OUTCOMES IN S4
    input  logic                          i_s1_valid,
    input  logic [  CTX_W-1:0]            i_s1_ctx,
    input  logic [LEVEL_W-1:0]            i_s1_level,
    input  logic [  PAM_W-1:0]            i_s1_rank_i,
    input  logic                          i_s1_slice,      // first visit of the level
    input  logic [        1:0][PAM_W-1:0] i_s1_p0,         // [1] in-phase
    input  logic [        1:0]            i_s1_up,
    input  logic                          i_s1_probe,      // look-ahead on, not the first visit
    output logic                          o_s1_probe,
    output logic [        1:0][PAM_W-1:0] o_s1_probe_pam,  // [1] in-phase
    output logic [        3:0]            o_s4_found,      // by {probe cut made, pair removed}
    output logic [        3:0][PAM_W-1:0] o_s4_rank_i,
    output logic [        3:0][PAM_W-1:0] o_s4_rank_q,
    output logic [        3:0][PAM_W-1:0] o_s4_pam_i,
    output logic [        3:0][PAM_W-1:0] o_s4_pam_q,

    // VISIT OUTCOME
    input logic                          i_upd_valid,
    input logic [  CTX_W-1:0]            i_upd_ctx,
    input logic [LEVEL_W-1:0]            i_upd_level,
    input logic [  PAM_W-1:0]            i_upd_rank_i,
    input logic [  PAM_W-1:0]            i_upd_rank_q,
    input logic                          i_upd_remove,
    input logic                          i_upd_probe,       // the visit made a probe
    input logic                          i_upd_probe_over,  // over the level radius
    input logic                          i_upd_slice,       // first visit of the level
    input logic [        1:0][PAM_W-1:0] i_upd_p0,          // [1] in-phase
    input logic [        1:0]            i_upd_up,

    // LEVELS WITH PAIRS LEFT
    output logic [CONTEXTS-1:0][LEVELS-1:0] o_left
);

  localparam int unsigned DIAG_W = PAM_W + 1;
  localparam int unsigned ENTRIES = CONTEXTS * LEVELS;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef enum logic [1:0] {
    PROBE_D,
    PROBE_I,
    PROBE_Q,
    PROBE_DONE
  } probe_phase_e;

  // A cut is the lowest rank outside it, L when nothing is cut.
  typedef struct packed {
    logic [DIAG_W-1:0] m_d;  // diagonal
    logic [DIAG_W-1:0] m_i;
    logic [DIAG_W-1:0] m_q;
  } cuts_t;

  // The bound hi of a phase is the cut of that phase less one, so it is not
  // held apart.
  typedef struct packed {
    probe_phase_e     phase;
    logic [PAM_W-1:0] lo;
    logic [PAM_W-1:0] t;      // result of phase D
    logic [PAM_W-1:0] rank;   // of the next probe on its axis or the diagonal
    cuts_t            cuts;
  } probe_t;

  typedef struct packed {
    logic [DIAG_W-1:0]     diag;
    logic [GRID-1:0]       alive;      // by in-phase rank, inside the cuts
    logic [DIAG_W-1:0]     limit;      // highest in-phase rank still to visit
    logic [QAM_W-1:0]      code;
    logic [1:0][PAM_W-1:0] p0;
    logic [1:0]            up;
    probe_t                probe;
    logic [1:0][PAM_W-1:0] probe_pam;  // levels of the next probe pair
  } level_t;

  level_t [ENTRIES-1:0] level_r;
  level_t [ENTRIES-1:0] level_nxt;
  logic   [ENTRIES-1:0] left_r;
  logic   [ENTRIES-1:0] left_nxt;

  // ENTRY INDICES
  function automatic logic [ENTRY_W-1:0] entry_of(logic [CTX_W-1:0] ctx, logic [LEVEL_W-1:0] level);
    return ENTRY_W'(ctx * LEVELS + level);
  endfunction

  logic [ENTRY_W-1:0] sel_entry;
  logic [ENTRY_W-1:0] s1_entry;
  logic [ENTRY_W-1:0] upd_entry;
  logic [ENTRY_W-1:0] enter_entry;

  assign sel_entry   = entry_of(i_sel_ctx, i_sel_level);
  assign s1_entry    = entry_of(i_s1_ctx, i_s1_level);
  assign upd_entry   = entry_of(i_upd_ctx, i_upd_level);
  assign enter_entry = entry_of(i_enter_ctx, i_enter_level);

  // GRID HELPERS

  // Positions i of diagonal s with both ranks on the grid of L levels.
  function automatic logic [GRID-1:0] grid_mask(logic [DIAG_W-1:0] s, logic [QAM_W-1:0] code);
    logic        [GRID-1:0] mask;
    int unsigned            levels;
    levels = 1 << code;
    for (int unsigned i = 0; i < GRID; i++) begin
      mask[i] = (i < levels) && (i <= int'(s)) && (int'(s) - i < levels);
    end
    return mask;
  endfunction

  // Span of one dimension around p0, which the zig-zag levels of every
  // rank take. It depends on p0, the direction and the order alone.
  typedef struct packed {
    logic [PAM_W:0] both;       // levels on the nearer side of p0
    logic           beyond_up;  // ranks past 2 x both step upwards
  } span_t;

  function automatic span_t span_of(logic [PAM_W-1:0] p0, logic up, logic [QAM_W-1:0] code);
    logic  [PAM_W:0] top;
    logic  [PAM_W:0] ahead;  // levels on the side of the direction
    logic  [PAM_W:0] behind;
    span_t           span;
    top            = (PAM_W + 1)'((1 << code) - 1);
    ahead          = up ? top - (PAM_W + 1)'(p0) : (PAM_W + 1)'(p0);
    behind         = up ? (PAM_W + 1)'(p0) : top - (PAM_W + 1)'(p0);
    span.both      = ahead < behind ? ahead : behind;
    span.beyond_up = (ahead > behind) == up;
    return span;
  endfunction

  // Zig-zag level of a rank, closed form, from the span of its dimension.
  function automatic logic [PAM_W-1:0] span_level(logic [PAM_W-1:0] rank, logic [PAM_W-1:0] p0,
                                                  logic up, span_t span);
    logic [PAM_W-1:0] half;
    logic [PAM_W-1:0] beyond;
    half   = PAM_W'(((PAM_W + 1)'(rank) + 1'b1) >> 1);
    beyond = rank - span.both[PAM_W-1:0];

    // The level stays in range, so the sums wrap safely at PAM_W bits.
    if (rank == '0) begin
      return p0;
    end else if ((PAM_W + 1)'(rank) <= (span.both << 1)) begin
      return rank[0] == up ? p0 + half : p0 - half;
    end else if (span.beyond_up) begin
      return p0 + beyond;
    end
    return p0 - beyond;
  endfunction

  function automatic logic [PAM_W-1:0] rank_to_pam(logic [PAM_W-1:0] rank, logic [PAM_W-1:0] p0,
                                                   logic up, logic [QAM_W-1:0] code);
    return span_level(rank, p0, up, span_of(p0, up, code));
  endfunction

  // Highest set bit by halving, six mux levels deep.
  function automatic logic [PAM_W-1:0] highest_set(logic [GRID-1:0] bits);
    logic [PAM_W-1:0] index;
    logic [     63:0] v64;
    logic [     31:0] v32;
    logic [     15:0] v16;
    logic [      7:0] v8;
    // The lowest bit never decides the index, since it is 0 by default.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      3:0] v4;
    /* verilator lint_on UNUSEDSIGNAL */
    v64           = '0;
    v64[GRID-1:0] = bits;
    index[5]      = |v64[63:32];
    v32           = index[5] ? v64[63:32] : v64[31:0];
    index[4]      = |v32[31:16];
    v16           = index[4] ? v32[31:16] : v32[15:0];
    index[3]      = |v16[15:8];
    v8            = index[3] ? v16[15:8] : v16[7:0];
    index[2]      = |v8[7:4];
    v4            = index[2] ? v8[7:4] : v8[3:0];
    index[1]      = |v4[3:2];
    index[0]      = index[1] ? v4[3] : v4[1];
    return index;
  endfunction

  // LOOK-AHEAD HELPERS

  // Cut of the phase being bisected, hi plus one.
  function automatic logic [DIAG_W-1:0] phase_cut(probe_phase_e phase, cuts_t cuts);
    case (phase)
      PROBE_D: return cuts.m_d;
      PROBE_I: return cuts.m_i;
      default: return cuts.m_q;
    endcase
  endfunction

  // Cuts after a probe found over the level radius.
  function automatic cuts_t probe_cut(probe_phase_e phase, logic [PAM_W-1:0] rank, cuts_t cuts);
    cuts_t cut;
    cut = cuts;
    case (phase)
      PROBE_D: cut.m_d = DIAG_W'(rank);
      PROBE_I: cut.m_i = DIAG_W'(rank);
      PROBE_Q: cut.m_q = DIAG_W'(rank);
      default: ;
    endcase
    return cut;
  endfunction

  // Positions i of diagonal s inside the cuts. The pair (i, s-i) has q < m
  // exactly when i > s - m, so each cut takes one subtraction and the
  // positions compare with it as constants.
  function automatic logic [GRID-1:0] inside_mask(logic [DIAG_W-1:0] s, cuts_t cuts);
    logic        [  GRID-1:0] mask;
    logic signed [DIAG_W+1:0] edge_d;
    logic signed [DIAG_W+1:0] edge_q;
    edge_d = $signed({2'b00, s}) - $signed({2'b00, cuts.m_d});
    edge_q = $signed({2'b00, s}) - $signed({2'b00, cuts.m_q});
    for (int unsigned i = 0; i < GRID; i++) begin
      mask[i] = DIAG_W'(i) < cuts.m_i && $signed((DIAG_W + 2)'(i)) > edge_q &&
          (DIAG_W'(i) < cuts.m_d || $signed((DIAG_W + 2)'(i)) > edge_d);
    end
    return mask;
  endfunction

  // Zig-zag levels of the probe pair of a state, [1] in-phase. The pair is
  // (d, d), (d, 0) or (0, d) by phase, and rank 0 is the slice.
  function automatic logic [1:0][PAM_W-1:0] probe_levels(
      probe_phase_e phase, logic [PAM_W-1:0] rank, logic [1:0][PAM_W-1:0] p0, logic [1:0] up,
      logic [QAM_W-1:0] code);
    logic [1:0][PAM_W-1:0] levels;
    levels[1] = rank_to_pam(rank, p0[1], up[1], code);
    levels[0] = rank_to_pam(rank, p0[0], up[0], code);
    if (phase == PROBE_Q) begin
      levels[1] = p0[1];
    end
    if (phase == PROBE_I) begin
      levels[0] = p0[0];
    end
    return levels;
  endfunction

  // Bisection after one probe, then the phase moves while lo = hi. Each
  // axis phase starts from t with its own cut, which is still L.
  function automatic probe_t probe_step(probe_t probe, logic over, logic [QAM_W-1:0] code);
    probe_t              step;
    logic   [ PAM_W-1:0] top;
    logic   [DIAG_W-1:0] levels;
    top    = PAM_W'((1 << code) - 1);
    levels = DIAG_W'(1 << code);
    step   = probe;
    if (probe.phase == PROBE_DONE) begin
      return step;
    end

    if (over) begin
      step.cuts = probe_cut(probe.phase, probe.rank, probe.cuts);
    end else begin
      step.lo = probe.rank;
    end

    if (DIAG_W'(step.lo) + 1'b1 == phase_cut(probe.phase, step.cuts)) begin
      if (probe.phase == PROBE_D) begin
        step.t = step.lo;
      end
      step.lo = step.t;
      if (probe.phase == PROBE_Q || step.t == top) begin
        step.phase = PROBE_DONE;
      end else if (probe.phase == PROBE_D) begin
        step.phase = PROBE_I;
      end else begin
        step.phase = PROBE_Q;
      end
    end

    if (step.phase == probe.phase) begin
      step.rank = PAM_W'((DIAG_W'(step.lo) + phase_cut(probe.phase, step.cuts)) >> 1);
    end else begin
      step.rank = PAM_W'((DIAG_W'(step.t) + levels) >> 1);
    end
    return step;
  endfunction

  // SELECTION
  /* verilator lint_off UNUSEDSIGNAL */
  level_t             sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [ GRID-1:0] sel_open;
  logic   [PAM_W-1:0] sel_rank_i;

  always_comb begin
    sel        = level_r[sel_entry];
    sel_open   = open_mask(sel.alive, sel.limit);
    sel_rank_i = highest_set(sel_open);
  end

  assign o_sel_found  = sel_open != '0;
  assign o_sel_rank_i = sel_rank_i;
  assign o_sel_rank_q = PAM_W'(sel.diag - DIAG_W'(sel_rank_i));

  // The quadrature rank and the zig-zag levels of a selection follow one
  // cycle later, so that the search for the in-phase rank fills the cycle
  // of its own. The rank of the selection cycle serves only the proof
  // checker and harness, which read the selection in that cycle.
  logic [DIAG_W-1:0]            sel_diag_r;
  logic [ PAM_W-1:0]            sel_rank_i_r;
  logic [ PAM_W-1:0]            sel_rank_q;
  logic [       1:0][PAM_W-1:0] sel_p0_r;
  logic [       1:0]            sel_up_r;
  logic [ QAM_W-1:0]            sel_code_r;

  always_ff @(posedge i_clk) begin
    sel_diag_r   <= sel.diag;
    sel_rank_i_r <= sel_rank_i;
    sel_p0_r     <= sel.p0;
    sel_up_r     <= sel.up;
    sel_code_r   <= sel.code;
  end

  assign sel_rank_q        = PAM_W'(sel_diag_r - DIAG_W'(sel_rank_i_r));
  assign o_sel_late_rank_q = sel_rank_q;
  assign o_sel_pam_i       = rank_to_pam(sel_rank_i_r, sel_p0_r[1], sel_up_r[1], sel_code_r);
  assign o_sel_pam_q       = rank_to_pam(sel_rank_q, sel_p0_r[0], sel_up_r[0], sel_code_r);

  // NEXT PAIRS OF THE VISITED LEVEL
  typedef struct packed {
    logic [DIAG_W-1:0] diag;
    logic [GRID-1:0]   alive;
    logic [DIAG_W-1:0] limit;
  } step_t;

  // The positions below the visited rank and the removed one are a compare
  // per position, so the rank enters no wide shift or decrement. The alive
  // mask comes with the cut of the visit applied, and a new diagonal is
  // cleared outside the cuts, because the staircase alone keeps (m_D, m_D),
  // (m_I, 0) and (0, m_Q).
  function automatic step_t level_step(logic [DIAG_W-1:0] diag, logic [GRID-1:0] alive,
                                       logic [QAM_W-1:0] code, logic [PAM_W-1:0] rank_i,
                                       logic remove, logic [GRID-1:0] next_inside);
    logic  [  GRID-1:0] kept;
    logic  [  GRID-1:0] below;
    logic  [  GRID-1:0] closed;
    logic  [DIAG_W-1:0] next_diag;
    step_t              step;
    for (int unsigned i = 0; i < GRID; i++) begin
      kept[i]  = alive[i] && !(remove && PAM_W'(i) == rank_i);
      below[i] = PAM_W'(i) < rank_i;
    end
    if ((kept & below) != '0) begin
      step.diag  = diag;
      step.alive = kept;
      step.limit = DIAG_W'(rank_i) - 1'b1;
    end else begin
      closed     = kept | ~grid_mask(diag, code);
      next_diag  = diag + 1'b1;
      step.alive = closed & {closed[GRID-2:0], 1'b1} & grid_mask(next_diag, code) & next_inside;
      step.diag  = next_diag;
      step.limit = next_diag;
    end
    return step;
  endfunction

  // Open positions of a step: alive and not past the limit.
  function automatic logic [GRID-1:0] open_mask(logic [GRID-1:0] alive, logic [DIAG_W-1:0] limit);
    logic [GRID-1:0] open;
    for (int unsigned i = 0; i < GRID; i++) begin
      open[i] = alive[i] && (DIAG_W'(i) <= limit);
    end
    return open;
  endfunction

  // S1 reads the visited level, which nothing else writes until the
  // visit's own S4, so the state that S4 writes is formed from this read.
  // S2 steps it for the four outcomes and steps the probe for both of its
  // outcomes, S3 searches for the next pair of each step and gives its
  // ranks and zig-zag levels, and S4 writes the state that the two compares
  // pick. The limit of the visited level is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  level_t s1_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s1_level       = level_r[s1_entry];

  // PROBE PAIR
  // The levels of the next probe are kept in the level state, so S1 only
  // reads them. Probes are made on horizontal visits alone, after the
  // first visit has written the slice and direction that they come from.
  assign o_s1_probe     = i_s1_valid && i_s1_probe && s1_level.probe.phase != PROBE_DONE;
  assign o_s1_probe_pam = s1_level.probe_pam;

  logic                           s2_valid_r;
  logic   [DIAG_W-1:0]            s2_diag_r;
  logic   [  GRID-1:0]            s2_alive_r;
  logic   [ QAM_W-1:0]            s2_code_r;
  logic   [       1:0][PAM_W-1:0] s2_p0_r;
  logic   [       1:0]            s2_up_r;
  logic   [ PAM_W-1:0]            s2_rank_i_r;
  logic                           s2_probe_r;
  probe_t                         s2_level_probe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_diag_r        <= s1_level.diag;
    s2_alive_r       <= s1_level.alive;
    s2_code_r        <= s1_level.code;
    s2_p0_r          <= i_s1_slice ? i_s1_p0 : s1_level.p0;
    s2_up_r          <= i_s1_slice ? i_s1_up : s1_level.up;
    s2_rank_i_r      <= i_s1_rank_i;
    s2_probe_r       <= o_s1_probe;
    s2_level_probe_r <= s1_level.probe;
  end

  // Variant [v] has the probe's cut when v[1] is set and the visited pair
  // removed when v[0] is set. Without a probe the cut variants repeat the
  // others, and the probe state without a cut is the stored one.
  cuts_t                       s2_cut;
  logic   [     1:0][GRID-1:0] s2_next_inside;
  logic   [GRID-1:0]           s2_cut_alive;
  step_t  [     3:0]           s2_step;
  probe_t [     1:0]           s2_probe_after;  // [1] probe over

  always_comb begin
    s2_cut = s2_probe_r ? probe_cut(s2_level_probe_r.phase, s2_level_probe_r.rank,
                                    s2_level_probe_r.cuts) : s2_level_probe_r.cuts;
    s2_cut_alive = s2_alive_r & inside_mask(s2_diag_r, s2_cut);
    s2_next_inside[0] = inside_mask(s2_diag_r + 1'b1, s2_level_probe_r.cuts);
    s2_next_inside[1] = inside_mask(s2_diag_r + 1'b1, s2_cut);
    for (int unsigned v = 0; v < 4; v++) begin
      s2_step[v] = level_step(
        s2_diag_r,
        v[1] ? s2_cut_alive : s2_alive_r,
        s2_code_r,
        s2_rank_i_r,
        v[0],
        s2_next_inside[v[1]]
      );
    end

    s2_probe_after[0] = s2_probe_r ? probe_step(s2_level_probe_r, 1'b0, s2_code_r) :
        s2_level_probe_r;
    s2_probe_after[1] = probe_step(s2_level_probe_r, 1'b1, s2_code_r);
  end

  logic                          s3_valid_r;
  logic   [QAM_W-1:0]            s3_code_r;
  logic   [      1:0][PAM_W-1:0] s3_p0_r;
  logic   [      1:0]            s3_up_r;
  step_t  [      3:0]            s3_step_r;
  probe_t [      1:0]            s3_probe_after_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_code_r        <= s2_code_r;
    s3_p0_r          <= s2_p0_r;
    s3_up_r          <= s2_up_r;
    s3_step_r        <= s2_step;
    s3_probe_after_r <= s2_probe_after;
  end

  // The ranks of each variant's next pair and the spans of both dimensions
  // are formed here, and S4 forms the levels from them, so that no add of
  // the levels waits for the engine's compares or follows the searches.
  logic  [3:0]                       s3_found;
  logic  [3:0][PAM_W-1:0]            s3_rank_i;
  logic  [3:0][PAM_W-1:0]            s3_rank_q;
  span_t [1:0]                       s3_span;
  logic  [1:0][      1:0][PAM_W-1:0] s3_probe_pam;  // [1] probe over

  always_comb begin
    logic [GRID-1:0] open;
    for (int unsigned v = 0; v < 4; v++) begin
      open         = open_mask(s3_step_r[v].alive, s3_step_r[v].limit);
      s3_rank_i[v] = highest_set(open);
      s3_found[v]  = open != '0;
      s3_rank_q[v] = PAM_W'(s3_step_r[v].diag - DIAG_W'(s3_rank_i[v]));
    end
    for (int unsigned d = 0; d < 2; d++) begin
      s3_span[d] = span_of(s3_p0_r[d], s3_up_r[d], s3_code_r);
    end
    for (int unsigned c = 0; c < 2; c++) begin
      s3_probe_pam[c] = probe_levels(s3_probe_after_r[c].phase, s3_probe_after_r[c].rank, s3_p0_r,
                                     s3_up_r, s3_code_r);
    end
  end

  logic                               s4_valid_r;
  logic   [1:0][PAM_W-1:0]            s4_p0_r;
  logic   [1:0]                       s4_up_r;
  logic   [3:0]                       s4_found_r;
  logic   [3:0][PAM_W-1:0]            s4_rank_i_r;
  logic   [3:0][PAM_W-1:0]            s4_rank_q_r;
  span_t  [1:0]                       s4_span_r;
  step_t  [3:0]                       s4_step_r;
  probe_t [1:0]                       s4_probe_after_r;
  logic   [1:0][      1:0][PAM_W-1:0] s4_probe_pam_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_p0_r          <= s3_p0_r;
    s4_up_r          <= s3_up_r;
    s4_found_r       <= s3_found;
    s4_rank_i_r      <= s3_rank_i;
    s4_rank_q_r      <= s3_rank_q;
    s4_span_r        <= s3_span;
    s4_step_r        <= s3_step_r;
    s4_probe_after_r <= s3_probe_after_r;
    s4_probe_pam_r   <= s3_probe_pam;
  end

  // Each variant's levels are kept as nets of their own, so that synthesis
  // cannot share one adder among the variants behind the engine's selects.
  (* keep *)logic [3:0][PAM_W-1:0] s4_pam_i;
  (* keep *)logic [3:0][PAM_W-1:0] s4_pam_q;

  always_comb begin
    for (int unsigned v = 0; v < 4; v++) begin
      s4_pam_i[v] = span_level(s4_rank_i_r[v], s4_p0_r[1], s4_up_r[1], s4_span_r[1]);
      s4_pam_q[v] = span_level(s4_rank_q_r[v], s4_p0_r[0], s4_up_r[0], s4_span_r[0]);
    end
  end

  assign o_s4_found  = s4_found_r;
  assign o_s4_rank_i = s4_rank_i_r;
  assign o_s4_rank_q = s4_rank_q_r;
  assign o_s4_pam_i  = s4_pam_i;
  assign o_s4_pam_q  = s4_pam_q;

  // OUTCOME
  // The two compares pick one of the four states carried from S2, so they
  // reach the level state through one select and S4 reads no level state.
  logic                            upd_cut;  // the probe cut is made
  logic   [        1:0]            upd_index;  // by {probe cut made, pair removed}
  step_t                           upd_pick;
  probe_t                          upd_probe;
  logic   [        1:0][PAM_W-1:0] upd_probe_pam;
  logic                            upd_left;
  logic   [ENTRIES-1:0]            upd_hit;

  always_comb begin
    upd_cut = i_upd_probe && i_upd_probe_over;
    upd_index = {upd_cut, i_upd_remove};
    upd_pick = s4_step_r[upd_index];
    upd_probe = s4_probe_after_r[upd_cut];
    upd_probe_pam = s4_probe_pam_r[upd_cut];
    upd_left = s4_found_r[upd_index];
  end

  // STATE UPDATE
  always_comb begin
    level_nxt = level_r;
    left_nxt  = left_r;

    if (i_upd_valid) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        upd_hit[e] = (e == int'(upd_entry));
      end
    end else begin
      upd_hit = '0;
    end

    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (upd_hit[e]) begin
        level_nxt[e].p0        = s4_p0_r;
        level_nxt[e].up        = s4_up_r;
        level_nxt[e].diag      = upd_pick.diag;
        level_nxt[e].alive     = upd_pick.alive;
        level_nxt[e].limit     = upd_pick.limit;
        level_nxt[e].probe     = upd_probe;
        level_nxt[e].probe_pam = upd_probe_pam;
        left_nxt[e]            = upd_left;
      end
    end

    // Entry wins over an outcome only at another level of the same
    // context, so both can land in one cycle.
    if (i_enter_valid) begin
      level_nxt[enter_entry].diag           = '0;
      level_nxt[enter_entry].alive          = GRID'(1);
      level_nxt[enter_entry].limit          = '0;
      level_nxt[enter_entry].code           = i_enter_code;
      level_nxt[enter_entry].probe.phase    = PROBE_D;
      level_nxt[enter_entry].probe.lo       = '0;
      level_nxt[enter_entry].probe.t        = '0;
      level_nxt[enter_entry].probe.rank     = PAM_W'((1 << i_enter_code) >> 1);
      level_nxt[enter_entry].probe.cuts.m_d = DIAG_W'(1 << i_enter_code);
      level_nxt[enter_entry].probe.cuts.m_i = DIAG_W'(1 << i_enter_code);
      level_nxt[enter_entry].probe.cuts.m_q = DIAG_W'(1 << i_enter_code);
      left_nxt[enter_entry]                 = 1'b1;
    end

    if (i_clear_valid) begin
      left_nxt[i_clear_ctx*LEVELS+:LEVELS] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else begin
      left_r <= left_nxt;
    end
  end

  // Level contents are meaningful only while the left flag is set, so
  // they carry no reset.
  always_ff @(posedge i_clk) begin
    level_r <= level_nxt;
  end

  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      o_left[c] = left_r[c*LEVELS+:LEVELS];
    end
  end

  // ASSERTIONS
  a_sel_has_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> left_r[upd_entry]);

  // The found bit of a variant is a test of its open mask and the written
  // flag is that bit, so this checks that the step leaves an open position
  // exactly when its alive mask is not empty.
  a_next_pair_matches_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_valid_r && i_upd_valid) |-> o_s4_found[upd_index] == (upd_pick.alive != '0));

  a_no_probe_no_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_valid_r && i_upd_valid && !i_upd_probe) |-> o_s4_found[3:2] == o_s4_found[1:0]
      && o_s4_rank_i[3:2] == o_s4_rank_i[1:0] && o_s4_rank_q[3:2] == o_s4_rank_q[1:0]);

  a_enter_other_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_upd_valid && i_enter_valid && i_upd_ctx == i_enter_ctx) |-> i_upd_level != i_enter_level);

  a_visited_alive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> level_r[upd_entry].alive[i_upd_rank_i]);

  a_visited_on_diag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> DIAG_W'(i_upd_rank_i) + DIAG_W'(i_upd_rank_q)
                      == level_r[upd_entry].diag);

  a_visit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> DIAG_W'(i_upd_rank_i) <= level_r[upd_entry].limit);

  // LOOK-AHEAD
  a_sel_inside_cuts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (left_r[sel_entry] && o_sel_found) |-> inside_mask(
      sel.diag, sel.probe.cuts
  ) [sel_rank_i]);

  a_probe_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s1_probe |-> DIAG_W'(s1_level.probe.rank) < DIAG_W'(1 << s1_level.code)
      && DIAG_W'(s1_level.probe.rank) > DIAG_W'(s1_level.probe.lo)
      && DIAG_W'(s1_level.probe.rank) < phase_cut(
      s1_level.probe.phase, s1_level.probe.cuts
  ));

  // In phases D, I and Q lo is below hi, since the phase moves on at lo = hi.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_probe_bounds
    a_probe_lo_below_hi :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (left_r[e] && level_r[e].probe.phase != PROBE_DONE) |-> DIAG_W'(level_r[e].probe.lo) + 1'b1
        < phase_cut(
        level_r[e].probe.phase, level_r[e].probe.cuts
    ));

    a_alive_inside_cuts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        left_r[e] |-> (level_r[e].alive & ~inside_mask(
        level_r[e].diag, level_r[e].probe.cuts
    )) == '0);
  end

  // A level with pairs left has an open position, at every diagonal up to
  // 126 and every limit.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_left_open
    a_left_has_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) left_r[e] |-> open_mask(
        level_r[e].alive, level_r[e].limit
    ) != '0);
  end

`ifndef SYNTHESIS
  // REFERENCE WRITE
  // The write as it was formed before the state was carried from S2, from
  // the level read in S4 and the outcome ports.
  /* verilator lint_off UNUSEDSIGNAL */
  level_t                         upd_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [DIAG_W-1:0]            upd_diag;
  logic   [ QAM_W-1:0]            upd_code;
  logic   [  GRID-1:0]            upd_alive;  // with the visited pair removed
  cuts_t  [       1:0]            upd_cuts;  // [1] with the probe's cut
  logic                           upd_stays;  // on its diagonal
  logic   [  GRID-1:0]            reference_cut_alive;
  logic   [       1:0][ GRID-1:0] reference_next_inside;
  step_t  [       3:0]            reference_step;
  probe_t [       1:0]            reference_probe_after;  // [1] probe over
  step_t                          reference_pick;
  probe_t                         reference_probe;
  logic                           reference_left;
  logic   [       1:0][PAM_W-1:0] reference_p0;
  logic   [       1:0]            reference_up;
  logic   [       1:0][PAM_W-1:0] reference_probe_pam;

  always_comb begin
    upd_level = level_r[upd_entry];
    upd_diag  = upd_level.diag;
    upd_code  = upd_level.code;
    upd_alive = upd_level.alive;
    if (i_upd_remove) begin
      upd_alive[i_upd_rank_i] = 1'b0;
    end

    upd_cuts[0] = upd_level.probe.cuts;
    upd_cuts[1] = probe_cut(upd_level.probe.phase, upd_level.probe.rank, upd_level.probe.cuts);
    reference_cut_alive = upd_level.alive & inside_mask(upd_diag, upd_cuts[1]);
    for (int unsigned c = 0; c < 2; c++) begin
      reference_next_inside[c] = inside_mask(upd_diag + 1'b1, upd_cuts[c]);
      reference_probe_after[c] = probe_step(upd_level.probe, c[0], upd_code);
    end
    for (int unsigned v = 0; v < 4; v++) begin
      reference_step[v] = level_step(
        upd_diag,
        v[1] ? reference_cut_alive : upd_level.alive,
        upd_code,
        i_upd_rank_i,
        v[0],
        reference_next_inside[v[1]]
      );
    end

    reference_pick = reference_step[upd_index];
    reference_left = reference_pick.alive != '0;
    reference_probe = i_upd_probe ? reference_probe_after[i_upd_probe_over] : upd_level.probe;
    reference_p0 = i_upd_slice ? i_upd_p0 : upd_level.p0;
    reference_up = i_upd_slice ? i_upd_up : upd_level.up;
    reference_probe_pam = probe_levels(reference_probe.phase, reference_probe.rank, reference_p0,
                                       reference_up, upd_code);
    upd_stays = upd_pick.diag == upd_diag;
  end

  // COPIES OF S1
  // [0] S2, [2] S4
  logic [2:0][  CTX_W-1:0] copy_ctx_r;
  logic [2:0][LEVEL_W-1:0] copy_level_r;
  logic [2:0][  PAM_W-1:0] copy_rank_i_r;
  logic [2:0]              copy_slice_r;
  logic [2:0]              copy_probe_r;
  logic                    entry_in_flight;
  logic                    clear_in_flight;

  always_ff @(posedge i_clk) begin
    copy_ctx_r    <= {copy_ctx_r[1:0], i_s1_ctx};
    copy_level_r  <= {copy_level_r[1:0], i_s1_level};
    copy_rank_i_r <= {copy_rank_i_r[1:0], i_s1_rank_i};
    copy_slice_r  <= {copy_slice_r[1:0], i_s1_slice};
    copy_probe_r  <= {copy_probe_r[1:0], o_s1_probe};
  end

  always_comb begin
    entry_in_flight = (i_s1_valid && i_enter_ctx == i_s1_ctx && i_enter_level == i_s1_level)
        || (s2_valid_r && i_enter_ctx == copy_ctx_r[0] && i_enter_level == copy_level_r[0])
        || (s3_valid_r && i_enter_ctx == copy_ctx_r[1] && i_enter_level == copy_level_r[1]);
    clear_in_flight = (i_s1_valid && i_clear_ctx == i_s1_ctx)
        || (s2_valid_r && i_clear_ctx == copy_ctx_r[0])
        || (s3_valid_r && i_clear_ctx == copy_ctx_r[1])
        || (s4_valid_r && i_clear_ctx == copy_ctx_r[2]);
  end

  // WRITE TIMING
  a_upd_from_s1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid == s4_valid_r && (!i_upd_valid || (i_upd_ctx == copy_ctx_r[2]
      && i_upd_level == copy_level_r[2] && i_upd_rank_i == copy_rank_i_r[2]
      && i_upd_slice == copy_slice_r[2] && i_upd_probe == copy_probe_r[2]
      && (!i_upd_slice || (i_upd_p0 == s4_p0_r && i_upd_up == s4_up_r)))));

  a_no_write_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_enter_valid && entry_in_flight) && !(i_clear_valid && clear_in_flight));

  a_write_as_recomputed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> upd_pick == reference_pick && upd_probe == reference_probe
      && upd_probe_pam == reference_probe_pam && s4_p0_r == reference_p0 && s4_up_r == reference_up
      && upd_left == reference_left);

  // The stored levels of a probe are those of its stored rank.
  a_probe_pam_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s1_probe |-> o_s1_probe_pam == probe_levels(
      s1_level.probe.phase, s1_level.probe.rank, s1_level.p0, s1_level.up, s1_level.code
  ));

  // VISITED LEVEL IN S4
  a_alive_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> (upd_alive & ~grid_mask(
      upd_diag, upd_code
  )) == '0);

  a_visited_inside_cuts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> inside_mask(
      upd_diag, upd_cuts[0]
  ) [i_upd_rank_i]);

  a_probe_not_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_upd_valid && i_upd_probe) |-> !i_upd_slice && upd_level.probe.phase != PROBE_DONE);

  // Within one entry the cuts and hi only fall and lo only rises, and the
  // phase moves only forward. Every phase starts its own bounds.
  a_cuts_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> upd_probe.cuts.m_d <= upd_cuts[0].m_d && upd_probe.cuts.m_i <= upd_cuts[0].m_i
      && upd_probe.cuts.m_q <= upd_cuts[0].m_q);

  a_phase_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> upd_probe.phase >= upd_level.probe.phase);

  a_bounds_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_upd_valid && upd_probe.phase == upd_level.probe.phase) |-> upd_probe.lo
      >= upd_level.probe.lo && phase_cut(
      upd_probe.phase, upd_probe.cuts
  ) <= phase_cut(
      upd_level.probe.phase, upd_level.probe.cuts
  ));

  // Removed pairs are tracked apart from the alive masks and the limits, so
  // a pair that came back on the same diagonal would be seen.
  logic [ENTRIES-1:0][GRID-1:0] removed_r;
  logic                         sel_left;
  logic                         sel_removed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      removed_r <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (upd_hit[e]) begin
          if (!upd_stays) begin
            removed_r[e] <= '0;
          end else if (i_upd_remove) begin
            removed_r[e][i_upd_rank_i] <= 1'b1;
          end
        end
        if (i_enter_valid && e == int'(enter_entry)) begin
          removed_r[e] <= '0;
        end
      end
    end
  end

  assign sel_left    = left_r[sel_entry];
  assign sel_removed = removed_r[sel_entry][sel_rank_i];

  a_removed_not_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel_left && o_sel_found) |-> !sel_removed);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_next_diag
    logic stepped;  // outcome moved this entry to its next diagonal
    logic off_grid;

    assign stepped  = upd_hit[e] && !upd_stays && !(i_enter_valid && e == int'(enter_entry));
    assign off_grid = (level_r[e].alive & ~grid_mask(level_r[e].diag, level_r[e].code)) != '0;

    // The step is registered here, because Verilator 5.052 shares the state
    // of a multi-cycle property among the copies of a generate loop.
    logic stepped_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stepped_r <= 1'b0;
      end else begin
        stepped_r <= stepped;
      end
    end

    a_next_mask_on_grid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stepped_r |-> !off_grid);
  end
`endif

endmodule
