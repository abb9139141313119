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
  input logic                   i_visit_ctx,
  input logic                   i_visit_level,
  input logic                   i_sel_ctx,
  input logic                   i_sel_level,
  input logic                   i_remove,
  input logic                   i_probe,
  input logic                   i_probe_over,
  input logic [1:0][PAM_W-1:0]  i_p0,
  input logic [1:0]             i_up
);

  localparam int unsigned STAGES = 3;  // S2 to S4

  typedef struct packed {
    logic                  valid;
    logic                  ctx;
    logic                  level;
    logic [PAM_W-1:0]      rank_i;
    logic [PAM_W-1:0]      rank_q;
    logic                  slice;
    logic                  probe;
    logic [1:0][PAM_W-1:0] p0;
    logic [1:0]            up;
  } turn_t;

  logic [CTX_W-1:0]               clear_ctx;
  logic [CTX_W-1:0]               enter_ctx;
  logic [LEVEL_W-1:0]             enter_level;
  logic [CTX_W-1:0]               sel_ctx;
  logic [LEVEL_W-1:0]             sel_level;
  logic [PAM_W-1:0]               sel_rank_i;
  logic [PAM_W-1:0]               sel_rank_q;
  logic                           sel_found;
  logic                           s1_probe;
  logic                           s1_probe_made;
  logic [1:0][PAM_W-1:0]          s1_probe_pam;
  logic [3:0]                     s4_found;
  logic [3:0][PAM_W-1:0]          s4_rank_i;
  logic [3:0][PAM_W-1:0]          s4_rank_q;
  logic [3:0][PAM_W-1:0]          s4_pam_i;
  logic [3:0][PAM_W-1:0]          s4_pam_q;
  logic [NUM_CTX-1:0][NT_MAX-1:0] left;

  assign clear_ctx   = CTX_W'(i_clear_ctx);
  assign enter_ctx   = CTX_W'(i_enter_ctx);
  assign enter_level = LEVEL_W'(i_enter_level);

  // TURNS
  // A context has one turn in flight, whose outcome comes from S4 three
  // cycles after S1, as in the engine. The visited pair is the selection
  // of its level in S1 and its removal and probe outcome are free.
  turn_t [STAGES-1:0] stage_r;  // [0] S2, [2] S4
  turn_t              s1;
  turn_t              s1_turn;  // with the probe that the enumerator makes
  logic [1:0]         busy;     // context with a turn in S2 to S4
  logic [1:0][1:0]    visited_r;  // level visited since its entry
  logic [1:0][1:0][QAM_W-1:0] code_r;

  always_comb begin
    busy = '0;
    for (int k = 0; k < int'(STAGES); k++) begin
      if (stage_r[k].valid) begin
        busy[stage_r[k].ctx] = 1'b1;
      end
    end
  end

  always_comb begin
    s1.valid  = i_visit && left[i_visit_ctx][i_visit_level] && !busy[i_visit_ctx];
    s1.ctx    = i_visit_ctx;
    s1.level  = i_visit_level;
    s1.rank_i = sel_rank_i;
    s1.rank_q = sel_rank_q;
    s1.slice  = !visited_r[i_visit_ctx][i_visit_level];
    s1.probe  = 1'b0;
    s1.p0     = i_p0;
    s1.up     = i_up;
  end

  always_comb begin
    s1_turn       = s1;
    s1_turn.probe = s1_probe_made;
  end

  assign s1_probe  = i_probe && !s1.slice;
  assign sel_ctx   = CTX_W'(s1.valid ? i_visit_ctx : i_sel_ctx);
  assign sel_level = LEVEL_W'(s1.valid ? i_visit_level : i_sel_level);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r   <= '0;
      visited_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], s1_turn};
      if (s1.valid) begin
        visited_r[s1.ctx][s1.level] <= 1'b1;
      end
      if (i_enter_valid) begin
        visited_r[i_enter_ctx][i_enter_level] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enter_valid) begin
      code_r[i_enter_ctx][i_enter_level] <= i_enter_code;
    end
  end

  // ENVIRONMENT
  logic first_r = 1'b1;
  logic in_flight;  // the entered level has a turn in S1 to S4
  logic ctx_in_flight;  // the cleared context has a turn in S1 to S4

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    in_flight = s1.valid && s1.ctx == i_enter_ctx && s1.level == i_enter_level;
    ctx_in_flight = s1.valid && s1.ctx == i_clear_ctx;
    for (int k = 0; k < int'(STAGES); k++) begin
      in_flight |= stage_r[k].valid && stage_r[k].ctx == i_enter_ctx
                   && stage_r[k].level == i_enter_level;
      ctx_in_flight |= stage_r[k].valid && stage_r[k].ctx == i_clear_ctx;
    end
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    assume (i_enter_code >= QAM_W'(CODE_MIN) && i_enter_code <= QAM_W'(CODE_MAX));
    assume (!(i_enter_valid && in_flight));
    assume (!(i_clear_valid && ctx_in_flight));
    // The slice of a first visit is a level of the grid.
    if (s1.valid && s1.slice) begin
      assume (int'(i_p0[1]) < (1 << code_r[i_visit_ctx][i_visit_level]));
      assume (int'(i_p0[0]) < (1 << code_r[i_visit_ctx][i_visit_level]));
    end
  end

  jsd_pen u_pen (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_clear_valid     (i_clear_valid),
    .i_clear_ctx       (clear_ctx),
    .i_enter_valid     (i_enter_valid),
    .i_enter_ctx       (enter_ctx),
    .i_enter_level     (enter_level),
    .i_enter_code      (i_enter_code),
    .i_sel_ctx         (sel_ctx),
    .i_sel_level       (sel_level),
    .o_sel_rank_i      (sel_rank_i),
    .o_sel_rank_q      (sel_rank_q),
    .o_sel_late_rank_q (),
    .o_sel_pam_i       (),
    .o_sel_pam_q       (),
    .o_sel_found       (sel_found),
    .i_s1_valid        (s1.valid),
    .i_s1_ctx          (CTX_W'(s1.ctx)),
    .i_s1_level        (LEVEL_W'(s1.level)),
    .i_s1_rank_i       (s1.rank_i),
    .i_s1_slice        (s1.slice),
    .i_s1_p0           (s1.p0),
    .i_s1_up           (s1.up),
    .i_s1_probe        (s1_probe),
    .o_s1_probe        (s1_probe_made),
    .o_s1_probe_pam    (s1_probe_pam),
    .o_s4_found        (s4_found),
    .o_s4_rank_i       (s4_rank_i),
    .o_s4_rank_q       (s4_rank_q),
    .o_s4_pam_i        (s4_pam_i),
    .o_s4_pam_q        (s4_pam_q),
    .i_upd_valid       (stage_r[2].valid),
    .i_upd_ctx         (CTX_W'(stage_r[2].ctx)),
    .i_upd_level       (LEVEL_W'(stage_r[2].level)),
    .i_upd_rank_i      (stage_r[2].rank_i),
    .i_upd_rank_q      (stage_r[2].rank_q),
    .i_upd_remove      (i_remove),
    .i_upd_slice       (stage_r[2].slice),
    .i_upd_p0          (stage_r[2].p0),
    .i_upd_up          (stage_r[2].up),
    .i_upd_probe       (stage_r[2].probe),
    .i_upd_probe_over  (i_probe_over),
    .o_left            (left)
  );

  jsd_pen_check #(
    .CONTEXTS (2),
    .LEVELS   (2),
    .GRID     (1 << CODE_MAX)
  ) u_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_clear_valid    (i_clear_valid),
    .i_clear_ctx      (clear_ctx),
    .i_enter_valid    (i_enter_valid),
    .i_enter_ctx      (enter_ctx),
    .i_enter_level    (enter_level),
    .i_enter_code     (i_enter_code),
    .i_sel_ctx        (sel_ctx),
    .i_sel_level      (sel_level),
    .o_sel_rank_i     (sel_rank_i),
    .o_sel_rank_q     (sel_rank_q),
    .o_sel_found      (sel_found),
    .i_s1_valid       (s1.valid),
    .i_s1_ctx         (CTX_W'(s1.ctx)),
    .i_s1_level       (LEVEL_W'(s1.level)),
    .i_s1_probe       (s1_probe),
    .o_s1_probe       (s1_probe_made),
    .o_s1_probe_pam   (s1_probe_pam),
    .o_s4_found       (s4_found),
    .o_s4_rank_i      (s4_rank_i),
    .o_s4_rank_q      (s4_rank_q),
    .o_s4_pam_i       (s4_pam_i),
    .o_s4_pam_q       (s4_pam_q),
    .i_upd_valid      (stage_r[2].valid),
    .i_upd_ctx        (CTX_W'(stage_r[2].ctx)),
    .i_upd_level      (LEVEL_W'(stage_r[2].level)),
    .i_upd_rank_i     (stage_r[2].rank_i),
    .i_upd_rank_q     (stage_r[2].rank_q),
    .i_upd_remove     (i_remove),
    .i_upd_slice      (stage_r[2].slice),
    .i_upd_p0         (stage_r[2].p0),
    .i_upd_up         (stage_r[2].up),
    .i_upd_probe      (stage_r[2].probe),
    .i_upd_probe_over (i_probe_over),
    .o_left           (left)
  );

endmodule
