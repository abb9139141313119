// Proof harness of the channel store with two jobs of one-beat matrices.
module jsd_hbuf_formal
  import jsd_pkg::*;
#(
  parameter int unsigned JOBS = 2,  // job indices in use
  parameter int unsigned NVEC_MAX = 2,  // vectors per group, at most
  parameter int unsigned QR_DEPTH = 4  // matrices held by the QR model
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic [RING_DEPTH-1:0] i_killed,
  input logic                  i_alloc_valid,
  input jsd_alloc_t            i_alloc,
  input logic                  i_hbeat_valid,
  input jsd_hbeat_t            i_hbeat,
  input logic                  i_qin_ready,
  input logic                  i_qout_valid,
  input jsd_qout_t             i_qout,
  input logic                  i_qhreq_valid,
  input logic [SLOT_W-1:0]     i_qhreq_slot,
  input logic                  i_qhrsp_ready,
  input logic                  i_rreq_valid,
  input jsd_rreq_t             i_rreq,
  input logic                  i_rrsp_ready,
  input logic                  i_jobend_valid,
  input logic [JOB_W-1:0]      i_jobend_job
);

  localparam int unsigned QR_W = $clog2(QR_DEPTH);

  logic                            alloc_ready;
  logic [SLOT_W-1:0]               alloc_slot;
  logic                            hbeat_ready;
  logic                            qin_valid;
  jsd_qin_t                        qin;
  logic                            qout_ready;
  logic                            qhreq_ready;
  logic                            qhrsp_valid;
  logic                            rreq_ready;
  logic                            jobend_ready;
  logic                            jobend_done_valid;
  logic [JOB_W-1:0]                jobend_done_job;
  logic [NUM_SLOTS-1:0]            busy;
  logic [NUM_SLOTS-1:0][REUSE_W-1:0] refs;
  logic                            rq_pop;
  jsd_rreq_t                       rq;

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // HELD REQUESTS
  logic             alloc_wait_r;
  jsd_alloc_t       alloc_held_r;
  logic             hbeat_wait_r;
  jsd_hbeat_t       hbeat_held_r;
  logic             qhreq_wait_r;
  logic [SLOT_W-1:0] qhreq_held_r;
  logic             rreq_wait_r;
  jsd_rreq_t        rreq_held_r;
  logic             jobend_wait_r;
  logic [JOB_W-1:0] jobend_held_r;
  logic             qout_wait_r;
  jsd_qout_t        qout_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_wait_r  <= 1'b0;
      hbeat_wait_r  <= 1'b0;
      qhreq_wait_r  <= 1'b0;
      rreq_wait_r   <= 1'b0;
      jobend_wait_r <= 1'b0;
      qout_wait_r   <= 1'b0;
    end else begin
      alloc_wait_r  <= i_alloc_valid && !alloc_ready;
      hbeat_wait_r  <= i_hbeat_valid && !hbeat_ready;
      qhreq_wait_r  <= i_qhreq_valid && !qhreq_ready;
      rreq_wait_r   <= i_rreq_valid && !rreq_ready;
      jobend_wait_r <= i_jobend_valid && !jobend_ready;
      qout_wait_r   <= i_qout_valid && !qout_ready;
    end
    alloc_held_r  <= i_alloc;
    hbeat_held_r  <= i_hbeat;
    qhreq_held_r  <= i_qhreq_slot;
    rreq_held_r   <= i_rreq;
    jobend_held_r <= i_jobend_job;
    qout_held_r   <= i_qout;
  end

  // JOBS AND SLOTS
  logic [RING_DEPTH-1:0] killed_r;
  logic [JOBS-1:0]       h_end_r;  // H path end marker sent
  logic [JOBS-1:0]       jobend_sent_r;
  logic [NUM_SLOTS-1:0]  h_sent_r;  // the slot's matrix has been sent
  logic [NUM_SLOTS-1:0]  qh_asked_r;  // the slot's Q^H request has been taken
  logic [NUM_SLOTS-1:0]  r_asked_r;  // an R request of the slot has been taken

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_r      <= '0;
      h_end_r       <= '0;
      jobend_sent_r <= '0;
      h_sent_r      <= '0;
      qh_asked_r    <= '0;
      r_asked_r     <= '0;
    end else begin
      if (i_qhreq_valid && qhreq_ready) begin
        qh_asked_r[i_qhreq_slot] <= 1'b1;
      end
      if (i_rreq_valid && rreq_ready) begin
        r_asked_r[i_rreq.slot] <= 1'b1;
      end
      killed_r <= i_killed;
      if (i_hbeat_valid && hbeat_ready) begin
        if (i_hbeat.eoj) begin
          h_end_r[i_hbeat.job] <= 1'b1;
        end else begin
          h_sent_r[i_hbeat.slot] <= 1'b1;
        end
      end
      if (i_jobend_valid && jobend_ready) begin
        jobend_sent_r[i_jobend_job] <= 1'b1;
      end
      if (i_alloc_valid && alloc_ready) begin
        h_sent_r[alloc_slot]   <= 1'b0;
        qh_asked_r[alloc_slot] <= 1'b0;
        r_asked_r[alloc_slot]  <= 1'b0;
      end
    end
  end

  // QR MODEL
  // Matrices and end markers come back in the order they went in, with
  // free data.
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [SLOT_W-1:0] slot;
    logic              eoj;
  } qr_entry_t;

  qr_entry_t [QR_DEPTH-1:0] qr_r;
  logic [QR_W-1:0]          qr_head_r;
  logic [QR_W:0]            qr_count_r;
  logic                     qin_fire;
  logic                     qout_fire;
  qr_entry_t                qr_head;

  assign qin_fire  = qin_valid && i_qin_ready && qin.last;
  assign qout_fire = i_qout_valid && qout_ready;
  assign qr_head   = qr_r[qr_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qr_head_r  <= '0;
      qr_count_r <= '0;
    end else begin
      qr_head_r  <= qr_head_r + QR_W'(qout_fire);
      qr_count_r <= qr_count_r + (QR_W + 1)'(qin_fire) - (QR_W + 1)'(qout_fire);
    end
    if (qin_fire) begin
      qr_r[QR_W'(qr_head_r + QR_W'(qr_count_r))] <= '{job: qin.job, slot: qin.slot, eoj: qin.eoj};
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    assume ((i_killed & killed_r) == killed_r);
    assume ((i_killed >> JOBS) == '0);

    // Mover: an allocation is held unless its job is killed, none follows
    // the job's H end marker, and every matrix is one beat.
    if (i_rst_n && alloc_wait_r && !i_killed[alloc_held_r.job]) begin
      assume (i_alloc_valid && i_alloc == alloc_held_r);
    end
    if (i_alloc_valid) begin
      assume (i_alloc.job < JOB_W'(JOBS) && !h_end_r[i_alloc.job]);
      assume (i_alloc.nt == NT_W'(1) || i_alloc.nt == NT_W'(2));
      assume (i_alloc.nr >= i_alloc.nt && i_alloc.nr <= NT_W'(2));
      assume (i_alloc.nvec != '0 && i_alloc.nvec <= REUSE_W'(NVEC_MAX));
    end
    if (i_rst_n && hbeat_wait_r) begin
      assume (i_hbeat_valid && i_hbeat == hbeat_held_r);
    end
    if (i_hbeat_valid) begin
      assume (i_hbeat.job < JOB_W'(JOBS) && !h_end_r[i_hbeat.job]);
      if (i_hbeat.eoj) begin
        assume (!(i_alloc_valid && i_alloc.job == i_hbeat.job));
        for (int s = 0; s < int'(NUM_SLOTS); s++) begin
          assume (!(u_check.owned_r[s] && u_check.job_r[s] == i_hbeat.job && !h_sent_r[s]));
        end
      end else begin
        assume (i_hbeat.last && u_check.owned_r[i_hbeat.slot] && !h_sent_r[i_hbeat.slot]
                && u_check.job_r[i_hbeat.slot] == i_hbeat.job);
      end
    end

    // QR
    assume (!i_qin_ready || qr_count_r != (QR_W + 1)'(QR_DEPTH));
    if (i_rst_n && qout_wait_r) begin
      assume (i_qout_valid && i_qout == qout_held_r);
    end
    if (i_qout_valid) begin
      assume (qr_count_r != '0 && i_qout.job == qr_head.job && i_qout.slot == qr_head.slot
              && i_qout.eoj == qr_head.eoj);
    end

    // Q^H requests: one per group, raised for an owned slot of a job still
    // running before any R request of the group. A raised request is held
    // until it is taken, while the group's vectors drop their references,
    // its job is killed and its matrix is written.
    if (i_rst_n && qhreq_wait_r) begin
      assume (i_qhreq_valid && i_qhreq_slot == qhreq_held_r);
    end else if (i_qhreq_valid) begin
      assume (u_check.owned_r[i_qhreq_slot] && !jobend_sent_r[u_check.job_r[i_qhreq_slot]]);
      assume (!qh_asked_r[i_qhreq_slot] && !r_asked_r[i_qhreq_slot]);
    end

    // R requests: a vector of a killed job drops its reference without a
    // read, any other reads a written matrix.
    if (i_rst_n && rreq_wait_r) begin
      assume (i_rreq_valid && i_rreq == rreq_held_r);
    end
    if (i_rreq_valid) begin
      assume (u_check.owned_r[i_rreq.slot] && u_check.left_r[i_rreq.slot] != '0);
      assume (!jobend_sent_r[u_check.job_r[i_rreq.slot]]);
      assume (i_rreq.read == !i_killed[u_check.job_r[i_rreq.slot]]);
      assume (!i_rreq.read || u_check.written_r[i_rreq.slot]);
    end

    // Job end after the H end marker and, unless killed, after every
    // reference of the job has been dropped
    if (i_rst_n && jobend_wait_r) begin
      assume (i_jobend_valid && i_jobend_job == jobend_held_r);
    end
    if (i_jobend_valid) begin
      assume (i_jobend_job < JOB_W'(JOBS) && h_end_r[i_jobend_job] && !jobend_sent_r[i_jobend_job]);
      assume (!(i_rreq_valid && u_check.job_r[i_rreq.slot] == i_jobend_job));
      assume (!(i_qhreq_valid && u_check.job_r[i_qhreq_slot] == i_jobend_job));
      assume (!(u_check.qh_waiting && u_check.job_r[u_check.qh_taken_slot_r] == i_jobend_job));
      for (int s = 0; s < int'(NUM_SLOTS); s++) begin
        assume (!(u_check.owned_r[s] && u_check.job_r[s] == i_jobend_job
                  && u_check.left_r[s] != '0 && !i_killed[i_jobend_job]));
      end
    end
  end

  // REACH
  // A slot granted a second time shows that the depth covers a release.
  logic [NUM_SLOTS-1:0] granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= '0;
    end else if (i_alloc_valid && alloc_ready) begin
      granted_r[alloc_slot] <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      cover (i_alloc_valid && alloc_ready && granted_r[alloc_slot]);
    end
  end

  jsd_hbuf u_hbuf (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_killed            (i_killed),
    .i_alloc_valid       (i_alloc_valid),
    .o_alloc_ready       (alloc_ready),
    .i_alloc             (i_alloc),
    .o_alloc_slot        (alloc_slot),
    .i_hbeat_valid       (i_hbeat_valid),
    .o_hbeat_ready       (hbeat_ready),
    .i_hbeat             (i_hbeat),
    .o_qin_valid         (qin_valid),
    .i_qin_ready         (i_qin_ready),
    .o_qin               (qin),
    .i_qout_valid        (i_qout_valid),
    .o_qout_ready        (qout_ready),
    .i_qout              (i_qout),
    .i_qhreq_valid       (i_qhreq_valid),
    .o_qhreq_ready       (qhreq_ready),
    .i_qhreq_slot        (i_qhreq_slot),
    .o_qhrsp_valid       (qhrsp_valid),
    .i_qhrsp_ready       (i_qhrsp_ready),
    .o_qhrsp             (),
    .i_rreq_valid        (i_rreq_valid),
    .o_rreq_ready        (rreq_ready),
    .i_rreq              (i_rreq),
    .o_rrsp_valid        (),
    .i_rrsp_ready        (i_rrsp_ready),
    .o_rrsp              (),
    .i_jobend_valid      (i_jobend_valid),
    .o_jobend_ready      (jobend_ready),
    .i_jobend_job        (i_jobend_job),
    .o_jobend_done_valid (jobend_done_valid),
    .o_jobend_done_job   (jobend_done_job),
    .o_singular_valid    (),
    .o_singular_job      (),
    // Counter signals that the proof script brings out as ports
    .busy_r              (busy),
    .refs_r              (refs),
    .rq_pop              (rq_pop),
    .rq                  (rq)
  );

  jsd_hbuf_check u_check (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_alloc_valid       (i_alloc_valid),
    .o_alloc_ready       (alloc_ready),
    .i_alloc             (i_alloc),
    .o_alloc_slot        (alloc_slot),
    .i_qout_valid        (i_qout_valid),
    .o_qout_ready        (qout_ready),
    .i_qout              (i_qout),
    .i_qhreq_valid       (i_qhreq_valid),
    .o_qhreq_ready       (qhreq_ready),
    .i_qhreq_slot        (i_qhreq_slot),
    .o_qhrsp_valid       (qhrsp_valid),
    .i_qhrsp_ready       (i_qhrsp_ready),
    .i_rreq_valid        (i_rreq_valid),
    .o_rreq_ready        (rreq_ready),
    .i_rreq              (i_rreq),
    .o_jobend_done_valid (jobend_done_valid),
    .o_jobend_done_job   (jobend_done_job),
    .busy_r              (busy),
    .refs_r              (refs),
    .rq_pop              (rq_pop),
    .rq                  (rq)
  );

endmodule
