// Result bus arbitration and the scaling lanes that turn result beats into entry rows.
module jsd_rob_scale
  import jsd_pkg::*;
  import jsd_rob_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,    // low in reset, no beat is taken

    // RESULT BUS
    input  logic     [ENGINES-1:0] i_res_valid,
    output logic     [ENGINES-1:0] o_res_ready,
    input  jsd_res_t [ENGINES-1:0] i_res,

    // ENTRY PARAMETERS, READ BY TAG
    output logic                            o_meta_rd_en,
    output logic                [ROB_W-1:0] o_meta_rd_tag,
    input  jsd_rob_scale_meta_t             i_meta,

    // ROW WRITE AND COMPLETION
    output logic                  o_wr_valid,
    output logic [ROW_ADDR_W-1:0] o_wr_addr,
    output logic [     ROW_W-1:0] o_wr_data,
    output logic                  o_done_valid,
    output logic [     ROB_W-1:0] o_done_tag,
    output logic                  o_done_killed
);

  localparam int unsigned ENG_INDEX_W = ENGINES > 1 ? $clog2(ENGINES) : 1;
  localparam int unsigned NIBBLE_W = 4;  // split of the S4 multiply
  localparam int unsigned NIBBLES = SIGMA_W / NIBBLE_W;
  localparam int unsigned PART_W = METRIC_W + NIBBLE_W;
  localparam int unsigned PAIR_W = METRIC_W + 2 * NIBBLE_W;
  localparam int unsigned SUM_W = METRIC_W + SIGMA_W;  // the whole product
  localparam int unsigned LANE_POS_W = OFFSET_W;
  localparam int unsigned BIT_W = 4;

  typedef logic [NT_MAX-1:0][1:0][PAM_W-1:0] xml_t;

  // ARBITRATION
  // The grant is registered, so ready never depends on this cycle's valid.
  // It is worked out from the valids one cycle earlier. An engine that
  // still shows valid keeps it until its beat is taken, and the engine just
  // served is granted again only when nobody else asks, in case its next
  // beat follows at once.
  logic [    ENGINES-1:0] grant_r;
  logic [    ENGINES-1:0] grant_nxt;
  logic [    ENGINES-1:0] mask_r;  // engines after the last one served
  logic [    ENGINES-1:0] mask_now;
  logic [    ENGINES-1:0] accepted;
  logic [    ENGINES-1:0] masked;
  logic [    ENGINES-1:0] pick_from;
  logic [ENG_INDEX_W-1:0] grant_index;
  logic                   accept;

  assign accepted  = grant_r & i_res_valid;
  assign accept    = accepted != '0;
  assign mask_now  = accept ? ~(accepted | (accepted - 1'b1)) : mask_r;
  assign masked    = i_res_valid & mask_now;
  assign pick_from = masked != '0 ? masked : i_res_valid;
  assign grant_nxt = pick_from & (~pick_from + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
      mask_r  <= '1;
    end else begin
      grant_r <= i_run ? grant_nxt : '0;
      mask_r  <= mask_now;
    end
  end

  always_comb begin
    grant_index = '0;
    for (int e = 0; e < ENGINES; e++) begin
      if (grant_r[e]) begin
        grant_index = grant_index | ENG_INDEX_W'(e);
      end
    end
  end

  assign o_res_ready = grant_r;

  // S1 BEAT
  logic                       s1_valid_r;
  logic     [ENG_INDEX_W-1:0] s1_engine_r;
  jsd_res_t                   s1_res_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
    end
  end

  jsd_res_t granted_res;

  always_comb begin
    granted_res = '0;
    for (int e = 0; e < ENGINES; e++) begin
      granted_res = granted_res | (grant_r[e] ? i_res[e] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_engine_r <= grant_index;
      s1_res_r    <= granted_res;
    end
  end

  assign o_meta_rd_en  = s1_valid_r;
  assign o_meta_rd_tag = s1_res_r.tag;

  // ML levels come with the first beat only, so they are kept per engine
  // for the later beats of the same result.
  xml_t xml_store_r[1 << ENG_INDEX_W];
  xml_t s1_xml;

  assign s1_xml = s1_res_r.first ? s1_res_r.xml : xml_store_r[s1_engine_r];

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_res_r.first) begin
      xml_store_r[s1_engine_r] <= s1_res_r.xml;
    end
  end

  // S2 LANE MAP
  logic     s2_valid_r;
  jsd_res_t s2_res_r;
  xml_t     s2_xml_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_res_r <= s1_res_r;
    s2_xml_r <= s1_xml;
  end

  logic [NT_MAX-1:0][INDEX_W-1:0]    level_index;
  logic [NT_MAX-1:0][LANE_POS_W-1:0] level_last;
  logic [LLR_LANES-1:0][LEVEL_W-1:0] lane_level;
  logic [LLR_LANES-1:0][BIT_W-1:0]   lane_bit;

  function automatic logic [PAM_W-1:0] gray(input logic [PAM_W-1:0] level);
    return level ^ (level >> 1);
  endfunction

  always_comb begin
    for (int k = 0; k < NT_MAX; k++) begin
      level_index[k] = (INDEX_W'(gray(s2_xml_r[k][1])) << i_meta.level_code[k]) |
          INDEX_W'(gray(s2_xml_r[k][0]));
      level_last[k] = i_meta.level_offset[k] + LANE_POS_W'({i_meta.level_code[k], 1'b0})
          - LANE_POS_W'(1);
    end
    for (int j = 0; j < LLR_LANES; j++) begin
      logic [LANE_POS_W-1:0] position;
      position      = {s2_res_r.beat, 4'(j)};
      lane_level[j] = '0;
      lane_bit[j]   = '0;
      for (int k = 0; k < NT_MAX; k++) begin
        if (NT_W'(k) < i_meta.nt && position >= i_meta.level_offset[k]
            && position <= level_last[k]) begin
          lane_level[j] = LEVEL_W'(k);
          lane_bit[j]   = BIT_W'(level_last[k] - position);
        end
      end
    end
  end

  // S3 PRODUCTS AND ML BITS
  logic                                             s3_valid_r;
  jsd_res_t                                         s3_res_r;
  jsd_rob_scale_meta_t                              s3_meta_r;
  logic                [   NT_MAX-1:0][INDEX_W-1:0] s3_level_index_r;
  logic                [LLR_LANES-1:0][LEVEL_W-1:0] s3_lane_level_r;
  logic                [LLR_LANES-1:0][  BIT_W-1:0] s3_lane_bit_r;
  // The copies of sigma2inv are kept apart on purpose, so they must not be
  // joined into one register again.
  (* keep *)
  logic                [LLR_LANES-1:0][SIGMA_W-1:0] s3_sigma_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_res_r         <= s2_res_r;
    s3_meta_r        <= i_meta;
    s3_level_index_r <= level_index;
    s3_lane_level_r  <= lane_level;
    s3_lane_bit_r    <= lane_bit;
    s3_sigma_r       <= {LLR_LANES{i_meta.sigma2inv}};
  end

  logic [ROW_W-1:0] hard_row;

  always_comb begin
    hard_row                            = '0;
    hard_row[HARD_METRIC_LSB+:METRIC_W] = s3_res_r.metric;
    hard_row[HARD_EXP_LSB+:EXP_W]       = s3_meta_r.exponent;
    for (int s = 0; s < NT_MAX; s++) begin
      if (NT_W'(s) < s3_meta_r.nt) begin
        hard_row[HARD_INDEX_LSB+INDEX_W*s+:INDEX_W] = s3_level_index_r[s3_meta_r.stream_level[s]];
      end
    end
  end

  function automatic logic index_bits(input logic [INDEX_W-1:0] index,
                                      input logic [BIT_W-1:0] bit_pos);
    logic [(1<<BIT_W)-1:0] padded;
    padded = (1 << BIT_W)'(index);
    return padded[bit_pos];
  endfunction

  // S4 PARTIAL PRODUCTS
  // The multiply by 1/sigma^2 is split in nibbles of sigma2inv, which S5
  // adds in pairs and S6 joins. Each lane reads its own copy of sigma2inv,
  // so that the multiplier selects are not shared by all 16 lanes, whose
  // fan-out the synthesis leaves to the layout.
  logic                             s4_valid_r;
  logic [    ROB_W-1:0]             s4_tag_r;
  logic                             s4_killed_r;
  logic                             s4_last_r;
  logic [   BEAT_W-1:0]             s4_beat_r;
  logic                             s4_hard_r;
  logic [      T_W-1:0]             s4_shift_r;
  logic [   CLIP_W-1:0]             s4_clip_r;
  logic [    ROW_W-1:0]             s4_hard_row_r;
  logic [  NIBBLES-1:0][PART_W-1:0] s4_prod_r       [LLR_LANES];
  logic [LLR_LANES-1:0]             s4_ml_bit_r;
  logic [LLR_LANES-1:0]             s4_no_counter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_tag_r      <= s3_res_r.tag;
    s4_killed_r   <= s3_res_r.killed;
    s4_last_r     <= s3_res_r.last;
    s4_beat_r     <= s3_res_r.beat;
    s4_hard_r     <= s3_meta_r.out_hard;
    s4_shift_r    <= s3_meta_r.shift;
    s4_clip_r     <= s3_meta_r.clip;
    s4_hard_row_r <= hard_row;
    for (int j = 0; j < LLR_LANES; j++) begin
      for (int k = 0; k < NIBBLES; k++) begin
        s4_prod_r[j][k] <= PART_W'(s3_res_r.lanes[j].delta)
            * PART_W'(s3_sigma_r[j][NIBBLE_W*k+:NIBBLE_W]);
      end
      s4_ml_bit_r[j] <= index_bits(s3_level_index_r[s3_lane_level_r[j]], s3_lane_bit_r[j]);
      s4_no_counter_r[j] <= s3_res_r.lanes[j].no_counter;
    end
  end

  // S5 PAIR SUMS
  logic                 s5_valid_r;
  logic [    ROB_W-1:0] s5_tag_r;
  logic                 s5_killed_r;
  logic                 s5_last_r;
  logic [   BEAT_W-1:0] s5_beat_r;
  logic                 s5_hard_r;
  logic [      T_W-1:0] s5_shift_r;
  logic [   CLIP_W-1:0] s5_clip_r;
  logic [    ROW_W-1:0] s5_hard_row_r;
  logic [   PAIR_W-1:0] s5_pair_low_r   [LLR_LANES];
  logic [   PAIR_W-1:0] s5_pair_high_r  [LLR_LANES];
  logic [LLR_LANES-1:0] s5_ml_bit_r;
  logic [LLR_LANES-1:0] s5_no_counter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_tag_r        <= s4_tag_r;
    s5_killed_r     <= s4_killed_r;
    s5_last_r       <= s4_last_r;
    s5_beat_r       <= s4_beat_r;
    s5_hard_r       <= s4_hard_r;
    s5_shift_r      <= s4_shift_r;
    s5_clip_r       <= s4_clip_r;
    s5_hard_row_r   <= s4_hard_row_r;
    s5_ml_bit_r     <= s4_ml_bit_r;
    s5_no_counter_r <= s4_no_counter_r;
    for (int j = 0; j < LLR_LANES; j++) begin
      s5_pair_low_r[j]  <= (PAIR_W'(s4_prod_r[j][1]) << NIBBLE_W) + PAIR_W'(s4_prod_r[j][0]);
      s5_pair_high_r[j] <= (PAIR_W'(s4_prod_r[j][3]) << NIBBLE_W) + PAIR_W'(s4_prod_r[j][2]);
    end
  end

  // S6 PRODUCT
  logic                 s6_valid_r;
  logic [    ROB_W-1:0] s6_tag_r;
  logic                 s6_killed_r;
  logic                 s6_last_r;
  logic [   BEAT_W-1:0] s6_beat_r;
  logic                 s6_hard_r;
  logic [      T_W-1:0] s6_shift_r;
  logic [   CLIP_W-1:0] s6_clip_r;
  logic [    ROW_W-1:0] s6_hard_row_r;
  logic [    SUM_W-1:0] s6_sum_r        [LLR_LANES];
  logic [LLR_LANES-1:0] s6_ml_bit_r;
  logic [LLR_LANES-1:0] s6_no_counter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s6_tag_r        <= s5_tag_r;
    s6_killed_r     <= s5_killed_r;
    s6_last_r       <= s5_last_r;
    s6_beat_r       <= s5_beat_r;
    s6_hard_r       <= s5_hard_r;
    s6_shift_r      <= s5_shift_r;
    s6_clip_r       <= s5_clip_r;
    s6_hard_row_r   <= s5_hard_row_r;
    s6_ml_bit_r     <= s5_ml_bit_r;
    s6_no_counter_r <= s5_no_counter_r;
    for (int j = 0; j < LLR_LANES; j++) begin
      s6_sum_r[j] <= (SUM_W'(s5_pair_high_r[j]) << (2 * NIBBLE_W)) + SUM_W'(s5_pair_low_r[j]);
    end
  end

  // S7 LLR BYTES
  // The rounding half is not added to the product. The product is shifted
  // by t - 1 instead, and its last bit is added after the shift by t, which
  // gives the same result and keeps an adder out of S6. A sum that reaches
  // above the clip saturates before that add.
  logic [ROW_W-1:0] llr_row;

  always_comb begin
    for (int j = 0; j < LLR_LANES; j++) begin
      logic [SUM_W:0] above;  // product shifted by t - 1
      logic [CLIP_W:0] rounded;
      logic saturate;
      logic [CLIP_W-1:0] magnitude;
      above = {s6_sum_r[j], 1'b0} >> s6_shift_r;
      rounded = {1'b0, above[CLIP_W:1]} + (CLIP_W + 1)'(above[0]);
      saturate = s6_no_counter_r[j] || above[SUM_W:CLIP_W+1] != '0 || rounded >= {1'b0, s6_clip_r};
      magnitude = saturate ? s6_clip_r : rounded[CLIP_W-1:0];
      llr_row[8*j+:8] = s6_ml_bit_r[j] ? -{1'b0, magnitude} : {1'b0, magnitude};
    end
  end

  logic                  wr_valid_r;
  logic [ROW_ADDR_W-1:0] wr_addr_r;
  logic [     ROW_W-1:0] row_data_r;
  logic                  done_valid_r;
  logic [     ROB_W-1:0] done_tag_r;
  logic                  done_killed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      done_valid_r <= 1'b0;
    end else begin
      wr_valid_r   <= s6_valid_r && !s6_killed_r;
      done_valid_r <= s6_valid_r && (s6_last_r || s6_killed_r);
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r     <= row_address(s6_tag_r, s6_hard_r ? BEAT_W'(0) : s6_beat_r);
    row_data_r    <= s6_hard_r ? s6_hard_row_r : llr_row;
    done_tag_r    <= s6_tag_r;
    done_killed_r <= s6_killed_r;
  end

  assign o_wr_valid    = wr_valid_r;
  assign o_wr_addr     = wr_addr_r;
  assign o_wr_data     = row_data_r;
  assign o_done_valid  = done_valid_r;
  assign o_done_tag    = done_tag_r;
  assign o_done_killed = done_killed_r;

  // The level map is used a stage earlier, from the RAM output.
  logic unused_late;
  assign unused_late = ^{s3_res_r.job, s3_res_r.first, s3_res_r.xml, s3_meta_r.level_code,
                         s3_meta_r.level_offset, s3_meta_r.sigma2inv};

  // ASSERTIONS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_r));

  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> s1_res_r.beat < BEAT_W'(MAX_BEATS));

  a_killed_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_res_r.killed |-> s1_res_r.last);

`ifndef SYNTHESIS
  // A waiting engine sees fewer than ENGINES beats of others taken.
  logic [ENGINES-1:0][ENG_INDEX_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (!i_res_valid[e] || accepted[e]) begin
          passed_r[e] <= '0;
        end else if (accept) begin
          passed_r[e] <= passed_r[e] + 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_wait_checks
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        passed_r[e] < (ENG_INDEX_W + 1)'(ENGINES));
  end

  // The stall and the beat are registered here, because Verilator 5.052
  // shares the state of a multi-cycle property among the copies of a
  // generate loop.
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_checks
    logic     res_stall_r;
    jsd_res_t res_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        res_stall_r <= 1'b0;
      end else begin
        res_stall_r <= i_res_valid[e] && !o_res_ready[e];
      end
      res_r <= i_res[e];
    end

    a_beat_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        res_stall_r |-> i_res_valid[e] && i_res[e] === res_r);
  end
`endif

endmodule
