// Channel staging and the R and Q^H matrix slots with their reference counts.
module jsd_hbuf
  import jsd_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_killed,

    // SLOT ALLOCATION
    input  logic                    i_alloc_valid,
    output logic                    o_alloc_ready,
    input  jsd_alloc_t              i_alloc,
    output logic       [SLOT_W-1:0] o_alloc_slot,

    // H IN
    input  logic       i_hbeat_valid,
    output logic       o_hbeat_ready,
    input  jsd_hbeat_t i_hbeat,

    // QR
    output logic      o_qin_valid,
    input  logic      i_qin_ready,
    output jsd_qin_t  o_qin,
    input  logic      i_qout_valid,
    output logic      o_qout_ready,
    input  jsd_qout_t i_qout,

    // Q^H READ
    input  logic                    i_qhreq_valid,
    output logic                    o_qhreq_ready,
    input  logic       [SLOT_W-1:0] i_qhreq_slot,
    output logic                    o_qhrsp_valid,
    input  logic                    i_qhrsp_ready,
    output jsd_qslot_t              o_qhrsp,

    // R READ
    input  logic       i_rreq_valid,
    output logic       o_rreq_ready,
    input  jsd_rreq_t  i_rreq,
    output logic       o_rrsp_valid,
    input  logic       i_rrsp_ready,
    output jsd_rslot_t o_rrsp,

    // JOB END
    input  logic             i_jobend_valid,
    output logic             o_jobend_ready,
    input  logic [JOB_W-1:0] i_jobend_job,
    output logic             o_jobend_done_valid,
    output logic [JOB_W-1:0] o_jobend_done_job,

    // SINGULAR CHANNEL
    output logic             o_singular_valid,
    output logic [JOB_W-1:0] o_singular_job
);

  localparam int unsigned STAGE_DEPTH = 64;  // beats, four 8x8 matrices
  localparam int unsigned R_TRI = NT_MAX * (NT_MAX + 1) / 2;  // upper-triangle elements
  localparam int unsigned RVAL_W = $bits(jsd_rval_t);
  localparam int unsigned R_PACK_W = EXP_W + NT_MAX * LEVEL_W + NT_MAX + NT_MAX * $bits(
      jsd_recip_t
  ) + R_TRI * RVAL_W;
  localparam int unsigned Q_PACK_W = $bits(jsd_qval_t) * NT_MAX * NR_MAX;
  localparam int unsigned COUNT_W = REUSE_W;

  // R SLOT PACKING
  // Only the upper triangle of R is stored, row by row.
  function automatic logic [R_PACK_W-1:0] pack_r(jsd_rslot_t rs);
    logic [R_TRI-1:0][RVAL_W-1:0] tri_val;
    int k;
    k = 0;
    tri_val = '0;
    for (int i = 0; i < NT_MAX; i++) begin
      for (int j = i; j < NT_MAX; j++) begin
        tri_val[k] = rs.r[i][j];
        k++;
      end
    end
    return {rs.exponent, rs.perm, rs.singular, rs.recip, tri_val};
  endfunction

  function automatic jsd_rslot_t unpack_r(logic [R_PACK_W-1:0] packed_r);
    jsd_rslot_t rs;
    logic [R_TRI-1:0][RVAL_W-1:0] tri_val;
    int k;
    rs = '0;
    {rs.exponent, rs.perm, rs.singular, rs.recip, tri_val} = packed_r;
    k = 0;
    for (int i = 0; i < NT_MAX; i++) begin
      for (int j = i; j < NT_MAX; j++) begin
        rs.r[i][j] = tri_val[k];
        k++;
      end
    end
    return rs;
  endfunction

  // RUN FLAG
  // Every ready is held low in reset, where the queues would show room.
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // SLOT TABLE
  logic [ NUM_SLOTS-1:0]              busy_r;
  logic [ NUM_SLOTS-1:0]              ready_r;
  logic [ NUM_SLOTS-1:0][COUNT_W-1:0] refs_r;
  logic [ NUM_SLOTS-1:0]              qh_owed_r;  // group's Q^H request not yet answered
  logic [ NUM_SLOTS-1:0][  JOB_W-1:0] job_r;
  logic [ NUM_SLOTS-1:0][   NT_W-1:0] nt_r;
  logic [ NUM_SLOTS-1:0][   NT_W-1:0] nr_r;
  logic [ NUM_SLOTS-1:0][  EXP_W-1:0] exp_r;
  logic [RING_DEPTH-1:0]              marker_out_r;  // H path end marker has left the QR

  // ALLOCATION
  logic                               alloc_ready_r;
  logic [    SLOT_W-1:0]              alloc_slot_r;
  logic                               alloc_fire;
  logic [ NUM_SLOTS-1:0]              alloc_onehot;
  logic [ NUM_SLOTS-1:0]              after_avail;  // free slots once alloc_slot_r is taken
  logic                               alloc_ready_nxt;
  logic [    SLOT_W-1:0]              alloc_slot_nxt;
  logic                               stage_room;

  function automatic logic [SLOT_W-1:0] lowest_slot(input logic [NUM_SLOTS-1:0] avail);
    lowest_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (avail[s]) lowest_slot = SLOT_W'(s);
    end
  endfunction

  assign o_alloc_ready = alloc_ready_r;
  assign o_alloc_slot  = alloc_slot_r;
  assign alloc_fire    = i_alloc_valid && alloc_ready_r;
  assign alloc_onehot  = alloc_fire ? NUM_SLOTS'(1) << alloc_slot_r : '0;
  assign after_avail   = ~busy_r & ~(NUM_SLOTS'(1) << alloc_slot_r);

  // The lowest free slot comes from registered state, so a slot freed in this
  // cycle shows up one cycle later. Both outcomes of the handshake are formed
  // ahead of it, which keeps the input valid off the slot search.
  assign alloc_slot_nxt = alloc_fire ? lowest_slot(after_avail) : lowest_slot(~busy_r);
  assign alloc_ready_nxt = run_r && stage_room && (alloc_fire ? after_avail != '0 : busy_r != '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ready_r <= 1'b0;
      alloc_slot_r  <= '0;
    end else begin
      alloc_ready_r <= alloc_ready_nxt;
      alloc_slot_r  <= alloc_slot_nxt;
    end
  end

  // STAGING
  logic              start_valid;
  logic [SLOT_W-1:0] start_slot;
  logic              drop_valid;
  logic [SLOT_W-1:0] drop_slot;
  logic              hbeat_ready;

  jsd_hbuf_stage #(
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_killed     (i_killed),
      .i_hbeat_valid(i_hbeat_valid && run_r),
      .o_hbeat_ready(hbeat_ready),
      .i_hbeat      (i_hbeat),
      .i_hbeat_nt   (nt_r[i_hbeat.slot]),
      .i_hbeat_nr   (nr_r[i_hbeat.slot]),
      .o_qin_valid  (o_qin_valid),
      .i_qin_ready  (i_qin_ready),
      .o_qin        (o_qin),
      .o_room       (stage_room),
      .o_start_valid(start_valid),
      .o_start_slot (start_slot),
      .o_drop_valid (drop_valid),
      .o_drop_slot  (drop_slot)
  );

  assign o_hbeat_ready = hbeat_ready && run_r;

  // PORT ARBITRATION
  // A QR result writes both RAMs at once and only while neither holds an
  // unaccepted response, because a write destroys the macro read data. A
  // waiting result stops new reads so that the held responses drain. R reads
  // are stopped only once the Q^H response is gone, so a Q^H response held
  // by jsd_qhy never blocks the R reads that let it drain.
  logic      rrsp_valid_r;
  logic      qhrsp_valid_r;
  logic      qin_valid_r;
  jsd_qout_t qin_r;
  logic      qin_take;
  logic      qin_load;
  logic      qout_fire;
  logic      qout_write;
  logic      qout_wait;

  // The QR result reaches the enable and address of every macro, and arrives
  // late in the cycle from the QR's output muxes, so it is registered here and
  // written one cycle after it is taken.
  assign qin_take     = run_r && !rrsp_valid_r && !qhrsp_valid_r;
  assign o_qout_ready = run_r && (!qin_valid_r || qin_take);
  assign qin_load     = i_qout_valid && o_qout_ready;
  assign qout_fire    = qin_valid_r && qin_take;
  assign qout_write   = qout_fire && !qin_r.eoj;
  assign qout_wait    = qin_valid_r && !qin_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qin_valid_r <= 1'b0;
    end else begin
      qin_valid_r <= qin_load || (qin_valid_r && !qin_take);
    end
  end

  // The result register needs no reset, because qin_valid_r guards it.
  always_ff @(posedge i_clk) begin
    if (qin_load) begin
      qin_r <= i_qout;
    end
  end

  // R REQUESTS
  logic      rq_valid;
  logic      rq_pop;
  jsd_rreq_t rq;
  logic      rq_push_ready;
  logic      r_read;

  jsd_skid #(
      .WIDTH($bits(jsd_rreq_t))
  ) u_rreq_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_rreq_valid && run_r),
      .o_push_ready(rq_push_ready),
      .i_push_data (i_rreq),
      .o_pop_valid (rq_valid),
      .i_pop_ready (rq_pop),
      .o_pop_data  (rq)
  );

  assign o_rreq_ready = rq_push_ready && run_r;

  assign r_read = rq_valid && rq.read && !qout_write
      && (!rrsp_valid_r || i_rrsp_ready)
      && !(qout_wait && !qhrsp_valid_r);
  assign rq_pop = rq_valid && (!rq.read || r_read);

  // R SLOT ARRAY
  logic [R_PACK_W-1:0] r_rdata;

  jsd_ram_1p #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(R_PACK_W)
  ) u_r_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (qout_write || r_read),
      .i_we   (qout_write),
      .i_addr (qout_write ? qin_r.slot : rq.slot),
      .i_wdata(pack_r(qin_r.rs)),
      .o_rdata(r_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rrsp_valid_r <= 1'b0;
    end else begin
      rrsp_valid_r <= r_read || (rrsp_valid_r && !i_rrsp_ready);
    end
  end

  assign o_rrsp_valid = rrsp_valid_r;
  assign o_rrsp       = unpack_r(r_rdata);

  // Q^H REQUESTS
  // One request is held at a time. It is answered once the slot is ready,
  // or at once when the slot's job is killed, whose matrix may never come.
  logic              qh_pend_r;
  logic [SLOT_W-1:0] qh_slot_r;
  logic              q_read;
  logic [ EXP_W-1:0] qh_exp_r;

  assign o_qhreq_ready = run_r && !qh_pend_r;

  assign q_read = qh_pend_r && (ready_r[qh_slot_r] || i_killed[job_r[qh_slot_r]])
      && !qout_write && !qout_wait && (!qhrsp_valid_r || i_qhrsp_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qh_pend_r     <= 1'b0;
      qh_slot_r     <= '0;
      qhrsp_valid_r <= 1'b0;
      qh_exp_r      <= '0;
    end else begin
      if (i_qhreq_valid && o_qhreq_ready) begin
        qh_pend_r <= 1'b1;
        qh_slot_r <= i_qhreq_slot;
      end else if (q_read) begin
        qh_pend_r <= 1'b0;
      end
      qhrsp_valid_r <= q_read || (qhrsp_valid_r && !i_qhrsp_ready);
      if (q_read) begin
        qh_exp_r <= exp_r[qh_slot_r];
      end
    end
  end

  // Q^H SLOT ARRAY
  logic [Q_PACK_W-1:0] q_rdata;

  jsd_ram_1p #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(Q_PACK_W)
  ) u_q_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (qout_write || q_read),
      .i_we   (qout_write),
      .i_addr (qout_write ? qin_r.slot : qh_slot_r),
      .i_wdata(qin_r.qs.qh),
      .o_rdata(q_rdata)
  );

  assign o_qhrsp_valid    = qhrsp_valid_r;
  assign o_qhrsp.exponent = qh_exp_r;
  assign o_qhrsp.qh       = q_rdata;

  // JOB END
  // Slots still held by the job are freed once its H path marker has left
  // the QR and every R request taken before the job end has been served.
  logic             jobend_pend_r;
  logic [JOB_W-1:0] jobend_job_r;
  logic             jobend_exec;
  logic             jobend_done_r;
  logic [JOB_W-1:0] jobend_done_job_r;

  assign o_jobend_ready = run_r && !jobend_pend_r;
  assign jobend_exec    = jobend_pend_r && marker_out_r[jobend_job_r] && !rq_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobend_pend_r     <= 1'b0;
      jobend_job_r      <= '0;
      jobend_done_r     <= 1'b0;
      jobend_done_job_r <= '0;
    end else begin
      if (i_jobend_valid && o_jobend_ready) begin
        jobend_pend_r <= 1'b1;
        jobend_job_r  <= i_jobend_job;
      end else if (jobend_exec) begin
        jobend_pend_r <= 1'b0;
      end
      jobend_done_r <= jobend_exec;
      if (jobend_exec) begin
        jobend_done_job_r <= jobend_job_r;
      end
    end
  end

  assign o_jobend_done_valid = jobend_done_r;
  assign o_jobend_done_job   = jobend_done_job_r;

  // SLOT STATE
  logic [NUM_SLOTS-1:0] ref_free;
  logic [NUM_SLOTS-1:0] job_free;
  logic [NUM_SLOTS-1:0] slot_free;

  // A slot is freed by its count only after its matrix is written and its
  // group's Q^H request is answered. A killed vector drops its reference
  // without a read, so the count alone can reach zero while the matrix is
  // still in staging or in the QR, or while the Q^H request waits in
  // jsd_qhy or here. A group killed before it requested keeps its slot until
  // the job end.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ref_free[s] = busy_r[s] && ready_r[s] && refs_r[s] == '0 && !qh_owed_r[s];
      job_free[s] = jobend_exec && busy_r[s] && job_r[s] == jobend_job_r;
    end
  end

  assign slot_free = ref_free | job_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      ready_r      <= '0;
      marker_out_r <= '0;
    end else begin
      busy_r <= (busy_r & ~slot_free) | alloc_onehot;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (alloc_onehot[s] || slot_free[s]) begin
          ready_r[s] <= 1'b0;
        end else if (qout_write && qin_r.slot == SLOT_W'(s)) begin
          ready_r[s] <= 1'b1;
        end
      end
      if (qout_fire && qin_r.eoj) begin
        marker_out_r[qin_r.job] <= 1'b1;
      end
      if (jobend_exec) begin
        marker_out_r[jobend_job_r] <= 1'b0;
      end
    end
  end

  // Reference counts and slot fields need no reset, because busy_r guards
  // every use of them.
  always_ff @(posedge i_clk) begin
    if (alloc_fire) begin
      job_r[alloc_slot_r] <= i_alloc.job;
      nt_r[alloc_slot_r]  <= i_alloc.nt;
      nr_r[alloc_slot_r]  <= i_alloc.nr;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (alloc_onehot[s]) begin
        refs_r[s] <= i_alloc.nvec;
      end else if (rq_pop && rq.slot == SLOT_W'(s)) begin
        refs_r[s] <= refs_r[s] - 1'b1;
      end
      if (alloc_onehot[s]) begin
        qh_owed_r[s] <= 1'b1;
      end else if (q_read && qh_slot_r == SLOT_W'(s)) begin
        qh_owed_r[s] <= 1'b0;
      end
    end
    if (qout_write) begin
      exp_r[qin_r.slot] <= qin_r.rs.exponent;
    end
  end

  // SINGULAR REPORT
  // The levels in use are looked up by the slot of the incoming result, and
  // the flag is registered with it.
  logic              singular_r;
  logic [ JOB_W-1:0] singular_job_r;
  logic [NT_MAX-1:0] level_mask;
  logic              qin_singular_r;

  assign level_mask = NT_MAX'((1 << nt_r[i_qout.slot]) - 1);

  always_ff @(posedge i_clk) begin
    if (qin_load) begin
      qin_singular_r <= (i_qout.rs.singular & level_mask) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      singular_r     <= 1'b0;
      singular_job_r <= '0;
    end else begin
      singular_r <= qout_write && qin_singular_r && !i_killed[qin_r.job];
      if (qout_write) begin
        singular_job_r <= qin_r.job;
      end
    end
  end

  assign o_singular_valid = singular_r;
  assign o_singular_job   = singular_job_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Matrices of each slot in staging or in the QR.
  logic [NUM_SLOTS-1:0] inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (start_valid && start_slot == SLOT_W'(s)) begin
          inflight_r[s] <= 1'b1;
        end
        if ((drop_valid && drop_slot == SLOT_W'(s))
            || (qout_write && qin_r.slot == SLOT_W'(s))) begin
          inflight_r[s] <= 1'b0;
        end
      end
    end
  end

  a_no_free_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_free & inflight_r) == '0);

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_fire |-> !busy_r[alloc_slot_r]);

  a_alloc_has_vectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_fire |-> i_alloc.nvec != '0);

  a_hbeat_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hbeat_valid && o_hbeat_ready && !i_hbeat.eoj |->
      busy_r[i_hbeat.slot] && job_r[i_hbeat.slot] == i_hbeat.job);

  a_ref_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_pop |-> busy_r[rq.slot] && refs_r[rq.slot] != '0);

  a_read_ready_or_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_read |-> ready_r[rq.slot] || i_killed[job_r[rq.slot]]);

  a_qout_slot_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qout_write |-> busy_r[qin_r.slot] && !ready_r[qin_r.slot]
      && job_r[qin_r.slot] == qin_r.job);

  a_qhreq_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qhreq_valid && o_qhreq_ready |-> busy_r[i_qhreq_slot] && qh_owed_r[i_qhreq_slot]);

  a_qhreq_waiting_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_qhreq_valid |-> busy_r[i_qhreq_slot]);

  a_qh_pending_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qh_pend_r |-> busy_r[qh_slot_r] && qh_owed_r[qh_slot_r]);

  a_marker_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qout_fire && qin_r.eoj |-> !marker_out_r[qin_r.job]);

  a_qin_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qin_valid_r && !qin_take |=> qin_valid_r && $stable(
      qin_r
  ));

  a_jobend_no_qh_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jobend_exec && qh_pend_r |-> job_r[qh_slot_r] != jobend_job_r);

  a_jobend_no_qh_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jobend_exec && i_qhreq_valid |-> job_r[i_qhreq_slot] != jobend_job_r);

  a_rrsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rrsp_valid && !i_rrsp_ready |=> o_rrsp_valid && $stable(
      o_rrsp
  ));

  a_qhrsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qhrsp_valid && !i_qhrsp_ready |=> o_qhrsp_valid && $stable(
      o_qhrsp
  ));

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_alloc_valid,
        i_hbeat_valid,
        i_qout_valid,
        i_qhreq_valid,
        i_rreq_valid,
        i_jobend_valid,
        i_rrsp_ready,
        i_qhrsp_ready
      }
  ));
`endif

endmodule
