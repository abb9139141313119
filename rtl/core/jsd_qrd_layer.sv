// One CORDIC layer of a column step of the sorted QR.
module jsd_qrd_layer
  import jsd_pkg::*;
  import jsd_qrd_pkg::*;
#(
    parameter int ROWS = 8,
    parameter int STRIDE = 0,  // 0 for the phase layer
    localparam bit PHASE = STRIDE == 0,
    localparam int LANES = PHASE ? ROWS : (ROWS + STRIDE - 1) / (2 * STRIDE),
    localparam int PAIRS = PHASE ? 1 : 2,
    localparam int LATENCY = ITER_STAGES + 2 + (PHASE ? 1 : 0)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic                     i_pivot,
    input  logic          [NT_W-1:0] i_rows,   // active rows, nr - k
    input  jsd_qrd_cval_t [ROWS-1:0] i_col,
    output logic                     o_valid,
    output logic                     o_pivot,
    output logic          [NT_W-1:0] o_rows,
    output jsd_qrd_cval_t [ROWS-1:0] o_col
);

  localparam int PRE_STAGES = PHASE ? 1 : 0;
  localparam int G1 = PRE_STAGES + ITER_STAGES;  // stage of the gain products
  localparam int WIDE_W = WORK_W + 1;
  localparam int DIGITS = 3;  // six-bit digits of the gain
  localparam int DIGIT_W = GAIN_W / DIGITS;
  localparam int PROD_W = WORK_W + DIGIT_W + 1;
  localparam int SUM_W = WORK_W + GAIN_W + 2;
  localparam logic signed [SUM_W-1:0] GAIN_HALF = SUM_W'(1) <<< (GAIN_W - 1);

  // Digit d of the gain, weight 2^(6d)
  function automatic logic signed [DIGIT_W:0] gain_digit(int d);
    return $signed({1'b0, CORDIC_GAIN[DIGIT_W*d+:DIGIT_W]});
  endfunction

  typedef struct packed {
    logic signed [WORK_W-1:0] a;
    logic signed [WORK_W-1:0] b;
  } pair_t;

  typedef pair_t [PAIRS-1:0] lane_t;

  // LANE MAPPING
  function automatic int lane_row_p(int lane);
    return PHASE ? lane : lane * 2 * STRIDE;
  endfunction

  function automatic int lane_row_q(int lane);
    return PHASE ? lane : lane * 2 * STRIDE + STRIDE;
  endfunction

  function automatic lane_t lane_get(jsd_qrd_cval_t [ROWS-1:0] col, int lane);
    lane_t result;
    if (PHASE) begin
      result[0].a = col[lane].re;
      result[0].b = col[lane].im;
    end else begin
      result[0].a = col[lane_row_p(lane)].re;
      result[0].b = col[lane_row_q(lane)].re;
      result[PAIRS-1].a = col[lane_row_p(lane)].im;
      result[PAIRS-1].b = col[lane_row_q(lane)].im;
    end
    return result;
  endfunction

  // One iteration, computed one bit wide so that an overflow can be seen.
  // Each of the two adds has its own direction bit.
  function automatic logic [2*WIDE_W-1:0] iterate(pair_t value, logic up_a, logic up_b, int shift);
    logic signed [WIDE_W-1:0] a;
    logic signed [WIDE_W-1:0] b;
    logic signed [WIDE_W-1:0] a_shift;
    logic signed [WIDE_W-1:0] b_shift;
    logic signed [WIDE_W-1:0] a_new;
    logic signed [WIDE_W-1:0] b_new;
    a = WIDE_W'(value.a);
    b = WIDE_W'(value.b);
    a_shift = a >>> shift;
    b_shift = b >>> shift;
    a_new = up_a ? a + b_shift : a - b_shift;
    b_new = up_b ? b - a_shift : b + a_shift;
    return {a_new, b_new};
  endfunction

  function automatic logic fits(logic [WIDE_W-1:0] value);
    return value[WIDE_W-1] == value[WIDE_W-2];
  endfunction

  function automatic logic signed [WORK_W-1:0] gain_sum(
      logic signed [DIGITS-1:0][PROD_W-1:0] products);
    logic signed [SUM_W-1:0] sum;
    sum = GAIN_HALF;
    for (int d = 0; d < DIGITS; d++) begin
      sum = sum + (SUM_W'($signed(products[d])) <<< (DIGIT_W * d));
    end
    return WORK_W'(sum >>> GAIN_W);
  endfunction

  // PIPELINE STATE
  // The pivot flag has a copy per lane, so that no flag drives the direction
  // choice of a whole column. Synthesis would join equal registers, hence
  // the keep.
  logic valid_r[LATENCY];
  logic pivot_r[LATENCY];
  (* keep *) logic [LANES-1:0] lane_pivot_r[LATENCY];
  logic [NT_W-1:0] rows_r[LATENCY];
  logic [LANES-1:0] active_r[LATENCY];
  jsd_qrd_cval_t [ROWS-1:0] col_r[LATENCY];
  logic signed [DIGITS-1:0][PROD_W-1:0] prod_r[ROWS][2];  // gain products, [row][re, im]
  logic [LANES-1:0] active_in;
  logic [LATENCY*LANES-1:0] overflow;
  logic [LATENCY*LANES-1:0] pivot_pair_set;  // read by an assertion
  logic [LANES-1:0] stage_up[LATENCY];  // pivot's direction for the next stage
  logic [LANES-1:0] stage_sets[LATENCY];  // a pivot sets the directions here

  // An inactive row holds zeros, and zeros rotate to zeros, so only a tree
  // lane with one active row needs to be held.
  for (genvar l = 0; l < LANES; l++) begin : g_active_in
    assign active_in[l] = PHASE || int'(i_rows) > lane_row_q(l);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < LATENCY; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < LATENCY; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pivot_r[0]      <= i_pivot;
    lane_pivot_r[0] <= {LANES{i_pivot}};
    rows_r[0]       <= i_rows;
    active_r[0]     <= active_in;
    for (int s = 1; s < LATENCY; s++) begin
      pivot_r[s]      <= pivot_r[s-1];
      lane_pivot_r[s] <= lane_pivot_r[s-1];
      rows_r[s]       <= rows_r[s-1];
      active_r[s]     <= active_r[s-1];
    end
  end

  // STAGES
  for (genvar s = 0; s < LATENCY; s++) begin : g_stage
    jsd_qrd_cval_t [ ROWS-1:0] col_in;
    jsd_qrd_cval_t [ ROWS-1:0] col_nxt;
    logic                      valid_in;
    logic                      pivot_in;
    logic          [LANES-1:0] lane_pivot;
    logic          [LANES-1:0] lane_on;

    if (s == 0) begin : g_first
      assign col_in     = i_col;
      assign valid_in   = i_valid;
      assign pivot_in   = i_pivot;
      assign lane_pivot = {LANES{i_pivot}};
      assign lane_on    = active_in;
    end else begin : g_next
      assign col_in     = col_r[s-1];
      assign valid_in   = valid_r[s-1];
      assign pivot_in   = pivot_r[s-1];
      assign lane_pivot = lane_pivot_r[s-1];
      assign lane_on    = active_r[s-1];
    end

    if (PHASE && s == 0) begin : g_pre
      // PRE-ROTATION
      logic [LANES-1:0] negate_r;
      logic [LANES-1:0] negate;
      logic             unused_control;

      assign unused_control = ^{pivot_in, lane_on};

      for (genvar l = 0; l < LANES; l++) begin : g_lane
        assign negate[l] = lane_pivot[l] ? col_in[l].re[WORK_W-1] : negate_r[l];

        always_comb begin
          col_nxt[l] = col_in[l];
          if (negate[l]) begin
            col_nxt[l].re = -col_in[l].re;
            col_nxt[l].im = -col_in[l].im;
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            negate_r[l] <= 1'b0;
          end else if (valid_in && lane_pivot[l]) begin
            negate_r[l] <= negate[l];
          end
        end
      end
      assign overflow[s*LANES+:LANES] = '0;
      assign pivot_pair_set[s*LANES+:LANES] = '0;
      assign stage_up[s] = '0;
      assign stage_sets[s] = '0;

    end else if (s < G1) begin : g_iter
      // ITERATIONS
      // Directions are stored once per adder, [lane][pair][adder][iteration],
      // so that each direction net drives one add. Pair 0 of the pivot takes
      // its directions from its own signs. Pair 1 always takes the stored
      // ones, since on the pivot it holds zeros.
      // Past the first stage, iteration 0 is stored one stage early, from the
      // pivot's sign at the output of the stage before, and the pivot reads it
      // from the register as well. Its live sign and choice ahead of the carry
      // chain missed the clock at iteration 17.
      localparam int SHIFT = (s - PRE_STAGES) * ITERS_PER_STAGE;
      localparam bit EARLY = s > PRE_STAGES;
      localparam int PREV = EARLY ? s - 1 : s;
      (* keep *) logic [LANES-1:0][PAIRS-1:0][1:0][ITERS_PER_STAGE-1:0] dir_r;
      lane_t [LANES-1:0] lane_out;
      logic unused_pivot;

      assign unused_pivot = pivot_in;

      for (genvar l = 0; l < LANES; l++) begin : g_lane
        lane_t                                            lane_in;
        lane_t                                            lane_step[ITERS_PER_STAGE+1];
        logic  [          PAIRS-1:0][ITERS_PER_STAGE-1:0] ok;
        logic  [ITERS_PER_STAGE-1:0]                      up_live;

        assign lane_in = lane_get(col_in, l);

        always_comb begin
          logic [2*WIDE_W-1:0] wide;
          logic                up_a;
          logic                up_b;
          lane_step[0] = lane_in;
          for (int i = 0; i < ITERS_PER_STAGE; i++) begin
            up_live[i] = !lane_step[i][0].b[WORK_W-1];
            for (int p = 0; p < PAIRS; p++) begin
              if (p == 0 && lane_pivot[l] && !(EARLY && i == 0)) begin
                up_a = up_live[i];
                up_b = up_live[i];
              end else begin
                up_a = dir_r[l][p][0][i];
                up_b = dir_r[l][p][1][i];
              end
              wide = iterate(lane_step[i][p], up_a, up_b, SHIFT + i);
              ok[p][i] = fits(wide[2*WIDE_W-1-:WIDE_W]) && fits(wide[WIDE_W-1:0]);
              lane_step[i+1][p].a = wide[WIDE_W+WORK_W-1-:WORK_W];
              lane_step[i+1][p].b = wide[WORK_W-1:0];
            end
          end
        end

        assign lane_out[l]      = lane_step[ITERS_PER_STAGE];
        assign stage_up[s][l]   = !lane_out[l][0].b[WORK_W-1];
        assign stage_sets[s][l] = valid_in && lane_pivot[l] && lane_on[l];

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            dir_r[l] <= '0;
          end else begin
            for (int p = 0; p < PAIRS; p++) begin
              for (int i = 0; i < ITERS_PER_STAGE; i++) begin
                if (EARLY && i == 0) begin
                  if (stage_sets[PREV][l]) begin
                    dir_r[l][p][0][i] <= stage_up[PREV][l];
                    dir_r[l][p][1][i] <= stage_up[PREV][l];
                  end
                end else if (stage_sets[s][l]) begin
                  dir_r[l][p][0][i] <= up_live[i];
                  dir_r[l][p][1][i] <= up_live[i];
                end
              end
            end
          end
        end

        assign overflow[s*LANES+l] = valid_in && lane_on[l] && !(&ok);

        assign pivot_pair_set[s*LANES+l] = !PHASE && valid_in && lane_pivot[l] && lane_on[l]
            && lane_in[PAIRS-1] != '0;
      end

      always_comb begin
        col_nxt = col_in;
        for (int l = 0; l < LANES; l++) begin
          if (lane_on[l]) begin
            col_nxt[lane_row_p(l)].re = lane_out[l][0].a;
            if (PHASE) begin
              col_nxt[l].im = lane_out[l][0].b;
            end else begin
              col_nxt[lane_row_q(l)].re = lane_out[l][0].b;
              col_nxt[lane_row_p(l)].im = lane_out[l][PAIRS-1].a;
              col_nxt[lane_row_q(l)].im = lane_out[l][PAIRS-1].b;
            end
          end
        end
      end

    end else if (s == G1) begin : g_gain_products
      // GAIN PRODUCTS
      logic unused_control;
      assign unused_control = ^{valid_in, pivot_in, lane_pivot, lane_on};
      assign col_nxt = col_in;
      assign overflow[s*LANES+:LANES] = '0;
      assign pivot_pair_set[s*LANES+:LANES] = '0;
      assign stage_up[s] = '0;
      assign stage_sets[s] = '0;

      always_ff @(posedge i_clk) begin
        for (int r = 0; r < ROWS; r++) begin
          for (int d = 0; d < DIGITS; d++) begin
            prod_r[r][0][d] <= col_in[r].re * gain_digit(d);
            prod_r[r][1][d] <= col_in[r].im * gain_digit(d);
          end
        end
      end

    end else begin : g_gain_sum
      // GAIN SUM AND ROUNDING
      logic unused_control;
      assign unused_control = ^{valid_in, lane_pivot};

      always_comb begin
        col_nxt = col_in;
        for (int l = 0; l < LANES; l++) begin
          if (lane_on[l]) begin
            col_nxt[lane_row_p(l)].re = gain_sum(prod_r[lane_row_p(l)][0]);
            col_nxt[lane_row_p(l)].im = gain_sum(prod_r[lane_row_p(l)][1]);
            col_nxt[lane_row_q(l)].re = gain_sum(prod_r[lane_row_q(l)][0]);
            col_nxt[lane_row_q(l)].im = gain_sum(prod_r[lane_row_q(l)][1]);
            // The vectored y is dropped.
            if (pivot_in) begin
              if (PHASE) begin
                col_nxt[l].im = '0;
              end else begin
                col_nxt[lane_row_q(l)] = '0;
              end
            end
          end
        end
      end
      assign overflow[s*LANES+:LANES] = '0;
      assign pivot_pair_set[s*LANES+:LANES] = '0;
      assign stage_up[s] = '0;
      assign stage_sets[s] = '0;
    end

    always_ff @(posedge i_clk) begin
      col_r[s] <= col_nxt;
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_pivot = pivot_r[LATENCY-1];
  assign o_rows  = rows_r[LATENCY-1];

  // PASS ROWS
  // Rows in no lane of this level keep their values through the layer, so
  // they wait in a delay line and their stage registers go unread.
  function automatic logic [ROWS-1:0] lane_rows();
    logic [ROWS-1:0] used;
    used = '0;
    for (int l = 0; l < LANES; l++) begin
      used[lane_row_p(l)] = 1'b1;
      used[lane_row_q(l)] = 1'b1;
    end
    return used;
  endfunction

  localparam logic [ROWS-1:0] IN_LANE = lane_rows();
  localparam int PASS_ROWS = ROWS - $countones(IN_LANE);

  if (PASS_ROWS > 0) begin : g_pass
    localparam int PASS_W = PASS_ROWS * $bits(jsd_qrd_cval_t);

    jsd_qrd_cval_t [PASS_ROWS-1:0] pass_in;
    jsd_qrd_cval_t [PASS_ROWS-1:0] pass_out;

    always_comb begin
      int n;
      n = 0;
      pass_in = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (!IN_LANE[r]) begin
          pass_in[n] = i_col[r];
          n++;
        end
      end
    end

    jsd_qrd_delay #(
        .WIDTH(PASS_W),
        .DELAY(LATENCY)
    ) u_pass (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (pass_in),
        .o_data (pass_out)
    );

    always_comb begin
      int n;
      n = 0;
      o_col = col_r[LATENCY-1];
      for (int r = 0; r < ROWS; r++) begin
        if (!IN_LANE[r]) begin
          o_col[r] = pass_out[n];
          n++;
        end
      end
    end
  end else begin : g_no_pass
    assign o_col = col_r[LATENCY-1];
  end

  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow == '0);

  a_pivot_pair_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pivot_pair_set == '0);

endmodule
