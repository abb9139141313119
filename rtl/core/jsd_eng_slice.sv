// Slice of a level being entered: estimate in S3 and S4, exact choice in the next S1.
module jsd_eng_slice
  import jsd_pkg::*;
#(
    localparam int unsigned WIDE_W = 32,
    localparam int unsigned DIGITS = 3    // signed base-4 digits of a level value
) (
    input logic i_clk,
    input logic i_rst_n,

    // S2
    input jsd_recip_t i_s2_recip,

    // S3
    input logic i_s3_valid,  // a level is entered in this turn's S4
    input logic [1:0][WIDE_W-1:0] i_s3_u,  // b + c (L-1) of the child, [1] in-phase, added in S3
    input logic [R_W-1:0] i_s3_diag,
    input logic [QAM_W-1:0] i_s3_code,

    // S1 OF THE NEXT TURN
    output logic [1:0][   PAM_W-1:0]            o_s1_p0,
    output logic [1:0]                          o_s1_up,
    output logic [1:0][2*DIGITS-1:0]            o_s1_digits,  // signed digits of the slice
    output logic [1:0][         3:0][PAM_W-1:0] o_s1_gray,    // Gray codes of p, p - 1, p + 1 and 0
    output logic [1:0][         3:0]            o_s1_pick     // the slice among them, one-hot
);

  localparam int unsigned MANT_W = 9;  // mantissa bits of the estimate
  localparam int unsigned SHIFT_DROP = RECIP_MANT_W - MANT_W;
  localparam int unsigned PROD_W = METRIC_W + MANT_W;
  localparam int unsigned SLICES = 3;  // parts of u, each with its own copy of the mantissa
  localparam int unsigned SLICE_W = METRIC_W / SLICES;

  // Every decision bound c (2p+1) and 2c (p+1) of the choice lies within
  // (-2^18, 2^24 - 128], so u is clamped to 25 bits for the compares.
  localparam int unsigned U_W = METRIC_W + 1;
  localparam int unsigned CMP_W = U_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [CMP_W-1:0] cmp_t;

  // Base-4 digits of B = p + 32 - L/2, where x = 2B - 63 for the level value
  // x = 2p - (L-1). Digit j is 2 b_j - 3, negative for b_j below 2 and of
  // magnitude 3 for b_j of 0 or 3.
  function automatic logic [2*DIGITS-1:0] level_digits(logic [PAM_W-1:0] p, logic [QAM_W-1:0] code);
    logic [ PAM_W-1:0] base;
    logic [DIGITS-1:0] neg;
    logic [DIGITS-1:0] three;
    base = p + PAM_W'(32 - (1 << (code - 1)));
    for (int unsigned j = 0; j < DIGITS; j++) begin
      neg[j]   = !base[2*j+1];
      three[j] = base[2*j+1] == base[2*j];
    end
    return {neg, three};
  endfunction

  // The compares of S1 are written out as one carry-save tree of u and the
  // product, shared by all five, and a carry chain per compare split in
  // two halves with the upper one formed for both carries in. Written as
  // operators, synthesis builds each as one ripple chain, and such chains
  // time slower than its own estimate (up to 70 ps in one run).
  typedef cmp_t [1:0] sum_t;  // sum and carry
  localparam int unsigned CARRY_LOW = (CMP_W - 1) / 2;

  function automatic sum_t full_add(cmp_t x, cmp_t y, cmp_t z);
    sum_t out;
    out[0] = x ^ y ^ z;
    out[1] = ((x & y) | (x & z) | (y & z)) <<< 1;
    return out;
  endfunction

  // Whether s + k + carry is at least 0. The sum must fit CMP_W bits.
  function automatic logic not_negative(sum_t sum, logic carry);
    logic low;
    logic high0;
    logic high1;
    low   = carry;
    high0 = 1'b0;
    high1 = 1'b1;
    for (int unsigned i = 0; i < CMP_W - 1; i++) begin
      if (i < CARRY_LOW) begin
        low = (sum[0][i] & sum[1][i]) | (sum[0][i] & low) | (sum[1][i] & low);
      end else begin
        high0 = (sum[0][i] & sum[1][i]) | (sum[0][i] & high0) | (sum[1][i] & high0);
        high1 = (sum[0][i] & sum[1][i]) | (sum[0][i] & high1) | (sum[1][i] & high1);
      end
    end
    return !(sum[0][CMP_W-1] ^ sum[1][CMP_W-1] ^ (low ? high1 : high0));
  endfunction

  // The estimate product is written out as one row u m_j 2^j per mantissa
  // bit, a carry-save tree of four levels and a carry-select add of 8-bit
  // blocks. u reaches S3 through its own add, and written as operators the
  // product ended in one ripple chain behind it.
  typedef logic [PROD_W-1:0] prod_t;
  typedef prod_t [1:0] prod_sum_t;  // sum and carry
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned BLOCKS = (PROD_W + BLOCK_W - 1) / BLOCK_W;

  function automatic prod_sum_t product_full_add(prod_t x, prod_t y, prod_t z);
    prod_sum_t out;
    out[0] = x ^ y ^ z;
    out[1] = ((x & y) | (x & z) | (y & z)) << 1;
    return out;
  endfunction

  // Rows of the low METRIC_W bits of u, each part with its own mantissa copy
  function automatic prod_t [MANT_W-1:0] product_rows(logic [METRIC_W-1:0] u,
                                                      logic [SLICES-1:0][MANT_W-1:0] mant);
    prod_t [MANT_W-1:0] rows;
    for (int unsigned j = 0; j < MANT_W; j++) begin
      rows[j] = '0;
      for (int unsigned i = 0; i < METRIC_W; i++) begin
        rows[j][i] = u[i] & mant[i/SLICE_W][j];
      end
      rows[j] = rows[j] << j;
    end
    return rows;
  endfunction

  // Nine rows to two in four levels: 9, 6, 4, 3 and 2
  function automatic prod_sum_t product_reduce(prod_t [MANT_W-1:0] rows);
    prod_sum_t [2:0] a;
    prod_sum_t [1:0] b;
    prod_sum_t       c;
    for (int unsigned k = 0; k < 3; k++) begin
      a[k] = product_full_add(rows[3*k], rows[3*k+1], rows[3*k+2]);
    end
    b[0] = product_full_add(a[0][0], a[0][1], a[1][0]);
    b[1] = product_full_add(a[1][1], a[2][0], a[2][1]);
    c = product_full_add(b[0][0], b[0][1], b[1][0]);
    return product_full_add(c[0], c[1], b[1][1]);
  endfunction

  // Sum and carry added in blocks, each block above the lowest formed for
  // both carries in and chosen by the carry out of the block below.
  function automatic prod_t product_select_add(prod_sum_t sum);
    prod_t                    out;
    logic                     carry;
    logic  [1:0]              chain;  // [1] for a carry in
    logic  [1:0][BLOCK_W-1:0] bits;
    carry = 1'b0;
    for (int unsigned k = 0; k < BLOCKS; k++) begin
      chain = 2'b10;
      bits  = '0;
      for (int unsigned i = 0; i < BLOCK_W && k * BLOCK_W + i < PROD_W; i++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          bits[c][i] = sum[0][k*BLOCK_W+i] ^ sum[1][k*BLOCK_W+i] ^ chain[c];
          chain[c] = (sum[0][k*BLOCK_W+i] & sum[1][k*BLOCK_W+i])
                   | ((sum[0][k*BLOCK_W+i] | sum[1][k*BLOCK_W+i]) & chain[c]);
        end
      end
      for (int unsigned i = 0; i < BLOCK_W && k * BLOCK_W + i < PROD_W; i++) begin
        out[k*BLOCK_W+i] = carry ? bits[1][i] : bits[0][i];
      end
      carry = carry ? chain[1] : chain[0];
    end
    return out;
  endfunction

  // S3 MANTISSA COPIES

  // Each part of u in each dimension multiplies its own copy of the
  // mantissa, so that no mantissa bit or digit select reaches both whole
  // products. The copies must not be joined into one register again.
  (* keep *)
  logic [1:0][SLICES-1:0][MANT_W-1:0] s3_mant_r;
  logic [RECIP_SHIFT_W-1:0] s3_shift_r;
  logic s3_zero_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned n = 0; n < SLICES; n++) begin
        s3_mant_r[d][n] <= i_s2_recip.mant[RECIP_MANT_W-1-:MANT_W];
      end
    end
    s3_shift_r <= i_s2_recip.shift;
    s3_zero_r  <= i_s2_recip.zero;
  end

  // S3: PRODUCT

  // p = round(u / 2c) from the top bits of the reciprocal. With their
  // relative error below 2^-8 + 2^-12 and p at most 64 on the grid, the
  // estimate is off by less than 0.27 before rounding, so within one level
  // of the slice.
  prod_t [              1:0]             s3_prod;
  logic  [              1:0][PROD_W-1:0] s4_prod_r;
  wide_t [              1:0]             s4_u_r;
  logic  [          R_W-1:0]             s4_diag_r;
  logic  [        QAM_W-1:0]             s4_code_r;
  logic  [RECIP_SHIFT_W-1:0]             s4_shift_r;
  logic                                  s4_zero_r;
  logic                                  s4_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= i_s3_valid;
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      s3_prod[d] =
          product_select_add(product_reduce(product_rows(i_s3_u[d][METRIC_W-1:0], s3_mant_r[d])));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < 2; d++) begin
      s4_prod_r[d] <= s3_prod[d];
      s4_u_r[d]    <= wide_t'(i_s3_u[d]);
    end
    s4_diag_r  <= i_s3_diag;
    s4_code_r  <= i_s3_code;
    s4_shift_r <= s3_shift_r - RECIP_SHIFT_W'(SHIFT_DROP);
    s4_zero_r  <= s3_zero_r;
  end

  // S4: ESTIMATE
  logic [1:0][PAM_W-1:0] s4_est;

  always_comb begin
    logic [PROD_W-1:0] twice;
    logic [   PAM_W:0] rounded;  // up to 64
    logic [ PAM_W-1:0] top;
    top = PAM_W'((1 << s4_code_r) - 1);
    for (int unsigned d = 0; d < 2; d++) begin
      twice   = s4_prod_r[d] >> s4_shift_r;
      rounded = (PAM_W + 1)'(({1'b0, twice[PAM_W:0]} + 1'b1) >> 1);
      if (s4_zero_r || s4_u_r[d] <= 0) begin
        s4_est[d] = '0;
      end else if (s4_u_r[d] >= wide_t'(1 << METRIC_W) || twice[PROD_W-1:PAM_W+1] != '0
                   || rounded >= (PAM_W + 1)'(top)) begin
        s4_est[d] = top;
      end else begin
        s4_est[d] = rounded[PAM_W-1:0];
      end
    end
  end

  // S1: CHOICE

  // u is compared with the decision bounds c (2p-1) and c (2p+1) around the
  // estimate, which settles the slice among p-1, p and p+1, and with
  // 2c (p-1), 2cp and 2c (p+1) for the direction at the slice. The levels
  // and digits of the three candidates are formed beside the compares,
  // which only choose among them.
  logic        [      1:0][PAM_W-1:0] s1_est_r;
  logic signed [      1:0][  U_W-1:0] s1_u_r;  // u clamped to the range of the bounds
  logic        [  R_W-1:0]            s1_diag_r;
  logic        [QAM_W-1:0]            s1_code_r;
  logic                               s1_zero_r;
  // A second copy of the estimate feeds the candidates, so that the rows
  // of the product have the first to themselves.
  (* keep *)
  logic        [      1:0][PAM_W-1:0] s1_pick_r;

  always_ff @(posedge i_clk) begin
    s1_est_r  <= s4_est;
    s1_pick_r <= s4_est;
    for (int unsigned d = 0; d < 2; d++) begin
      if (s4_u_r[d] >= wide_t'(1 << METRIC_W)) begin
        s1_u_r[d] <= U_W'((1 << METRIC_W) - 1);
      end else if (s4_u_r[d] < -wide_t'(1 << METRIC_W)) begin
        s1_u_r[d] <= U_W'(-(1 << METRIC_W));
      end else begin
        s1_u_r[d] <= U_W'(s4_u_r[d]);
      end
    end
    s1_diag_r <= s4_diag_r;
    s1_code_r <= s4_code_r;
    s1_zero_r <= s4_zero_r;
  end

  always_comb begin
    logic [PAM_W-1:0] top;
    logic [PAM_W-1:0] est;
    logic [PAM_W-1:0] below;  // p - 1, or p at the bottom of the grid
    logic [PAM_W-1:0] above;  // p + 1, or p at the top
    logic             bottom_edge;
    logic             top_edge;
    logic [      1:0] over;  // u above c (2p-1), above c (2p+1)
    logic [      2:0] at_least;  // u at least 2c (p-1), 2cp, 2c (p+1)
    cmp_t             diag;
    cmp_t [PAM_W+1:0] ops;
    sum_t             a0;
    sum_t             a1;
    sum_t             b0;
    sum_t             b1;
    sum_t             c0;
    sum_t             base;  // u - 2cp - 1
    sum_t             high_bound;
    top  = PAM_W'((1 << s1_code_r) - 1);
    // The diagonal is never negative (asserted at load), so its sign bit
    // is left out of the rows.
    diag = cmp_t'(s1_diag_r[R_W-2:0]);
    for (int unsigned d = 0; d < 2; d++) begin
      // u + (PAM_W - 1) and the inverted rows of 2cp, whose ones make it
      // u - 2cp - 1.
      ops[0] = cmp_t'($signed(s1_u_r[d]));
      ops[1] = cmp_t'(PAM_W - 1);
      for (int unsigned j = 0; j < PAM_W; j++) begin
        ops[j+2] = ~((diag &{CMP_W{s1_est_r[d][j]}}) <<< (j + 1));
      end
      a0 = full_add(ops[0], ops[1], ops[2]);
      a1 = full_add(ops[3], ops[4], ops[5]);
      b0 = full_add(a0[0], a0[1], a1[0]);
      b1 = full_add(a1[1], ops[6], ops[7]);
      c0 = full_add(b0[0], b0[1], b1[0]);
      base = full_add(c0[0], c0[1], b1[1]);

      over[0] = not_negative(full_add(base[0], base[1], diag), 1'b0);
      over[1] = not_negative(full_add(base[0], base[1], ~diag), 1'b1);
      at_least[1] = not_negative(base, 1'b1);
      at_least[0] = not_negative(full_add(base[0], base[1], diag <<< 1), 1'b1);
      // u - 2cp - 2c as base + ~2c + 2, the second one in the free low bit
      // of the carry.
      high_bound = full_add(base[0], base[1], ~(diag <<< 1));
      high_bound[1][0] = 1'b1;
      at_least[2] = not_negative(high_bound, 1'b1);

      // Candidates and Gray codes
      est = s1_pick_r[d];
      bottom_edge = est == '0;
      top_edge = est >= top;
      below = bottom_edge ? '0 : est - 1'b1;
      above = top_edge ? top : est + 1'b1;
      o_s1_gray[d] = {PAM_W'(0), above ^ (above >> 1), below ^ (below >> 1), est ^ (est >> 1)};

      if (s1_zero_r) begin
        o_s1_p0[d]     = '0;
        o_s1_up[d]     = at_least[1];
        o_s1_digits[d] = level_digits('0, s1_code_r);
        o_s1_pick[d]   = 4'b1000;
      end else if (!over[0]) begin
        o_s1_p0[d]     = below;
        o_s1_up[d]     = bottom_edge ? at_least[1] : at_least[0];
        o_s1_digits[d] = level_digits(below, s1_code_r);
        o_s1_pick[d]   = 4'b0010;
      end else if (over[1]) begin
        o_s1_p0[d]     = above;
        o_s1_up[d]     = top_edge ? at_least[1] : at_least[2];
        o_s1_digits[d] = level_digits(above, s1_code_r);
        o_s1_pick[d]   = 4'b0100;
      end else begin
        o_s1_p0[d]     = est;
        o_s1_up[d]     = at_least[1];
        o_s1_digits[d] = level_digits(est, s1_code_r);
        o_s1_pick[d]   = 4'b0001;
      end
    end
  end

  // ASSERTIONS

  // The slice must lie between its two decision bounds, which holds only
  // if the estimate was within one level.
  logic       s1_valid_r;
  logic [1:0] s1_exact;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s4_valid_r;
    end
  end

  always_comb begin
    wide_t diag;
    wide_t p0;
    diag = wide_t'($signed(s1_diag_r));
    for (int unsigned d = 0; d < 2; d++) begin
      p0 = wide_t'(o_s1_p0[d]);
      s1_exact[d] = s1_zero_r ||
          ((p0 == 0 || wide_t'($signed(s1_u_r[d])) > diag * (2 * p0 - 1)) &&
           (p0 == wide_t'((1 << s1_code_r) - 1) || wide_t'($signed(s1_u_r[d])) <=
            diag * (2 * p0 + 1)) && o_s1_up[d] == (wide_t'($signed(s1_u_r[d])) >= 2 * diag * p0));
    end
  end

  a_slice_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> s1_exact == '1);

endmodule
