// Per-entry bit maps and scaling parameters, worked out once at allocation.
module jsd_rob_prep
  import jsd_pkg::*;
  import jsd_rob_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic                [ ROB_W-1:0] i_tag,
    input  jsd_robmeta_t                     i_meta,
    output logic                             o_valid,
    output logic                [ ROB_W-1:0] o_tag,
    output jsd_rob_scale_meta_t              o_scale,
    output jsd_rob_out_meta_t                o_out,
    output logic                [BEAT_W-1:0] o_nbeats
);

  // STAGE 1 INPUTS
  logic                     s1_valid_r;
  logic         [ROB_W-1:0] s1_tag_r;
  jsd_robmeta_t             s1_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r  <= i_tag;
    s1_meta_r <= i_meta;
  end

  // STAGE 2 CODES PER LEVEL AND STREAM
  logic [NT_MAX-1:0][  QAM_W-1:0] level_code;
  logic [NT_MAX-1:0][  QAM_W-1:0] stream_code;
  logic [NT_MAX-1:0][LEVEL_W-1:0] stream_level;

  always_comb begin
    stream_level = '0;
    for (int k = 0; k < NT_MAX; k++) begin
      logic active;
      active         = NT_W'(k) < s1_meta_r.nt;
      level_code[k]  = active ? s1_meta_r.qam[s1_meta_r.perm[k]] : '0;
      stream_code[k] = active ? s1_meta_r.qam[k] : '0;
    end
    for (int k = NT_MAX - 1; k >= 0; k--) begin
      if (NT_W'(k) < s1_meta_r.nt) begin
        stream_level[s1_meta_r.perm[k]] = LEVEL_W'(k);
      end
    end
  end

  logic                                   s2_valid_r;
  logic         [ ROB_W-1:0]              s2_tag_r;
  jsd_robmeta_t                           s2_meta_r;
  logic         [NT_MAX-1:0][  QAM_W-1:0] s2_level_code_r;
  logic         [NT_MAX-1:0][  QAM_W-1:0] s2_stream_code_r;
  logic         [NT_MAX-1:0][LEVEL_W-1:0] s2_stream_level_r;
  logic         [   T_W-1:0]              s2_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r          <= s1_tag_r;
    s2_meta_r         <= s1_meta_r;
    s2_level_code_r   <= level_code;
    s2_stream_code_r  <= stream_code;
    s2_stream_level_r <= stream_level;
    s2_shift_r        <= T_W'(s1_meta_r.llr_shift) + T_W'({s1_meta_r.exponent, 1'b0});
  end

  // STAGE 3 OFFSETS
  logic [NT_MAX-1:0][OFFSET_W-1:0] level_offset;
  logic [NT_MAX-1:0][OFFSET_W-1:0] stream_start;
  logic [NT_MAX-1:0][OFFSET_W-1:0] stream_end;

  always_comb begin
    logic [OFFSET_W-1:0] level_sum;
    logic [OFFSET_W-1:0] stream_sum;
    level_sum  = '0;
    stream_sum = '0;
    for (int k = 0; k < NT_MAX; k++) begin
      level_offset[k] = level_sum;
      stream_start[k] = stream_sum;
      level_sum       = level_sum + OFFSET_W'({s2_level_code_r[k], 1'b0});
      stream_sum      = stream_sum + OFFSET_W'({s2_stream_code_r[k], 1'b0});
      stream_end[k]   = stream_sum;
    end
  end

  logic                                    s3_valid_r;
  logic         [ ROB_W-1:0]               s3_tag_r;
  jsd_robmeta_t                            s3_meta_r;
  logic         [NT_MAX-1:0][   QAM_W-1:0] s3_level_code_r;
  logic         [NT_MAX-1:0][ LEVEL_W-1:0] s3_stream_level_r;
  logic         [   T_W-1:0]               s3_shift_r;
  logic         [NT_MAX-1:0][OFFSET_W-1:0] s3_level_offset_r;
  logic         [NT_MAX-1:0][OFFSET_W-1:0] s3_stream_start_r;
  logic         [NT_MAX-1:0][OFFSET_W-1:0] s3_stream_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_tag_r          <= s2_tag_r;
    s3_meta_r         <= s2_meta_r;
    s3_level_code_r   <= s2_level_code_r;
    s3_stream_level_r <= s2_stream_level_r;
    s3_shift_r        <= s2_shift_r;
    s3_level_offset_r <= level_offset;
    s3_stream_start_r <= stream_start;
    s3_stream_end_r   <= stream_end;
  end

  // STAGE 4 PERMUTATION SHIFTS AND SIZES
  logic [OFFSET_W-1:0] bits_total;
  logic [OFFSET_W-1:0] hard_bytes;

  assign bits_total = s3_stream_end_r[NT_MAX-1];
  assign hard_bytes = OFFSET_W'(4) + OFFSET_W'({(s3_meta_r.nt + NT_W'(1)) >> 1, 2'b00});

  logic                             valid_r;
  logic                [ ROB_W-1:0] tag_r;
  jsd_rob_scale_meta_t              scale_r;
  jsd_rob_out_meta_t                out_meta_r;
  logic                [BEAT_W-1:0] nbeats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r                 <= s3_tag_r;
    scale_r.sigma2inv     <= s3_meta_r.sigma2inv;
    scale_r.shift         <= s3_shift_r;
    scale_r.clip          <= s3_meta_r.clip;
    scale_r.out_hard      <= s3_meta_r.out_hard;
    scale_r.nt            <= s3_meta_r.nt;
    scale_r.exponent      <= s3_meta_r.exponent;
    scale_r.level_code    <= s3_level_code_r;
    scale_r.level_offset  <= s3_level_offset_r;
    scale_r.stream_level  <= s3_stream_level_r;
    out_meta_r.nbytes     <= s3_meta_r.out_hard ? hard_bytes : bits_total;
    out_meta_r.out_hard   <= s3_meta_r.out_hard;
    out_meta_r.nt         <= s3_meta_r.nt;
    out_meta_r.stream_end <= s3_stream_end_r;
    for (int s = 0; s < NT_MAX; s++) begin
      out_meta_r.stream_shift[s] <= (OFFSET_W + 1)'(s3_level_offset_r[s3_stream_level_r[s]])
          - (OFFSET_W + 1)'(s3_stream_start_r[s]);
    end
    nbeats_r <= s3_meta_r.out_hard ? BEAT_W'(1)
        : BEAT_W'((bits_total + OFFSET_W'(LLR_LANES - 1)) >> $clog2(
        LLR_LANES
    ));
  end

  assign o_valid  = valid_r;
  assign o_tag    = tag_r;
  assign o_scale  = scale_r;
  assign o_out    = out_meta_r;
  assign o_nbeats = nbeats_r;

  // Only part of the allocation record is needed past stage 3.
  logic unused_meta;
  assign unused_meta = ^{s3_meta_r.job, s3_meta_r.sc, s3_meta_r.eoj, s3_meta_r.bad, s3_meta_r.killed,
                         s3_meta_r.qam, s3_meta_r.perm, s3_meta_r.llr_shift,
                         s3_meta_r.unbounded, s3_meta_r.budget};

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_bits_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && !s3_meta_r.eoj && !s3_meta_r.killed |-> bits_total <= OFFSET_W'(BITS_MAX));

endmodule
