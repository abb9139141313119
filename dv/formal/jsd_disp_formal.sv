// Proof harness of vector dispatch with two engines of four contexts.
module jsd_disp_formal
  import jsd_pkg::*;
#(
  parameter int unsigned OUTSTANDING = 8,  // reorder-buffer entries the environment holds
  parameter int unsigned CONTEXTS_USED = 8  // the others never request
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic [RING_DEPTH-1:0]  i_killed,
  input logic                   i_vrec_valid,
  input jsd_vrec_t              i_vrec,
  input logic                   i_rreq_ready,
  input logic                   i_rrsp_valid,
  input jsd_rslot_t             i_rrsp,
  input logic                   i_jobend_ready,
  input logic                   i_jobend_done,
  input logic                   i_alloc_ready,
  input logic                   i_release,
  input logic [2*NUM_CTX-1:0]   i_ctx_done
);

  localparam int unsigned ENGINES = 2;  // the unit is read with this count
  localparam int unsigned CONTEXTS = ENGINES * NUM_CTX;
  localparam int unsigned OUT_W = $clog2(OUTSTANDING);

  logic                 vrec_ready;
  logic                 rreq_valid;
  jsd_rreq_t            rreq;
  logic                 rrsp_ready;
  logic                 jobend_valid;
  logic [JOB_W-1:0]     jobend_job;
  logic                 alloc_valid;
  jsd_robmeta_t         alloc;
  logic                 load_valid;
  jsd_load_t            load;
  logic [CONTEXTS-1:0]  ctx_req;
  logic                 rrsp_valid;
  logic                 jobend_done_valid;
  logic                 alloc_ready;
  logic                 rel_valid;
  logic [ROB_W-1:0]     rel_tag;
  logic                 rel_end_valid;

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // VECTOR SOURCE
  logic      vrec_wait_r;
  jsd_vrec_t vrec_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vrec_wait_r <= 1'b0;
    end else begin
      vrec_wait_r <= i_vrec_valid && !vrec_ready;
    end
    vrec_held_r <= i_vrec;
  end

  // R READS, ANSWERED IN ORDER
  logic [3:0] reads_r;
  logic       rreq_fire;
  logic       rrsp_fire;

  assign rreq_fire  = rreq_valid && i_rreq_ready;
  assign rrsp_valid = i_rrsp_valid && (reads_r != '0);
  assign rrsp_fire  = rrsp_valid && rrsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + 4'(rreq_fire && rreq.read) - 4'(rrsp_fire);
    end
  end

  // JOB END
  logic             jobend_wait_r;
  logic [JOB_W-1:0] jobend_job_r;

  assign jobend_done_valid = i_jobend_done && jobend_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobend_wait_r <= 1'b0;
    end else if (jobend_valid && i_jobend_ready) begin
      jobend_wait_r <= 1'b1;
    end else if (jobend_done_valid) begin
      jobend_wait_r <= 1'b0;
    end
    if (jobend_valid && i_jobend_ready) begin
      jobend_job_r <= jobend_job;
    end
  end

  // REORDER BUFFER
  // Tags are handed out in order and vector entries are released in order,
  // a live one only after its grant. End markers leave at once, each with
  // a report of its own.
  logic [ROB_W-1:0]            tail_r;
  logic [ROB_W-1:0]            head_r;
  logic [OUT_W:0]              held_r;
  logic [OUTSTANDING-1:0]      entry_eoj_r;
  logic [OUTSTANDING-1:0]      entry_wait_r;  // live and not yet granted
  logic                        alloc_fire;
  logic                        head_leaves;
  logic [OUT_W-1:0]            head_slot;
  logic [OUT_W-1:0]            tail_slot;
  logic [OUT_W-1:0]            grant_slot;
  logic                        grant;

  assign alloc_ready = i_alloc_ready && held_r != (OUT_W + 1)'(OUTSTANDING);
  assign alloc_fire  = alloc_valid && alloc_ready;
  assign head_slot   = OUT_W'(head_r);
  assign tail_slot   = OUT_W'(tail_r);
  assign grant       = load_valid && load.first;
  assign grant_slot  = OUT_W'(load.hdr.tag);
  assign head_leaves   = held_r != '0 && !entry_wait_r[head_slot] && (entry_eoj_r[head_slot] || i_release);
  assign rel_valid     = head_leaves && !entry_eoj_r[head_slot];
  assign rel_tag       = head_r;
  assign rel_end_valid = head_leaves && entry_eoj_r[head_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r       <= '0;
      head_r       <= '0;
      held_r       <= '0;
      entry_wait_r <= '0;
    end else begin
      tail_r <= tail_r + ROB_W'(alloc_fire);
      head_r <= head_r + ROB_W'(head_leaves);
      held_r <= held_r + (OUT_W + 1)'(alloc_fire) - (OUT_W + 1)'(head_leaves);
      if (grant) begin
        entry_wait_r[grant_slot] <= 1'b0;
      end
      if (alloc_fire) begin
        entry_wait_r[tail_slot] <= !alloc.eoj && !alloc.killed;
      end
    end
    if (alloc_fire) begin
      entry_eoj_r[tail_slot] <= alloc.eoj;
    end
  end

  // CONTEXTS
  // A context requests while idle, and its request goes low in the cycle
  // after its first beat.
  logic [CONTEXTS-1:0] busy_r;
  logic                load_open_r;

  assign ctx_req = ~busy_r & CONTEXTS'((1 << CONTEXTS_USED) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      load_open_r <= 1'b0;
    end else begin
      if (load_valid) begin
        load_open_r <= !load.last;
      end
      for (int c = 0; c < int'(CONTEXTS); c++) begin
        if (busy_r[c] && i_ctx_done[c] && !load_valid && !load_open_r) begin
          busy_r[c] <= 1'b0;
        end
      end
      if (grant) begin
        busy_r[int'(load.engine)*NUM_CTX+int'(load.ctx)] <= 1'b1;
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && vrec_wait_r) begin
      assume (i_vrec_valid && i_vrec == vrec_held_r);
    end
    assume (i_vrec.vp.nt == NT_W'(1) || i_vrec.vp.nt == NT_W'(2));
    assume (i_vrec.vp.qam[0] == QAM_W'(1) || i_vrec.vp.qam[0] == QAM_W'(2));
    assume (i_vrec.vp.qam[1] == QAM_W'(1) || i_vrec.vp.qam[1] == QAM_W'(2));
    assume (i_vrec.vp.budget >= BUDGET_W'(i_vrec.vp.nt) && i_vrec.vp.budget <= BUDGET_W'(BUDGET_LIMIT));
  end

  jsd_disp u_disp (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_killed            (i_killed),
    .i_vrec_valid        (i_vrec_valid),
    .o_vrec_ready        (vrec_ready),
    .i_vrec              (i_vrec),
    .o_rreq_valid        (rreq_valid),
    .i_rreq_ready        (i_rreq_ready),
    .o_rreq              (rreq),
    .i_rrsp_valid        (rrsp_valid),
    .o_rrsp_ready        (rrsp_ready),
    .i_rrsp              (i_rrsp),
    .o_jobend_valid      (jobend_valid),
    .i_jobend_ready      (i_jobend_ready),
    .o_jobend_job        (jobend_job),
    .i_jobend_done_valid (jobend_done_valid),
    .i_jobend_done_job   (jobend_job_r),
    .i_ctx_req           (ctx_req),
    .o_load_valid        (load_valid),
    .o_load              (load),
    .o_alloc_valid       (alloc_valid),
    .i_alloc_ready       (alloc_ready),
    .o_alloc             (alloc),
    .i_alloc_tag         (tail_r),
    .i_rel_valid         (rel_valid),
    .i_rel_tag           (rel_tag),
    .i_rel_end_valid     (rel_end_valid),
    .o_trc_disp_valid    (),
    .o_trc_disp_job      (),
    .o_trc_disp_sc       ()
  );

  jsd_disp_check #(
    .ENGINES (ENGINES)
  ) u_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_vrec_valid  (i_vrec_valid),
    .o_vrec_ready  (vrec_ready),
    .i_vrec        (i_vrec),
    .o_alloc_valid (alloc_valid),
    .i_alloc_ready (alloc_ready),
    .o_alloc       (alloc),
    .i_alloc_tag   (tail_r),
    .i_ctx_req     (ctx_req),
    .o_load_valid  (load_valid),
    .o_load        (load)
  );

endmodule
