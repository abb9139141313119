// Proof harness of one engine with one-beat vectors of up to two streams.
module jsd_eng_formal
  import jsd_pkg::*;
#(
  parameter int unsigned CODE_MIN = 1,
  parameter int unsigned CODE_MAX = 2,
  parameter int unsigned BUDGET_MAX = 16  // largest budget the dispatcher sends
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic [RING_DEPTH-1:0] i_killed,
  input logic                  i_load_valid,
  input jsd_load_t             i_load,
  input logic                  i_res_ready
);

  localparam int unsigned ENGINE_ID = 0;

  logic [NUM_CTX-1:0] ctx_req;
  logic               res_valid;
  jsd_res_t           res;
  logic               load_hit;

  // Engine state brought out by the proof script
  logic [NUM_CTX-1:0][2:0]                  state;
  logic [NUM_CTX-1:0][BUDGET_W-1:0]         visits;
  logic [CTX_W-1:0]                         issue_ctx;
  jsd_load_hdr_t [NUM_CTX-1:0]              hdr;
  logic [NUM_CTX-1:0][NT_MAX-1:0][QAM_W-1:0] code;
  logic                                     s1_root;
  logic                                     s1_visit;
  logic                                     s1_end;
  logic                                     load_reg_hit;
  logic [CTX_W-1:0]                         load_reg_ctx;
  logic                                     load_reg_first;
  logic                                     load_reg_last;
  logic                                     cap_take;
  logic [CTX_W-1:0]                         cap_pick;

  // Driven after flattening from inside the result queue and buffer
  logic [NUM_CTX-1:0][CTX_W-1:0]            queue;
  logic [CTX_W:0]                           queue_count;
  logic                                     cap_valid;
  logic                                     cap_killed;
  logic [ROB_W-1:0]                         cap_tag;
  logic                                     res_empty;
  logic [2:0]                               res_beat;
  logic [2:0]                               res_last_beat;
  logic [ROB_W-1:0]                         res_tag;

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign load_hit = i_load_valid && i_load.engine == ENG_W'(ENGINE_ID);

  // DISPATCHER
  // A vector of one or two streams is one beat to a requesting context.
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (load_hit) begin
      assume (ctx_req[i_load.ctx]);
      assume (i_load.first && i_load.last && i_load.pair == '0);
      assume (i_load.hdr.nt == NT_W'(1) || i_load.hdr.nt == NT_W'(2));
      assume (i_load.hdr.unbounded || (i_load.hdr.budget >= BUDGET_W'(i_load.hdr.nt)
                                       && i_load.hdr.budget <= BUDGET_W'(BUDGET_MAX)));
      for (int h = 0; h < 2; h++) begin
        if (NT_W'(h) < i_load.hdr.nt) begin
          assume (i_load.level[h].qam >= QAM_W'(CODE_MIN) && i_load.level[h].qam <= QAM_W'(CODE_MAX));
          assume (!i_load.level[h].r[h].re[R_W-1] && i_load.level[h].r[h].im == '0);
        end else begin
          assume (i_load.level[h] == '0);
        end
      end
    end
  end

  // The unit is read on its own with its default ENGINE_ID of 0.
  jsd_eng u_eng (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_killed      (i_killed),
    .o_ctx_req     (ctx_req),
    .i_load_valid  (i_load_valid),
    .i_load        (i_load),
    .o_res_valid   (res_valid),
    .i_res_ready   (i_res_ready),
    .o_res         (res),
    .o_perf_busy   (),
    .o_perf_visit  (),
    .state_r       (state),
    .visits_r      (visits),
    .issue_ctx_r   (issue_ctx),
    .hdr_r         (hdr),
    .code_r        (code),
    .s1_root       (s1_root),
    .s1_visit      (s1_visit),
    .s1_end        (s1_end),
    .load_hit      (load_reg_hit),
    .load_ctx      (load_reg_ctx),
    .load_first    (load_reg_first),
    .load_last     (load_reg_last),
    .cap_take      (cap_take),
    .cap_pick      (cap_pick)
  );

  jsd_eng_flow #(
    .ENGINE_ID (ENGINE_ID),
    .SLACK     (32)
  ) u_flow (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_killed        (i_killed),
    .i_load_valid    (i_load_valid),
    .i_load          (i_load),
    .o_res_valid     (res_valid),
    .i_res_ready     (i_res_ready),
    .o_res           (res),
    .state_r         (state),
    .visits_r        (visits),
    .issue_ctx_r     (issue_ctx),
    .hdr_r           (hdr),
    .code_r          (code),
    .s1_root         (s1_root),
    .s1_visit        (s1_visit),
    .s1_end          (s1_end),
    .load_hit_r      (load_reg_hit),
    .load_ctx_r      (load_reg_ctx),
    .load_first_r    (load_reg_first),
    .load_last_r     (load_reg_last),
    .queue_r         (queue),
    .queue_count_r   (queue_count),
    .cap_take        (cap_take),
    .cap_pick        (cap_pick),
    .cap_valid_r     (cap_valid),
    .cap_killed_r    (cap_killed),
    .cap_tag_r       (cap_tag),
    .res_empty       (res_empty),
    .res_beat_r      (res_beat),
    .res_last_beat_r (res_last_beat),
    .res_tag_r       (res_tag)
  );

  // SIZES OF THE HARNESS
  // Vectors in the engine keep the sizes that the harness loads, so every
  // result is one beat. These hold by the assumptions above and are
  // asserted so that the induction may use them.
  logic [NUM_CTX-1:0] size_wrong;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      size_wrong[c] = u_flow.act_r[c]
          && !(u_flow.nt_r[c] != '0 && u_flow.nt_r[c] <= NT_W'(2) && u_flow.beats_r[c] == 3'd1
               && (u_flow.state_r[c] == 3'd0 || u_flow.state_r[c] == 3'd1
                   || (u_flow.code_bits[c] <= 7'(4 * CODE_MAX) && u_flow.code_bits[c] != '0))
               && (u_flow.bounded_r[c] ? u_flow.budget_r[c] <= BUDGET_W'(BUDGET_MAX) : 1'b1));
    end
  end

  a_eng_formal_sizes :
  assert property (@(posedge i_clk) !i_rst_n
      || (size_wrong == '0 && !(u_flow.a_act_r && u_flow.a_beats_r != 4'd1)
          && (u_flow.a_act_r && u_flow.a_bounded_r ? u_flow.a_budget_r <= BUDGET_W'(BUDGET_MAX) : 1'b1)
          && (u_flow.b_act_r && u_flow.b_bounded_r ? u_flow.b_budget_r <= BUDGET_W'(BUDGET_MAX) : 1'b1)));

endmodule
