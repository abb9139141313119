// Pair enumerator checker: staircase safety, completeness, visiting order and the diagonal rule.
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
  input logic                           i_upd_valid,
  input logic [CTX_W-1:0]               i_upd_ctx,
  input logic [LEVEL_W-1:0]             i_upd_level,
  input logic [PAM_W-1:0]               i_upd_rank_i,
  input logic [PAM_W-1:0]               i_upd_rank_q,
  input logic                           i_upd_remove,
  input logic [NUM_CTX-1:0][NT_MAX-1:0] o_left
);

  localparam int unsigned ENTRIES = CONTEXTS * LEVELS;
  localparam int unsigned RANK_W = GRID > 2 ? $clog2(GRID) : 1;
  localparam int unsigned SUM_W = RANK_W + 1;
  localparam int unsigned STAIR_W = RANK_W + 1;  // GRID means no removed pair at or left of i
  localparam int unsigned COUNT_W = 2 * RANK_W + 1;

  typedef struct packed {
    logic                             live;
    logic [QAM_W-1:0]                 code;
    logic [SUM_W-1:0]                 diag;
    logic [GRID-1:0]                  alive;
    logic [SUM_W-1:0]                 cursor;
    logic [GRID-1:0][STAIR_W-1:0]     stair;  // lowest removed q at or left of i
    logic [COUNT_W-1:0]               visits;
    logic [COUNT_W-1:0]               removes;
    logic                             any_visit;
    logic [SUM_W-1:0]                 last_sum;
    logic [RANK_W-1:0]                last_q;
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

  // Spec's next pair of a level: lowest q not below the cursor on the diagonal.
  function automatic logic next_pair(model_t m, output logic [RANK_W-1:0] rank_i,
                                     output logic [RANK_W-1:0] rank_q);
    logic found;
    found  = 1'b0;
    rank_i = '0;
    rank_q = '0;
    for (int i = 0; i < int'(GRID); i++) begin
      if (m.alive[i] && on_grid(i, int'(m.diag), m.code) && int'(m.diag) - i >= int'(m.cursor)) begin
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
      a_here  = on_grid(i, int'(m.diag), m.code) ? m.alive[i] : 1'b1;
      a_left  = on_grid(i - 1, int'(m.diag), m.code) ? m.alive[i-1] : 1'b1;
      next[i] = a_here && a_left && on_grid(i, int'(m.diag) + 1, m.code);
    end
    return next;
  endfunction

  function automatic logic [COUNT_W-1:0] open_pairs(model_t m);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < int'(GRID); i++) begin
      if (i < int'(levels_of(m.code))) begin
        total += int'(m.stair[i]) < int'(levels_of(m.code)) ? COUNT_W'(m.stair[i])
                                                           : COUNT_W'(levels_of(m.code));
      end
    end
    return total;
  endfunction

  // SELECTED LEVEL
  logic [$clog2(ENTRIES+1)-1:0] sel_entry;
  logic                         sel_live;
  logic                         sel_expect_found;
  logic [RANK_W-1:0]            sel_expect_i;
  logic [RANK_W-1:0]            sel_expect_q;

  always_comb begin
    sel_entry        = int'(i_sel_ctx) * LEVELS + int'(i_sel_level);
    sel_live         = o_left[i_sel_ctx][i_sel_level];
    sel_expect_found = next_pair(model_r[sel_entry], sel_expect_i, sel_expect_q);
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
  logic                         upd_more;
  logic                         upd_exhausts;
  logic [RANK_W-1:0]            unused_i;
  logic [RANK_W-1:0]            unused_q;

  always_comb begin
    upd_entry        = int'(i_upd_ctx) * LEVELS + int'(i_upd_level);
    upd_model        = model_r[upd_entry];
    upd_expect_found = next_pair(upd_model, upd_expect_i, upd_expect_q);
    upd_sum          = SUM_W'(i_upd_rank_i) + SUM_W'(i_upd_rank_q);
    upd_in_removed   = int'(i_upd_rank_q) >= int'(upd_model.stair[RANK_W'(i_upd_rank_i)]);
    upd_in_order     = !upd_model.any_visit || upd_sum > upd_model.last_sum
                     || (upd_sum == upd_model.last_sum && RANK_W'(i_upd_rank_q) > upd_model.last_q);

    // Outcome of the visit
    upd_after          = upd_model;
    upd_after.visits   = upd_model.visits + 1'b1;
    upd_after.removes  = upd_model.removes + COUNT_W'(i_upd_remove);
    upd_after.any_visit = 1'b1;
    upd_after.last_sum = upd_sum;
    upd_after.last_q   = RANK_W'(i_upd_rank_q);
    upd_after.cursor   = SUM_W'(i_upd_rank_q) + 1'b1;
    if (i_upd_remove) begin
      upd_after.alive[RANK_W'(i_upd_rank_i)] = 1'b0;
      for (int i = 0; i < int'(GRID); i++) begin
        if (i >= int'(i_upd_rank_i) && int'(i_upd_rank_q) < int'(upd_model.stair[i])) begin
          upd_after.stair[i] = STAIR_W'(i_upd_rank_q);
        end
      end
    end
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
  end

  // MODEL UPDATE
  always_comb begin
    model_nxt = model_r;
    if (i_upd_valid) begin
      model_nxt[upd_entry] = upd_after;
    end
    if (i_enter_valid) begin
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].live     = 1'b1;
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].code     = i_enter_code;
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].diag     = '0;
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].alive    = GRID'(1);
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].cursor   = '0;
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].stair    = {GRID{STAIR_W'(GRID)}};
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].visits   = '0;
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].removes  = '0;
      model_nxt[int'(i_enter_ctx) * LEVELS + int'(i_enter_level)].any_visit = 1'b0;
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

  // The staircase is safe: no pair of a removed quadrant is visited.
  a_pen_staircase_safe :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid || !upd_in_removed);

  // Pairs are visited by rank sum, then by increasing q.
  a_pen_order :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid || upd_in_order);

  // At exhaustion every pair outside the staircase has been visited.
  a_pen_complete :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_valid || !upd_exhausts
                   || upd_after.visits - upd_after.removes == open_pairs(upd_after));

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

endmodule
