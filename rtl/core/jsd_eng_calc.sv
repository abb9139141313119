// Engine arithmetic of S2 and S3: residuals, costs and the partial sums of the child level.
module jsd_eng_calc
  import jsd_pkg::*;
#(
    localparam int unsigned WIDE_W = 32,  // residual and partial-sum arithmetic
    localparam int unsigned COST_W = 22,
    localparam int unsigned STACK_W = (NT_MAX - 1) * 2 * PSUM_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // S2
    input logic                               i_s2_valid,   // a turn with a child level
    input logic                               i_s2_root,    // products are zero
    input logic                               i_s2_top,     // level nt reads ybar
    input logic      [LEVEL_W-1:0]            i_s2_level,
    input logic      [        1:0][PAM_W-1:0] i_s2_pair,    // [1] in-phase
    input logic      [  QAM_W-1:0]            i_s2_code,
    input jsd_rval_t [ NT_MAX-1:0]            i_s2_column,  // R[l][k] for every row l
    input jsd_yval_t [ NT_MAX-1:0]            i_s2_ybar,
    input logic      [STACK_W-1:0]            i_s2_stack,

    // S3
    input logic [ LEVEL_W-1:0] i_s3_child,
    input logic [METRIC_W-1:0] i_s3_child_span, // c (L-1) of the child

    // S4
    output logic [       1:0][COST_W-1:0]             o_s4_cost,
    output logic [NT_MAX-1:0][       1:0][PSUM_W-1:0] o_s4_child_psum,  // [1] real
    output logic [       1:0][WIDE_W-1:0]             o_s4_child_u      // child b + c (L-1)
);

  localparam int unsigned PROD_W = 26;  // one R element times a level value
  localparam int unsigned Q_W = 15;
  localparam int unsigned STACK_LANES = NT_MAX - 1;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [NT_MAX-1:0][1:0][PSUM_W-1:0] psums_t;

  // v times the odd level value 2p - (L-1), by shift and add.
  function automatic logic signed [PROD_W-1:0] times_level(
      logic signed [R_W-1:0] v, logic [PAM_W-1:0] p, logic [QAM_W-1:0] code);
    logic signed [PROD_W-1:0] wide;
    logic signed [PROD_W-1:0] acc;
    wide = PROD_W'(v);
    acc  = '0;
    for (int unsigned b = 0; b < PAM_W; b++) begin
      if (p[b]) begin
        acc = acc + (wide <<< (b + 1));
      end
    end
    return acc - ((wide <<< code) - wide);
  endfunction

  function automatic logic [COST_W-1:0] residual_cost(wide_t e);
    wide_t             mag;
    wide_t             rounded;
    logic  [  Q_W-1:0] q;
    logic  [2*Q_W-1:0] square;
    mag     = e < 0 ? -e : e;
    rounded = (mag + 8) >>> 4;
    q       = rounded > wide_t'(32767) ? Q_W'(32767) : rounded[Q_W-1:0];
    square  = q * q;
    return COST_W'(square >> 8);
  endfunction

  function automatic logic [NT_MAX-1:0][1:0] lanes_used(logic [LEVEL_W-1:0] child);
    logic [NT_MAX-1:0][1:0] used;
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      used[l] = LEVEL_W'(l) <= child ? 2'b11 : 2'b00;
    end
    return used;
  endfunction

  // S2: RESIDUALS AND PRODUCTS
  psums_t                                      s2_psum;
  logic   [       1:0][WIDE_W-1:0]             s2_residual;
  logic   [NT_MAX-1:0][       1:0][WIDE_W-1:0] s2_product;  // R[l][k] x, [1] real

  always_comb begin
    logic signed [PROD_W-1:0] re_i;
    logic signed [PROD_W-1:0] re_q;
    logic signed [PROD_W-1:0] im_i;
    logic signed [PROD_W-1:0] im_q;
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      s2_psum[l][1] = PSUM_W'(i_s2_ybar[l].re);
      s2_psum[l][0] = PSUM_W'(i_s2_ybar[l].im);
      if (!i_s2_root && !i_s2_top && l < STACK_LANES) begin
        s2_psum[l] = i_s2_stack[l*2*PSUM_W+:2*PSUM_W];
      end
    end

    for (int unsigned d = 0; d < 2; d++) begin
      s2_residual[d] = wide_t'($signed(s2_psum[i_s2_level][d])) -
          wide_t'(times_level(i_s2_column[i_s2_level].re, i_s2_pair[d], i_s2_code));
    end

    for (int unsigned l = 0; l < NT_MAX; l++) begin
      re_i             = times_level(i_s2_column[l].re, i_s2_pair[1], i_s2_code);
      re_q             = times_level(i_s2_column[l].re, i_s2_pair[0], i_s2_code);
      im_i             = times_level(i_s2_column[l].im, i_s2_pair[1], i_s2_code);
      im_q             = times_level(i_s2_column[l].im, i_s2_pair[0], i_s2_code);
      s2_product[l][1] = wide_t'(re_i) - wide_t'(im_q);
      s2_product[l][0] = wide_t'(re_q) + wide_t'(im_i);
      if (LEVEL_W'(l) >= i_s2_level || i_s2_root) begin
        s2_product[l] = '0;
      end
    end
  end

  // S3: COSTS AND PARTIAL SUMS
  psums_t                                      s3_psum_r;
  logic   [       1:0][WIDE_W-1:0]             s3_residual_r;
  logic   [NT_MAX-1:0][       1:0][WIDE_W-1:0] s3_product_r;

  always_ff @(posedge i_clk) begin
    s3_psum_r     <= s2_psum;
    s3_residual_r <= s2_residual;
    s3_product_r  <= s2_product;
  end

  logic   [       1:0][COST_W-1:0] s3_cost;
  psums_t                          s3_child_psum;
  logic   [       1:0][WIDE_W-1:0] s3_child_u;
  logic   [NT_MAX-1:0][       1:0] s3_fits;  // the exact difference fits a partial sum

  always_comb begin
    wide_t difference;
    for (int unsigned d = 0; d < 2; d++) begin
      s3_cost[d] = residual_cost(wide_t'(s3_residual_r[d]));
    end
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        difference          = wide_t'($signed(s3_psum_r[l][d])) - wide_t'(s3_product_r[l][d]);
        s3_child_psum[l][d] = PSUM_W'(difference);
        s3_fits[l][d]       = difference == wide_t'($signed(PSUM_W'(difference)));
      end
    end
    for (int unsigned d = 0; d < 2; d++) begin
      s3_child_u[d] = wide_t'($signed(s3_child_psum[i_s3_child][d])) + wide_t'(i_s3_child_span);
    end
  end

  // S4 REGISTERS
  always_ff @(posedge i_clk) begin
    o_s4_cost       <= s3_cost;
    o_s4_child_psum <= s3_child_psum;
    o_s4_child_u    <= s3_child_u;
  end

  // ASSERTIONS
  logic s3_valid_r;  // S3 holds a turn with a child level

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= i_s2_valid;
    end
  end

  // The shift-add products fit PROD_W only for a level index on the grid.
  a_code_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid |-> i_s2_code != '0 && i_s2_code <= QAM_W'(PAM_W));

  a_pair_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_s2_valid && !i_s2_root) |-> (PAM_W + 1)'(i_s2_pair[0]) < (PAM_W + 1)'(1 << i_s2_code)
      && (PAM_W + 1)'(i_s2_pair[1]) < (PAM_W + 1)'(1 << i_s2_code));

  typedef logic signed [R_W+PAM_W:0] product_t;  // two R x terms, with levels up to 63
  typedef logic signed [PSUM_W:0] residual_t;

  logic [NT_MAX-1:0][1:0] s3_product_fits;
  logic [       1:0]      s3_residual_fits;

  always_comb begin
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        s3_product_fits[l][d] = s3_product_r[l][d] == wide_t'(product_t'(s3_product_r[l][d]));
      end
    end
    for (int unsigned d = 0; d < 2; d++) begin
      s3_residual_fits[d] = s3_residual_r[d] == wide_t'(residual_t'(s3_residual_r[d]));
    end
  end

  a_product_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> s3_product_fits == '1);

  // The magnitude and the rounding of q need headroom in WIDE_W.
  a_residual_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> s3_residual_fits == '1);

  // Rows at and under the child hold real partial sums, which the
  // specification bounds to the partial-sum width.
  a_child_psum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> (s3_fits | ~lanes_used(
      i_s3_child
  )) == '1);

endmodule
