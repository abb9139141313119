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
  localparam int unsigned STACK_LANES = NT_MAX - 1;
  localparam int unsigned STACK_W = STACK_LANES * 2 * PSUM_W;
  localparam int unsigned STACK_ADDR_W = CTX_W + LEVEL_W;
  localparam int unsigned R_STAGE_ROWS = NT_MAX - 2;  // rows that a later beat still needs
  localparam int unsigned R_WORD_ROWS = NT_MAX - 1;

  typedef enum logic [2:0] {
    CTX_FREE   = 3'd0,
    CTX_LOAD   = 3'd1,
    CTX_ROOT   = 3'd2,  // first turn enters level nt
    CTX_SEARCH = 3'd3,
    CTX_DONE   = 3'd4   // search over, waiting for the result buffer
  } ctx_state_e;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef jsd_rval_t [1:0][R_WORD_ROWS-1:0] r_word_t;  // [odd column][row] above the diagonal

  // ARITHMETIC HELPERS

  // Slice estimate from the normalized reciprocal, within one level of the
  // exact slice.
  function automatic logic [PAM_W-1:0] slice_estimate(wide_t u, jsd_recip_t recip,
                                                      logic [QAM_W-1:0] code);
    logic [RECIP_MANT_W+METRIC_W-1:0] prod;
    logic [RECIP_MANT_W+METRIC_W-1:0] twice;
    logic [RECIP_MANT_W+METRIC_W-1:0] est;
    logic [                PAM_W-1:0] top;
    top   = PAM_W'((1 << code) - 1);
    prod  = u[METRIC_W-1:0] * recip.mant;
    twice = prod >> recip.shift;
    est   = (twice + 1'b1) >> 1;
    if (recip.zero || u <= 0) begin
      return '0;
    end else if (u >= wide_t'(1 << METRIC_W) || est >= (RECIP_MANT_W + METRIC_W)'(top)) begin
      return top;
    end
    return est[PAM_W-1:0];
  endfunction

  // CONTEXT STATE
  ctx_state_e [NUM_CTX-1:0] state_r;
  logic [NUM_CTX-1:0] fresh_r;  // next visit is a level's first
  logic [NUM_CTX-1:0][BUDGET_W-1:0] visits_r;
  logic [NUM_CTX-1:0][NT_MAX-1:0][1:0][PAM_W-1:0] path_r;
  logic [NUM_CTX-1:0][NT_MAX-1:0][METRIC_W-1:0] parent_metric_r;
  logic [NUM_CTX-1:0][1:0][WIDE_W-1:0] slice_u_r;
  logic [NUM_CTX-1:0][1:0][PAM_W-1:0] slice_est_r;

  // VECTOR SLOTS
  jsd_load_hdr_t [NUM_CTX-1:0] hdr_r;
  logic [NUM_CTX-1:0][NT_MAX-1:0][QAM_W-1:0] code_r;
  jsd_recip_t [NUM_CTX-1:0][NT_MAX-1:0] recip_r;
  jsd_yval_t [NUM_CTX-1:0][NT_MAX-1:0] ybar_r;
  logic [NUM_CTX-1:0][NT_MAX-1:0][METRIC_W-1:0] diag_span_r;  // c (L-1)
  logic [NUM_CTX-1:0][NT_MAX-1:0][R_W-1:0] diag_r;  // real diagonal of R

  // ISSUE ROTATION
  logic [CTX_W-1:0] issue_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ctx_r <= '0;
    end else begin
      issue_ctx_r <= issue_ctx_r + 1'b1;
    end
  end

  // LOAD BUS
  logic             load_hit;
  logic [CTX_W-1:0] load_ctx;
  logic             load_done;

  assign load_hit  = i_load_valid && i_load.engine == ENG_W'(ENGINE_ID);
  assign load_ctx  = i_load.ctx;
  assign load_done = load_hit && i_load.last;

  logic [1:0][     R_W-1:0] load_diag;
  logic [1:0][METRIC_W-1:0] load_diag_wide;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      load_diag[h]      = i_load.level[h].r[{i_load.pair, 1'(h)}].re;
      load_diag_wide[h] = {{(METRIC_W - R_W) {1'b0}}, load_diag[h]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_hit) begin
      if (i_load.first) begin
        hdr_r[load_ctx] <= i_load.hdr;
      end
      for (int unsigned h = 0; h < 2; h++) begin
        code_r[load_ctx][{i_load.pair, 1'(h)}] <= i_load.level[h].qam;
        recip_r[load_ctx][{i_load.pair, 1'(h)}] <= i_load.level[h].recip;
        ybar_r[load_ctx][{i_load.pair, 1'(h)}] <= i_load.level[h].ybar;
        diag_r[load_ctx][{i_load.pair, 1'(h)}] <= load_diag[h];
        diag_span_r[load_ctx][{
          i_load.pair, 1'(h)
        }] <= (load_diag_wide[h] << i_load.level[h].qam) - load_diag_wide[h];
      end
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

  // S1: ISSUE
  logic       [  CTX_W-1:0]             s1_ctx;
  ctx_state_e                           s1_state;
  logic       [ NT_MAX-1:0]             s1_left;
  logic       [LEVEL_W-1:0]             s1_level;
  logic                                 s1_killed;
  logic                                 s1_spent;
  logic                                 s1_end;
  logic                                 s1_root;
  logic                                 s1_visit;
  logic                                 s1_capture;
  logic       [  PAM_W-1:0]             pen_rank_i;
  logic       [  PAM_W-1:0]             pen_rank_q;
  logic       [  PAM_W-1:0]             pen_pam_i;
  logic       [  PAM_W-1:0]             pen_pam_q;
  logic                                 pen_found;
  logic       [NUM_CTX-1:0][NT_MAX-1:0] pen_left;
  logic                                 res_free;

  assign s1_ctx   = issue_ctx_r;
  assign s1_state = state_r[s1_ctx];
  assign s1_left  = pen_left[s1_ctx];

  always_comb begin
    s1_level = '0;
    for (int k = NT_MAX - 1; k >= 0; k--) begin
      if (s1_left[k]) begin
        s1_level = LEVEL_W'(k);
      end
    end
    s1_killed = killed_r[hdr_r[s1_ctx].job];
    s1_spent = !hdr_r[s1_ctx].unbounded && visits_r[s1_ctx] >= hdr_r[s1_ctx].budget;
    s1_root = s1_state == CTX_ROOT && !s1_killed;
    s1_visit = s1_state == CTX_SEARCH && !s1_killed && s1_left != '0 && !s1_spent;
    s1_end     = s1_state == CTX_DONE || (s1_state == CTX_ROOT && s1_killed)
               || (s1_state == CTX_SEARCH && !s1_visit);
    s1_capture = s1_end && res_free;
  end

  // Exact slice of a level on its first visit: the estimate is off by at
  // most one level, so the two decision bounds around it settle the level.
  logic [1:0][PAM_W-1:0] s1_p0;
  logic [1:0]            s1_up;
  logic [1:0][PAM_W-1:0] s1_pair;
  logic [1:0][PAM_W-1:0] s1_rank;

  always_comb begin
    wide_t             diag;
    wide_t             u;
    wide_t             mid;
    logic  [PAM_W+1:0] pick;
    logic  [PAM_W+1:0] top;
    logic              above_low;
    logic              above_high;
    logic  [      2:0] at_least;  // u against 2c p for p one below, at and above the estimate
    diag = wide_t'($signed(diag_r[s1_ctx][s1_level]));
    top  = (PAM_W + 2)'((1 << code_r[s1_ctx][s1_level]) - 1);
    for (int unsigned d = 0; d < 2; d++) begin
      u = slice_u_r[s1_ctx][d];
      mid = (diag * wide_t'(slice_est_r[s1_ctx][d])) <<< 1;
      above_low = u > mid - diag;
      above_high = u > mid + diag;
      at_least[0] = u >= mid - (diag <<< 1);
      at_least[1] = u >= mid;
      at_least[2] = u >= mid + (diag <<< 1);
      pick        = (PAM_W + 2)'(slice_est_r[s1_ctx][d]) + (PAM_W + 2)'(above_low)
                  + (PAM_W + 2)'(above_high);
      if (recip_r[s1_ctx][s1_level].zero) begin
        s1_p0[d] = '0;
        s1_up[d] = u >= 0;
      end else if (pick == '0 || pick - 1'b1 > top) begin
        s1_p0[d] = pick == '0 ? '0 : top[PAM_W-1:0];
        s1_up[d] = at_least[1];
      end else begin
        s1_p0[d] = PAM_W'(pick - 1'b1);
        s1_up[d] = at_least[{1'b0, above_low}+{1'b0, above_high}];
      end
    end
    if (fresh_r[s1_ctx]) begin
      s1_pair = s1_p0;
      s1_rank = '0;
    end else begin
      s1_pair = {pen_pam_i, pen_pam_q};
      s1_rank = {pen_rank_i, pen_rank_q};
    end
  end

  // OFF-DIAGONAL R

  // A word holds columns 2q and 2q+1, which the beat of pair q completes, so
  // every beat is one write although the bus brings rows. Rows of earlier
  // beats are staged once per engine, since beats of two vectors never mix.
  jsd_rval_t [R_STAGE_ROWS-1:0][NT_MAX-1:0] r_stage_r;  // [row][column]
  r_word_t                                  r_wr_data;
  r_word_t                                  r_rd_data;
  logic                                     s1_r_rd;

  for (genvar row = 0; row < R_STAGE_ROWS; row++) begin : g_stage_row
    for (genvar col = 0; col < NT_MAX; col++) begin : g_stage_col
      if (col >= (row / 2) * 2 + 2) begin : g_kept
        always_ff @(posedge i_clk) begin
          if (load_hit && i_load.pair == 2'(row / 2)) begin
            r_stage_r[row][col] <= i_load.level[row%2].r[col];
          end
        end
      end else begin : g_unused
        assign r_stage_r[row][col] = '0;
      end
    end
  end

  always_comb begin
    r_wr_data = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned row = 0; row < R_STAGE_ROWS; row++) begin
        if (row < 2 * int'(i_load.pair)) begin
          r_wr_data[h][row] = r_stage_r[row][{i_load.pair, 1'(h)}];
        end
      end
    end
    r_wr_data[1][{i_load.pair, 1'b0}] = i_load.level[0].r[{i_load.pair, 1'b1}];
  end

  assign s1_r_rd = s1_visit || s1_root;

  jsd_ram_2p #(
      .DEPTH(NUM_CTX * NT_MAX / 2),
      .WIDTH($bits(r_word_t))
  ) u_r (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (s1_r_rd),
      .i_rd_addr({s1_ctx, s1_level[LEVEL_W-1:1]}),
      .o_rd_data(r_rd_data),
      .i_wr_en  (load_hit),
      .i_wr_addr({load_ctx, i_load.pair}),
      .i_wr_data(r_wr_data)
  );

  // STACK OF PARTIAL SUMS
  logic                    stack_wr_en;
  logic [STACK_ADDR_W-1:0] stack_wr_addr;
  logic [     STACK_W-1:0] stack_wr_data;
  logic [     STACK_W-1:0] stack_rd_data;
  logic                    s1_stack_rd;

  assign s1_stack_rd = s1_visit && NT_W'(s1_level) != hdr_r[s1_ctx].nt - 1'b1;

  jsd_ram_2p #(
      .DEPTH(NUM_CTX * NT_MAX),
      .WIDTH(STACK_W)
  ) u_stack (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (s1_stack_rd),
      .i_rd_addr({s1_ctx, s1_level}),
      .o_rd_data(stack_rd_data),
      .i_wr_en  (stack_wr_en),
      .i_wr_addr(stack_wr_addr),
      .i_wr_data(stack_wr_data)
  );

  // S2: RESIDUALS AND PRODUCTS
  logic                               s2_visit_r;
  logic                               s2_root_r;
  logic      [  CTX_W-1:0]            s2_ctx_r;
  logic      [LEVEL_W-1:0]            s2_level_r;
  logic                               s2_fresh_r;
  logic      [        1:0][PAM_W-1:0] s2_pair_r;
  logic      [        1:0][PAM_W-1:0] s2_rank_r;
  logic      [        1:0]            s2_up_r;
  logic      [    R_W-1:0]            s2_diag_r;
  jsd_rval_t [ NT_MAX-1:0]            s2_column;  // R above and at the diagonal of the level
  logic      [  QAM_W-1:0]            s2_code_r;
  logic                               s2_top_r;  // level nt reads ybar

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_visit_r <= 1'b0;
      s2_root_r  <= 1'b0;
    end else begin
      s2_visit_r <= s1_visit;
      s2_root_r  <= s1_root;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ctx_r   <= s1_ctx;
    s2_level_r <= s1_level;
    s2_fresh_r <= fresh_r[s1_ctx];
    s2_pair_r  <= s1_pair;
    s2_rank_r  <= s1_rank;
    s2_up_r    <= s1_up;
    s2_code_r  <= code_r[s1_ctx][s1_level];
    s2_top_r   <= NT_W'(s1_level) == hdr_r[s1_ctx].nt - 1'b1;
    s2_diag_r  <= diag_r[s1_ctx][s1_level];
  end

  always_comb begin
    s2_column = '0;
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      if (LEVEL_W'(l) == s2_level_r) begin
        s2_column[l].re = s2_diag_r;
      end else if (l < R_WORD_ROWS && LEVEL_W'(l) < s2_level_r) begin
        s2_column[l] = r_rd_data[s2_level_r[0]][l];
      end
    end
  end

  // S3: COSTS AND PARTIAL SUMS
  logic                          s3_visit_r;
  logic                          s3_root_r;
  logic [  CTX_W-1:0]            s3_ctx_r;
  logic [LEVEL_W-1:0]            s3_level_r;
  logic                          s3_fresh_r;
  logic [        1:0][PAM_W-1:0] s3_pair_r;
  logic [        1:0][PAM_W-1:0] s3_rank_r;
  logic [        1:0]            s3_up_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_visit_r <= 1'b0;
      s3_root_r  <= 1'b0;
    end else begin
      s3_visit_r <= s2_visit_r;
      s3_root_r  <= s2_root_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_ctx_r   <= s2_ctx_r;
    s3_level_r <= s2_level_r;
    s3_fresh_r <= s2_fresh_r;
    s3_pair_r  <= s2_pair_r;
    s3_rank_r  <= s2_rank_r;
    s3_up_r    <= s2_up_r;
  end

  logic [LEVEL_W-1:0]                         s3_child;
  logic [        1:0][COST_W-1:0]             s4_cost_r;
  logic [ NT_MAX-1:0][       1:0][PSUM_W-1:0] s4_child_psum_r;
  logic [        1:0][WIDE_W-1:0]             s4_child_u_r;

  assign s3_child = s3_root_r ? LEVEL_W'(hdr_r[s3_ctx_r].nt - 1'b1) : s3_level_r - 1'b1;

  jsd_eng_calc u_calc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s2_valid     ((s2_visit_r && s2_level_r != '0) || s2_root_r),
      .i_s2_root      (s2_root_r),
      .i_s2_top       (s2_top_r),
      .i_s2_level     (s2_level_r),
      .i_s2_pair      (s2_pair_r),
      .i_s2_code      (s2_code_r),
      .i_s2_column    (s2_column),
      .i_s2_ybar      (ybar_r[s2_ctx_r]),
      .i_s2_stack     (stack_rd_data),
      .i_s3_child     (s3_child),
      .i_s3_child_span(diag_span_r[s3_ctx_r][s3_child]),
      .o_s4_cost      (s4_cost_r),
      .o_s4_child_psum(s4_child_psum_r),
      .o_s4_child_u   (s4_child_u_r)
  );

  // S4: DECISION
  logic                          s4_visit_r;
  logic                          s4_root_r;
  logic [  CTX_W-1:0]            s4_ctx_r;
  logic [LEVEL_W-1:0]            s4_level_r;
  logic                          s4_fresh_r;
  logic [        1:0][PAM_W-1:0] s4_pair_r;
  logic [        1:0][PAM_W-1:0] s4_rank_r;
  logic [        1:0]            s4_up_r;
  logic [LEVEL_W-1:0]            s4_child_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_visit_r <= 1'b0;
      s4_root_r  <= 1'b0;
    end else begin
      s4_visit_r <= s3_visit_r;
      s4_root_r  <= s3_root_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_ctx_r   <= s3_ctx_r;
    s4_level_r <= s3_level_r;
    s4_fresh_r <= s3_fresh_r;
    s4_pair_r  <= s3_pair_r;
    s4_rank_r  <= s3_rank_r;
    s4_up_r    <= s3_up_r;
    s4_child_r <= s3_child;
  end

  logic [METRIC_W-1:0]            level_radius;
  logic [METRIC_W-1:0]            cand_radius;
  logic [METRIC_W+1:0]            s4_sum;
  logic [METRIC_W-1:0]            s4_metric;
  logic                           s4_over_level;
  logic                           s4_over_cand;
  logic                           s4_descend;
  logic                           s4_leaf;
  logic                           s4_enter;
  logic [         1:0][PAM_W-1:0] s4_child_est;

  always_comb begin
    s4_sum        = (METRIC_W + 2)'(parent_metric_r[s4_ctx_r][s4_level_r])
                  + (METRIC_W + 2)'(s4_cost_r[1]) + (METRIC_W + 2)'(s4_cost_r[0]);
    s4_metric = s4_sum > (METRIC_W + 2)'(METRIC_MAX) ? METRIC_MAX : s4_sum[METRIC_W-1:0];
    s4_over_level = s4_metric > level_radius;
    s4_over_cand = s4_metric > cand_radius;
    s4_descend = s4_visit_r && !s4_over_level && !s4_over_cand && s4_level_r != '0;
    s4_leaf = s4_visit_r && !s4_over_level && !s4_over_cand && s4_level_r == '0;
    s4_enter = s4_descend || s4_root_r;
    for (int unsigned d = 0; d < 2; d++) begin
      s4_child_est[d] = slice_estimate(wide_t'(s4_child_u_r[d]), recip_r[s4_ctx_r][s4_child_r],
                                       code_r[s4_ctx_r][s4_child_r]);
    end
    stack_wr_en   = s4_descend;
    stack_wr_addr = {s4_ctx_r, s4_child_r};
    stack_wr_data = '0;
    for (int unsigned l = 0; l < STACK_LANES; l++) begin
      stack_wr_data[l*2*PSUM_W+:2*PSUM_W] = s4_child_psum_r[l];
    end
  end

  // ENUMERATOR
  jsd_pen u_pen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear_valid(load_done),
      .i_clear_ctx  (load_ctx),
      .i_enter_valid(s4_enter),
      .i_enter_ctx  (s4_ctx_r),
      .i_enter_level(s4_child_r),
      .i_enter_code (code_r[s4_ctx_r][s4_child_r]),
      .i_sel_ctx    (s1_ctx),
      .i_sel_level  (s1_level),
      .o_sel_rank_i (pen_rank_i),
      .o_sel_rank_q (pen_rank_q),
      .o_sel_pam_i  (pen_pam_i),
      .o_sel_pam_q  (pen_pam_q),
      .o_sel_found  (pen_found),
      .i_upd_valid  (s4_visit_r),
      .i_upd_ctx    (s4_ctx_r),
      .i_upd_level  (s4_level_r),
      .i_upd_rank_i (s4_rank_r[1]),
      .i_upd_rank_q (s4_rank_r[0]),
      .i_upd_remove (s4_over_level),
      .i_upd_slice  (s4_fresh_r),
      .i_upd_p0     (s4_pair_r),
      .i_upd_up     (s4_up_r),
      .o_left       (pen_left)
  );

  // SOFT OUTPUT
  logic                                                  cap_valid_r;
  logic                                                  cap_killed_r;
  logic [   CTX_W-1:0]                                   cap_ctx_r;
  logic                                                  cap_hard_r;
  logic [   ROB_W-1:0]                                   cap_tag_r;
  logic [   JOB_W-1:0]                                   cap_job_r;
  logic [    NT_W-1:0]                                   cap_nt_r;
  logic [  NT_MAX-1:0][         QAM_W-1:0]               cap_code_r;

  logic [METRIC_W-1:0]                                   rd_metric;
  logic [  NT_MAX-1:0][               1:0][   PAM_W-1:0] rd_xml;
  logic [  NT_MAX-1:0][LEVEL_BITS_MAX-1:0][METRIC_W-1:0] rd_lbar;

  jsd_llr u_llr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_valid     (load_done),
      .i_init_ctx       (load_ctx),
      .i_s1_valid       (s1_visit),
      .i_s1_ctx         (s1_ctx),
      .i_s1_level       (s1_level),
      .i_s1_pair        (s1_pair),
      .i_s1_path        (path_r[s1_ctx]),
      .i_s1_code        (code_r[s1_ctx]),
      .i_s1_perm        (hdr_r[s1_ctx].perm),
      .i_s1_nt          (hdr_r[s1_ctx].nt),
      .i_s1_hard        (hdr_r[s1_ctx].out_hard),
      .o_s4_level_radius(level_radius),
      .o_s4_cand_radius (cand_radius),
      .i_s4_leaf        (s4_leaf),
      .i_s4_metric      (s4_metric),
      .i_s4_clip        (hdr_r[s4_ctx_r].clip_metric),
      .i_rd_ctx         (cap_ctx_r),
      .o_rd_metric      (rd_metric),
      .o_rd_xml         (rd_xml),
      .o_rd_lbar        (rd_lbar)
  );

  // CONTEXT UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= {NUM_CTX{CTX_FREE}};
      fresh_r  <= '0;
      visits_r <= '0;
    end else begin
      if (s1_visit) begin
        visits_r[s1_ctx] <= visits_r[s1_ctx] + 1'b1;
        fresh_r[s1_ctx]  <= 1'b0;
      end
      if (s1_end) begin
        state_r[s1_ctx] <= s1_capture ? CTX_FREE : CTX_DONE;
      end
      if (s4_root_r) begin
        state_r[s4_ctx_r] <= CTX_SEARCH;
      end
      if (s4_enter) begin
        fresh_r[s4_ctx_r] <= 1'b1;
      end
      if (load_hit && i_load.first) begin
        state_r[load_ctx] <= CTX_LOAD;
      end
      if (load_done) begin
        state_r[load_ctx]  <= CTX_ROOT;
        visits_r[load_ctx] <= '0;
        fresh_r[load_ctx]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_descend) begin
      path_r[s4_ctx_r][s4_level_r] <= s4_pair_r;
    end
    if (s4_enter) begin
      parent_metric_r[s4_ctx_r][s4_child_r] <= s4_root_r ? '0 : s4_metric;
      slice_u_r[s4_ctx_r]                   <= s4_child_u_r;
      slice_est_r[s4_ctx_r]                 <= s4_child_est;
    end
  end

  // RESULT BUFFER

  // The result is read one cycle after the end is found, because the last
  // leaf update of the context lands in that S1.

  logic res_empty;

  assign res_free = res_empty && !cap_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= s1_capture;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_killed_r <= s1_killed;
    cap_ctx_r    <= s1_ctx;
    cap_hard_r   <= hdr_r[s1_ctx].out_hard;
    cap_tag_r    <= hdr_r[s1_ctx].tag;
    cap_job_r    <= hdr_r[s1_ctx].job;
    cap_nt_r     <= hdr_r[s1_ctx].nt;
    cap_code_r   <= code_r[s1_ctx];
  end

  jsd_eng_res u_res (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_free      (res_empty),
      .i_cap_valid (cap_valid_r),
      .i_cap_killed(cap_killed_r),
      .i_cap_hard  (cap_hard_r),
      .i_cap_tag   (cap_tag_r),
      .i_cap_job   (cap_job_r),
      .i_cap_nt    (cap_nt_r),
      .i_cap_code  (cap_code_r),
      .i_cap_metric(rd_metric),
      .i_cap_xml   (rd_xml),
      .i_cap_lbar  (rd_lbar),
      .o_res_valid (o_res_valid),
      .i_res_ready (i_res_ready),
      .o_res       (o_res)
  );

  // REQUESTS AND PERFORMANCE
  // Requests are gated by the reset input too, because the registers
  // still hold their old values in the first cycle of a synchronous reset.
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
      o_ctx_req[c] = i_rst_n && running_r && state_r[c] == CTX_FREE;
    end
  end

  assign o_perf_busy  = s1_state == CTX_ROOT || s1_state == CTX_SEARCH;
  assign o_perf_visit = s1_visit;

  // ASSERTIONS
  a_load_to_waiting_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_hit |-> (i_load.first ? state_r[load_ctx] == CTX_FREE : state_r[load_ctx] == CTX_LOAD));

  a_one_stage_per_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_visit_r |-> s4_ctx_r == s1_ctx + 1'b1);

  a_budget_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_visit |-> hdr_r[s1_ctx].unbounded || visits_r[s1_ctx] < hdr_r[s1_ctx].budget);

  a_visit_has_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_visit |-> NT_W'(s1_level) < hdr_r[s1_ctx].nt);

  a_cand_not_below_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_visit_r && !hdr_r[s4_ctx_r].out_hard) |-> !(s4_over_level && !s4_over_cand));

  a_level_has_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_visit && !fresh_r[s1_ctx]) |-> pen_found);

  a_fresh_at_rank_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_visit_r && s4_fresh_r) |-> s4_rank_r == '0);

  // Rows at or past nt are don't-care on the load bus.
  logic [NT_W-1:0] load_nt;

  assign load_nt = i_load.first ? i_load.hdr.nt : hdr_r[load_ctx].nt;

  for (genvar h = 0; h < 2; h++) begin : g_diag_sign
    a_diag_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (load_hit && NT_W'({i_load.pair, 1'(h)}) < load_nt) |-> !load_diag[h][R_W-1]);
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_req_drop
    a_req_drops_after_first_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (load_hit && i_load.first && load_ctx == CTX_W'(c)) |=> !o_ctx_req[c]);
  end

  // The staged rows and the one write per beat rely on the beats of a
  // vector arriving in pair order with no other context in between.
  logic             load_open_r;
  logic [CTX_W-1:0] load_open_ctx_r;
  logic [      1:0] load_open_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_open_r <= 1'b0;
    end else if (load_hit) begin
      load_open_r <= !i_load.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_hit) begin
      load_open_ctx_r  <= load_ctx;
      load_open_pair_r <= i_load.pair;
    end
  end

  a_load_first_pair_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_hit && i_load.first) |-> i_load.pair == '0 && !load_open_r);

  a_load_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_hit && !i_load.first) |-> load_open_r && load_ctx == load_open_ctx_r
      && i_load.pair == load_open_pair_r + 1'b1);

  a_r_read_not_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_r_rd && load_hit) |-> load_ctx != s1_ctx);

endmodule
