// Load register, vector slots, their prefetch for S1 and the off-diagonal R of one engine.
module jsd_eng_load
  import jsd_pkg::*;
#(
    parameter  int unsigned ENGINE_ID = 0,
    localparam int unsigned WORD_ROWS = NT_MAX - 1  // rows of an R word
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOAD BUS
    input logic      i_load_valid,
    input jsd_load_t i_load,

    // LOAD REGISTER
    output logic             o_load_hit,
    output logic [CTX_W-1:0] o_load_ctx,
    output logic             o_load_first,
    output logic             o_load_last,

    // VECTOR SLOTS
    output jsd_load_hdr_t [NUM_CTX-1:0]                        o_hdr,
    output logic          [NUM_CTX-1:0][NT_MAX-1:0][QAM_W-1:0] o_code,
    output jsd_recip_t    [NUM_CTX-1:0][NT_MAX-1:0]            o_recip,
    output jsd_yval_t     [NUM_CTX-1:0][NT_MAX-1:0]            o_ybar,

    // PREFETCH OF THE CONTEXT IN S4
    input  logic [   CTX_W-1:0]               i_pre_ctx,
    output logic [    NT_W-1:0]               o_pre_nt,           // in the cycle of S4
    output logic [    NT_W-1:0]               o_pre_nt_r,
    output logic [   JOB_W-1:0]               o_pre_job_r,
    output logic                              o_pre_unbounded_r,
    output logic [BUDGET_W-1:0]               o_pre_budget_r,
    output logic                              o_pre_hard_r,
    output logic                              o_pre_lookahead_r,
    output logic [  NT_MAX-1:0][ LEVEL_W-1:0] o_pre_perm_r,
    output logic [  NT_MAX-1:0][   QAM_W-1:0] o_pre_code_r,
    output logic [  NT_MAX-1:0][     R_W-1:0] o_pre_diag_r,
    output logic [  NT_MAX-1:0][METRIC_W-1:0] o_pre_shift_r,

    // OFF-DIAGONAL R
    input  logic                                         i_r_rd_en,
    input  logic      [CTX_W+LEVEL_W-2:0]                i_r_rd_addr,
    output jsd_rval_t [              1:0][WORD_ROWS-1:0] o_r_rd_data   // [odd column][row]
);

  localparam int unsigned STAGE_ROWS = NT_MAX - 2;  // rows that a later beat still needs

  typedef jsd_rval_t [1:0][WORD_ROWS-1:0] r_word_t;

  // VECTOR SLOTS
  jsd_load_hdr_t [NUM_CTX-1:0]                           hdr_r;
  logic          [NUM_CTX-1:0][NT_MAX-1:0][   QAM_W-1:0] code_r;
  jsd_recip_t    [NUM_CTX-1:0][NT_MAX-1:0]               recip_r;
  jsd_yval_t     [NUM_CTX-1:0][NT_MAX-1:0]               ybar_r;
  logic          [NUM_CTX-1:0][NT_MAX-1:0][METRIC_W-1:0] diag_shift_r;  // c L, a shift of c
  logic          [NUM_CTX-1:0][NT_MAX-1:0][     R_W-1:0] diag_r;  // real diagonal of R

  assign o_hdr   = hdr_r;
  assign o_code  = code_r;
  assign o_recip = recip_r;
  assign o_ybar  = ybar_r;

  // LOAD REGISTER

  // The bus reaches every engine from one driver, so each engine takes a
  // beat into its own flops before any use.
  logic                      load_hit_r;
  logic          [CTX_W-1:0] load_ctx_r;
  logic          [      1:0] load_pair_r;
  logic                      load_first_r;
  logic                      load_last_r;
  jsd_load_hdr_t             load_hdr_r;
  jsd_level_t    [      1:0] load_level_r;
  logic                      load_take;

  assign load_take = i_load_valid && i_load.engine == ENG_W'(ENGINE_ID);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_hit_r <= 1'b0;
    end else begin
      load_hit_r <= load_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_take) begin
      load_ctx_r   <= i_load.ctx;
      load_pair_r  <= i_load.pair;
      load_first_r <= i_load.first;
      load_last_r  <= i_load.last;
      load_hdr_r   <= i_load.hdr;
      load_level_r <= i_load.level;
    end
  end

  logic             load_hit;
  logic [CTX_W-1:0] load_ctx;

  assign load_hit     = load_hit_r;
  assign load_ctx     = load_ctx_r;
  assign o_load_hit   = load_hit_r;
  assign o_load_ctx   = load_ctx_r;
  assign o_load_first = load_first_r;
  assign o_load_last  = load_last_r;

  // VECTOR SLOT WRITES
  logic [1:0][     R_W-1:0] load_diag;
  logic [1:0][METRIC_W-1:0] load_shift;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      load_diag[h]  = load_level_r[h].r[{load_pair_r, 1'(h)}].re;
      load_shift[h] = {{(METRIC_W - R_W) {1'b0}}, load_diag[h]} << load_level_r[h].qam;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_hit) begin
      if (load_first_r) begin
        hdr_r[load_ctx] <= load_hdr_r;
      end
      for (int unsigned h = 0; h < 2; h++) begin
        code_r[load_ctx][{load_pair_r, 1'(h)}] <= load_level_r[h].qam;
        recip_r[load_ctx][{load_pair_r, 1'(h)}] <= load_level_r[h].recip;
        ybar_r[load_ctx][{load_pair_r, 1'(h)}] <= load_level_r[h].ybar;
        diag_r[load_ctx][{load_pair_r, 1'(h)}] <= load_diag[h];
        diag_shift_r[load_ctx][{load_pair_r, 1'(h)}] <= load_shift[h];
      end
    end
  end

  // PREFETCH FOR S1

  // S1 reads nothing through a context mux of its own. The slot of the
  // context in S4 is copied in the cycle before its turn, with a load beat
  // of that cycle into the slot taken in.
  logic                              loading;
  logic                              header;

  logic [    NT_W-1:0]               pre_nt;
  logic [    NT_W-1:0]               pre_nt_r;
  logic [   JOB_W-1:0]               pre_job_r;
  logic                              pre_unbounded_r;
  logic [BUDGET_W-1:0]               pre_budget_r;
  logic                              pre_hard_r;
  logic                              pre_lookahead_r;
  logic [  NT_MAX-1:0][ LEVEL_W-1:0] pre_perm_r;
  logic [  NT_MAX-1:0][   QAM_W-1:0] pre_code_r;
  logic [  NT_MAX-1:0][     R_W-1:0] pre_diag_r;
  logic [  NT_MAX-1:0][METRIC_W-1:0] pre_shift_r;

  assign loading = load_hit && load_ctx == i_pre_ctx;
  assign header  = loading && load_first_r;
  assign pre_nt  = header ? load_hdr_r.nt : hdr_r[i_pre_ctx].nt;

  always_ff @(posedge i_clk) begin
    pre_nt_r        <= pre_nt;
    pre_job_r       <= header ? load_hdr_r.job : hdr_r[i_pre_ctx].job;
    pre_unbounded_r <= header ? load_hdr_r.unbounded : hdr_r[i_pre_ctx].unbounded;
    pre_budget_r    <= header ? load_hdr_r.budget : hdr_r[i_pre_ctx].budget;
    pre_hard_r      <= header ? load_hdr_r.out_hard : hdr_r[i_pre_ctx].out_hard;
    pre_lookahead_r <= header ? load_hdr_r.lookahead : hdr_r[i_pre_ctx].lookahead;
    pre_perm_r      <= header ? load_hdr_r.perm : hdr_r[i_pre_ctx].perm;
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      if (loading && load_pair_r == 2'(k / 2)) begin
        pre_code_r[k]  <= load_level_r[k%2].qam;
        pre_diag_r[k]  <= load_diag[k%2];
        pre_shift_r[k] <= load_shift[k%2];
      end else begin
        pre_code_r[k]  <= code_r[i_pre_ctx][k];
        pre_diag_r[k]  <= diag_r[i_pre_ctx][k];
        pre_shift_r[k] <= diag_shift_r[i_pre_ctx][k];
      end
    end
  end

  assign o_pre_nt          = pre_nt;
  assign o_pre_nt_r        = pre_nt_r;
  assign o_pre_job_r       = pre_job_r;
  assign o_pre_unbounded_r = pre_unbounded_r;
  assign o_pre_budget_r    = pre_budget_r;
  assign o_pre_hard_r      = pre_hard_r;
  assign o_pre_lookahead_r = pre_lookahead_r;
  assign o_pre_perm_r      = pre_perm_r;
  assign o_pre_code_r      = pre_code_r;
  assign o_pre_diag_r      = pre_diag_r;
  assign o_pre_shift_r     = pre_shift_r;

  // OFF-DIAGONAL R

  // A word holds columns 2q and 2q+1, which the beat of pair q completes, so
  // every beat is one write although the bus brings rows. Rows of earlier
  // beats are staged once per engine, since beats of two vectors never mix.
  jsd_rval_t [STAGE_ROWS-1:0][NT_MAX-1:0] r_stage_r;  // [row][column]
  r_word_t                                r_wr_data;

  for (genvar row = 0; row < STAGE_ROWS; row++) begin : g_stage_row
    for (genvar col = 0; col < NT_MAX; col++) begin : g_stage_col
      if (col >= (row / 2) * 2 + 2) begin : g_kept
        always_ff @(posedge i_clk) begin
          if (load_hit && load_pair_r == 2'(row / 2)) begin
            r_stage_r[row][col] <= load_level_r[row%2].r[col];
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
      for (int unsigned row = 0; row < STAGE_ROWS; row++) begin
        if (row < 2 * int'(load_pair_r)) begin
          r_wr_data[h][row] = r_stage_r[row][{load_pair_r, 1'(h)}];
        end
      end
    end
    r_wr_data[1][{load_pair_r, 1'b0}] = load_level_r[0].r[{load_pair_r, 1'b1}];
  end

  jsd_ram_2p #(
      .DEPTH(NUM_CTX * NT_MAX / 2),
      .WIDTH($bits(r_word_t))
  ) u_r (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_r_rd_en),
      .i_rd_addr(i_r_rd_addr),
      .o_rd_data(o_r_rd_data),
      .i_wr_en  (load_hit),
      .i_wr_addr({load_ctx, load_pair_r}),
      .i_wr_data(r_wr_data)
  );

  // ASSERTIONS

  // Rows at or past nt are don't-care on the load bus.
  logic [NT_W-1:0] load_nt;

  assign load_nt = load_first_r ? load_hdr_r.nt : hdr_r[load_ctx].nt;

  for (genvar h = 0; h < 2; h++) begin : g_diag_sign
    a_diag_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (load_hit && NT_W'({load_pair_r, 1'(h)}) < load_nt) |-> !load_diag[h][R_W-1]);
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
      load_open_r <= !load_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_hit) begin
      load_open_ctx_r  <= load_ctx;
      load_open_pair_r <= load_pair_r;
    end
  end

  a_load_first_pair_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_hit && load_first_r) |-> load_pair_r == '0 && !load_open_r);

  a_load_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_hit && !load_first_r) |-> load_open_r && load_ctx == load_open_ctx_r
      && load_pair_r == load_open_pair_r + 1'b1);

endmodule
