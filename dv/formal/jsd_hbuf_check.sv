// Matrix slot checker: a slot has one owner at a time, stays held while a request names it, and its reference count never drops below zero.
module jsd_hbuf_check
  import jsd_pkg::*;
(
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic                                i_alloc_valid,
  input logic                                o_alloc_ready,
  input jsd_alloc_t                          i_alloc,
  input logic [SLOT_W-1:0]                   o_alloc_slot,
  input logic                                i_qout_valid,
  input logic                                o_qout_ready,
  input jsd_qout_t                           i_qout,
  input logic                                i_qhreq_valid,
  input logic                                o_qhreq_ready,
  input logic [SLOT_W-1:0]                   i_qhreq_slot,
  input logic                                o_qhrsp_valid,
  input logic                                i_qhrsp_ready,
  input logic                                i_rreq_valid,
  input logic                                o_rreq_ready,
  input jsd_rreq_t                           i_rreq,
  input logic                                o_jobend_done_valid,
  input logic [JOB_W-1:0]                    o_jobend_done_job,
  // Reference counter of the unit
  input logic [NUM_SLOTS-1:0]                busy_r,
  input logic [NUM_SLOTS-1:0][REUSE_W-1:0]   refs_r,
  input logic                                rq_pop,
  input jsd_rreq_t                           rq
);

  // Q^H REQUESTS
  // A request names its slot from the cycle it is presented until its
  // response is presented. The unit takes one request at a time.
  logic              qh_taken_r;  // taken, response not yet presented
  logic [SLOT_W-1:0] qh_taken_slot_r;
  logic              qhrsp_held_r;
  logic              qhreq_fire;
  logic              qh_answer;
  logic              qh_waiting;  // taken request still unanswered this cycle

  assign qhreq_fire = i_qhreq_valid && o_qhreq_ready;
  assign qh_answer  = o_qhrsp_valid && !qhrsp_held_r;
  assign qh_waiting = qh_taken_r && !qh_answer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qh_taken_r   <= 1'b0;
      qhrsp_held_r <= 1'b0;
    end else begin
      qhrsp_held_r <= o_qhrsp_valid && !i_qhrsp_ready;
      if (qhreq_fire) begin
        qh_taken_r <= 1'b1;
      end else if (qh_answer) begin
        qh_taken_r <= 1'b0;
      end
    end
    if (qhreq_fire) begin
      qh_taken_slot_r <= i_qhreq_slot;
    end
  end

  // SHADOW SLOT TABLE
  // A slot is owned from its grant until every reference has been dropped
  // at the R request port, its matrix has been written and no Q^H request
  // names it, or until the job end of its job has been answered.
  logic [NUM_SLOTS-1:0]              owned_r;
  logic [NUM_SLOTS-1:0]              written_r;
  logic [NUM_SLOTS-1:0][JOB_W-1:0]   job_r;
  logic [NUM_SLOTS-1:0][REUSE_W-1:0] left_r;  // references not yet dropped

  logic alloc_fire;
  logic rreq_fire;
  logic qout_write;

  assign alloc_fire = i_alloc_valid && o_alloc_ready;
  assign rreq_fire  = i_rreq_valid && o_rreq_ready;
  assign qout_write = i_qout_valid && o_qout_ready && !i_qout.eoj;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r   <= '0;
      written_r <= '0;
    end else begin
      for (int s = 0; s < int'(NUM_SLOTS); s++) begin
        if ((written_r[s] && left_r[s] == '0
             && !(i_qhreq_valid && i_qhreq_slot == SLOT_W'(s))
             && !(qh_waiting && qh_taken_slot_r == SLOT_W'(s)))
            || (o_jobend_done_valid && job_r[s] == o_jobend_done_job)) begin
          owned_r[s] <= 1'b0;
        end
        if (qout_write && i_qout.slot == SLOT_W'(s)) begin
          written_r[s] <= 1'b1;
        end
      end
      if (alloc_fire) begin
        owned_r[o_alloc_slot]   <= 1'b1;
        written_r[o_alloc_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rreq_fire) begin
      left_r[i_rreq.slot] <= left_r[i_rreq.slot] - 1'b1;
    end
    if (alloc_fire) begin
      job_r[o_alloc_slot]  <= i_alloc.job;
      left_r[o_alloc_slot] <= i_alloc.nvec;
    end
  end

  // ASSERTIONS

  // A slot is granted only while nobody owns it.
  a_hbuf_grant_free :
  assert property (@(posedge i_clk) !i_rst_n || !alloc_fire || !owned_r[o_alloc_slot]);

  // A QR result is written only into an owned slot that waits for it.
  a_hbuf_write_owned :
  assert property (@(posedge i_clk) !i_rst_n || !qout_write
                   || (owned_r[i_qout.slot] && !written_r[i_qout.slot]
                       && job_r[i_qout.slot] == i_qout.job));

  // The unit drops a reference only from a held slot whose count is above zero.
  a_hbuf_ref_not_negative :
  assert property (@(posedge i_clk) !i_rst_n || !rq_pop || (busy_r[rq.slot] && refs_r[rq.slot] != '0));

  // A slot stays held in the unit while a Q^H request at the port or a
  // taken one not yet answered names it.
  a_hbuf_qh_slot_held :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((!i_qhreq_valid || busy_r[i_qhreq_slot])
                       && (!qh_waiting || busy_r[qh_taken_slot_r])));

  // A Q^H request is taken only once the one before it is answered, and
  // every response answers a taken request.
  a_hbuf_qh_one_taken :
  assert property (@(posedge i_clk) !i_rst_n || !qhreq_fire || !qh_waiting);

  a_hbuf_qh_answer_taken :
  assert property (@(posedge i_clk) !i_rst_n || !qh_answer || qh_taken_r);

  // References are dropped only for owned slots with references left
  // (environment check in simulation).
  a_hbuf_ref_owned :
  assert property (@(posedge i_clk) !i_rst_n || !rreq_fire
                   || (owned_r[i_rreq.slot] && left_r[i_rreq.slot] != '0));

endmodule
