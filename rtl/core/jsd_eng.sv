// Depth-first search engine with four interleaved contexts.
module jsd_eng
  import jsd_pkg::*;
#(
    parameter int unsigned ENGINE_ID = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [RING_DEPTH-1:0] i_killed,
    output logic      [   NUM_CTX-1:0] o_ctx_req,
    input  logic                       i_load_valid,
    input  jsd_load_t                  i_load,
    output logic                       o_res_valid,
    input  logic                       i_res_ready,
    output jsd_res_t                   o_res,
    output logic                       o_perf_busy,
    output logic                       o_perf_visit
);

  localparam int unsigned WIDE_W = 32;  // residual and partial-sum arithmetic
  localparam int unsigned COST_W = 22;
  localparam int unsigned DIGITS = 3;  // signed base-4 digits of a level value
  localparam int unsigned STACK_LANES = NT_MAX - 1;
  localparam int unsigned STACK_W = STACK_LANES * 2 * PSUM_W;
  localparam int unsigned STACK_ADDR_W = CTX_W + LEVEL_W;
  localparam int unsigned R_WORD_ROWS = NT_MAX - 1;
  localparam int unsigned RADIUS_PARTS = 7;  // values whose maximum is a radius

  typedef enum logic [2:0] {
    CTX_FREE   = 3'd0,
    CTX_LOAD   = 3'd1,
    CTX_ROOT   = 3'd2,  // first turn enters level nt
    CTX_SEARCH = 3'd3,
    CTX_DONE   = 3'd4   // search over, waiting for the result buffer
  } ctx_state_e;

  typedef jsd_rval_t [1:0][R_WORD_ROWS-1:0] r_word_t;  // [odd column][row] above the diagonal

  // CONTEXT STATE
  ctx_state_e [NUM_CTX-1:0] state_r;
  logic [NUM_CTX-1:0][BUDGET_W-1:0] visits_r;
  logic [NUM_CTX-1:0][NT_MAX-1:0][1:0][PAM_W-1:0] path_r;
  logic [NUM_CTX-1:0][NT_MAX-1:0][METRIC_W-1:0] parent_metric_r;

  // VECTOR SLOTS
  jsd_load_hdr_t [NUM_CTX-1:0] hdr_r;
  logic [NUM_CTX-1:0][NT_MAX-1:0][QAM_W-1:0] code_r;
  jsd_recip_t [NUM_CTX-1:0][NT_MAX-1:0] recip_r;
  jsd_yval_t [NUM_CTX-1:0][NT_MAX-1:0] ybar_r;

  // ISSUE ROTATION
  logic [CTX_W-1:0] issue_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ctx_r <= '0;
    end else begin
      issue_ctx_r <= issue_ctx_r + 1'b1;
    end
  end

  // KILL REGISTER
  logic [RING_DEPTH-1:0] killed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_r <= '0;
    end else begin
      killed_r <= i_killed;
    end
  end

  // PIPELINE CONTEXTS
  // The context in S4 is the one that issues in the next cycle.
  logic [CTX_W-1:0] s2_ctx_r;
  logic [CTX_W-1:0] s3_ctx_r;
  logic [CTX_W-1:0] s4_ctx_r;

  // These copies of the issue counter carry no reset. With one, synthesis
  // proves them equal to the counter and reads every stage from it.
  always_ff @(posedge i_clk) begin
    s2_ctx_r <= issue_ctx_r;
    s3_ctx_r <= s2_ctx_r;
    s4_ctx_r <= s3_ctx_r;
  end

  // LOAD REGISTER, VECTOR SLOTS AND OFF-DIAGONAL R
  logic                                 load_hit;
  logic    [   CTX_W-1:0]               load_ctx;
  logic                                 load_first;
  logic                                 load_last;
  logic                                 load_done;
  logic    [    NT_W-1:0]               pre_nt;
  logic    [    NT_W-1:0]               pre_nt_r;
  logic    [   JOB_W-1:0]               pre_job_r;
  logic                                 pre_unbounded_r;
  logic    [BUDGET_W-1:0]               pre_budget_r;
  logic                                 pre_hard_r;
  logic                                 pre_lookahead_r;
  logic    [  NT_MAX-1:0][ LEVEL_W-1:0] pre_perm_r;
  logic    [  NT_MAX-1:0][   QAM_W-1:0] pre_code_r;
  logic    [  NT_MAX-1:0][     R_W-1:0] pre_diag_r;
  logic    [  NT_MAX-1:0][METRIC_W-1:0] pre_shift_r;
  logic                                 s1_r_rd;
  logic    [   CTX_W-1:0]               ram_ctx;
  logic    [ LEVEL_W-1:0]               ram_level;
  r_word_t                              r_rd_data;

  jsd_eng_load #(
      .ENGINE_ID(ENGINE_ID)
  ) u_load (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load_valid     (i_load_valid),
      .i_load           (i_load),
      .o_load_hit       (load_hit),
      .o_load_ctx       (load_ctx),
      .o_load_first     (load_first),
      .o_load_last      (load_last),
      .o_hdr            (hdr_r),
      .o_code           (code_r),
      .o_recip          (recip_r),
      .o_ybar           (ybar_r),
      .i_pre_ctx        (s4_ctx_r),
      .o_pre_nt         (pre_nt),
      .o_pre_nt_r       (pre_nt_r),
      .o_pre_job_r      (pre_job_r),
      .o_pre_unbounded_r(pre_unbounded_r),
      .o_pre_budget_r   (pre_budget_r),
      .o_pre_hard_r     (pre_hard_r),
      .o_pre_lookahead_r(pre_lookahead_r),
      .o_pre_perm_r     (pre_perm_r),
      .o_pre_code_r     (pre_code_r),
      .o_pre_diag_r     (pre_diag_r),
      .o_pre_shift_r    (pre_shift_r),
      .i_r_rd_en        (s1_r_rd),
      .i_r_rd_addr      ({ram_ctx, ram_level[LEVEL_W-1:1]}),
      .o_r_rd_data      (r_rd_data)
  );

  assign load_done = load_hit && load_last;

  // PREFETCH FOR S1

  // The visit count and the path of the context in S4 are copied in the
  // cycle before its turn, with the load or the descent of that cycle taken
  // in.
  logic [BUDGET_W-1:0]                       pre_visits_r;
  logic [  NT_MAX-1:0][      1:0][PAM_W-1:0] pre_path_r;
  logic                                      s4_descend;
  logic [         1:0][PAM_W-1:0]            s4_pair_r;
  logic [ LEVEL_W-1:0]                       s4_level_r;

  always_ff @(posedge i_clk) begin
    pre_visits_r <= load_hit && load_ctx == s4_ctx_r && load_last ? '0 : visits_r[s4_ctx_r];
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      pre_path_r[k] <= s4_descend && s4_level_r == LEVEL_W'(k) ? s4_pair_r : path_r[s4_ctx_r][k];
    end
  end

  // S1: ISSUE
  logic [CTX_W-1:0] s1_ctx;
  ctx_state_e s1_state;
  logic [LEVEL_W-1:0] s1_level;
  logic [LEVEL_W-1:0] s1_child;
  logic s1_top;  // level nt reads ybar
  logic s1_killed;
  logic s1_spent;
  logic s1_end;
  logic s1_root;
  logic s1_visit;
  logic [1:0][PAM_W-1:0] s1_pair;
  logic [1:0] s1_up;  // directions of a first visit
  logic [1:0][2*DIGITS-1:0] s1_digits;
  logic s1_horizontal;  // look-ahead context, not the level's first visit
  logic s1_probe;  // the visit carries a probe
  logic [1:0][PAM_W-1:0] s1_probe_pam;
  logic [1:0][2*DIGITS-1:0] s1_probe_digits;
  logic [1:0][PAM_W-1:0] slice_p0;
  logic [1:0] slice_up;
  logic [1:0][2*DIGITS-1:0] slice_digits;
  logic [1:0][3:0][PAM_W-1:0] slice_gray;
  logic [1:0][3:0] slice_pick;
  logic [1:0][3:0][PAM_W-1:0] s1_gray;  // Gray codes of the candidates of the pair
  logic [1:0][3:0] s1_pick;  // the pair among them, one-hot
  logic [NUM_CTX-1:0][NT_MAX-1:0] pen_left;
  logic s1_up_found;  // a level above the visited one has pairs left
  logic [LEVEL_W-1:0] s1_up_level;
  logic turn_valid;  // the turn registers, written by a visit or a root turn
  logic [CTX_W-1:0] turn_ctx;
  logic turn_left;  // the search has a pair left
  logic turn_slice;  // first visit of the level
  logic [1:0][PAM_W-1:0] turn_rank;
  logic cap_take;  // the result buffer takes a context
  logic [CTX_W-1:0] cap_pick;

  assign s1_ctx   = issue_ctx_r;
  assign s1_state = state_r[s1_ctx];

  always_comb begin
    s1_killed = killed_r[pre_job_r];
    s1_spent = !pre_unbounded_r && pre_visits_r >= pre_budget_r;
    s1_root = s1_state == CTX_ROOT && !s1_killed;
    s1_visit = s1_state == CTX_SEARCH && !s1_killed && turn_left && !s1_spent;
    s1_end = (s1_state == CTX_ROOT && s1_killed) || (s1_state == CTX_SEARCH && !s1_visit);
    s1_horizontal = pre_lookahead_r && !turn_slice;
  end

  // Both RAMs are read on every turn of a searching context, whatever S1
  // decides, so that their enables need none of the S1 checks. A read has
  // no effect beyond its data.
  assign s1_r_rd = s1_state == CTX_ROOT || s1_state == CTX_SEARCH;

  // STACK OF PARTIAL SUMS
  logic                    stack_wr_en;
  logic [STACK_ADDR_W-1:0] stack_wr_addr;
  logic [     STACK_W-1:0] stack_wr_data;
  logic [     STACK_W-1:0] stack_rd_data;
  logic                    s1_stack_rd;

  assign s1_stack_rd = s1_state == CTX_SEARCH && !s1_top;

  jsd_ram_2p #(
      .DEPTH(NUM_CTX * NT_MAX),
      .WIDTH(STACK_W)
  ) u_stack (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (s1_stack_rd),
      .i_rd_addr({ram_ctx, ram_level}),
      .o_rd_data(stack_rd_data),
      .i_wr_en  (stack_wr_en),
      .i_wr_addr(stack_wr_addr),
      .i_wr_data(stack_wr_data)
  );

  // S2: RESIDUALS AND CHILD SUMS
  logic s2_visit_r;
  logic s2_root_r;
  logic s2_probe_r;
  logic [LEVEL_W-1:0] s2_level_r;
  logic [LEVEL_W-1:0] s2_child_r;
  logic s2_slice_r;
  logic [1:0][PAM_W-1:0] s2_pair_r;
  logic [1:0][PAM_W-1:0] s2_rank_r;
  logic [1:0] s2_up_r;
  logic [R_W-1:0] s2_child_diag_r;
  logic [LEVEL_W-1:0] s2_up_level_r;
  logic s2_up_found_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_visit_r <= 1'b0;
      s2_root_r  <= 1'b0;
      s2_probe_r <= 1'b0;
    end else begin
      s2_visit_r <= s1_visit;
      s2_root_r  <= s1_root;
      s2_probe_r <= s1_probe;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_level_r      <= s1_level;
    s2_child_r      <= s1_child;
    s2_slice_r      <= turn_slice;
    s2_pair_r       <= s1_pair;
    s2_rank_r       <= turn_rank;
    s2_up_r         <= s1_up;
    s2_child_diag_r <= pre_diag_r[s1_child];
    s2_up_level_r   <= s1_up_level;
    s2_up_found_r   <= s1_up_found;
  end

  logic [        1:0][COST_W-1:0] s4_cost_r;
  logic [        1:0][COST_W-1:0] s4_probe_cost_r;
  logic [STACK_W-1:0]             s3_child_psum;
  logic [        1:0][WIDE_W-1:0] s3_child_u;

  jsd_eng_calc u_calc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s1_ctx         (s1_ctx),
      .i_s1_level       (s1_level),
      .i_s1_child       (s1_child),
      .i_s1_top         (s1_top),
      .i_s1_digits      (s1_digits),
      .i_s1_probe_digits(s1_probe_digits),
      .i_s1_diag        (pre_diag_r),
      .i_s1_shift       (pre_shift_r),
      .i_s2_valid       ((s2_visit_r && s2_level_r != '0) || s2_root_r),
      .i_s2_root        (s2_root_r),
      .i_s2_child       (s2_child_r),
      .i_s2_child_diag  (s2_child_diag_r),
      .i_s2_word        (r_rd_data),
      .i_s2_ybar        (ybar_r),
      .i_s2_stack       (stack_rd_data),
      .o_s3_child_psum  (s3_child_psum),
      .o_s4_cost        (s4_cost_r),
      .o_s4_probe_cost  (s4_probe_cost_r),
      .o_s3_child_u     (s3_child_u)
  );

  // S3: COSTS, SLICE ESTIMATE AND STACK WRITE
  logic                          s3_visit_r;
  logic                          s3_root_r;
  logic                          s3_probe_r;
  logic [LEVEL_W-1:0]            s3_level_r;
  logic [LEVEL_W-1:0]            s3_child_r;
  logic                          s3_slice_r;
  logic [        1:0][PAM_W-1:0] s3_pair_r;
  logic [        1:0][PAM_W-1:0] s3_rank_r;
  logic [        1:0]            s3_up_r;
  logic [    R_W-1:0]            s3_child_diag_r;
  logic [  QAM_W-1:0]            s3_child_code_r;
  logic [        1:0][PAM_W-1:0] pen_sel_rank;
  logic [  PAM_W-1:0]            pen_late_rank_q;  // rank of the pair above, in S3
  logic [        1:0][PAM_W-1:0] pen_sel_pam;
  logic                          pen_sel_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_visit_r <= 1'b0;
      s3_root_r  <= 1'b0;
      s3_probe_r <= 1'b0;
    end else begin
      s3_visit_r <= s2_visit_r;
      s3_root_r  <= s2_root_r;
      s3_probe_r <= s2_probe_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_level_r      <= s2_level_r;
    s3_child_r      <= s2_child_r;
    s3_slice_r      <= s2_slice_r;
    s3_pair_r       <= s2_pair_r;
    s3_rank_r       <= s2_rank_r;
    s3_up_r         <= s2_up_r;
    s3_child_diag_r <= s2_child_diag_r;
    s3_child_code_r <= code_r[s2_ctx_r][s2_child_r];
  end

  // The row of the child is dead while its level is visited from above, so
  // it is written before the outcome is known.
  assign stack_wr_en   = s3_visit_r && s3_level_r != '0;
  assign stack_wr_addr = {s3_ctx_r, s3_child_r};
  assign stack_wr_data = s3_child_psum;

  jsd_eng_slice u_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_s2_recip (recip_r[s2_ctx_r][s2_child_r]),
      .i_s3_valid ((s3_visit_r && s3_level_r != '0) || s3_root_r),
      .i_s3_u     (s3_child_u),
      .i_s3_diag  (s3_child_diag_r),
      .i_s3_code  (s3_child_code_r),
      .o_s1_p0    (slice_p0),
      .o_s1_up    (slice_up),
      .o_s1_digits(slice_digits),
      .o_s1_gray  (slice_gray),
      .o_s1_pick  (slice_pick)
  );

  // S4: DECISION
  logic                           s4_visit_r;
  logic                           s4_root_r;
  logic                           s4_probe_r;
  logic [ LEVEL_W-1:0]            s4_child_r;
  logic                           s4_slice_r;
  logic [         1:0][PAM_W-1:0] s4_rank_r;
  logic [         1:0]            s4_up_r;
  logic [METRIC_W-1:0]            s4_parent_r;
  (* keep *)logic [METRIC_W-1:0]            s4_probe_parent_r;  // copy for the probe's compares

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_visit_r <= 1'b0;
      s4_root_r  <= 1'b0;
      s4_probe_r <= 1'b0;
    end else begin
      s4_visit_r <= s3_visit_r;
      s4_root_r  <= s3_root_r;
      s4_probe_r <= s3_probe_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_level_r        <= s3_level_r;
    s4_child_r        <= s3_child_r;
    s4_slice_r        <= s3_slice_r;
    s4_pair_r         <= s3_pair_r;
    s4_rank_r         <= s3_rank_r;
    s4_up_r           <= s3_up_r;
    s4_parent_r       <= parent_metric_r[s3_ctx_r][s3_level_r];
    s4_probe_parent_r <= parent_metric_r[s3_ctx_r][s3_level_r];
  end

  logic [RADIUS_PARTS-1:0][METRIC_W-1:0] level_parts;
  logic [RADIUS_PARTS-1:0][METRIC_W-1:0] cand_parts;
  logic [    METRIC_W-1:0]               s4_metric;
  logic                                  s4_over_level;
  logic                                  s4_over_cand;
  logic                                  s4_probe_over;
  logic                                  s4_leaf;
  logic                                  s4_enter;
  logic [             3:0]               pen_next_found;  // by {probe over, visited pair removed}
  logic [             3:0][   PAM_W-1:0] pen_next_rank_i;
  logic [             3:0][   PAM_W-1:0] pen_next_rank_q;
  logic [             3:0][   PAM_W-1:0] pen_next_pam_i;
  logic [             3:0][   PAM_W-1:0] pen_next_pam_q;

  // NEXT TURN
  jsd_eng_turn u_turn (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s1_ctx         (s1_ctx),
      .i_s1_root        (s1_root),
      .i_s1_left        (pen_left[s1_ctx]),
      .i_s1_code        (pre_code_r),
      .i_slice_p0       (slice_p0),
      .i_slice_up       (slice_up),
      .i_slice_digits   (slice_digits),
      .i_slice_gray     (slice_gray),
      .i_slice_pick     (slice_pick),
      .o_turn_valid     (turn_valid),
      .o_turn_ctx       (turn_ctx),
      .o_turn_left      (turn_left),
      .o_turn_slice     (turn_slice),
      .o_turn_rank      (turn_rank),
      .o_s1_level       (s1_level),
      .o_s1_child       (s1_child),
      .o_s1_top         (s1_top),
      .o_s1_pair        (s1_pair),
      .o_s1_up          (s1_up),
      .o_s1_digits      (s1_digits),
      .o_s1_gray        (s1_gray),
      .o_s1_pick        (s1_pick),
      .i_s1_probe_pam   (s1_probe_pam),
      .o_s1_probe_digits(s1_probe_digits),
      .o_s1_up_level    (s1_up_level),
      .o_s1_up_found    (s1_up_found),
      .o_ram_ctx        (ram_ctx),
      .o_ram_level      (ram_level),
      .i_s4_visit       (s4_visit_r),
      .i_s4_root        (s4_root_r),
      .i_s4_ctx         (s4_ctx_r),
      .i_s4_level       (s4_level_r),
      .i_s4_child       (s4_child_r),
      .i_s4_nt          (pre_nt),
      .i_s4_next_found  (pen_next_found),
      .i_s4_next_rank_i (pen_next_rank_i),
      .i_s4_next_rank_q (pen_next_rank_q),
      .i_s4_next_pam_i  (pen_next_pam_i),
      .i_s4_next_pam_q  (pen_next_pam_q),
      .i_s4_parent      (s4_parent_r),
      .i_s4_cost        (s4_cost_r),
      .i_s4_probe       (s4_probe_r),
      .i_s4_probe_parent(s4_probe_parent_r),
      .i_s4_probe_cost  (s4_probe_cost_r),
      .i_s4_level_parts (level_parts),
      .i_s4_cand_parts  (cand_parts),
      .o_s4_metric      (s4_metric),
      .o_s4_over_level  (s4_over_level),
      .o_s4_over_cand   (s4_over_cand),
      .o_s4_probe_over  (s4_probe_over),
      .o_s4_descend     (s4_descend),
      .o_s4_leaf        (s4_leaf),
      .o_s4_enter       (s4_enter),
      .i_s2_up_found    (s2_up_found_r),
      .i_s2_up_level    (s2_up_level_r),
      .i_s2_sel_found   (pen_sel_found),
      .i_s2_sel_rank    (pen_sel_rank),
      .i_s3_sel_rank_q  (pen_late_rank_q),
      .i_s3_sel_pam     (pen_sel_pam)
  );

  // ENUMERATOR
  jsd_pen u_pen (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear_valid    (load_done),
      .i_clear_ctx      (load_ctx),
      .i_enter_valid    (s4_enter),
      .i_enter_ctx      (s4_ctx_r),
      .i_enter_level    (s4_child_r),
      .i_enter_code     (code_r[s4_ctx_r][s4_child_r]),
      .i_sel_ctx        (s2_ctx_r),
      .i_sel_level      (s2_up_level_r),
      .o_sel_rank_i     (pen_sel_rank[1]),
      .o_sel_rank_q     (pen_sel_rank[0]),
      .o_sel_late_rank_q(pen_late_rank_q),
      .o_sel_pam_i      (pen_sel_pam[1]),
      .o_sel_pam_q      (pen_sel_pam[0]),
      .o_sel_found      (pen_sel_found),
      .i_s1_valid       (s1_visit),
      .i_s1_ctx         (s1_ctx),
      .i_s1_level       (s1_level),
      .i_s1_rank_i      (turn_rank[1]),
      .i_s1_slice       (turn_slice),
      .i_s1_p0          (s1_pair),
      .i_s1_up          (s1_up),
      .i_s1_probe       (s1_horizontal),
      .o_s1_probe       (s1_probe),
      .o_s1_probe_pam   (s1_probe_pam),
      .o_s4_found       (pen_next_found),
      .o_s4_rank_i      (pen_next_rank_i),
      .o_s4_rank_q      (pen_next_rank_q),
      .o_s4_pam_i       (pen_next_pam_i),
      .o_s4_pam_q       (pen_next_pam_q),
      .i_upd_valid      (s4_visit_r),
      .i_upd_ctx        (s4_ctx_r),
      .i_upd_level      (s4_level_r),
      .i_upd_rank_i     (s4_rank_r[1]),
      .i_upd_rank_q     (s4_rank_r[0]),
      .i_upd_remove     (s4_over_level),
      .i_upd_probe      (s4_probe_r),
      .i_upd_probe_over (s4_probe_over),
      .i_upd_slice      (s4_slice_r),
      .i_upd_p0         (s4_pair_r),
      .i_upd_up         (s4_up_r),
      .o_left           (pen_left)
  );

  // SOFT OUTPUT
  logic [METRIC_W-1:0]                                   rd_metric;
  logic [  NT_MAX-1:0][               1:0][   PAM_W-1:0] rd_xml;
  logic [  NT_MAX-1:0][LEVEL_BITS_MAX-1:0][METRIC_W-1:0] rd_lbar;
  logic [   CTX_W-1:0]                                   rd_ctx;

  jsd_llr u_llr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_valid    (load_done),
      .i_init_ctx      (load_ctx),
      .i_s1_valid      (s1_visit),
      .i_s1_ctx        (s1_ctx),
      .i_s1_level      (s1_level),
      .i_s1_pair       (s1_pair),
      .i_s1_gray       (s1_gray),
      .i_s1_pick       (s1_pick),
      .i_s1_path       (pre_path_r),
      .i_s1_code       (pre_code_r),
      .i_s1_perm       (pre_perm_r),
      .i_s1_nt         (pre_nt_r),
      .i_s1_hard       (pre_hard_r),
      .o_s4_level_parts(level_parts),
      .o_s4_cand_parts (cand_parts),
      .i_s4_leaf       (s4_leaf),
      .i_s4_metric     (s4_metric),
      .i_s4_clip       (hdr_r[s4_ctx_r].clip_metric),
      .i_rd_ctx        (rd_ctx),
      .o_rd_metric     (rd_metric),
      .o_rd_xml        (rd_xml),
      .o_rd_lbar       (rd_lbar)
  );

  // CONTEXT UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= {NUM_CTX{CTX_FREE}};
      visits_r <= '0;
    end else begin
      if (s1_visit) begin
        visits_r[s1_ctx] <= visits_r[s1_ctx] + 1'b1;
      end
      if (s1_end) begin
        state_r[s1_ctx] <= CTX_DONE;
      end
      if (cap_take) begin
        state_r[cap_pick] <= CTX_FREE;
      end
      if (s4_root_r) begin
        state_r[s4_ctx_r] <= CTX_SEARCH;
      end
      if (load_hit && load_first) begin
        state_r[load_ctx] <= CTX_LOAD;
      end
      if (load_done) begin
        state_r[load_ctx]  <= CTX_ROOT;
        visits_r[load_ctx] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_descend) begin
      path_r[s4_ctx_r][s4_level_r] <= s4_pair_r;
    end
    if (s4_enter) begin
      parent_metric_r[s4_ctx_r][s4_child_r] <= s4_root_r ? '0 : s4_metric;
    end
  end

  // RESULT QUEUE AND BUFFER
  logic [NUM_CTX-1:0] done;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      done[c] = state_r[c] == CTX_DONE;
    end
  end

  jsd_eng_out u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_end      (s1_end),
      .i_end_ctx  (s1_ctx),
      .i_done     (done),
      .o_take     (cap_take),
      .o_pick     (cap_pick),
      .i_killed   (killed_r),
      .i_hdr      (hdr_r),
      .i_code     (code_r),
      .o_rd_ctx   (rd_ctx),
      .i_rd_metric(rd_metric),
      .i_rd_xml   (rd_xml),
      .i_rd_lbar  (rd_lbar),
      .o_res_valid(o_res_valid),
      .i_res_ready(i_res_ready),
      .o_res      (o_res)
  );

  // REQUESTS AND PERFORMANCE
  // Requests are gated by the reset input too, because the registers
  // still hold their old values in the first cycle of a synchronous reset.
  // A first beat in the load register drops its context's request in the
  // cycle after the beat was on the bus.
  logic running_r;  // low in reset and the cycle after it

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      o_ctx_req[c] = i_rst_n && running_r && state_r[c] == CTX_FREE
                  && !(load_hit && load_first && load_ctx == CTX_W'(c));
    end
  end

  // The counts leave through flops, one cycle after the issue slot.
  logic perf_busy_r;
  logic perf_visit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_busy_r  <= 1'b0;
      perf_visit_r <= 1'b0;
    end else begin
      perf_busy_r  <= s1_state == CTX_ROOT || s1_state == CTX_SEARCH;
      perf_visit_r <= s1_visit;
    end
  end

  assign o_perf_busy  = perf_busy_r;
  assign o_perf_visit = perf_visit_r;

  // ASSERTIONS
  a_load_to_waiting_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_hit |-> (load_first ? state_r[load_ctx] == CTX_FREE : state_r[load_ctx] == CTX_LOAD));

  a_one_stage_per_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_visit_r |-> s4_ctx_r == s1_ctx + 1'b1);

  a_turn_from_own_s4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_visit |-> turn_valid && turn_ctx == s1_ctx);

  a_budget_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_visit |-> hdr_r[s1_ctx].unbounded || visits_r[s1_ctx] < hdr_r[s1_ctx].budget);

  a_visit_has_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_visit |-> NT_W'(s1_level) < hdr_r[s1_ctx].nt && pen_left[s1_ctx][s1_level]);

  a_visit_deepest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_visit |-> (pen_left[s1_ctx] & ((NT_MAX'(1) << s1_level) - 1'b1)) == '0);

  a_cand_not_below_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_visit_r && !hdr_r[s4_ctx_r].out_hard) |-> !(s4_over_level && !s4_over_cand));

  a_probe_on_horizontal_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_probe |-> s1_visit && !turn_slice && hdr_r[s1_ctx].lookahead);

  a_prefetch_lookahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_visit |-> pre_lookahead_r == hdr_r[s1_ctx].lookahead);

  a_probe_in_s4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_probe_r |-> s4_visit_r && !s4_slice_r && !s4_root_r);

  a_slice_at_rank_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_visit_r && s4_slice_r) |-> s4_rank_r == '0);

  // The first beat is registered here, because Verilator 5.052 shares the
  // state of a multi-cycle property among the copies of a generate loop.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_req_drop
    logic first_beat_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        first_beat_r <= 1'b0;
      end else begin
        first_beat_r <= i_load_valid && i_load.engine == ENG_W'(ENGINE_ID) && i_load.first
            && i_load.ctx == CTX_W'(c);
      end
    end

    a_req_drops_after_first_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) first_beat_r |-> !o_ctx_req[c]);
  end

  a_r_read_not_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_r_rd && load_hit) |-> load_ctx != s1_ctx);

endmodule
