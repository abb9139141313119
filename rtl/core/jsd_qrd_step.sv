// One column step of the sorted QR: pivot, phase rotation, rotation tree, downdate.
module jsd_qrd_step
  import jsd_pkg::*;
  import jsd_qrd_pkg::*;
#(
    parameter  int K         = 0,
    localparam int ROWS      = NR_MAX - K,
    localparam int NEXT_ROWS = ROWS > 1 ? ROWS - 1 : 1,
    localparam bit HAS_NEXT  = K < NT_MAX - 1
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
    output logic          [      TAG_W-1:0] o_row_tag,
    output jsd_qrd_row_t                    o_row,
    output logic                            o_recip_valid,
    output logic                            o_recip_final,
    output logic          [      TAG_W-1:0] o_recip_tag,
    output jsd_recip_t                      o_recip
);

  localparam int LEVELS = $clog2(ROWS);
  localparam int PHASE_LATENCY = ITER_STAGES + 3;
  localparam int TREE_LATENCY = ITER_STAGES + 2;
  localparam int LAYER_LATENCY = PHASE_LATENCY + LEVELS * TREE_LATENCY;
  localparam int DATA_W = ROWS * $bits(jsd_qrd_cval_t);
  localparam int TRUNC_W = WORK_W - NORM_SHIFT;
  localparam int BUF_W = DATA_W + NORM_W + STREAM_W;
  localparam int HDR_W = $bits(jsd_qrd_hdr_t);
  localparam logic [LABEL_W-1:0] LABEL_K = LABEL_W'(K);
  localparam logic signed [R_W-1:0] R_MAX = {1'b0, {(R_W - 1) {1'b1}}};

  typedef struct packed {
    logic [STREAM_W-1:0]      stream;
    logic [NORM_W-1:0]        norm;
    jsd_qrd_cval_t [ROWS-1:0] data;
  } word_t;

  // COLUMN BUFFER WRITE
  logic  [COL_ADDR_W-1:0] wr_ptr_r;
  logic  [COL_ADDR_W-1:0] base_r;
  logic  [COL_ADDR_W-1:0] base;
  word_t                  wr_word;

  assign base = i_col_first ? wr_ptr_r : base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      base_r   <= '0;
    end else if (i_col_valid) begin
      wr_ptr_r <= wr_ptr_r + 1'b1;
      base_r   <= base;
    end
  end

  assign wr_word.stream = i_col_stream;
  assign wr_word.norm   = i_col_norm;
  assign wr_word.data   = i_col_data;

  // HEADER QUEUE
  jsd_qrd_hdr_t                   hdr_push;
  jsd_qrd_hdr_t                   hdr_head;
  logic                           hdr_push_ready;
  logic                           hdr_valid;
  logic                           hdr_pop;
  logic         [HDR_COUNT_W-1:0] hdr_count;

  always_comb begin
    hdr_push      = i_hdr;
    hdr_push.base = base;
  end

  jsd_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_hdr_valid),
      .o_push_ready(hdr_push_ready),
      .i_push_data (hdr_push),
      .o_pop_valid (hdr_valid),
      .i_pop_ready (hdr_pop),
      .o_pop_data  (hdr_head),
      .o_count     (hdr_count)
  );

  // ISSUE
  jsd_qrd_hdr_t               cur_r;
  logic                       busy_r;
  logic         [LABEL_W-1:0] count_r;
  logic         [LABEL_W-1:0] cur_last_r;  // index of the last column
  logic         [  LABEL_W:0] head_cols;
  logic                       need_next;
  logic                       can_start;
  logic                       last_read;
  logic                       start;

  assign head_cols = (LABEL_W + 1)'(hdr_head.nt) + (LABEL_W + 1)'(hdr_head.nr) - (LABEL_W + 1)'(K);
  assign need_next = HAS_NEXT && (int'(hdr_head.nt) > K + 1);
  assign can_start = hdr_valid
      && (!need_next || (int'(i_next_free_cols) >= int'(head_cols) - 1 && i_next_free_hdrs != '0));
  assign last_read = busy_r && count_r == cur_last_r;
  assign start = can_start && (!busy_r || last_read);
  assign hdr_pop = start;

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
      cur_r      <= hdr_head;
      cur_last_r <= LABEL_W'(head_cols - 1'b1);
      count_r    <= '0;
    end else if (busy_r) begin
      count_r <= count_r + 1'b1;
    end
  end

  assign o_reserve      = start && need_next;
  assign o_reserve_cols = head_cols - 1'b1;

  // The pivot is read first and takes label K, and column K moves to the
  // pivot's place.
  logic [LABEL_W-1:0]    out_label;
  logic [LABEL_W-1:0]    src_label;
  logic [COL_ADDR_W-1:0] rd_addr;

  assign out_label = LABEL_K + count_r;
  assign src_label = count_r == '0 ? cur_r.pivot : (out_label == cur_r.pivot ? LABEL_K : out_label);
  assign rd_addr = cur_r.base + COL_ADDR_W'(src_label - LABEL_K);

  // CREDITS
  logic [    COUNT_W-1:0] free_cols_r;
  logic [HDR_COUNT_W-1:0] free_hdrs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cols_r <= COUNT_W'(COL_DEPTH);
      free_hdrs_r <= HDR_COUNT_W'(HDR_DEPTH);
    end else begin
      free_cols_r <= free_cols_r - (i_reserve ? COUNT_W'(i_reserve_cols) : '0)
          + (last_read ? COUNT_W'(cur_last_r) + 1'b1 : '0);
      free_hdrs_r <= free_hdrs_r - HDR_COUNT_W'(i_reserve) + HDR_COUNT_W'(hdr_pop);
    end
  end

  assign o_free_cols = free_cols_r;
  assign o_free_hdrs = free_hdrs_r;

  // COLUMN BUFFER READ
  word_t         rd_word;
  logic          rd_valid_r;
  jsd_qrd_side_t rd_side_r;
  jsd_qrd_side_t rd_side;

  jsd_ram_2p #(
      .DEPTH(COL_DEPTH),
      .WIDTH(BUF_W)
  ) u_col_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (busy_r),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_word),
      .i_wr_en  (i_col_valid),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_side_r.tag    <= cur_r.tag;
    rd_side_r.nt     <= cur_r.nt;
    rd_side_r.nr     <= cur_r.nr;
    rd_side_r.label  <= out_label;
    rd_side_r.pivot  <= count_r == '0;
    rd_side_r.last   <= last_read;
    rd_side_r.norm   <= '0;
    rd_side_r.stream <= '0;
  end

  always_comb begin
    rd_side        = rd_side_r;
    rd_side.norm   = rd_word.norm;
    rd_side.stream = rd_word.stream;
  end

  // LAYERS
  logic                     layer_valid[LEVELS+2];
  logic                     layer_pivot[LEVELS+2];
  logic          [NT_W-1:0] layer_rows [LEVELS+2];
  jsd_qrd_cval_t [ROWS-1:0] layer_col  [LEVELS+2];

  assign layer_valid[0] = rd_valid_r;
  assign layer_pivot[0] = rd_side.pivot;
  assign layer_rows[0]  = rd_side.nr - NT_W'(K);
  assign layer_col[0]   = rd_word.data;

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
  jsd_qrd_side_t side_r[LAYER_LATENCY];

  always_ff @(posedge i_clk) begin
    side_r[0] <= rd_side;
    for (int s = 1; s < LAYER_LATENCY; s++) begin
      side_r[s] <= side_r[s-1];
    end
  end

  // PEEL ROW K
  jsd_qrd_cval_t [   ROWS-1:0] done_col;
  jsd_qrd_side_t               done_side;
  logic                        done_valid;
  logic                        done_left;
  jsd_rval_t                   rounded;
  logic signed   [TRUNC_W-1:0] trunc_re;
  logic signed   [TRUNC_W-1:0] trunc_im;

  assign done_valid = layer_valid[LEVELS+1];
  assign done_col   = layer_col[LEVELS+1];
  assign done_side  = side_r[LAYER_LATENCY-1];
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
  jsd_qrd_cval_t [NEXT_ROWS-1:0] peel_rest_r;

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
    for (int r = 0; r < NEXT_ROWS; r++) begin
      peel_rest_r[r] <= r + 1 < ROWS ? done_col[(r+1)%ROWS] : '0;
    end
  end

  // ROW ACCUMULATOR
  jsd_qrd_row_t row_r;
  jsd_qrd_row_t row_nxt;
  logic         peel_left;

  assign peel_left = peel_side_r.label < peel_side_r.nt;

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

  assign o_row_valid = peel_valid_r && peel_side_r.last;
  assign o_row_final = int'(peel_side_r.nt) == K + 1;
  assign o_row_tag   = peel_side_r.tag;
  assign o_row       = row_nxt;

  // RECIPROCAL
  jsd_qrd_recip #(
      .TAG_WIDTH(TAG_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(peel_valid_r && peel_side_r.pivot),
      .i_tag  (peel_side_r.tag),
      .i_final(int'(peel_side_r.nt) == K + 1),
      .i_diag (peel_value_r.re[R_W-2:0]),
      .o_valid(o_recip_valid),
      .o_tag  (o_recip_tag),
      .o_final(o_recip_final),
      .o_recip(o_recip)
  );

  // DOWNDATE
  logic signed   [   NORM_W+1:0] downdate;
  logic                          down_valid_r;
  jsd_qrd_side_t                 down_side_r;
  jsd_qrd_cval_t [NEXT_ROWS-1:0] down_rest_r;

  assign downdate = $signed(
      {2'b00, peel_side_r.norm}
  ) - $signed(
      {2'b00, peel_sq_re_r}
  ) - $signed(
      {2'b00, peel_sq_im_r}
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_valid_r <= 1'b0;
    end else begin
      down_valid_r <= peel_valid_r;
    end
  end

  logic unused_down_last;
  assign unused_down_last = down_side_r.last;

  always_ff @(posedge i_clk) begin
    down_side_r      <= peel_side_r;
    down_side_r.norm <= downdate < 0 ? '0 : NORM_W'(downdate);
    down_rest_r      <= peel_rest_r;
  end

  // PIVOT OF THE NEXT STEP
  logic                next_live;
  logic                cand_first;
  logic                cand_left;
  logic                cand_wins;
  logic [  NORM_W-1:0] min_norm_r;
  logic [STREAM_W-1:0] min_stream_r;
  logic [ LABEL_W-1:0] min_label_r;
  logic [ LABEL_W-1:0] pivot_label;

  assign next_live = HAS_NEXT && int'(down_side_r.nt) > K + 1;
  assign cand_first = down_side_r.label == LABEL_K + 1'b1;
  assign cand_left = down_side_r.label < down_side_r.nt && !down_side_r.pivot;
  assign cand_wins  = cand_first || down_side_r.norm < min_norm_r
      || (down_side_r.norm == min_norm_r && down_side_r.stream < min_stream_r);
  assign pivot_label = cand_wins ? down_side_r.label : min_label_r;

  always_ff @(posedge i_clk) begin
    if (down_valid_r && cand_left && cand_wins) begin
      min_norm_r   <= down_side_r.norm;
      min_stream_r <= down_side_r.stream;
      min_label_r  <= down_side_r.label;
    end
  end

  assign o_col_valid  = down_valid_r && next_live && !down_side_r.pivot;
  assign o_col_first  = cand_first;
  assign o_col_data   = down_rest_r;
  assign o_col_norm   = down_side_r.norm;
  assign o_col_stream = down_side_r.stream;

  assign o_hdr_valid  = o_col_valid && down_side_r.label == down_side_r.nt - 1'b1;
  always_comb begin
    o_hdr       = '0;
    o_hdr.tag   = down_side_r.tag;
    o_hdr.nt    = down_side_r.nt;
    o_hdr.nr    = down_side_r.nr;
    o_hdr.pivot = pivot_label;
  end

  // ASSERTIONS
  a_header_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid |-> hdr_push_ready);

  a_header_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(hdr_count) + int'(free_hdrs_r) <= HDR_DEPTH);

  a_column_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_cols_r) <= COL_DEPTH && int'(free_hdrs_r) <= HDR_DEPTH);

  a_reserve_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reserve |-> int'(i_reserve_cols) <= int'(free_cols_r) && free_hdrs_r != '0);

  a_pivot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> int'(hdr_head.pivot) >= K && hdr_head.pivot < hdr_head.nt);

  a_diagonal_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      peel_valid_r && peel_side_r.pivot |-> !peel_value_r.re[R_W-1]);

  a_sideband_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid |-> layer_pivot[LEVELS+1] == done_side.pivot);

endmodule
