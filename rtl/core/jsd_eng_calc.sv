// Engine arithmetic of S2 and S3: residuals, costs and the partial sums of the child level.
module jsd_eng_calc
  import jsd_pkg::*;
#(
    localparam int unsigned WIDE_W = 32,  // residual and partial-sum arithmetic
    localparam int unsigned COST_W = 22,
    localparam int unsigned STACK_W = (NT_MAX - 1) * 2 * PSUM_W,
    localparam int unsigned DIGITS = 3,  // signed base-4 digits of a level value
    localparam int unsigned WORD_ROWS = NT_MAX - 1  // rows of an R word
) (
    input logic i_clk,
    input logic i_rst_n,

    // S1
    input logic [CTX_W-1:0] i_s1_ctx,
    input logic [LEVEL_W-1:0] i_s1_level,
    input logic [LEVEL_W-1:0] i_s1_child,
    input logic i_s1_top,  // level nt reads ybar
    input logic [1:0][2*DIGITS-1:0] i_s1_digits,  // [1] in-phase, signs over magnitudes 3
    input logic [1:0][2*DIGITS-1:0] i_s1_probe_digits,  // of the probe pair
    input logic [NT_MAX-1:0][R_W-1:0] i_s1_diag,  // per level
    input logic [NT_MAX-1:0][METRIC_W-1:0] i_s1_shift,  // c L per level

    // S2
    input logic i_s2_valid,  // a turn with a child level
    input logic i_s2_root,
    input logic [LEVEL_W-1:0] i_s2_child,
    input logic [R_W-1:0] i_s2_child_diag,
    input jsd_rval_t [1:0][WORD_ROWS-1:0] i_s2_word,  // R word of the level, [odd column][row]
    input jsd_yval_t [NUM_CTX-1:0][NT_MAX-1:0] i_s2_ybar,
    input logic [STACK_W-1:0] i_s2_stack,

    // S3
    output logic [STACK_W-1:0] o_s3_child_psum,

    // S4
    output logic [1:0][COST_W-1:0] o_s4_cost,
    output logic [1:0][COST_W-1:0] o_s4_probe_cost,
    output logic [1:0][WIDE_W-1:0] o_s3_child_u  // child b + c (L-1), [1] real, from S3 registers
);

  localparam int unsigned Q_W = 15;
  localparam int unsigned STACK_LANES = NT_MAX - 1;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [NT_MAX-1:0][1:0][PSUM_W-1:0] psums_t;
  typedef logic [1:0][DIGITS-1:0] digits_t;
  localparam int unsigned SECTIONS = 3;  // parts of a factor with their own sign copies
  localparam int unsigned SECTION_W = R_W / SECTIONS;

  typedef logic [SECTIONS-1:0][DIGITS-1:0] sections_t;  // [0] for the lowest bits of a factor

  // Each digit of each section, spread over the bits of that section
  function automatic logic [DIGITS-1:0][R_W-1:0] spread(sections_t x);
    logic [DIGITS-1:0][R_W-1:0] bits;
    for (int unsigned j = 0; j < DIGITS; j++) begin
      for (int unsigned i = 0; i < R_W; i++) begin
        bits[j][i] = x[i/SECTION_W][j];
      end
    end
    return bits;
  endfunction

  // The copies of one dimension, by section
  function automatic sections_t sections(logic [SECTIONS-1:0][1:0][DIGITS-1:0] copies,
                                         int unsigned d);
    sections_t out;
    for (int unsigned section = 0; section < SECTIONS; section++) begin
      out[section] = copies[section][d];
    end
    return out;
  endfunction

  // Operands of v x for a level value x = sum of d_j 4^j with d_j in
  // {-3, -1, 1, 3}. Each digit adds +-v and, for magnitude 3, +-2v. A
  // negative term is v inverted, plus a one at its lowest place. Here the
  // inversion is done at the full width and the ones are counted into one
  // operand.
  typedef wide_t [2*DIGITS:0] terms_t;
  typedef wide_t [2*(2*DIGITS+1):0] row_t;  // a partial sum and two products
  typedef wide_t [1:0] pair_t;  // sum and carry

  function automatic terms_t level_terms(logic signed [R_W-1:0] v, logic [DIGITS-1:0] neg,
                                         logic [DIGITS-1:0] three);
    terms_t terms;
    wide_t  term;
    wide_t  ones;
    ones = '0;
    for (int unsigned j = 0; j < DIGITS; j++) begin
      term         = wide_t'(v) <<< (2 * j);
      terms[2*j]   = term ^ {WIDE_W{neg[j]}};
      terms[2*j+1] = ((term <<< 1) ^ {WIDE_W{neg[j]}}) & {WIDE_W{three[j]}};
      ones         = ones + wide_t'(neg[j]) + wide_t'(neg[j] && three[j]);
    end
    terms[2*DIGITS] = ones;
    return terms;
  endfunction

  function automatic pair_t full_add(wide_t x, wide_t y, wide_t z);
    pair_t out;
    out[0] = x ^ y ^ z;
    out[1] = ((x & y) | (x & z) | (y & z)) <<< 1;
    return out;
  endfunction

  // Fifteen operands to two in six levels of full adders: 15, 10, 7, 5, 4,
  // 3 and 2 rows. The rows are written out so that synthesis keeps the two
  // results apart and S3 adds them.
  function automatic pair_t reduce(row_t ops);
    wide_t [9:0] a;
    wide_t [6:0] b;
    wide_t [4:0] c;
    wide_t [3:0] d;
    wide_t [2:0] e;
    for (int unsigned k = 0; k < 5; k++) begin
      {a[5+k], a[k]} = full_add(ops[3*k], ops[3*k+1], ops[3*k+2]);
    end
    for (int unsigned k = 0; k < 3; k++) begin
      {b[3+k], b[k]} = full_add(a[3*k], a[3*k+1], a[3*k+2]);
    end
    b[6] = a[9];
    {c[1], c[0]} = full_add(b[0], b[1], b[2]);
    {c[3], c[2]} = full_add(b[3], b[4], b[5]);
    c[4] = b[6];
    {d[1], d[0]} = full_add(c[0], c[1], c[2]);
    d[2] = c[3];
    d[3] = c[4];
    {e[1], e[0]} = full_add(d[0], d[1], d[2]);
    e[2] = d[3];
    return full_add(e[0], e[1], e[2]);
  endfunction

  // The child u is written out as a carry-save tree, registered as a sum
  // and a carry, and a carry-select add of 8-bit blocks in S3. With the add
  // in S2 its path from the R RAM read missed in the full build.
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned BLOCKS = WIDE_W / BLOCK_W;

  typedef wide_t [2*DIGITS-1:0] product_t;  // the operands of v x but its ones
  typedef wide_t [2*(2*DIGITS)+4:0] u_ops_t;  // two products, partial sum, c L, -c, two ones

  // The same operands with the inversion at the width of v, so that a sign
  // never reaches the extended bits and the ones fall on distinct places.
  // The signs of the 2v terms come from a copy of their own, and each
  // section of v takes its signs from its own copy.
  function automatic product_t product_terms(logic signed [R_W-1:0] v, sections_t neg,
                                             sections_t neg3, sections_t three);
    logic     [DIGITS-1:0][R_W-1:0] neg_bits;
    logic     [DIGITS-1:0][R_W-1:0] neg3_bits;
    logic     [DIGITS-1:0][R_W-1:0] three_bits;
    product_t                       terms;
    neg_bits   = spread(neg);
    neg3_bits  = spread(neg3);
    three_bits = spread(three);
    for (int unsigned j = 0; j < DIGITS; j++) begin
      terms[2*j]   = wide_t'($signed(v ^ neg_bits[j])) <<< (2 * j);
      terms[2*j+1] = wide_t'($signed((v ^ neg3_bits[j]) & three_bits[j])) <<< (2 * j + 1);
    end
    return terms;
  endfunction

  // The ones of the inverted rows, from the copies of the lowest section
  function automatic wide_t product_ones(logic [DIGITS-1:0] neg, logic [DIGITS-1:0] neg3,
                                         logic [DIGITS-1:0] three);
    wide_t ones;
    ones = '0;
    for (int unsigned j = 0; j < DIGITS; j++) begin
      ones = ones | (wide_t'(neg[j]) << (2 * j)) | (wide_t'(neg3[j] && three[j]) << (2 * j + 1));
    end
    return ones;
  endfunction

  // The twelve product rows enter first and the partial sum one level
  // later. The rows from registers (c L, -c and the ones) take their own
  // two levels and join at the fourth.
  function automatic pair_t reduce_u(u_ops_t ops);
    pair_t [3:0] a;
    pair_t [2:0] b;
    pair_t [1:0] c;
    pair_t [1:0] d;
    pair_t       e;
    pair_t       early;
    for (int unsigned k = 0; k < 4; k++) begin
      a[k] = full_add(ops[3*k], ops[3*k+1], ops[3*k+2]);
    end
    early = full_add(ops[13], ops[14], ops[15]);
    early[1][0] = 1'b1;  // the one of -c
    early = full_add(early[0], early[1], ops[16]);
    b[0] = full_add(a[0][0], a[0][1], a[1][0]);
    b[1] = full_add(a[1][1], a[2][0], a[2][1]);
    b[2] = full_add(a[3][0], a[3][1], ops[12]);
    c[0] = full_add(b[0][0], b[0][1], b[1][0]);
    c[1] = full_add(b[1][1], b[2][0], b[2][1]);
    d[0] = full_add(c[0][0], c[0][1], c[1][0]);
    d[1] = full_add(c[1][1], early[0], early[1]);
    e = full_add(d[0][0], d[0][1], d[1][0]);
    return full_add(e[0], e[1], d[1][1]);
  endfunction

  // Sum and carry added in blocks, each block above the lowest formed for
  // both carries in and chosen by the carry out of the block below.
  function automatic wide_t select_add(pair_t sum);
    wide_t                    out;
    logic                     carry;
    logic  [1:0]              chain;  // [1] for a carry in
    logic  [1:0][BLOCK_W-1:0] bits;
    carry = 1'b0;
    for (int unsigned k = 0; k < BLOCKS; k++) begin
      chain = 2'b10;
      for (int unsigned i = 0; i < BLOCK_W; i++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          bits[c][i] = sum[0][k*BLOCK_W+i] ^ sum[1][k*BLOCK_W+i] ^ chain[c];
          chain[c] = (sum[0][k*BLOCK_W+i] & sum[1][k*BLOCK_W+i])
                   | ((sum[0][k*BLOCK_W+i] | sum[1][k*BLOCK_W+i]) & chain[c]);
        end
      end
      out[k*BLOCK_W+:BLOCK_W] = carry ? bits[1] : bits[0];
      carry = carry ? chain[1] : chain[0];
    end
    return out;
  endfunction

  // The residuals are written out the same way. Their product rows come
  // from registers and are reduced first, and b from the stack read joins
  // at the last level.
  typedef wide_t [2*DIGITS+2:0] residual_ops_t;  // six product rows, ones, constant, b

  function automatic pair_t reduce_residual(residual_ops_t ops, logic one);
    pair_t [1:0] a;
    pair_t [1:0] b;
    pair_t       c;
    pair_t       d;
    a[0] = full_add(ops[0], ops[1], ops[2]);
    a[1] = full_add(ops[3], ops[4], ops[5]);
    b[0] = full_add(a[0][0], a[0][1], a[1][0]);
    b[1] = full_add(a[1][1], ops[6], ops[7]);
    b[1][1][0] = one;
    c = full_add(b[0][0], b[0][1], b[1][0]);
    d = full_add(c[0], c[1], b[1][1]);
    return full_add(d[0], d[1], ops[8]);
  endfunction

  // The residual of one dimension three times, as e, e + 8 and 8 - e, so
  // that |e| + 8 needs no second add. The sign of e picks one in S3.
  typedef struct packed {
    logic  neg;    // e below 0
    wide_t plus;   // e + 8
    wide_t minus;  // 8 - e
  } residuals_t;

  function automatic residuals_t residuals(
      wide_t b, logic [R_W-1:0] diag, logic [R_W-1:0] minus_diag, logic [DIGITS-1:0] flip,
      logic [DIGITS-1:0] flip3, logic [DIGITS-1:0] three, sections_t minus_neg,
      sections_t minus_neg3, sections_t minus_three);
    residuals_t out;
    sections_t  plus_neg;
    sections_t  plus_neg3;
    sections_t  plus_three;
    wide_t      residual;
    plus_neg = {SECTIONS{flip}};
    plus_neg3 = {SECTIONS{flip3}};
    plus_three = {SECTIONS{three}};
    residual = select_add(
        reduce_residual(
            {
              b,
              wide_t'(0),
              product_ones(plus_neg[0], plus_neg3[0], plus_three[0]),
              product_terms($signed(diag), plus_neg, plus_neg3, plus_three)
            },
            1'b0)
    );
    out.plus = select_add(
        reduce_residual(
            {
              b,
              wide_t'(8),
              product_ones(plus_neg[0], plus_neg3[0], plus_three[0]),
              product_terms($signed(diag), plus_neg, plus_neg3, plus_three)
            },
            1'b0)
    );
    // 8 - b as 8 + ~b + 1
    out.minus = select_add(
        reduce_residual(
            {
              ~b,
              wide_t'(8),
              product_ones(minus_neg[0], minus_neg3[0], minus_three[0]),
              product_terms($signed(minus_diag), minus_neg, minus_neg3, minus_three)
            },
            1'b1)
    );
    out.neg = residual[WIDE_W-1];
    return out;
  endfunction

  // d = q^2 >> 8 of the rounded magnitude q, from e + 8 or 8 - e
  function automatic logic [COST_W-1:0] cost(logic neg, wide_t plus, wide_t minus);
    logic  [2*Q_W-1:0] square;
    wide_t             rounded;
    logic  [  Q_W-1:0] q;
    rounded = (neg ? minus : plus) >> 4;  // both are positive
    q       = rounded > wide_t'(32767) ? Q_W'(32767) : rounded[Q_W-1:0];
    square  = q * q;
    return COST_W'(square >> 8);
  endfunction

  // S2 COPIES AND GATES
  logic [1:0][DIGITS-1:0] s2_neg_r;  // [1] in-phase, digit below 0
  logic [1:0][DIGITS-1:0] s2_three_r;  // digit of magnitude 3
  // Each row of R has its own copy of the digits, gated by the row's use
  // so that synthesis keeps the copies apart, which splits the fan-out of
  // the digit selects. The residual 8 - e and both products of the child u
  // have copies of their own, and the gates of the level row one per
  // component. These copies must not be joined again.
  logic [NT_MAX-1:0][1:0][DIGITS-1:0] s2_row_neg_r;
  logic [NT_MAX-1:0][1:0][DIGITS-1:0] s2_row_three_r;
  (* keep *) logic [1:0][DIGITS-1:0] s2_neg3_r;  // signs of the terms of magnitude 3
  (* keep *) logic [SECTIONS-1:0][1:0][DIGITS-1:0] s2_minus_neg_r;  // [section][dimension]
  (* keep *) logic [SECTIONS-1:0][1:0][DIGITS-1:0] s2_minus_neg3_r;
  (* keep *) logic [SECTIONS-1:0][1:0][DIGITS-1:0] s2_minus_three_r;
  (* keep *) logic [1:0][SECTIONS-1:0][1:0][DIGITS-1:0] s2_u_neg_r;  // [1] times Re R, [section][dimension]
  (* keep *) logic [1:0][SECTIONS-1:0][1:0][DIGITS-1:0] s2_u_neg3_r;
  (* keep *) logic [1:0][SECTIONS-1:0][1:0][DIGITS-1:0] s2_u_three_r;
  (* keep *) logic [R_W-1:0] s2_diag_r;
  (* keep *) logic [R_W-1:0] s2_minus_diag_r;
  // The probe has its own digit copies and diagonal copies, and its own
  // gates of the level row, so that it adds no load to the visited pair's
  // residuals.
  logic [1:0][DIGITS-1:0] s2_probe_neg_r;
  logic [1:0][DIGITS-1:0] s2_probe_three_r;
  (* keep *) logic [1:0][DIGITS-1:0] s2_probe_neg3_r;
  (* keep *) logic [SECTIONS-1:0][1:0][DIGITS-1:0] s2_probe_minus_neg_r;
  (* keep *) logic [SECTIONS-1:0][1:0][DIGITS-1:0] s2_probe_minus_neg3_r;
  (* keep *) logic [SECTIONS-1:0][1:0][DIGITS-1:0] s2_probe_minus_three_r;
  (* keep *) logic [R_W-1:0] s2_probe_diag_r;
  (* keep *) logic [R_W-1:0] s2_probe_minus_diag_r;
  (* keep *) logic [1:0][NT_MAX-1:0] s2_probe_level_gate_r;
  logic [METRIC_W-1:0] s2_child_shift_r;
  (* keep *) logic [1:0][NT_MAX-1:0] s2_stack_gate_r;  // [1] real
  (* keep *) logic [1:0][NUM_CTX-1:0][NT_MAX-1:0] s2_ybar_gate_r;
  (* keep *) logic [1:0][NT_MAX-1:0] s2_level_gate_r;
  logic [NT_MAX-1:0] s2_child_gate_r;
  // The word half of the level has a select copy per row and component,
  // and the child's element of the word a gate per position and section.
  (* keep *) logic [WORD_ROWS-1:0][1:0] s2_half_r;
  (* keep *) logic [SECTIONS-1:0][1:0][1:0][WORD_ROWS-1:0] s2_word_gate_r;  // [section][1] real

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < 2; d++) begin
      {s2_neg_r[d], s2_three_r[d]} <= i_s1_digits[d];
      s2_neg3_r[d] <= i_s1_digits[d][2*DIGITS-1-:DIGITS];
      for (int unsigned section = 0; section < SECTIONS; section++) begin
        {s2_minus_neg_r[section][d], s2_minus_three_r[section][d]} <= i_s1_digits[d];
        s2_minus_neg3_r[section][d] <= i_s1_digits[d][2*DIGITS-1-:DIGITS];
      end
      for (int unsigned part = 0; part < 2; part++) begin
        for (int unsigned section = 0; section < SECTIONS; section++) begin
          s2_u_three_r[part][section][d] <= i_s1_digits[d][DIGITS-1:0];
          s2_u_neg_r[part][section][d]   <= i_s1_digits[d][2*DIGITS-1-:DIGITS];
          s2_u_neg3_r[part][section][d]  <= i_s1_digits[d][2*DIGITS-1-:DIGITS];
        end
      end
      for (int unsigned l = 0; l < NT_MAX; l++) begin
        {s2_row_neg_r[l][d], s2_row_three_r[l][d]} <= LEVEL_W'(l) < i_s1_level ? i_s1_digits[d] : '0;
      end
    end
    s2_diag_r       <= i_s1_diag[i_s1_level];
    s2_minus_diag_r <= i_s1_diag[i_s1_level];
    for (int unsigned d = 0; d < 2; d++) begin
      {s2_probe_neg_r[d], s2_probe_three_r[d]} <= i_s1_probe_digits[d];
      s2_probe_neg3_r[d] <= i_s1_probe_digits[d][2*DIGITS-1-:DIGITS];
      for (int unsigned section = 0; section < SECTIONS; section++) begin
        {s2_probe_minus_neg_r[section][d], s2_probe_minus_three_r[section][d]}
            <= i_s1_probe_digits[d];
        s2_probe_minus_neg3_r[section][d] <= i_s1_probe_digits[d][2*DIGITS-1-:DIGITS];
      end
      for (int unsigned l = 0; l < NT_MAX; l++) begin
        s2_probe_level_gate_r[d][l] <= LEVEL_W'(l) == i_s1_level;
      end
    end
    s2_probe_diag_r       <= i_s1_diag[i_s1_level];
    s2_probe_minus_diag_r <= i_s1_diag[i_s1_level];
    s2_child_shift_r      <= i_s1_shift[i_s1_child];
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        s2_stack_gate_r[d][l] <= !i_s1_top && LEVEL_W'(l) <= i_s1_level;
        for (int unsigned c = 0; c < NUM_CTX; c++) begin
          s2_ybar_gate_r[d][c][l] <= i_s1_top && i_s1_ctx == CTX_W'(c) && LEVEL_W'(l) <= i_s1_level;
        end
        s2_level_gate_r[d][l] <= LEVEL_W'(l) == i_s1_level;
      end
      s2_child_gate_r[l] <= LEVEL_W'(l) == i_s1_child;
    end
    s2_half_r <= {WORD_ROWS * 2{i_s1_level[0]}};
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned row = 0; row < WORD_ROWS; row++) begin
          for (int unsigned section = 0; section < SECTIONS; section++) begin
            s2_word_gate_r[section][d][h][row] <= LEVEL_W'(row) == i_s1_child
                && i_s1_level[0] == 1'(h);
          end
        end
      end
    end
  end

  // Rows at and below the level's own row are zero in its R word.
  jsd_rval_t [NT_MAX-1:0] s2_column;

  always_comb begin
    s2_column = '0;
    for (int unsigned row = 0; row < WORD_ROWS; row++) begin
      s2_column[row].re = s2_half_r[row][1] ? i_s2_word[1][row].re : i_s2_word[0][row].re;
      s2_column[row].im = s2_half_r[row][0] ? i_s2_word[1][row].im : i_s2_word[0][row].im;
    end
  end

  // S2: RESIDUALS, CHILD PARTIAL SUMS AND CHILD U
  psums_t                              s2_psum;
  logic       [       1:0][WIDE_W-1:0] s2_plus;  // e + 8
  logic       [       1:0][WIDE_W-1:0] s2_minus;  // 8 - e
  logic       [       1:0]             s2_neg;  // e below 0
  residuals_t [       1:0]             s2_probe;
  pair_t      [NT_MAX-1:0][       1:0] s2_child_pair;  // P - R x in carry-save form
  pair_t      [       1:0]             s2_child_u;  // in carry-save form

  always_comb begin
    digits_t flip;  // negated level values
    digits_t flip3;
    logic [1:0][SECTIONS-1:0][1:0][DIGITS-1:0] u_flip;
    logic [1:0][SECTIONS-1:0][1:0][DIGITS-1:0] u_flip3;
    logic [SECTIONS-1:0][1:0][DIGITS-1:0] u_sign;  // of the product with Im R
    logic [SECTIONS-1:0][1:0][DIGITS-1:0] u_sign3;
    sections_t [1:0][1:0] u_neg;  // [component][1] times Re R
    sections_t [1:0][1:0] u_neg3;
    sections_t [1:0][1:0] u_three;
    u_ops_t u_ops;
    residuals_t visited;
    jsd_rval_t r_child;
    logic [1:0][PSUM_W-1:0] b_row;
    logic [1:0][PSUM_W-1:0] b_probe_row;
    logic [1:0][PSUM_W-1:0] u_row;
    flip    = ~s2_neg_r;
    flip3   = ~s2_neg3_r;
    u_sign  = s2_u_neg_r[0];
    u_sign3 = s2_u_neg3_r[0];
    u_flip  = ~s2_u_neg_r;
    u_flip3 = ~s2_u_neg3_r;
    b_row   = '0;
    b_probe_row = '0;
    u_row   = '0;
    r_child = '0;

    // Rows are chosen by AND and OR with gates that S1 prepared per row, so
    // that no select fans out to every bit of the sums.
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      s2_psum[l] = '0;
      for (int unsigned d = 0; d < 2; d++) begin
        if (l < STACK_LANES) begin
          s2_psum[l][d] = i_s2_stack[(2*l+d)*PSUM_W+:PSUM_W] & {PSUM_W{s2_stack_gate_r[d][l]}};
        end
      end
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        s2_psum[l][1] = s2_psum[l][1]
            | (PSUM_W'(i_s2_ybar[c][l].re) & {PSUM_W{s2_ybar_gate_r[1][c][l]}});
        s2_psum[l][0] = s2_psum[l][0]
            | (PSUM_W'(i_s2_ybar[c][l].im) & {PSUM_W{s2_ybar_gate_r[0][c][l]}});
      end
      for (int unsigned d = 0; d < 2; d++) begin
        b_row[d] = b_row[d] | (s2_psum[l][d] & {PSUM_W{s2_level_gate_r[d][l]}});
        b_probe_row[d] = b_probe_row[d] | (s2_psum[l][d] & {PSUM_W{s2_probe_level_gate_r[d][l]}});
      end
      u_row = u_row | (s2_psum[l] & {2 * PSUM_W{s2_child_gate_r[l]}});
    end

    // The child's element of R is taken from the word by gates that S1
    // prepared, without the half select of the column.
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned row = 0; row < WORD_ROWS; row++) begin
        for (int unsigned i = 0; i < R_W; i++) begin
          r_child.re[i] = r_child.re[i]
              | (i_s2_word[h][row].re[i] & s2_word_gate_r[i/SECTION_W][1][h][row]);
          r_child.im[i] = r_child.im[i]
              | (i_s2_word[h][row].im[i] & s2_word_gate_r[i/SECTION_W][0][h][row]);
        end
      end
    end

    // Residuals of the visited pair and the probe, from the same b and diagonal
    for (int unsigned d = 0; d < 2; d++) begin
      visited = residuals(
        wide_t'($signed(
            b_row[d]
        )),
        s2_diag_r,
        s2_minus_diag_r,
        flip[d],
        flip3[d],
        s2_three_r[d],
        sections(
          s2_minus_neg_r, d
        ),
        sections(
          s2_minus_neg3_r, d
        ),
        sections(
          s2_minus_three_r, d)
      );
      s2_plus[d] = visited.plus;
      s2_minus[d] = visited.minus;
      s2_neg[d] = visited.neg;
      s2_probe[d] = residuals(
        wide_t'($signed(
            b_probe_row[d]
        )),
        s2_probe_diag_r,
        s2_probe_minus_diag_r,
        ~s2_probe_neg_r[d],
        ~s2_probe_neg3_r[d],
        s2_probe_three_r[d],
        sections(
          s2_probe_minus_neg_r, d
        ),
        sections(
          s2_probe_minus_neg3_r, d
        ),
        sections(
          s2_probe_minus_three_r, d)
      );
    end

    // P - R x with R x = Re R xI - Im R xQ + i (Re R xQ + Im R xI). These
    // sums leave S2 in carry-save form, and S3 adds sum and carry.
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      s2_child_pair[l][1] = reduce(
        {
          wide_t'($signed(s2_psum[l][1])),
          level_terms(s2_column[l].re, ~s2_row_neg_r[l][1], s2_row_three_r[l][1]),
          level_terms(s2_column[l].im, s2_row_neg_r[l][0], s2_row_three_r[l][0])
        }
      );
      s2_child_pair[l][0] = reduce(
        {
          wide_t'($signed(s2_psum[l][0])),
          level_terms(s2_column[l].re, ~s2_row_neg_r[l][0], s2_row_three_r[l][0]),
          level_terms(s2_column[l].im, ~s2_row_neg_r[l][1], s2_row_three_r[l][1])
        }
      );
    end

    // u of the child, as its own sum rather than from the child's partial sum
    u_neg[1][1]   = sections(u_flip[1], 1);
    u_neg3[1][1]  = sections(u_flip3[1], 1);
    u_three[1][1] = sections(s2_u_three_r[1], 1);
    u_neg[1][0]   = sections(u_sign, 0);
    u_neg3[1][0]  = sections(u_sign3, 0);
    u_three[1][0] = sections(s2_u_three_r[0], 0);
    u_neg[0][1]   = sections(u_flip[1], 0);
    u_neg3[0][1]  = sections(u_flip3[1], 0);
    u_three[0][1] = sections(s2_u_three_r[1], 0);
    u_neg[0][0]   = sections(u_flip[0], 1);
    u_neg3[0][0]  = sections(u_flip3[0], 1);
    u_three[0][0] = sections(s2_u_three_r[0], 1);
    for (int unsigned d = 0; d < 2; d++) begin
      u_ops = {
        product_ones(u_neg[d][0][0], u_neg3[d][0][0], u_three[d][0][0]),
        product_ones(u_neg[d][1][0], u_neg3[d][1][0], u_three[d][1][0]),
        ~wide_t'(i_s2_child_diag),
        wide_t'(s2_child_shift_r),
        wide_t'($signed(u_row[d])),
        product_terms(r_child.im, u_neg[d][0], u_neg3[d][0], u_three[d][0]),
        product_terms(r_child.re, u_neg[d][1], u_neg3[d][1], u_three[d][1])
      };
      s2_child_u[d] = reduce_u(u_ops);
    end
  end

  // S3: COSTS
  logic       [        1:0][WIDE_W-1:0] s3_plus_r;
  logic       [        1:0][WIDE_W-1:0] s3_minus_r;
  logic       [        1:0]             s3_neg_r;
  residuals_t [        1:0]             s3_probe_r;
  pair_t      [ NT_MAX-1:0][       1:0] s3_child_pair_r;
  logic                                 s3_valid_r;
  logic                                 s3_root_r;
  logic       [LEVEL_W-1:0]             s3_child_r;
  pair_t      [        1:0]             s3_child_u_r;

  always_ff @(posedge i_clk) begin
    s3_plus_r       <= s2_plus;
    s3_minus_r      <= s2_minus;
    s3_neg_r        <= s2_neg;
    s3_probe_r      <= s2_probe;
    s3_child_pair_r <= s2_child_pair;
    s3_root_r       <= i_s2_root;
    s3_child_r      <= i_s2_child;
    s3_child_u_r    <= s2_child_u;
  end

  // S3: CHILD U
  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      o_s3_child_u[d] = select_add(s3_child_u_r[d]);
    end
  end

  logic [NT_MAX-1:0][1:0] s3_fits;  // the exact difference fits a partial sum

  always_comb begin
    wide_t difference;
    o_s3_child_psum = '0;
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        difference = s3_child_pair_r[l][d][0] + s3_child_pair_r[l][d][1];
        s3_fits[l][d] = difference == wide_t'($signed(PSUM_W'(difference)));
        if (l < STACK_LANES) begin
          o_s3_child_psum[(2*l+d)*PSUM_W+:PSUM_W] = PSUM_W'(difference);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= i_s2_valid;
    end
  end

  logic [1:0][COST_W-1:0] s3_cost;
  logic [1:0][COST_W-1:0] s3_probe_cost;

  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      s3_cost[d] = cost(s3_neg_r[d], s3_plus_r[d], s3_minus_r[d]);
      s3_probe_cost[d] = cost(s3_probe_r[d].neg, s3_probe_r[d].plus, s3_probe_r[d].minus);
    end
  end

  logic [1:0][COST_W-1:0] s4_cost_r;
  logic [1:0][COST_W-1:0] s4_probe_cost_r;

  always_ff @(posedge i_clk) begin
    s4_cost_r       <= s3_cost;
    s4_probe_cost_r <= s3_probe_cost;
  end

  assign o_s4_cost       = s4_cost_r;
  assign o_s4_probe_cost = s4_probe_cost_r;

  // ASSERTIONS
  function automatic logic [NT_MAX-1:0][1:0] lanes_used(logic [LEVEL_W-1:0] child);
    logic [NT_MAX-1:0][1:0] used;
    for (int unsigned l = 0; l < NT_MAX; l++) begin
      used[l] = LEVEL_W'(l) <= child ? 2'b11 : 2'b00;
    end
    return used;
  endfunction

  // Rows at and under the child hold real partial sums, which the
  // specification bounds to the partial-sum width.
  a_child_psum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r && !s3_root_r) |-> (s3_fits | ~lanes_used(
      s3_child_r
  )) == '1);

endmodule
