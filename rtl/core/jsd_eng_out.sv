// Result queue of the engine's contexts and the capture of one result into the result buffer.
module jsd_eng_out
  import jsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ENDED CONTEXTS
    input  logic                  i_end,      // S1 ends the search of its context
    input  logic [     CTX_W-1:0] i_end_ctx,
    input  logic [   NUM_CTX-1:0] i_done,     // contexts in DONE, for the checks
    output logic                  o_take,     // the buffer takes a context
    output logic [     CTX_W-1:0] o_pick,
    input  logic [RING_DEPTH-1:0] i_killed,

    // VECTOR SLOTS AND SOFT-OUTPUT STATE
    input  jsd_load_hdr_t [ NUM_CTX-1:0]                                   i_hdr,
    input  logic          [ NUM_CTX-1:0][        NT_MAX-1:0][   QAM_W-1:0] i_code,
    output logic          [   CTX_W-1:0]                                   o_rd_ctx,
    input  logic          [METRIC_W-1:0]                                   i_rd_metric,
    input  logic          [  NT_MAX-1:0][               1:0][   PAM_W-1:0] i_rd_xml,
    input  logic          [  NT_MAX-1:0][LEVEL_BITS_MAX-1:0][METRIC_W-1:0] i_rd_lbar,

    // RESULT BUS
    output logic     o_res_valid,
    input  logic     i_res_ready,
    output jsd_res_t o_res
);

  logic                         cap_valid_r;
  logic                         cap_killed_r;
  logic [ CTX_W-1:0]            cap_ctx_r;
  logic                         cap_hard_r;
  logic [ ROB_W-1:0]            cap_tag_r;
  logic [ JOB_W-1:0]            cap_job_r;
  logic [  NT_W-1:0]            cap_nt_r;
  logic [NT_MAX-1:0][QAM_W-1:0] cap_code_r;
  logic                         cap_take;
  logic [ CTX_W-1:0]            cap_pick;

  assign o_take   = cap_take;
  assign o_pick   = cap_pick;
  assign o_rd_ctx = cap_ctx_r;

  // RESULT QUEUE

  // Contexts that end while the buffer is busy wait in DONE, queued in the
  // order of their ends, and the buffer takes the oldest in the cycle it
  // frees. The result is read one cycle after it is taken, because the
  // last leaf update of a context lands in the S1 of its end turn.
  logic                          res_empty;
  logic                          res_free;
  logic [NUM_CTX-1:0][CTX_W-1:0] queue_r;  // waiting contexts, oldest first
  logic [    CTX_W:0]            queue_count_r;
  logic                          queue_pop;
  logic                          queue_push;

  assign res_free   = res_empty && !cap_valid_r;
  assign queue_pop  = res_free && queue_count_r != '0;
  assign queue_push = i_end && (!res_free || queue_count_r != '0);
  assign cap_take   = res_free && (queue_count_r != '0 || i_end);
  assign cap_pick   = queue_count_r != '0 ? queue_r[0] : i_end_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r + (CTX_W + 1)'(queue_push) - (CTX_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    logic [NUM_CTX-1:0][CTX_W-1:0] queue;
    logic [    CTX_W:0]            count;
    queue = queue_r;
    count = queue_count_r;
    if (queue_pop) begin
      for (int unsigned n = 0; n + 1 < NUM_CTX; n++) begin
        queue[n] = queue[n+1];
      end
      count = count - 1'b1;
    end
    if (queue_push) begin
      queue[count[CTX_W-1:0]] = i_end_ctx;
    end
    queue_r <= queue;
  end

  // CAPTURE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= cap_take;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_killed_r <= i_killed[i_hdr[cap_pick].job];
    cap_ctx_r    <= cap_pick;
    cap_hard_r   <= i_hdr[cap_pick].out_hard;
    cap_tag_r    <= i_hdr[cap_pick].tag;
    cap_job_r    <= i_hdr[cap_pick].job;
    cap_nt_r     <= i_hdr[cap_pick].nt;
    cap_code_r   <= i_code[cap_pick];
  end

  jsd_eng_res u_res (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_free      (res_empty),
      .i_cap_valid (cap_valid_r),
      .i_cap_killed(cap_killed_r),
      .i_cap_hard  (cap_hard_r),
      .i_cap_tag   (cap_tag_r),
      .i_cap_job   (cap_job_r),
      .i_cap_nt    (cap_nt_r),
      .i_cap_code  (cap_code_r),
      .i_cap_metric(i_rd_metric),
      .i_cap_xml   (i_rd_xml),
      .i_cap_lbar  (i_rd_lbar),
      .o_res_valid (o_res_valid),
      .i_res_ready (i_res_ready),
      .o_res       (o_res)
  );

  // ASSERTIONS
  a_queue_not_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= (CTX_W + 1)'(NUM_CTX));

  a_queue_head_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r != '0 |-> i_done[queue_r[0]]);

  a_done_is_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_take |-> cap_pick == i_end_ctx || i_done[cap_pick]);

endmodule
