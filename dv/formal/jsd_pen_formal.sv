// Proof harness of the pair enumerator at two contexts and two levels.
module jsd_pen_formal
  import jsd_pkg::*;
#(
  parameter int unsigned CODE_MIN = 1,
  parameter int unsigned CODE_MAX = 2
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_clear_valid,
  input logic                   i_clear_ctx,
  input logic                   i_enter_valid,
  input logic                   i_enter_ctx,
  input logic                   i_enter_level,
  input logic [QAM_W-1:0]       i_enter_code,
  input logic                   i_visit,
  input logic                   i_sel_ctx,
  input logic                   i_sel_level,
  input logic                   i_remove,
  input logic                   i_slice,
  input logic [1:0][PAM_W-1:0]  i_p0,
  input logic [1:0]             i_up
);

  logic [CTX_W-1:0]               clear_ctx;
  logic [CTX_W-1:0]               enter_ctx;
  logic [LEVEL_W-1:0]             enter_level;
  logic [CTX_W-1:0]               sel_ctx;
  logic [LEVEL_W-1:0]             sel_level;
  logic [PAM_W-1:0]               sel_rank_i;
  logic [PAM_W-1:0]               sel_rank_q;
  logic                           sel_found;
  logic                           upd_valid;
  logic [NUM_CTX-1:0][NT_MAX-1:0] left;

  assign clear_ctx   = CTX_W'(i_clear_ctx);
  assign enter_ctx   = CTX_W'(i_enter_ctx);
  assign enter_level = LEVEL_W'(i_enter_level);
  assign sel_ctx     = CTX_W'(i_sel_ctx);
  assign sel_level   = LEVEL_W'(i_sel_level);

  // The engine applies the outcome of a visit before the next selection of
  // the same context, so the outcome is given here in the selection cycle.
  assign upd_valid = i_visit && left[sel_ctx][sel_level];

  // ENVIRONMENT
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    assume (i_enter_code >= QAM_W'(CODE_MIN) && i_enter_code <= QAM_W'(CODE_MAX));
    assume (!(upd_valid && i_enter_valid && i_enter_ctx == i_sel_ctx && i_enter_level == i_sel_level));
  end

  jsd_pen u_pen (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear_valid (i_clear_valid),
    .i_clear_ctx   (clear_ctx),
    .i_enter_valid (i_enter_valid),
    .i_enter_ctx   (enter_ctx),
    .i_enter_level (enter_level),
    .i_enter_code  (i_enter_code),
    .i_sel_ctx     (sel_ctx),
    .i_sel_level   (sel_level),
    .o_sel_rank_i  (sel_rank_i),
    .o_sel_rank_q  (sel_rank_q),
    .o_sel_pam_i   (),
    .o_sel_pam_q   (),
    .o_sel_found   (sel_found),
    .i_upd_valid   (upd_valid),
    .i_upd_ctx     (sel_ctx),
    .i_upd_level   (sel_level),
    .i_upd_rank_i  (sel_rank_i),
    .i_upd_rank_q  (sel_rank_q),
    .i_upd_remove  (i_remove),
    .i_upd_slice   (i_slice),
    .i_upd_p0      (i_p0),
    .i_upd_up      (i_up),
    .o_left        (left)
  );

  jsd_pen_check #(
    .CONTEXTS (2),
    .LEVELS   (2),
    .GRID     (1 << CODE_MAX)
  ) u_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear_valid (i_clear_valid),
    .i_clear_ctx   (clear_ctx),
    .i_enter_valid (i_enter_valid),
    .i_enter_ctx   (enter_ctx),
    .i_enter_level (enter_level),
    .i_enter_code  (i_enter_code),
    .i_sel_ctx     (sel_ctx),
    .i_sel_level   (sel_level),
    .o_sel_rank_i  (sel_rank_i),
    .o_sel_rank_q  (sel_rank_q),
    .o_sel_found   (sel_found),
    .i_upd_valid   (upd_valid),
    .i_upd_ctx     (sel_ctx),
    .i_upd_level   (sel_level),
    .i_upd_rank_i  (sel_rank_i),
    .i_upd_rank_q  (sel_rank_q),
    .i_upd_remove  (i_remove),
    .o_left        (left)
  );

endmodule
