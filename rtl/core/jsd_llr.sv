// Soft-output state per context: ML vector, counter-hypothesis metrics and the two radii.
module jsd_llr
  import jsd_pkg::*;
#(
    localparam int unsigned RADIUS_PARTS = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONTEXT START
    input logic             i_init_valid,
    input logic [CTX_W-1:0] i_init_ctx,

    // VISIT ISSUE (S1)
    input logic                                       i_s1_valid,
    input logic [  CTX_W-1:0]                         i_s1_ctx,
    input logic [LEVEL_W-1:0]                         i_s1_level,
    input logic [        1:0][  PAM_W-1:0]            i_s1_pair,   // [1] in-phase
    input logic [        1:0][        3:0][PAM_W-1:0] i_s1_gray,   // Gray codes of candidates
    input logic [        1:0][        3:0]            i_s1_pick,   // the pair among them, one-hot
    input logic [ NT_MAX-1:0][        1:0][PAM_W-1:0] i_s1_path,   // chosen pairs of the ancestors
    input logic [ NT_MAX-1:0][  QAM_W-1:0]            i_s1_code,   // per level
    input logic [ NT_MAX-1:0][LEVEL_W-1:0]            i_s1_perm,
    input logic [   NT_W-1:0]                         i_s1_nt,
    input logic                                       i_s1_hard,

    // RADII AS PARTS, AND LEAF (S4)
    output logic [RADIUS_PARTS-1:0][METRIC_W-1:0] o_s4_level_parts,  // radius is their maximum
    output logic [RADIUS_PARTS-1:0][METRIC_W-1:0] o_s4_cand_parts,
    input  logic                                  i_s4_leaf,
    input  logic [    METRIC_W-1:0]               i_s4_metric,
    input  logic [    METRIC_W-1:0]               i_s4_clip,

    // RESULT READ
    input  logic [   CTX_W-1:0]                                   i_rd_ctx,
    output logic [METRIC_W-1:0]                                   o_rd_metric,
    output logic [  NT_MAX-1:0][               1:0][   PAM_W-1:0] o_rd_xml,
    output logic [  NT_MAX-1:0][LEVEL_BITS_MAX-1:0][METRIC_W-1:0] o_rd_lbar
);

  localparam int unsigned KEY_W = NT_MAX * LEVEL_BITS_MAX;
  localparam int unsigned TOTAL_BITS = NT_MAX * LEVEL_BITS_MAX;
  localparam int unsigned HALF_PARTS = TOTAL_BITS / 4;  // values left after S2
  localparam int unsigned TREE_PARTS = TOTAL_BITS / 16;  // values left after S3

  typedef logic [NT_MAX-1:0][LEVEL_BITS_MAX-1:0] bitmask_t;
  typedef logic [NT_MAX-1:0][LEVEL_BITS_MAX-1:0][METRIC_W-1:0] lbar_t;
  typedef logic [NT_MAX-1:0][1:0][PAM_W-1:0] vector_t;
  typedef logic [HALF_PARTS-1:0][METRIC_W-1:0] half_t;
  typedef logic [TREE_PARTS-1:0][METRIC_W-1:0] tree_t;

  // CONTEXT STATE
  logic    [NUM_CTX-1:0]               have_ml_r;
  logic    [NUM_CTX-1:0][METRIC_W-1:0] lml_r;
  vector_t [NUM_CTX-1:0]               xml_r;
  logic    [NUM_CTX-1:0][   KEY_W-1:0] key_r;
  lbar_t   [NUM_CTX-1:0]               lbar_r;

  // SYMBOL HELPERS
  function automatic logic [LEVEL_BITS_MAX-1:0] symbol_index(logic [1:0][PAM_W-1:0] pam,
                                                             logic [QAM_W-1:0] code);
    logic [PAM_W-1:0] gray_i;
    logic [PAM_W-1:0] gray_q;
    gray_i = pam[1] ^ (pam[1] >> 1);
    gray_q = pam[0] ^ (pam[0] >> 1);
    return (LEVEL_BITS_MAX'(gray_i) << code) | LEVEL_BITS_MAX'(gray_q);
  endfunction

  function automatic logic [LEVEL_BITS_MAX-1:0] level_bits(logic [QAM_W-1:0] code);
    return LEVEL_BITS_MAX'((1 << (2 * code)) - 1);
  endfunction

  function automatic logic [METRIC_W-1:0] max2(logic [METRIC_W-1:0] a, logic [METRIC_W-1:0] b);
    return a > b ? a : b;
  endfunction

  // The compares of S2 are taken in 12-bit blocks, each with its own compare
  // and equality, joined from the top block down. Written as one operator,
  // synthesis built each with a ripple chain over 24 bits, and the two
  // levels in series came within 83 ps of the clock alone.
  localparam int unsigned BLOCK_W = 12;
  localparam int unsigned BLOCKS = METRIC_W / BLOCK_W;

  function automatic logic [METRIC_W-1:0] max2_blocks(logic [METRIC_W-1:0] a,
                                                      logic [METRIC_W-1:0] b);
    logic greater;
    greater = 1'b0;
    for (int unsigned k = 0; k < BLOCKS; k++) begin
      greater = a[k*BLOCK_W+:BLOCK_W] > b[k*BLOCK_W+:BLOCK_W]
          || (a[k*BLOCK_W+:BLOCK_W] == b[k*BLOCK_W+:BLOCK_W] && greater);
    end
    return greater ? a : b;
  endfunction

  // Tie-key order, one compare per stream's block, so that no compare is
  // built as one ripple chain over the whole key.
  function automatic logic key_less(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic less;
    less = 1'b0;
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      less = a[k*LEVEL_BITS_MAX+:LEVEL_BITS_MAX] < b[k*LEVEL_BITS_MAX+:LEVEL_BITS_MAX]
          || (a[k*LEVEL_BITS_MAX+:LEVEL_BITS_MAX] == b[k*LEVEL_BITS_MAX+:LEVEL_BITS_MAX] && less);
    end
    return less;
  endfunction

  // Two levels of compares in S2 and two in S3. Masked values count as 0,
  // which no metric is below.
  function automatic half_t first_levels(bitmask_t [NUM_CTX-1:0] gate, lbar_t [NUM_CTX-1:0] vals);
    logic [TOTAL_BITS-1:0][METRIC_W-1:0] masked;
    logic [TOTAL_BITS/2-1:0][METRIC_W-1:0] half;
    half_t part;
    masked = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      for (int unsigned n = 0; n < TOTAL_BITS; n++) begin
        masked[n] = masked[n] | (vals[c][n/LEVEL_BITS_MAX][n%LEVEL_BITS_MAX]
            & {METRIC_W{gate[c][n/LEVEL_BITS_MAX][n%LEVEL_BITS_MAX]}});
      end
    end
    for (int unsigned n = 0; n < TOTAL_BITS / 2; n++) begin
      half[n] = max2_blocks(masked[2*n], masked[2*n+1]);
    end
    for (int unsigned n = 0; n < HALF_PARTS; n++) begin
      part[n] = max2_blocks(half[2*n], half[2*n+1]);
    end
    return part;
  endfunction

  function automatic tree_t last_levels(half_t vals);
    logic [HALF_PARTS/2-1:0][METRIC_W-1:0] half;
    tree_t part;
    for (int unsigned n = 0; n < HALF_PARTS / 2; n++) begin
      half[n] = max2(vals[2*n], vals[2*n+1]);
    end
    for (int unsigned n = 0; n < TREE_PARTS; n++) begin
      part[n] = max2(half[2*n], half[2*n+1]);
    end
    return part;
  endfunction

  function automatic logic lbar_never_rises(lbar_t updated, lbar_t previous);
    logic ok;
    ok = 1'b1;
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      for (int unsigned n = 0; n < LEVEL_BITS_MAX; n++) begin
        ok &= updated[k][n] <= previous[k][n];
      end
    end
    return ok;
  endfunction

  // S1: MASKS

  // The inputs come from flops of the engine. x_ML changes in S4, so it is
  // final by the next S1 of its context.
  bitmask_t s1_valid_bits;
  bitmask_t s1_path_diff;  // every level of the path against x_ML
  logic [NT_MAX-1:0][LEVEL_BITS_MAX-1:0] s1_path_index;
  logic [LEVEL_BITS_MAX-1:0] s1_pair_index;
  logic [LEVEL_BITS_MAX-1:0] s1_pair_diff;
  bitmask_t s1_level_mask;  // bits of the level radius
  bitmask_t s1_cand_mask;  // bits of the candidate radius
  bitmask_t s1_leaf_diff;

  always_comb begin
    logic    [NT_MAX-1:0][LEVEL_BITS_MAX-1:0]                     xml_index;
    logic    [       1:0][         PAM_W-1:0]                     xml_gray;
    logic    [       1:0][               3:0][LEVEL_BITS_MAX-1:0] gray_diff;  // per candidate
    logic    [       1:0][               3:0][LEVEL_BITS_MAX-1:0] gray_index;
    vector_t                                                      xml;
    xml = xml_r[i_s1_ctx];
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      s1_valid_bits[k] = (NT_W'(k) < i_s1_nt) ? level_bits(i_s1_code[k]) : '0;
      s1_path_index[k] = symbol_index(i_s1_path[k], i_s1_code[k]);
      xml_index[k]     = symbol_index(xml[k], i_s1_code[k]);
      s1_path_diff[k]  = s1_valid_bits[k] & (s1_path_index[k] ^ xml_index[k]);
    end
    // Each candidate is compared with x_ML, placed and masked before the
    // pick, which comes late from the slice choice and is the last AND.
    s1_pair_index = '0;
    s1_pair_diff  = '0;
    for (int unsigned d = 0; d < 2; d++) begin
      xml_gray[d] = xml[i_s1_level][d] ^ (xml[i_s1_level][d] >> 1);
      for (int unsigned m = 0; m < 4; m++) begin
        gray_index[d][m] = LEVEL_BITS_MAX'(i_s1_gray[d][m]);
        gray_diff[d][m]  = LEVEL_BITS_MAX'(i_s1_gray[d][m] ^ xml_gray[d]);
        if (d == 1) begin
          gray_index[d][m] = gray_index[d][m] << i_s1_code[i_s1_level];
          gray_diff[d][m]  = gray_diff[d][m] << i_s1_code[i_s1_level];
        end
        gray_diff[d][m] &= s1_valid_bits[i_s1_level];
        s1_pair_index |= gray_index[d][m] & {LEVEL_BITS_MAX{i_s1_pick[d][m]}};
        s1_pair_diff |= gray_diff[d][m] & {LEVEL_BITS_MAX{i_s1_pick[d][m]}};
      end
    end

    // Only bits below b of levels 1 to nt take part, because the clip also
    // writes the flops of the other positions.
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      if (LEVEL_W'(k) < i_s1_level) begin
        s1_level_mask[k] = s1_valid_bits[k];
        s1_cand_mask[k]  = s1_valid_bits[k];
      end else if (LEVEL_W'(k) == i_s1_level) begin
        s1_level_mask[k] = s1_valid_bits[k];
        s1_cand_mask[k]  = s1_pair_diff;
      end else begin
        s1_level_mask[k] = s1_path_diff[k];
        s1_cand_mask[k]  = s1_path_diff[k];
      end
    end

    s1_leaf_diff    = s1_path_diff;
    s1_leaf_diff[0] = s1_pair_diff;
  end

  // S2: FIRST LEVELS OF THE MAXIMA

  // The masks are registered once per context, each zero but for the
  // visited one. λ̄ is then taken by AND and OR, so no select fans out to
  // all 96 values.
  logic                                              s2_valid_r;
  logic     [         CTX_W-1:0]                     s2_ctx_r;
  logic     [               1:0][         PAM_W-1:0] s2_pair_r;
  vector_t                                           s2_path_r;
  logic     [LEVEL_BITS_MAX-1:0]                     s2_pair_index_r;
  bitmask_t [       NUM_CTX-1:0]                     s2_level_gate_r;
  bitmask_t [       NUM_CTX-1:0]                     s2_cand_gate_r;
  bitmask_t                                          s2_leaf_diff_r;
  logic     [        NT_MAX-1:0][LEVEL_BITS_MAX-1:0] s2_path_index_r;
  logic     [        NT_MAX-1:0][       LEVEL_W-1:0] s2_perm_r;
  logic     [          NT_W-1:0]                     s2_nt_r;
  logic                                              s2_hard_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ctx_r        <= i_s1_ctx;
    s2_pair_r       <= i_s1_pair;
    s2_path_r       <= i_s1_path;
    s2_pair_index_r <= s1_pair_index;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      s2_level_gate_r[c] <= i_s1_ctx == CTX_W'(c) ? s1_level_mask : '0;
      s2_cand_gate_r[c]  <= i_s1_ctx == CTX_W'(c) ? s1_cand_mask : '0;
    end
    s2_leaf_diff_r  <= s1_leaf_diff;
    s2_path_index_r <= s1_path_index;
    s2_perm_r       <= i_s1_perm;
    s2_nt_r         <= i_s1_nt;
    s2_hard_r       <= i_s1_hard;
  end

  vector_t             s2_leaf;
  logic    [KEY_W-1:0] s2_leaf_key;
  half_t               s2_level_part;
  half_t               s2_cand_part;

  always_comb begin
    s2_level_part = first_levels(s2_level_gate_r, lbar_r);
    s2_cand_part  = first_levels(s2_cand_gate_r, lbar_r);

    s2_leaf       = s2_path_r;
    s2_leaf[0]    = s2_pair_r;
    s2_leaf_key   = '0;
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      if (NT_W'(k) >= s2_nt_r) begin
        s2_leaf[k] = '0;
      end
    end

    // Stream 0 is the most significant part of the tie key.
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      if (NT_W'(k) < s2_nt_r) begin
        s2_leaf_key[(NT_MAX-1-int'(s2_perm_r[k]))*LEVEL_BITS_MAX+:LEVEL_BITS_MAX] =
            k == 0 ? s2_pair_index_r : s2_path_index_r[k];
      end
    end
  end

  // S3: RADII
  logic                 s3_valid_r;
  logic     [CTX_W-1:0] s3_ctx_r;
  logic                 s3_hard_r;
  half_t                s3_level_part_r;
  half_t                s3_cand_part_r;
  bitmask_t             s3_leaf_diff_r;
  logic     [KEY_W-1:0] s3_leaf_key_r;
  vector_t              s3_leaf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_ctx_r        <= s2_ctx_r;
    s3_hard_r       <= s2_hard_r;
    s3_level_part_r <= s2_level_part;
    s3_cand_part_r  <= s2_cand_part;
    s3_leaf_diff_r  <= s2_leaf_diff_r;
    s3_leaf_key_r   <= s2_leaf_key;
    s3_leaf_r       <= s2_leaf;
  end

  // In hard mode both radii are λ_ML alone.
  logic [RADIUS_PARTS-1:0][METRIC_W-1:0] s3_level_parts;
  logic [RADIUS_PARTS-1:0][METRIC_W-1:0] s3_cand_parts;

  always_comb begin
    logic [METRIC_W-1:0] lml;
    lml = lml_r[s3_ctx_r];
    s3_level_parts = {{METRIC_W{1'b0}}, last_levels(s3_level_part_r)};
    s3_cand_parts = {lml, last_levels(s3_cand_part_r)};
    if (s3_hard_r) begin
      s3_level_parts = {lml, {TREE_PARTS{{METRIC_W{1'b0}}}}};
      s3_cand_parts  = {lml, {TREE_PARTS{{METRIC_W{1'b0}}}}};
    end
  end

  // Tie-key compare a stage ahead of its use. The key of the context is
  // written only in S4, three cycles before this S3 for the same context.
  logic s3_key_less;

  assign s3_key_less = key_less(s3_leaf_key_r, key_r[s3_ctx_r]);

  // S4: LEAF DECISION
  logic                                      s4_valid_r;
  logic     [       CTX_W-1:0]               s4_ctx_r;
  logic                                      s4_hard_r;
  logic     [RADIUS_PARTS-1:0][METRIC_W-1:0] s4_level_parts_r;
  logic     [RADIUS_PARTS-1:0][METRIC_W-1:0] s4_cand_parts_r;
  bitmask_t                                  s4_leaf_diff_r;
  logic     [       KEY_W-1:0]               s4_leaf_key_r;
  logic                                      s4_key_less_r;
  vector_t                                   s4_leaf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_ctx_r         <= s3_ctx_r;
    s4_hard_r        <= s3_hard_r;
    s4_level_parts_r <= s3_level_parts;
    s4_cand_parts_r  <= s3_cand_parts;
    s4_leaf_diff_r   <= s3_leaf_diff_r;
    s4_leaf_key_r    <= s3_leaf_key_r;
    s4_key_less_r    <= s3_key_less;
    s4_leaf_r        <= s3_leaf_r;
  end

  assign o_s4_level_parts = s4_level_parts_r;
  assign o_s4_cand_parts  = s4_cand_parts_r;

  logic                s4_have_ml;
  logic [METRIC_W-1:0] s4_lml;
  logic                s4_replace;
  logic [METRIC_W-1:0] s4_lml_new;
  logic [  METRIC_W:0] s4_clip_new_sum;
  logic [  METRIC_W:0] s4_clip_old_sum;
  logic [METRIC_W-1:0] s4_clip_level;

  always_comb begin
    s4_have_ml = have_ml_r[s4_ctx_r];
    s4_lml = lml_r[s4_ctx_r];
    s4_replace = !s4_have_ml || (i_s4_metric < s4_lml) || (i_s4_metric == s4_lml && s4_key_less_r);
    s4_lml_new = s4_replace ? i_s4_metric : s4_lml;
    s4_clip_new_sum = {1'b0, i_s4_metric} + {1'b0, i_s4_clip};
    s4_clip_old_sum = {1'b0, s4_lml} + {1'b0, i_s4_clip};
    if (s4_replace) begin
      s4_clip_level = s4_clip_new_sum[METRIC_W] ? METRIC_MAX : s4_clip_new_sum[METRIC_W-1:0];
    end else begin
      s4_clip_level = s4_clip_old_sum[METRIC_W] ? METRIC_MAX : s4_clip_old_sum[METRIC_W-1:0];
    end
  end

  // S5: COUNTER-HYPOTHESIS UPDATE

  // The update of every bit lands one cycle after S4, in the S1 of the next
  // turn of the same context. Nothing reads the metrics of a context in its
  // S1, so the next visit still sees them updated. The compare with the leaf
  // metric is made here, since the metrics of the context cannot change
  // between its S4 and S5.
  logic                                 s5_valid_r;
  logic     [   CTX_W-1:0]              s5_ctx_r;
  logic                                 s5_replace_r;
  logic                                 s5_have_ml_r;
  logic     [METRIC_W-1:0]              s5_lml_old_r;
  logic     [METRIC_W-1:0]              s5_metric_r;
  logic     [METRIC_W-1:0]              s5_clip_level_r;
  bitmask_t                             s5_leaf_diff_r;
  // The context select and the write enable of every level have copies of
  // their own, so that no select reaches all 96 values of a context. The
  // copies must not be joined again.
  (* keep *)logic     [  NT_MAX-1:0][NUM_CTX-1:0] s5_pick_r;
  (* keep *)logic     [  NT_MAX-1:0][NUM_CTX-1:0] s5_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r && i_s4_leaf && !s4_hard_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_write_r <= '0;
    end else begin
      for (int unsigned k = 0; k < NT_MAX; k++) begin
        for (int unsigned c = 0; c < NUM_CTX; c++) begin
          s5_write_r[k][c] <= s4_valid_r && i_s4_leaf && !s4_hard_r && s4_ctx_r == CTX_W'(c);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s5_ctx_r        <= s4_ctx_r;
    s5_replace_r    <= s4_replace;
    s5_have_ml_r    <= s4_have_ml;
    s5_lml_old_r    <= s4_lml;
    s5_metric_r     <= i_s4_metric;
    s5_clip_level_r <= s4_clip_level;
    s5_leaf_diff_r  <= s4_leaf_diff_r;
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        s5_pick_r[k][c] <= s4_ctx_r == CTX_W'(c);
      end
    end
  end

  lbar_t s5_lbar;
  lbar_t s5_lbar_new;

  // Every value is compared with the leaf metric and the clip level at
  // once, and the metric and the old λ_ML are clipped apart, so that no
  // compare waits for another.
  always_comb begin
    logic [METRIC_W-1:0] lml_clipped;
    logic [METRIC_W-1:0] metric_clipped;
    logic [METRIC_W-1:0] kept_clipped;
    lml_clipped = s5_lml_old_r > s5_clip_level_r ? s5_clip_level_r : s5_lml_old_r;
    metric_clipped = s5_metric_r > s5_clip_level_r ? s5_clip_level_r : s5_metric_r;
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      s5_lbar[k] = '0;
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        s5_lbar[k] = s5_lbar[k] | (lbar_r[c][k] & {LEVEL_BITS_MAX * METRIC_W{s5_pick_r[k][c]}});
      end
      for (int unsigned n = 0; n < LEVEL_BITS_MAX; n++) begin
        kept_clipped = s5_lbar[k][n] > s5_clip_level_r ? s5_clip_level_r : s5_lbar[k][n];
        s5_lbar_new[k][n] = kept_clipped;
        if (s5_leaf_diff_r[k][n]) begin
          if (s5_replace_r) begin
            if (s5_have_ml_r) begin
              s5_lbar_new[k][n] = lml_clipped;
            end
          end else if (s5_lbar[k][n] > s5_metric_r) begin
            s5_lbar_new[k][n] = metric_clipped;
          end
        end
      end
    end
  end

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_ml_r <= '0;
    end else begin
      if (s4_valid_r && i_s4_leaf && s4_replace) begin
        have_ml_r[s4_ctx_r] <= 1'b1;
      end
      if (i_init_valid) begin
        have_ml_r[i_init_ctx] <= 1'b0;
      end
    end
  end

  // The metrics are set by the context start before any use, so they
  // carry no reset.
  always_ff @(posedge i_clk) begin
    if (s4_valid_r && i_s4_leaf) begin
      lml_r[s4_ctx_r] <= s4_lml_new;
      if (s4_replace) begin
        xml_r[s4_ctx_r] <= s4_leaf_r;
        key_r[s4_ctx_r] <= s4_leaf_key_r;
      end
    end
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (s5_write_r[k][c]) begin
          lbar_r[c][k] <= s5_lbar_new[k];
        end
      end
    end
    if (i_init_valid) begin
      lml_r[i_init_ctx]  <= METRIC_MAX;
      lbar_r[i_init_ctx] <= {(NT_MAX * LEVEL_BITS_MAX) {METRIC_MAX}};
      xml_r[i_init_ctx]  <= '0;
      key_r[i_init_ctx]  <= '0;
    end
  end

  // RESULT READ
  assign o_rd_metric = lml_r[i_rd_ctx];
  assign o_rd_xml    = xml_r[i_rd_ctx];
  assign o_rd_lbar   = lbar_r[i_rd_ctx];

  // ASSERTIONS
  a_init_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_valid |-> !(s4_valid_r && i_s4_leaf && s4_ctx_r == i_init_ctx)
                       && !(s5_valid_r && s5_ctx_r == i_init_ctx));

  a_update_before_next_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_valid_r |-> !(s2_valid_r && s2_ctx_r == s5_ctx_r) && !(s3_valid_r && s3_ctx_r == s5_ctx_r)
                     && !(s4_valid_r && s4_ctx_r == s5_ctx_r));

  // Every λ̄ is at least λ_ML, so the level radius is too.
  logic [METRIC_W-1:0] s4_level_radius;

  always_comb begin
    s4_level_radius = '0;
    for (int unsigned n = 0; n < RADIUS_PARTS; n++) begin
      s4_level_radius = max2(s4_level_radius, s4_level_parts_r[n]);
    end
  end

  // The compare made in S3 still holds in S4.
  a_key_less_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_valid_r && i_s4_leaf && s4_have_ml) |-> s4_key_less_r == (s4_leaf_key_r < key_r[s4_ctx_r]));

  a_level_radius_bounds_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_valid_r && !s4_hard_r) |-> s4_level_radius >= lml_r[s4_ctx_r]);

  a_ml_never_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_valid_r && i_s4_leaf) |-> s4_lml_new <= s4_lml);

  a_lbar_never_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s5_valid_r |-> lbar_never_rises(
      s5_lbar_new, s5_lbar
  ));

endmodule
