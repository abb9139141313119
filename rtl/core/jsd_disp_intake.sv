// Vector intake of the dispatcher, from the input queue to the waiting queue.
module jsd_disp_intake
  import jsd_pkg::*;
#(
    parameter int unsigned COST_W      = 7,
    parameter int unsigned COST_KILLED = 3,
    parameter int unsigned COST_CHUNK  = 4,
    parameter int unsigned COST_END    = 4,
    parameter int unsigned COST_SOFT   = 6
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_run,
    input logic [RING_DEPTH-1:0] i_killed,

    // VECTORS
    input  logic      i_vrec_valid,
    output logic      o_vrec_ready,
    input  jsd_vrec_t i_vrec,

    // R REQUEST AND JOB END
    output logic                  o_rreq_valid,
    input  logic                  i_rreq_ready,
    output jsd_rreq_t             o_rreq,
    output logic                  o_jobend_valid,
    input  logic                  i_jobend_ready,
    output logic      [JOB_W-1:0] o_jobend_job,
    input  logic                  i_jobend_done_valid,
    input  logic      [JOB_W-1:0] i_jobend_done_job,

    // WAITING RECORDS
    output logic                   o_wait_valid,
    input  logic                   i_wait_pop,
    output jsd_vrec_t              o_wait_vrec,
    output logic                   o_wait_killed,
    output logic      [COST_W-1:0] o_wait_cost3    // release time, also its backlog charge
);

  localparam int unsigned HARD_HEAD_BYTES = 4;  // metric and exponent of a hard record

  // Vector record with the kill decision taken at its R request.
  typedef struct packed {
    jsd_vrec_t         vrec;
    logic              killed;
    logic [COST_W-1:0] cost3;   // release time, worked out before the queue
  } record_t;

  // RELEASE TIME
  // The output takes COST_CHUNK thirds of a cycle per chunk at the assumed
  // rate. The reorder buffer's one row port also writes and reads one row per
  // 16-lane result beat, so a soft record is charged the larger of the two
  // per beat. A killed entry still takes a release cycle, an end marker one
  // chunk, and a hard record one row each way.
  function automatic logic [COST_W-1:0] cost3_of(logic out_hard, logic [NT_W-1:0] nt,
                                                 logic [NT_MAX-1:0][QAM_W-1:0] qam, logic eoj,
                                                 logic killed);
    logic [6:0] bytes;
    logic [2:0] chunks;
    if (eoj) begin
      return COST_W'(COST_END);
    end
    if (killed) begin
      return COST_W'(COST_KILLED);
    end
    if (out_hard) begin
      bytes  = 7'(HARD_HEAD_BYTES) + ((7'(nt) + 7'd1) >> 1 << 2);
      chunks = 3'((bytes + 7'(CHUNK_BYTES - 1)) >> $clog2(CHUNK_BYTES));
      return chunks == 3'd1 ? COST_W'(COST_SOFT) : COST_W'(chunks) * COST_W'(COST_CHUNK);
    end
    bytes = '0;
    for (int s = 0; s < NT_MAX; s++) begin
      bytes = bytes + {3'b000, qam[s], 1'b0};
    end
    chunks = 3'((bytes + 7'(CHUNK_BYTES - 1)) >> $clog2(CHUNK_BYTES));
    return COST_W'(chunks) * COST_W'(COST_SOFT);
  endfunction

  // INPUT QUEUE
  logic            in_valid;
  logic            in_pop;
  jsd_vrec_t       in_vrec;
  logic            in_push_ready;
  logic      [1:0] in_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_vrec_t)),
      .DEPTH(2)
  ) u_in_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_vrec_valid && i_run),
      .o_push_ready(in_push_ready),
      .i_push_data (i_vrec),
      .o_pop_valid (in_valid),
      .i_pop_ready (in_pop),
      .o_pop_data  (in_vrec),
      .o_count     (in_count)
  );

  assign o_vrec_ready = in_push_ready && i_run;

  // R REQUEST AND JOB END
  // The read bit is fixed in the first cycle the request is shown, so the
  // request holds still even if the job is killed while it waits.
  logic    wait_push_ready;
  logic    wait_push;
  record_t wait_push_record;
  logic    rreq_shown_r;
  logic    rreq_read_r;
  logic    rreq_read;
  logic    rreq_fire;
  logic    jobend_sent_r;
  logic    jobend_done_r;
  logic    jobend_done_now;

  assign rreq_read = rreq_shown_r ? rreq_read_r : !i_killed[in_vrec.job];
  assign o_rreq_valid = in_valid && !in_vrec.eoj && wait_push_ready;
  assign o_rreq.slot = in_vrec.slot;
  assign o_rreq.read = rreq_read;
  assign rreq_fire = o_rreq_valid && i_rreq_ready;

  assign o_jobend_valid = in_valid && in_vrec.eoj && !jobend_sent_r;
  assign o_jobend_job = in_vrec.job;
  assign jobend_done_now = jobend_done_r
      || (jobend_sent_r && i_jobend_done_valid && i_jobend_done_job == in_vrec.job);

  assign in_pop = rreq_fire || (in_valid && in_vrec.eoj && jobend_done_now && wait_push_ready);
  assign wait_push = in_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_shown_r  <= 1'b0;
      rreq_read_r   <= 1'b0;
      jobend_sent_r <= 1'b0;
      jobend_done_r <= 1'b0;
    end else begin
      if (in_pop) begin
        rreq_shown_r <= 1'b0;
      end else if (o_rreq_valid) begin
        rreq_shown_r <= 1'b1;
        rreq_read_r  <= rreq_read;
      end
      if (in_pop) begin
        jobend_sent_r <= 1'b0;
        jobend_done_r <= 1'b0;
      end else begin
        if (o_jobend_valid && i_jobend_ready) begin
          jobend_sent_r <= 1'b1;
        end
        if (jobend_done_now) begin
          jobend_done_r <= 1'b1;
        end
      end
    end
  end

  // RECORD TO QUEUE
  always_comb begin
    wait_push_record.vrec = in_vrec;
    wait_push_record.killed = in_vrec.eoj ? i_killed[in_vrec.job] : !rreq_read;
    wait_push_record.cost3 = cost3_of(in_vrec.vp.out_hard, in_vrec.vp.nt, in_vrec.vp.qam,
                                      in_vrec.eoj, wait_push_record.killed);
  end

  // WAITING QUEUE
  // Records whose R request has been taken, oldest first.
  record_t       wait_record;
  logic    [2:0] wait_count;

  jsd_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(4)
  ) u_wait_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(wait_push),
      .o_push_ready(wait_push_ready),
      .i_push_data (wait_push_record),
      .o_pop_valid (o_wait_valid),
      .i_pop_ready (i_wait_pop),
      .o_pop_data  (wait_record),
      .o_count     (wait_count)
  );

  // RECORD FIELDS
  assign o_wait_vrec   = wait_record.vrec;
  assign o_wait_killed = wait_record.killed;
  assign o_wait_cost3  = wait_record.cost3;

  // UNUSED
  logic unused;

  assign unused = ^{in_count, wait_count};

  // ASSERTIONS
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_vrec_valid, i_rreq_ready, i_jobend_ready, i_jobend_done_valid, i_wait_pop}
  ));

  a_rreq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rreq_valid && !i_rreq_ready |=> o_rreq_valid && $stable(
      o_rreq
  ));

  a_jobend_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_jobend_valid && !i_jobend_ready |=> o_jobend_valid && $stable(
      o_jobend_job
  ));

  a_jobend_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_jobend_done_valid |-> in_valid && in_vrec.eoj && jobend_sent_r && !jobend_done_r
      && i_jobend_done_job == in_vrec.job);

  a_pop_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_pop |-> o_wait_valid);

endmodule
