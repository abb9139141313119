// One physical column step of the sorted QR.
module jsd_qrd_step
  import jsd_pkg::*;
  import jsd_qrd_pkg::*;
#(
    parameter  int P         = 0,
    localparam int ROWS      = step_rows(P),
    localparam int REST_ROWS = ROWS - 1,
    localparam bit HAS_NEXT  = P < NUM_STEPS - 1,
    localparam int NEXT_ROWS = HAS_NEXT ? step_rows(P + 1) : 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_col_valid,
    input  logic                            i_col_first,
    input  jsd_qrd_cval_t [       ROWS-1:0] i_col_data,
    input  logic          [     NORM_W-1:0] i_col_norm,
    input  logic          [   STREAM_W-1:0] i_col_stream,
    input  logic                            i_hdr_valid,
    input  jsd_qrd_hdr_t                    i_hdr,
    input  logic                            i_reserve,
    input  logic          [      LABEL_W:0] i_reserve_cols,
    output logic          [    COUNT_W-1:0] o_free_cols,
    output logic          [HDR_COUNT_W-1:0] o_free_hdrs,
    output logic                            o_col_valid,
    output logic                            o_col_first,
    output jsd_qrd_cval_t [  NEXT_ROWS-1:0] o_col_data,
    output logic          [     NORM_W-1:0] o_col_norm,
    output logic          [   STREAM_W-1:0] o_col_stream,
    output logic                            o_hdr_valid,
    output jsd_qrd_hdr_t                    o_hdr,
    output logic                            o_reserve,
    output logic          [      LABEL_W:0] o_reserve_cols,
    input  logic          [    COUNT_W-1:0] i_next_free_cols,
    input  logic          [HDR_COUNT_W-1:0] i_next_free_hdrs,
    output logic                            o_row_valid,
    output logic                            o_row_final,
    output logic                            o_row_second,
    output logic          [      TAG_W-1:0] o_row_tag,
    output jsd_qrd_row_t                    o_row,
    output logic                            o_recip_valid,
    output logic                            o_recip_final,
    output logic                            o_recip_second,
    output logic          [      TAG_W-1:0] o_recip_tag,
    output jsd_recip_t                      o_recip
);

  localparam int LEVELS = $clog2(ROWS);
  localparam int PHASE_LATENCY = ITER_STAGES + 3;
  localparam int TREE_LATENCY = ITER_STAGES + 2;
  localparam int LAYER_LATENCY = PHASE_LATENCY + LEVELS * TREE_LATENCY;
  localparam int TRUNC_W = WORK_W - NORM_SHIFT;
  localparam logic signed [R_W-1:0] R_MAX = {1'b0, {(R_W - 1) {1'b1}}};
  localparam int FIRST = 0;  // buffer index
  localparam int SECOND = 1;

  // Columns of step k of a matrix, and whether it goes on to step k + 1
  function automatic logic [LABEL_W:0] step_cols(logic [NT_W-1:0] nt, logic [NT_W-1:0] nr,
                                                 logic [LEVEL_W-1:0] k);
    return (LABEL_W + 1)'(nt) + (LABEL_W + 1)'(nr) - (LABEL_W + 1)'(k);
  endfunction

  function automatic logic goes_on(logic [NT_W-1:0] nt, logic [LEVEL_W-1:0] k);
    return int'(nt) > int'(k) + 1;
  endfunction

  // Step 2p of a big matrix hands on to step 2p + 1 in the second buffer.
  function automatic logic to_second(logic big, logic k_odd);
    return big && !k_odd;
  endfunction

  // BUFFERS
  logic                            buf_col_valid   [2];
  logic                            buf_col_first   [2];
  jsd_qrd_cval_t [       ROWS-1:0] buf_col_data    [2];
  logic          [     NORM_W-1:0] buf_col_norm    [2];
  logic          [   STREAM_W-1:0] buf_col_stream  [2];
  logic                            buf_hdr_valid   [2];
  jsd_qrd_hdr_t                    buf_hdr         [2];
  logic                            buf_reserve     [2];
  logic          [      LABEL_W:0] buf_reserve_cols[2];
  logic          [    COUNT_W-1:0] buf_free_cols   [2];
  logic          [HDR_COUNT_W-1:0] buf_free_hdrs   [2];
  logic                            head_valid      [2];
  jsd_qrd_hdr_t                    head            [2];
  logic                            head_pop        [2];
  logic                            rd_en           [2];
  jsd_qrd_cval_t [       ROWS-1:0] rd_data         [2];
  logic          [     NORM_W-1:0] rd_norm         [2];
  logic          [   STREAM_W-1:0] rd_stream       [2];
  logic                            release_cols    [2];
  logic          [ COL_ADDR_W-1:0] rd_addr;
  logic          [      LABEL_W:0] cur_cols_r;

  assign buf_col_valid[FIRST]    = i_col_valid;
  assign buf_col_first[FIRST]    = i_col_first;
  assign buf_col_data[FIRST]     = i_col_data;
  assign buf_col_norm[FIRST]     = i_col_norm;
  assign buf_col_stream[FIRST]   = i_col_stream;
  assign buf_hdr_valid[FIRST]    = i_hdr_valid;
  assign buf_hdr[FIRST]          = i_hdr;
  assign buf_reserve[FIRST]      = i_reserve;
  assign buf_reserve_cols[FIRST] = i_reserve_cols;
  assign o_free_cols             = buf_free_cols[FIRST];
  assign o_free_hdrs             = buf_free_hdrs[FIRST];

  jsd_qrd_buf #(
      .ROWS(ROWS)
  ) u_first (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_col_valid   (buf_col_valid[FIRST]),
      .i_col_first   (buf_col_first[FIRST]),
      .i_col_data    (buf_col_data[FIRST]),
      .i_col_norm    (buf_col_norm[FIRST]),
      .i_col_stream  (buf_col_stream[FIRST]),
      .i_hdr_valid   (buf_hdr_valid[FIRST]),
      .i_hdr         (buf_hdr[FIRST]),
      .i_reserve     (buf_reserve[FIRST]),
      .i_reserve_cols(buf_reserve_cols[FIRST]),
      .o_free_cols   (buf_free_cols[FIRST]),
      .o_free_hdrs   (buf_free_hdrs[FIRST]),
      .o_head_valid  (head_valid[FIRST]),
      .o_head        (head[FIRST]),
      .i_head_pop    (head_pop[FIRST]),
      .i_rd_en       (rd_en[FIRST]),
      .i_rd_addr     (rd_addr),
      .o_rd_data     (rd_data[FIRST]),
      .o_rd_norm     (rd_norm[FIRST]),
      .o_rd_stream   (rd_stream[FIRST]),
      .i_release     (release_cols[FIRST]),
      .i_release_cols(cur_cols_r)
  );

  // The second buffer is one row narrower, and its top lane reads as zero.
  jsd_qrd_cval_t [REST_ROWS-1:0] second_rd_data;
  jsd_qrd_cval_t [REST_ROWS-1:0] second_wr_data;

  jsd_qrd_buf #(
      .ROWS(REST_ROWS)
  ) u_second (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_col_valid   (buf_col_valid[SECOND]),
      .i_col_first   (buf_col_first[SECOND]),
      .i_col_data    (second_wr_data),
      .i_col_norm    (buf_col_norm[SECOND]),
      .i_col_stream  (buf_col_stream[SECOND]),
      .i_hdr_valid   (buf_hdr_valid[SECOND]),
      .i_hdr         (buf_hdr[SECOND]),
      .i_reserve     (buf_reserve[SECOND]),
      .i_reserve_cols(buf_reserve_cols[SECOND]),
      .o_free_cols   (buf_free_cols[SECOND]),
      .o_free_hdrs   (buf_free_hdrs[SECOND]),
      .o_head_valid  (head_valid[SECOND]),
      .o_head        (head[SECOND]),
      .i_head_pop    (head_pop[SECOND]),
      .i_rd_en       (rd_en[SECOND]),
      .i_rd_addr     (rd_addr),
      .o_rd_data     (second_rd_data),
      .o_rd_norm     (rd_norm[SECOND]),
      .o_rd_stream   (rd_stream[SECOND]),
      .i_release     (release_cols[SECOND]),
      .i_release_cols(cur_cols_r)
  );

  always_comb begin
    rd_data[SECOND] = '0;
    rd_data[SECOND][REST_ROWS-1:0] = second_rd_data;
  end

  // ISSUE
  // The second buffer goes first whenever its head can start, and a matrix
  // is always read to its end.
  jsd_qrd_hdr_t               cur_r;
  logic                       cur_buf_r;
  logic                       busy_r;
  logic         [LABEL_W-1:0] count_r;
  logic         [LABEL_W-1:0] cur_last_r;  // index of the last column
  logic                       can_start                               [2];
  logic                       last_read;
  logic                       step_free;
  logic                       start;
  logic                       pick;
  jsd_qrd_hdr_t               pick_hdr;
  logic                       pick_on;
  logic                       pick_second;

  for (genvar b = 0; b < 2; b++) begin : g_can_start
    logic                   on;
    logic                   own;
    logic [      LABEL_W:0] need;
    logic [    COUNT_W-1:0] room_cols;
    logic [HDR_COUNT_W-1:0] room_hdrs;

    assign on = goes_on(head[b].nt, head[b].k);
    assign own = to_second(head[b].big, head[b].k[0]);
    assign need = step_cols(head[b].nt, head[b].nr, head[b].k) - 1'b1;
    assign room_cols = own ? buf_free_cols[SECOND] : i_next_free_cols;
    assign room_hdrs = own ? buf_free_hdrs[SECOND] : i_next_free_hdrs;
    assign can_start[b] = head_valid[b]
        && (!on || (int'(room_cols) >= int'(need) && room_hdrs != '0));
  end

  assign last_read        = busy_r && count_r == cur_last_r;
  assign step_free        = !busy_r || last_read;
  assign pick             = can_start[SECOND];
  assign start            = step_free && (can_start[SECOND] || can_start[FIRST]);
  assign pick_hdr         = pick ? head[SECOND] : head[FIRST];
  assign pick_on          = goes_on(pick_hdr.nt, pick_hdr.k);
  assign pick_second      = to_second(pick_hdr.big, pick_hdr.k[0]);

  assign head_pop[FIRST]  = start && !pick;
  assign head_pop[SECOND] = start && pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (start) begin
      busy_r <= 1'b1;
    end else if (last_read) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      cur_r      <= pick_hdr;
      cur_buf_r  <= pick;
      cur_cols_r <= step_cols(pick_hdr.nt, pick_hdr.nr, pick_hdr.k);
      cur_last_r <= LABEL_W'(step_cols(pick_hdr.nt, pick_hdr.nr, pick_hdr.k) - 1'b1);
      count_r    <= '0;
    end else if (busy_r) begin
      count_r <= count_r + 1'b1;
    end
  end

  // RESERVATION
  // The reservation leaves from a register, since the room that it was
  // checked against comes from the next step. The buffers count it in the
  // cycle that it arrives.
  logic             reserve_next_r;
  logic             reserve_second_r;
  logic [LABEL_W:0] reserve_cols_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_next_r   <= 1'b0;
      reserve_second_r <= 1'b0;
    end else begin
      reserve_next_r   <= start && pick_on && !pick_second;
      reserve_second_r <= start && pick_on && pick_second;
    end
  end

  always_ff @(posedge i_clk) begin
    reserve_cols_r <= step_cols(pick_hdr.nt, pick_hdr.nr, pick_hdr.k) - 1'b1;
  end

  assign o_reserve                = reserve_next_r;
  assign o_reserve_cols           = reserve_cols_r;
  assign buf_reserve[SECOND]      = reserve_second_r;
  assign buf_reserve_cols[SECOND] = reserve_cols_r;

  assign release_cols[FIRST]      = last_read && !cur_buf_r;
  assign release_cols[SECOND]     = last_read && cur_buf_r;

  // The pivot is read first and takes label k, and column k moves to the
  // pivot's place.
  logic [LABEL_W-1:0] label_k;
  logic [LABEL_W-1:0] out_label;
  logic [LABEL_W-1:0] src_label;

  assign label_k = LABEL_W'(cur_r.k);
  assign out_label = label_k + count_r;
  assign src_label = count_r == '0 ? cur_r.pivot : (out_label == cur_r.pivot ? label_k : out_label);
  assign rd_addr = cur_r.base + COL_ADDR_W'(src_label - label_k);

  assign rd_en[FIRST] = busy_r && !cur_buf_r;
  assign rd_en[SECOND] = busy_r && cur_buf_r;

  // COLUMN READ
  // The buffers register the request, so the data comes two cycles after it.
  logic                     req_valid_r;
  logic                     req_buf_r;
  jsd_qrd_side_t            req_side_r;
  logic                     rd_valid_r;
  logic                     rd_buf_r;
  jsd_qrd_side_t            rd_side_r;
  jsd_qrd_side_t            rd_side;
  jsd_qrd_cval_t [ROWS-1:0] rd_col;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      rd_valid_r  <= 1'b0;
    end else begin
      req_valid_r <= busy_r;
      rd_valid_r  <= req_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    req_buf_r         <= cur_buf_r;
    req_side_r.tag    <= cur_r.tag;
    req_side_r.nt     <= cur_r.nt;
    req_side_r.nr     <= cur_r.nr;
    req_side_r.big    <= cur_r.big;
    req_side_r.k      <= cur_r.k;
    req_side_r.label  <= out_label;
    req_side_r.pivot  <= count_r == '0;
    req_side_r.last   <= last_read;
    req_side_r.norm   <= '0;
    req_side_r.stream <= '0;
    rd_buf_r          <= req_buf_r;
    rd_side_r         <= req_side_r;
  end

  always_comb begin
    rd_side        = rd_side_r;
    rd_side.norm   = rd_norm[rd_buf_r];
    rd_side.stream = rd_stream[rd_buf_r];
    rd_col         = rd_data[rd_buf_r];
  end

  // LAYERS
  logic                     layer_valid[LEVELS+2];
  logic                     layer_pivot[LEVELS+2];
  logic          [NT_W-1:0] layer_rows [LEVELS+2];
  jsd_qrd_cval_t [ROWS-1:0] layer_col  [LEVELS+2];

  assign layer_valid[0] = rd_valid_r;
  assign layer_pivot[0] = rd_side.pivot;
  assign layer_rows[0]  = rd_side.nr - NT_W'(rd_side.k);
  assign layer_col[0]   = rd_col;

  for (genvar level = 0; level <= LEVELS; level++) begin : g_layer
    jsd_qrd_layer #(
        .ROWS  (ROWS),
        .STRIDE(level == 0 ? 0 : 1 << (level - 1))
    ) u_layer (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(layer_valid[level]),
        .i_pivot(layer_pivot[level]),
        .i_rows (layer_rows[level]),
        .i_col  (layer_col[level]),
        .o_valid(layer_valid[level+1]),
        .o_pivot(layer_pivot[level+1]),
        .o_rows (layer_rows[level+1]),
        .o_col  (layer_col[level+1])
    );
  end

  // SIDEBAND DELAY
  jsd_qrd_side_t done_side;

  jsd_qrd_delay #(
      .WIDTH($bits(jsd_qrd_side_t)),
      .DELAY(LAYER_LATENCY)
  ) u_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (rd_side),
      .o_data (done_side)
  );

  // PEEL ROW K
  jsd_qrd_cval_t [   ROWS-1:0] done_col;
  logic                        done_valid;
  logic                        done_left;
  jsd_rval_t                   rounded;
  logic signed   [TRUNC_W-1:0] trunc_re;
  logic signed   [TRUNC_W-1:0] trunc_im;

  assign done_valid = layer_valid[LEVELS+1];
  assign done_col   = layer_col[LEVELS+1];
  assign done_left  = done_side.label < done_side.nt;

  function automatic logic signed [R_W-1:0] round_sat(logic signed [WORK_W-1:0] value, int shift);
    logic signed [WORK_W:0] sum;
    logic signed [WORK_W:0] shifted;
    sum = (WORK_W + 1)'(value) + ((WORK_W + 1)'(1) <<< (shift - 1));
    shifted = sum >>> shift;
    if (shifted > (WORK_W + 1)'(R_MAX)) begin
      return R_MAX;
    end
    if (shifted < -(WORK_W + 1)'(R_MAX) - 1) begin
      return -R_MAX - 1'b1;
    end
    return R_W'(shifted);
  endfunction

  assign rounded.re = round_sat(done_col[0].re, done_left ? R_ROUND : QH_ROUND);
  assign rounded.im = round_sat(done_col[0].im, done_left ? R_ROUND : QH_ROUND);
  assign trunc_re   = TRUNC_W'(done_col[0].re >>> NORM_SHIFT);
  assign trunc_im   = TRUNC_W'(done_col[0].im >>> NORM_SHIFT);

  logic                          peel_valid_r;
  jsd_qrd_side_t                 peel_side_r;
  jsd_rval_t                     peel_value_r;
  logic          [   NORM_W-1:0] peel_sq_re_r;
  logic          [   NORM_W-1:0] peel_sq_im_r;
  jsd_qrd_cval_t [REST_ROWS-1:0] peel_rest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peel_valid_r <= 1'b0;
    end else begin
      peel_valid_r <= done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    peel_side_r  <= done_side;
    peel_value_r <= rounded;
    peel_sq_re_r <= NORM_W'(trunc_re) * NORM_W'(trunc_re);
    peel_sq_im_r <= NORM_W'(trunc_im) * NORM_W'(trunc_im);
    peel_rest_r  <= done_col[ROWS-1:1];
  end

  // ROW ACCUMULATOR
  jsd_qrd_row_t row_r;
  jsd_qrd_row_t row_nxt;
  logic         peel_left;
  logic         peel_final;

  assign peel_left  = peel_side_r.label < peel_side_r.nt;
  assign peel_final = !goes_on(peel_side_r.nt, peel_side_r.k);

  always_comb begin
    row_nxt = row_r;
    if (peel_side_r.pivot) begin
      row_nxt                          = '0;
      row_nxt.r[peel_side_r.stream].re = peel_value_r.re;
      row_nxt.perm                     = peel_side_r.stream;
      row_nxt.singular                 = peel_value_r.re < R_W'(SINGULAR_LIMIT);
    end else if (peel_left) begin
      row_nxt.r[peel_side_r.stream] = peel_value_r;
    end else begin
      row_nxt.qh[LEVEL_W'(peel_side_r.label-peel_side_r.nt)] = peel_value_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (peel_valid_r) begin
      row_r <= row_nxt;
    end
  end

  // Row k goes to the store of this step's buffer that held step k.
  assign o_row_valid  = peel_valid_r && peel_side_r.last;
  assign o_row_final  = peel_final;
  assign o_row_second = peel_side_r.big && peel_side_r.k[0];
  assign o_row_tag    = peel_side_r.tag;
  assign o_row        = row_nxt;

  // RECIPROCAL
  logic [TAG_W:0] recip_key;

  jsd_qrd_recip #(
      .TAG_WIDTH(TAG_W + 1)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(peel_valid_r && peel_side_r.pivot),
      .i_tag  ({o_row_second, peel_side_r.tag}),
      .i_final(peel_final),
      .i_diag (peel_value_r.re[R_W-2:0]),
      .o_valid(o_recip_valid),
      .o_tag  (recip_key),
      .o_final(o_recip_final),
      .o_recip(o_recip)
  );

  assign o_recip_second = recip_key[TAG_W];
  assign o_recip_tag    = recip_key[TAG_W-1:0];

  // SQUARE SUM AND DOWNDATE
  // norm - re^2 - im^2 is formed as norm + ~re^2 + ~im^2 + 2 in one level of
  // full adders and a carry-select add of 8-bit blocks. Written as
  // operators, the two adds became ripple carry chains with little margin
  // in the full build.
  localparam int DOWN_W = NORM_W + 2;
  localparam int BLOCK_W = 8;
  localparam int BLOCKS = (DOWN_W + BLOCK_W - 1) / BLOCK_W;

  typedef logic [DOWN_W-1:0] down_t;
  typedef down_t [1:0] pair_t;  // sum and carry

  // The one of the carry row and the carry into the lowest block make the
  // +2.
  function automatic pair_t downdate_terms(logic [NORM_W-1:0] norm, logic [NORM_W-1:0] square_re,
                                           logic [NORM_W-1:0] square_im);
    down_t x;
    down_t y;
    down_t z;
    pair_t out;
    x = DOWN_W'(norm);
    y = ~DOWN_W'(square_re);
    z = ~DOWN_W'(square_im);
    out[0] = x ^ y ^ z;
    out[1] = ((x & y) | (x & z) | (y & z)) << 1;
    out[1][0] = 1'b1;
    return out;
  endfunction

  pair_t              operands;
  logic  [BLOCKS-1:0] carry;  // into each block
  down_t              downdate;

  assign operands = downdate_terms(peel_side_r.norm, peel_sq_re_r, peel_sq_im_r);
  assign carry[0] = 1'b1;

  // Every block above the lowest is formed for both carries in and chosen
  // by the carry out of the block below. Both results and both carries of
  // a block are kept, because synthesis otherwise folds the choice back
  // into one carry chain wherever its own estimate leaves time.
  for (genvar k = 0; k < BLOCKS; k++) begin : g_block
    localparam int LOW = k * BLOCK_W;
    localparam int WIDTH = DOWN_W - LOW < BLOCK_W ? DOWN_W - LOW : BLOCK_W;
    localparam int CARRIES = k == 0 ? 1 : 2;  // the lowest block has one carry in

    (* keep *)logic [CARRIES-1:0][WIDTH-1:0] part;  // by carry in
    logic [CARRIES-1:0][WIDTH-1:0] chain;  // carry into each bit

    always_comb begin
      logic [WIDTH-1:0] x;
      logic [WIDTH-1:0] y;
      x = operands[0][LOW+:WIDTH];
      y = operands[1][LOW+:WIDTH];
      for (int c = 0; c < CARRIES; c++) begin
        chain[c][0] = k == 0 ? carry[0] : c != 0;
        for (int i = 0; i < WIDTH; i++) begin
          part[c][i] = x[i] ^ y[i] ^ chain[c][i];
          if (i < WIDTH - 1) begin
            chain[c][i+1] = (x[i] & y[i]) | ((x[i] | y[i]) & chain[c][i]);
          end
        end
      end
    end

    if (k == 0) begin : g_low
      assign downdate[LOW+:WIDTH] = part[0];
    end else begin : g_upper
      assign downdate[LOW+:WIDTH] = carry[k] ? part[1] : part[0];
    end

    if (k < BLOCKS - 1) begin : g_carry
      (* keep *) logic [CARRIES-1:0] carry_out;  // by carry in

      always_comb begin
        logic x;
        logic y;
        x = operands[0][LOW+WIDTH-1];
        y = operands[1][LOW+WIDTH-1];
        for (int c = 0; c < CARRIES; c++) begin
          carry_out[c] = (x & y) | ((x | y) & chain[c][WIDTH-1]);
        end
      end

      if (k == 0) begin : g_low_carry
        assign carry[k+1] = carry_out[0];
      end else begin : g_upper_carry
        assign carry[k+1] = carry[k] ? carry_out[1] : carry_out[0];
      end
    end
  end

  logic                          sum_valid_r;
  jsd_qrd_side_t                 sum_side_r;
  logic signed   [   DOWN_W-1:0] downdate_r;
  jsd_qrd_cval_t [REST_ROWS-1:0] sum_rest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= peel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_side_r <= peel_side_r;
    downdate_r <= downdate;
    sum_rest_r <= peel_rest_r;
  end

  // CLAMP AT ZERO
  logic                          down_valid_r;
  jsd_qrd_side_t                 down_side_r;
  jsd_qrd_cval_t [REST_ROWS-1:0] down_rest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_valid_r <= 1'b0;
    end else begin
      down_valid_r <= sum_valid_r;
    end
  end

  logic unused_down_last;
  assign unused_down_last = down_side_r.last;

  always_ff @(posedge i_clk) begin
    down_side_r      <= sum_side_r;
    down_side_r.norm <= downdate_r < 0 ? '0 : NORM_W'(downdate_r);
    down_rest_r      <= sum_rest_r;
  end

  // PIVOT OF THE NEXT STEP
  logic                        next_live;
  logic                        next_own;
  logic                        cand_first;
  logic                        cand_left;
  logic                        cand_wins;
  logic                        out_valid;
  logic         [  NORM_W-1:0] min_norm_r;
  logic         [STREAM_W-1:0] min_stream_r;
  logic         [ LABEL_W-1:0] min_label_r;
  jsd_qrd_hdr_t                out_hdr;

  assign next_live = goes_on(down_side_r.nt, down_side_r.k);
  assign next_own = to_second(down_side_r.big, down_side_r.k[0]);
  assign cand_first = down_side_r.label == LABEL_W'(down_side_r.k) + 1'b1;
  assign cand_left = down_side_r.label < down_side_r.nt && !down_side_r.pivot;
  assign cand_wins  = cand_first || down_side_r.norm < min_norm_r
      || (down_side_r.norm == min_norm_r && down_side_r.stream < min_stream_r);
  assign out_valid = down_valid_r && next_live && !down_side_r.pivot;

  always_ff @(posedge i_clk) begin
    if (down_valid_r && cand_left && cand_wins) begin
      min_norm_r   <= down_side_r.norm;
      min_stream_r <= down_side_r.stream;
      min_label_r  <= down_side_r.label;
    end
  end

  always_comb begin
    out_hdr       = '0;
    out_hdr.tag   = down_side_r.tag;
    out_hdr.nt    = down_side_r.nt;
    out_hdr.nr    = down_side_r.nr;
    out_hdr.big   = down_side_r.big;
    out_hdr.k     = down_side_r.k + 1'b1;
    out_hdr.pivot = cand_wins ? down_side_r.label : min_label_r;
  end

  // OUTPUT TO THE SECOND BUFFER
  assign buf_col_valid[SECOND] = out_valid && next_own;
  assign buf_col_first[SECOND] = cand_first;
  assign second_wr_data = down_rest_r;
  assign buf_col_norm[SECOND] = down_side_r.norm;
  assign buf_col_stream[SECOND] = down_side_r.stream;
  assign buf_hdr_valid[SECOND]  = buf_col_valid[SECOND] && down_side_r.label == down_side_r.nt - 1'b1;
  assign buf_hdr[SECOND] = out_hdr;

  // OUTPUT TO THE NEXT STEP
  assign o_col_valid = out_valid && !next_own;
  assign o_col_first = cand_first;
  assign o_col_norm = down_side_r.norm;
  assign o_col_stream = down_side_r.stream;
  assign o_hdr_valid = o_col_valid && down_side_r.label == down_side_r.nt - 1'b1;
  assign o_hdr = out_hdr;

  if (HAS_NEXT) begin : g_next_data
    assign o_col_data = down_rest_r[NEXT_ROWS-1:0];
  end else begin : g_no_next
    logic unused_next;
    assign unused_next = ^{i_next_free_cols, i_next_free_hdrs};
    assign o_col_data  = '0;
  end

  // ASSERTIONS
  a_second_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop[FIRST] |-> !can_start[SECOND]);

  a_step_here :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> int'(pick_hdr.k) == (pick_hdr.big ? 2 * P + int'(pick) : P)
      && pick_hdr.big == is_large(
      pick_hdr.nt, pick_hdr.nr
  ));

  a_pivot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> pick_hdr.pivot >= LABEL_W'(pick_hdr.k) && pick_hdr.pivot < pick_hdr.nt);

  a_rows_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> int'(pick_hdr.nr) - int'(pick_hdr.k) <= ROWS);

  a_diagonal_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      peel_valid_r && peel_side_r.pivot |-> !peel_value_r.re[R_W-1]);

  a_sideband_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid |-> layer_pivot[LEVELS+1] == done_side.pivot);

  if (HAS_NEXT) begin : g_next_check
    // The row above the next step's lanes is outside every matrix sent on.
    a_next_rows_fit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_col_valid |-> down_rest_r[REST_ROWS-1:NEXT_ROWS] == '0);
  end else begin : g_last_check
    a_nothing_sent_on :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_col_valid && !o_reserve);
  end

endmodule
