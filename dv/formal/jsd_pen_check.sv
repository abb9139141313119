// Pair enumerator checker: staircase and look-ahead cuts, completeness, visiting order and probes.
module jsd_pen_check
  import jsd_pkg::*;
#(
  parameter int unsigned CONTEXTS = NUM_CTX,
  parameter int unsigned LEVELS = NT_MAX,
  parameter int unsigned GRID = PAM_MAX  // largest L checked
) (
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic                           i_clear_valid,
  input logic [CTX_W-1:0]               i_clear_ctx,
  input logic                           i_enter_valid,
  input logic [CTX_W-1:0]               i_enter_ctx,
  input logic [LEVEL_W-1:0]             i_enter_level,
  input logic [QAM_W-1:0]               i_enter_code,
  input logic [CTX_W-1:0]               i_sel_ctx,
  input logic [LEVEL_W-1:0]             i_sel_level,
  input logic [PAM_W-1:0]               o_sel_rank_i,
  input logic [PAM_W-1:0]               o_sel_rank_q,
  input logic                           o_sel_found,
  input logic                           i_s1_valid,
  input logic [CTX_W-1:0]               i_s1_ctx,
  input logic [LEVEL_W-1:0]             i_s1_level,
  input logic                           i_s1_probe,
  input logic                           o_s1_probe,
  input logic [1:0][PAM_W-1:0]          o_s1_probe_pam,
  input logic [3:0]                     o_s4_found,
  input logic [3:0][PAM_W-1:0]          o_s4_rank_i,
  input logic [3:0][PAM_W-1:0]          o_s4_rank_q,
  input logic [3:0][PAM_W-1:0]          o_s4_pam_i,
  input logic [3:0][PAM_W-1:0]          o_s4_pam_q,
  input logic                           i_upd_valid,
  input logic [CTX_W-1:0]               i_upd_ctx,
  input logic [LEVEL_W-1:0]             i_upd_level,
  input logic [PAM_W-1:0]               i_upd_rank_i,
  input logic [PAM_W-1:0]               i_upd_rank_q,
  input logic                           i_upd_remove,
  input logic                           i_upd_slice,
  input logic [1:0][PAM_W-1:0]          i_upd_p0,
  input logic [1:0]                     i_upd_up,
  input logic                           i_upd_probe,
  input logic                           i_upd_probe_over,
  input logic [NUM_CTX-1:0][NT_MAX-1:0] o_left
);

  localparam int unsigned ENTRIES = CONTEXTS * LEVELS;
  localparam int unsigned RANK_W = GRID > 2 ? $clog2(GRID) : 1;
  localparam int unsigned SUM_W = RANK_W + 1;
  localparam int unsigned STAIR_W = RANK_W + 1;  // also holds L, a cut that removes nothing
  localparam int unsigned LEVEL_VALUE_W = PAM_W + 2;

  typedef enum logic [1:0] {
    PHASE_D    = 2'd0,
    PHASE_I    = 2'd1,
    PHASE_Q    = 2'd2,
    PHASE_DONE = 2'd3
  } phase_e;

  typedef struct packed {
    logic                             live;
    logic [QAM_W-1:0]                 code;
    logic [SUM_W-1:0]                 diag;
    logic [GRID-1:0]                  alive;
    logic [SUM_W-1:0]                 cursor;
    logic [GRID-1:0][STAIR_W-1:0]     stair;  // lowest removed q at or left of i
    logic                             any_visit;
    logic [SUM_W-1:0]                 last_sum;
    logic [RANK_W-1:0]                last_q;
    phase_e                           phase;
    logic [RANK_W-1:0]                lo;
    logic [RANK_W-1:0]                hi;
    logic [RANK_W-1:0]                t;
    logic [STAIR_W-1:0]               cut_d;
    logic [STAIR_W-1:0]               cut_i;
    logic [STAIR_W-1:0]               cut_q;
    logic [1:0][PAM_W-1:0]            p0;  // [1] in-phase
    logic [1:0]                       up;
  } model_t;

  model_t [ENTRIES-1:0] model_r;
  model_t [ENTRIES-1:0] model_nxt;

  // GRID HELPERS
  function automatic int unsigned levels_of(logic [QAM_W-1:0] code);
    return 1 << code;
  endfunction

  function automatic logic on_grid(int i, int s, logic [QAM_W-1:0] code);
    return i >= 0 && i <= s && i < int'(levels_of(code)) && s - i < int'(levels_of(code));
  endfunction

  function automatic logic inside_cuts(model_t m, int i, int q);
    return i < int'(m.cut_i) && q < int'(m.cut_q) && (i < int'(m.cut_d) || q < int'(m.cut_d));
  endfunction

  // Alive, on the grid of the diagonal and inside the cuts.
  function automatic logic open_pair(model_t m, int i);
    return m.alive[i] && on_grid(i, int'(m.diag), m.code) && inside_cuts(m, i, int'(m.diag) - i);
  endfunction

  // Spec's next pair of a level: lowest q not below the cursor on the diagonal.
  function automatic logic next_pair(model_t m, output logic [RANK_W-1:0] rank_i,
                                     output logic [RANK_W-1:0] rank_q);
    logic found;
    found  = 1'b0;
    rank_i = '0;
    rank_q = '0;
    for (int i = 0; i < int'(GRID); i++) begin
      if (open_pair(m, i) && int'(m.diag) - i >= int'(m.cursor)) begin
        found  = 1'b1;
        rank_i = RANK_W'(i);
        rank_q = RANK_W'(int'(m.diag) - i);
      end
    end
    return found;
  endfunction

  function automatic logic [GRID-1:0] next_diagonal(model_t m);
    logic [GRID-1:0] next;
    logic a_here;
    logic a_left;
    for (int i = 0; i < int'(GRID); i++) begin
      a_here  = on_grid(i, int'(m.diag), m.code) ? open_pair(m, i) : 1'b1;
      a_left  = on_grid(i - 1, int'(m.diag), m.code) ? open_pair(m, i - 1) : 1'b1;
      next[i] = a_here && a_left && on_grid(i, int'(m.diag) + 1, m.code)
              && inside_cuts(m, i, int'(m.diag) + 1 - i);
    end
    return next;
  endfunction

  // Removed quadrant of (rank_i, rank_q), kept as the staircase of lowest q.
  function automatic model_t remove_quadrant(model_t m, int rank_i, int rank_q);
    model_t n;
    n = m;
    for (int i = 0; i < int'(GRID); i++) begin
      if (i >= rank_i && rank_q < int'(m.stair[i])) begin
        n.stair[i] = STAIR_W'(rank_q);
      end
    end
    return n;
  endfunction

  // Zig-zag level of a rank, walked out from the slice.
  function automatic logic [PAM_W-1:0] zigzag(int rank, logic [PAM_W-1:0] p0, logic up,
                                              logic [QAM_W-1:0] code);
    logic [PAM_W-1:0] level;
    int               count;
    int               ahead;
    int               behind;
    level = p0;
    count = 0;
    for (int m = 1; m < int'(GRID); m++) begin
      ahead  = up ? int'(p0) + m : int'(p0) - m;
      behind = up ? int'(p0) - m : int'(p0) + m;
      if (ahead >= 0 && ahead < int'(levels_of(code))) begin
        count++;
        if (count == rank) begin
          level = PAM_W'(ahead);
        end
      end
      if (behind >= 0 && behind < int'(levels_of(code))) begin
        count++;
        if (count == rank) begin
          level = PAM_W'(behind);
        end
      end
    end
    return level;
  endfunction

  // PROBE OF THE LOOK-AHEAD
  function automatic logic [RANK_W-1:0] probe_mid(model_t m);
    return RANK_W'((int'(m.lo) + int'(m.hi) + 1) >> 1);
  endfunction

  // Probe pair of the phase, [1] in-phase rank.
  function automatic logic [1:0][RANK_W-1:0] probe_pair(model_t m);
    logic [1:0][RANK_W-1:0] pair;
    pair[1] = m.phase == PHASE_Q ? '0 : probe_mid(m);
    pair[0] = m.phase == PHASE_I ? '0 : probe_mid(m);
    return pair;
  endfunction

  // Bounds, cut and removed set after a probe, with the chained phase moves.
  function automatic model_t probe_step(model_t m, logic over);
    model_t                 n;
    int                     d;
    logic [1:0][RANK_W-1:0] pair;
    n    = m;
    d    = int'(probe_mid(m));
    pair = probe_pair(m);
    if (over) begin
      n.hi = RANK_W'(d - 1);
      case (m.phase)
        PHASE_D: n.cut_d = STAIR_W'(d);
        PHASE_I: n.cut_i = STAIR_W'(d);
        default: n.cut_q = STAIR_W'(d);
      endcase
      n = remove_quadrant(n, int'(pair[1]), int'(pair[0]));
    end else begin
      n.lo = RANK_W'(d);
    end
    for (int k = 0; k < 3; k++) begin
      if (n.phase != PHASE_DONE && n.lo == n.hi) begin
        case (n.phase)
          PHASE_D: begin
            n.t     = n.lo;
            n.phase = PHASE_I;
            n.hi    = RANK_W'(levels_of(m.code) - 1);
          end
          PHASE_I: begin
            n.phase = PHASE_Q;
            n.lo    = n.t;
            n.hi    = RANK_W'(levels_of(m.code) - 1);
          end
          default: n.phase = PHASE_DONE;
        endcase
      end
    end
    return n;
  endfunction

  // Pairs of column i after position (s0, q0) and before (s1, q1), all removed.
  function automatic logic passed_removed(model_t m, model_t after, int i, logic from_start,
                                          int s0, int q0, logic to_end, int s1, int q1);
    int low;
    int high;
    if (i >= int'(levels_of(m.code))) begin
      return 1'b1;
    end
    if (from_start) begin
      low = 0;
    end else begin
      low = i >= s0 - q0 ? s0 - i + 1 : s0 - i;
    end
    if (low < 0) begin
      low = 0;
    end
    if (to_end) begin
      high = int'(levels_of(m.code)) - 1;
    end else begin
      high = i <= s1 - q1 ? s1 - i - 1 : s1 - i;
    end
    if (high > int'(levels_of(m.code)) - 1) begin
      high = int'(levels_of(m.code)) - 1;
    end
    return low > high || low >= int'(after.stair[i]);
  endfunction

  // SELECTED LEVEL
  logic [$clog2(ENTRIES+1)-1:0] sel_entry;
  logic                         sel_live;
  logic                         sel_expect_found;
  logic [RANK_W-1:0]            sel_expect_i;
  logic [RANK_W-1:0]            sel_expect_q;
  logic                         sel_inside;

  always_comb begin
    sel_entry        = int'(i_sel_ctx) * LEVELS + int'(i_sel_level);
    sel_live         = o_left[i_sel_ctx][i_sel_level];
    sel_expect_found = next_pair(model_r[sel_entry], sel_expect_i, sel_expect_q);
    sel_inside       = int'(o_sel_rank_i) < int'(GRID)
                     && open_pair(model_r[sel_entry], int'(o_sel_rank_i))
                     && int'(o_sel_rank_i) + int'(o_sel_rank_q) == int'(model_r[sel_entry].diag);
  end

  // PROBE IN S1
  logic [$clog2(ENTRIES+1)-1:0] s1_entry;
  model_t                       s1_model;
  logic                         s1_expect_probe;
  logic [1:0][RANK_W-1:0]       s1_probe_pair;
  logic [1:0][PAM_W-1:0]        s1_expect_pam;

  always_comb begin
    s1_entry        = int'(i_s1_ctx) * LEVELS + int'(i_s1_level);
    s1_model        = model_r[s1_entry];
    s1_expect_probe = i_s1_valid && i_s1_probe && s1_model.phase != PHASE_DONE;
    s1_probe_pair   = probe_pair(s1_model);
    s1_expect_pam[1] = zigzag(int'(s1_probe_pair[1]), s1_model.p0[1], s1_model.up[1], s1_model.code);
    s1_expect_pam[0] = zigzag(int'(s1_probe_pair[0]), s1_model.p0[0], s1_model.up[0], s1_model.code);
  end

  // VISITED PAIR
  logic [$clog2(ENTRIES+1)-1:0] upd_entry;
  model_t                       upd_model;
  model_t                       upd_after;
  logic                         upd_expect_found;
  logic [RANK_W-1:0]            upd_expect_i;
  logic [RANK_W-1:0]            upd_expect_q;
  logic [SUM_W-1:0]             upd_sum;
  logic                         upd_in_removed;
  logic                         upd_in_order;
  logic                         upd_inside;
  logic                         upd_passed_removed;
  logic                         upd_rest_removed;
  logic                         upd_more;
  logic                         upd_exhausts;
  logic                         upd_cuts_fall;
  logic [1:0]                   upd_variant;
  logic                         next_found;
  logic [RANK_W-1:0]            next_i;
  logic [RANK_W-1:0]            next_q;
  logic                         next_matches;
  logic                         next_inside;
  logic [RANK_W-1:0]            unused_i;
  logic [RANK_W-1:0]            unused_q;

  always_comb begin
    upd_entry        = int'(i_upd_ctx) * LEVELS + int'(i_upd_level);
    upd_model        = model_r[upd_entry];
    upd_expect_found = next_pair(upd_model, upd_expect_i, upd_expect_q);
    upd_sum          = SUM_W'(i_upd_rank_i) + SUM_W'(i_upd_rank_q);
    upd_in_removed   = int'(i_upd_rank_i) >= int'(GRID)
                     || int'(i_upd_rank_q) >= int'(upd_model.stair[RANK_W'(i_upd_rank_i)]);
    upd_in_order     = !upd_model.any_visit || upd_sum > upd_model.last_sum
                     || (upd_sum == upd_model.last_sum && RANK_W'(i_upd_rank_q) > upd_model.last_q);
    upd_inside       = int'(i_upd_rank_i) < int'(GRID)
                     && open_pair(upd_model, int'(i_upd_rank_i))
                     && int'(upd_sum) == int'(upd_model.diag);

    // Visited pair, then the probe, then the step
    upd_after           = upd_model;
    upd_after.any_visit = 1'b1;
    upd_after.last_sum  = upd_sum;
    upd_after.last_q    = RANK_W'(i_upd_rank_q);
    upd_after.cursor    = SUM_W'(i_upd_rank_q) + 1'b1;
    if (i_upd_slice) begin
      upd_after.p0 = i_upd_p0;
      upd_after.up = i_upd_up;
    end
    if (i_upd_remove) begin
      upd_after.alive[RANK_W'(i_upd_rank_i)] = 1'b0;
      upd_after = remove_quadrant(upd_after, int'(i_upd_rank_i), int'(i_upd_rank_q));
    end
    if (i_upd_probe) begin
      upd_after = probe_step(upd_after, i_upd_probe_over);
    end
    upd_cuts_fall = upd_after.cut_d <= upd_model.cut_d && upd_after.cut_i <= upd_model.cut_i
                  && upd_after.cut_q <= upd_model.cut_q;
    upd_more     = next_pair(upd_after, unused_i, unused_q);
    upd_exhausts = 1'b0;
    if (!upd_more) begin
      upd_exhausts = int'(upd_model.diag) + 1 > 2 * (int'(levels_of(upd_model.code)) - 1)
                   || next_diagonal(upd_after) == '0;
      upd_after.alive  = next_diagonal(upd_after);
      upd_after.diag   = upd_model.diag + 1'b1;
      upd_after.cursor = '0;
      upd_after.live   = !upd_exhausts;
    end

    // No open pair is passed over, between visits or at exhaustion
    upd_passed_removed = 1'b1;
    upd_rest_removed   = 1'b1;
    for (int i = 0; i < int'(GRID); i++) begin
      upd_passed_removed &= passed_removed(upd_model, upd_model, i, !upd_model.any_visit,
                                           int'(upd_model.last_sum), int'(upd_model.last_q),
                                           1'b0, int'(upd_sum), int'(i_upd_rank_q));
      upd_rest_removed &= passed_removed(upd_model, upd_after, i, 1'b0, int'(upd_sum),
                                         int'(i_upd_rank_q), 1'b1, 0, 0);
    end

    // Next pair of the variant that the outcome picks
    upd_variant  = {i_upd_probe_over, i_upd_remove};
    next_found   = upd_after.live && next_pair(upd_after, next_i, next_q);
    next_matches = o_s4_found[upd_variant] == next_found
                && (!next_found
                    || (o_s4_rank_i[upd_variant] == PAM_W'(next_i)
                        && o_s4_rank_q[upd_variant] == PAM_W'(next_q)
                        && o_s4_pam_i[upd_variant] == zigzag(int'(next_i), upd_after.p0[1],
                                                             upd_after.up[1], upd_after.code)
                        && o_s4_pam_q[upd_variant] == zigzag(int'(next_q), upd_after.p0[0],
                                                             upd_after.up[0], upd_after.code)));
    next_inside  = !o_s4_found[upd_variant]
                || (int'(o_s4_rank_i[upd_variant]) < int'(GRID)
                    && open_pair(upd_after, int'(o_s4_rank_i[upd_variant]))
                    && int'(o_s4_rank_i[upd_variant]) + int'(o_s4_rank_q[upd_variant])
                       == int'(upd_after.diag));
  end

  // MODEL UPDATE
  // Entry sets the staircase, the probe phase, the bounds and the cuts.
  always_comb begin
    model_nxt = model_r;
    if (i_upd_valid) begin
      model_nxt[upd_entry] = upd_after;
    end
    if (i_enter_valid) begin
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)] = '{
        live: 1'b1,
        code: i_enter_code,
        diag: '0,
        alive: GRID'(1),
        cursor: '0,
        stair: {GRID{STAIR_W'(GRID)}},
        any_visit: 1'b0,
        last_sum: '0,
        last_q: '0,
        phase: PHASE_D,
        lo: '0,
        hi: RANK_W'(levels_of(i_enter_code) - 1),
        t: '0,
        cut_d: STAIR_W'(levels_of(i_enter_code)),
        cut_i: STAIR_W'(levels_of(i_enter_code)),
        cut_q: STAIR_W'(levels_of(i_enter_code)),
        p0: '0,
        up: '0
      };
    end
    if (i_clear_valid) begin
      for (int l = 0; l < int'(LEVELS); l++) begin
        model_nxt[int'(i_clear_ctx) * LEVELS + l].live = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        model_r[e] <= '0;
      end
    end else begin
      model_r <= model_nxt;
    end
  end

  // LEFT FLAGS AGAINST THE MODEL
  logic left_matches;

  always_comb begin
    left_matches = 1'b1;
    for (int c = 0; c < int'(CONTEXTS); c++) begin
      for (int l = 0; l < int'(LEVELS); l++) begin
        left_matches &= o_left[c][l] == model_r[c*LEVELS+l].live;
      end
    end
  end

  // ASSERTIONS

  // The staircase is safe: no pair of a removed quadrant is visited, the
  // quadrants of visited pairs and of probes over the radius alike.
  a_pen_staircase_safe :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid || !upd_in_removed);

  // Pairs are visited by rank sum, then by increasing q.
  a_pen_order :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid || upd_in_order);

  // No pair outside the removed quadrants is passed over, so at exhaustion
  // every such pair has been visited.
  a_pen_complete :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid
                   || (upd_passed_removed && (!upd_exhausts || upd_rest_removed)));

  // The next pair follows the cursor and next[i] = A(i) and A(i-1).
  a_pen_next_pair :
  assert property (@(posedge i_clk) !i_rst_n || !sel_live
                   || (o_sel_found && sel_expect_found
                       && o_sel_rank_i == PAM_W'(sel_expect_i) && o_sel_rank_q == PAM_W'(sel_expect_q)));

  a_pen_visit_is_next :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid
                   || (upd_expect_found && i_upd_rank_i == PAM_W'(upd_expect_i)
                       && i_upd_rank_q == PAM_W'(upd_expect_q)));

  a_pen_left :
  assert property (@(posedge i_clk) !i_rst_n || left_matches);

  // Every selected pair is alive and inside the cuts.
  a_pen_inside_cuts :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((!sel_live || !o_sel_found || sel_inside)
                       && (!i_upd_valid || (upd_inside && next_inside))));

  // Within one entry the cuts only fall.
  a_pen_cuts_fall :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid || upd_cuts_fall);

  // A probe is made exactly when the phase is not done, at the phase's pair.
  a_pen_probe :
  assert property (@(posedge i_clk) !i_rst_n
                   || (o_s1_probe == s1_expect_probe
                       && (!s1_expect_probe || o_s1_probe_pam == s1_expect_pam)));

  // The next pair of the variant picked in S4 is the model's after both updates.
  a_pen_s4_next :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid || next_matches);

endmodule
