// In-order vector dispatch to the search contexts.
module jsd_disp
  import jsd_pkg::*;
#(
    parameter int unsigned ENGINES   = NUM_ENGINES,
    parameter int unsigned OUT_BYTES = CHUNK_BYTES   // bytes per output beat of the data mover
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_killed,

    // VECTORS
    input  logic      i_vrec_valid,
    output logic      o_vrec_ready,
    input  jsd_vrec_t i_vrec,

    // R READ AND JOB END
    output logic                   o_rreq_valid,
    input  logic                   i_rreq_ready,
    output jsd_rreq_t              o_rreq,
    input  logic                   i_rrsp_valid,
    output logic                   o_rrsp_ready,
    input  jsd_rslot_t             i_rrsp,
    output logic                   o_jobend_valid,
    input  logic                   i_jobend_ready,
    output logic       [JOB_W-1:0] o_jobend_job,
    input  logic                   i_jobend_done_valid,
    input  logic       [JOB_W-1:0] i_jobend_done_job,

    // LOAD BUS
    input  logic      [ENGINES*NUM_CTX-1:0] i_ctx_req,
    output logic                            o_load_valid,
    output jsd_load_t                       o_load,

    // REORDER BUFFER
    output logic                     o_alloc_valid,
    input  logic                     i_alloc_ready,
    output jsd_robmeta_t             o_alloc,
    input  logic         [ROB_W-1:0] i_alloc_tag,
    input  logic                     i_rel_valid,
    input  logic         [ROB_W-1:0] i_rel_tag,

    // TRACE
    output logic             o_trc_disp_valid,
    output logic [JOB_W-1:0] o_trc_disp_job,
    output logic [NSC_W-1:0] o_trc_disp_sc
);

  localparam int unsigned CONTEXTS = ENGINES * NUM_CTX;
  localparam int unsigned CTX_INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned COST_W = 7;  // release time of an entry in thirds of a cycle
  localparam int unsigned TIME3_W = 16;
  localparam int unsigned BEAT_W = 2;
  // Cycles from the grant to the last result beat on the result bus, apart
  // from the 4 x budget of the search itself: up to 4 load beats, 8 cycles
  // to the root turn and the end turn, and 29 for the result buffer when the
  // other three contexts of the engine end in the three cycles before it
  // with six-beat results.
  localparam int unsigned LOAD_DRAIN_CYCLES = 41;
  localparam int unsigned DEADLINE_SLACK = 64;
  localparam int unsigned R_TRI = NT_MAX * (NT_MAX + 1) / 2;

  // RELEASE COSTS
  localparam int unsigned COST_KILLED = 3;  // one release cycle
  // A chunk leaves in CHUNK_BYTES / OUT_BYTES beats, each 4/3 cycle at the
  // assumed output rate, so 4/3 cycle in the mm build and 8/3 in the stream
  // build.
  localparam int unsigned COST_CHUNK = 4 * CHUNK_BYTES / OUT_BYTES;
  // With a port narrower than a chunk, the end chunk of a job takes a place
  // in the data mover's chunk queue and holds back the release of the entries
  // behind it like a data chunk. The mm write engine takes it without a write
  // beat, and it is not charged there.
  localparam int unsigned COST_END = OUT_BYTES < CHUNK_BYTES ? COST_CHUNK : 0;
  localparam int unsigned COST_ROW = 6;  // two cycles per row on the row port
  localparam int unsigned COST_SOFT = COST_CHUNK > COST_ROW ? COST_CHUNK : COST_ROW;
  localparam int unsigned HARD_HEAD_BYTES = 4;  // metric and exponent of a hard record
  localparam int unsigned MAX_CHUNKS = 7;  // largest count of the 3-bit chunk counter
  // End markers counted ahead of an entry. A record has at most ROB_DEPTH - 1
  // of them ahead of it in the reorder buffer.
  localparam int unsigned ENDS_W = COST_END == 0 ? 2 : ROB_W;
  localparam int unsigned CHARGE_MAX = MAX_CHUNKS * COST_SOFT + (2 ** ENDS_W - 1) * COST_END;
  localparam int unsigned CHARGE_BITS = $clog2(CHARGE_MAX + 1);
  localparam int unsigned CHARGE_W = CHARGE_BITS > COST_W ? CHARGE_BITS : COST_W;

  // The head's own search end plus its largest record must fit its deadline.
  if (LOAD_DRAIN_CYCLES + MAX_CHUNKS * COST_SOFT / 3 + 1 > DEADLINE_SLACK) begin : g_overhead_check
    $error("jsd_disp: LOAD_DRAIN_CYCLES leaves no room for the output of a record");
  end

  // Vector record with the kill decision taken at its R request.
  typedef struct packed {
    jsd_vrec_t         vrec;
    logic              killed;
    logic [COST_W-1:0] cost3;   // release time, worked out before the queue
    logic [ENDS_W-1:0] ends;    // end markers right ahead of it, saturated
  } rec_t;

  // R as held here, upper triangle only.
  typedef struct packed {
    logic [NT_MAX-1:0][LEVEL_W-1:0] perm;
    jsd_recip_t [NT_MAX-1:0]        recip;
    jsd_rval_t [R_TRI-1:0]          tri_val;
  } rhold_t;

  // Values worked out once per vector for the head.
  typedef struct packed {
    logic [COST_W-1:0]            cost3;
    logic [TIME3_W-1:0]           deadline3;
    logic [TIME3_W-1:0]           search3;
    logic [BEAT_W-1:0]            beats_m1;   // load beats minus one
    logic [NT_MAX-1:0][QAM_W-1:0] level_qam;  // code of every level
  } prep_t;

  // HELPERS
  function automatic jsd_rval_t [NT_MAX-1:0][NT_MAX-1:0] unpack_r(jsd_rval_t [R_TRI-1:0] tri_val);
    jsd_rval_t [NT_MAX-1:0][NT_MAX-1:0] r;
    int k;
    r = '0;
    k = 0;
    for (int i = 0; i < NT_MAX; i++) begin
      for (int j = i; j < NT_MAX; j++) begin
        r[i][j] = tri_val[k];
        k++;
      end
    end
    return r;
  endfunction

  // Release time of a reorder-buffer entry. The output takes COST_CHUNK
  // thirds of a cycle per chunk at the assumed rate. The buffer's one row
  // port also writes and reads one row per 16-lane result beat, so a soft
  // record is charged the larger of the two per beat. A killed entry still
  // takes a release cycle, an end marker one chunk, and a hard record one
  // row each way.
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

  function automatic prep_t prep_of(logic [BUDGET_W-1:0] budget, logic [NT_W-1:0] nt,
                                    logic [NT_MAX-1:0][QAM_W-1:0] qam, logic [COST_W-1:0] cost3,
                                    logic [NT_MAX-1:0][LEVEL_W-1:0] perm);
    prep_t p;
    logic [TIME3_W-1:0] budget12;
    budget12 = (TIME3_W'(budget) << 3) + (TIME3_W'(budget) << 2);
    p.cost3 = cost3;
    p.deadline3 = budget12 + TIME3_W'(3 * DEADLINE_SLACK);
    p.search3 = budget12 + TIME3_W'(3 * LOAD_DRAIN_CYCLES);
    p.beats_m1 = BEAT_W'((nt - 1'b1) >> 1);
    for (int k = 0; k < NT_MAX; k++) begin
      p.level_qam[k] = NT_W'(k) < nt ? qam[perm[k]] : '0;
    end
    return p;
  endfunction

  // RUN FLAG
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // INPUT QUEUE
  logic            a_valid;
  logic            a_pop;
  jsd_vrec_t       a_vrec;
  logic            a_push_ready;
  logic      [1:0] in_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_vrec_t)),
      .DEPTH(2)
  ) u_in_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_vrec_valid && run_r),
      .o_push_ready(a_push_ready),
      .i_push_data (i_vrec),
      .o_pop_valid (a_valid),
      .i_pop_ready (a_pop),
      .o_pop_data  (a_vrec),
      .o_count     (in_count)
  );

  assign o_vrec_ready = a_push_ready && run_r;

  // R REQUEST AND JOB END
  // The read bit is fixed in the first cycle the request is shown, so the
  // request holds still even if the job is killed while it waits.
  logic w_push_ready;
  logic w_push;
  rec_t w_push_rec;
  logic rreq_shown_r;
  logic rreq_read_r;
  logic rreq_read;
  logic rreq_fire;
  logic jobend_sent_r;
  logic jobend_done_r;
  logic jobend_done_now;

  assign rreq_read = rreq_shown_r ? rreq_read_r : !i_killed[a_vrec.job];
  assign o_rreq_valid = a_valid && !a_vrec.eoj && w_push_ready;
  assign o_rreq.slot = a_vrec.slot;
  assign o_rreq.read = rreq_read;
  assign rreq_fire = o_rreq_valid && i_rreq_ready;

  assign o_jobend_valid = a_valid && a_vrec.eoj && !jobend_sent_r;
  assign o_jobend_job = a_vrec.job;
  assign jobend_done_now = jobend_done_r
      || (jobend_sent_r && i_jobend_done_valid && i_jobend_done_job == a_vrec.job);

  assign a_pop = rreq_fire || (a_valid && a_vrec.eoj && jobend_done_now && w_push_ready);
  assign w_push = a_pop;

  // END MARKERS AHEAD
  logic [ENDS_W-1:0] ends_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_r <= '0;
    end else if (w_push) begin
      if (!a_vrec.eoj) begin
        ends_r <= '0;
      end else if (ends_r != '1) begin
        ends_r <= ends_r + 1'b1;
      end
    end
  end

  always_comb begin
    w_push_rec.vrec = a_vrec;
    w_push_rec.killed = a_vrec.eoj ? i_killed[a_vrec.job] : !rreq_read;
    w_push_rec.cost3 =
        cost3_of(a_vrec.vp.out_hard, a_vrec.vp.nt, a_vrec.vp.qam, a_vrec.eoj, w_push_rec.killed);
    w_push_rec.ends = a_vrec.eoj ? '0 : ends_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_shown_r  <= 1'b0;
      rreq_read_r   <= 1'b0;
      jobend_sent_r <= 1'b0;
      jobend_done_r <= 1'b0;
    end else begin
      if (a_pop) begin
        rreq_shown_r <= 1'b0;
      end else if (o_rreq_valid) begin
        rreq_shown_r <= 1'b1;
        rreq_read_r  <= rreq_read;
      end
      if (a_pop) begin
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

  // WAITING QUEUE
  // Records whose R request has been taken, oldest first. The head is the
  // next one to get a reorder-buffer entry.
  logic b_valid;
  logic b_pop;
  rec_t b_rec;
  logic b_live;
  logic [2:0] wait_count;

  jsd_fifo #(
      .WIDTH($bits(rec_t)),
      .DEPTH(4)
  ) u_wait_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(w_push),
      .o_push_ready(w_push_ready),
      .i_push_data (w_push_rec),
      .o_pop_valid (b_valid),
      .i_pop_ready (b_pop),
      .o_pop_data  (b_rec),
      .o_count     (wait_count)
  );

  assign b_live = !b_rec.vrec.eoj && !b_rec.killed;

  // R RESPONSE HOLD
  // Responses come in the order of the live records, so the held response
  // always belongs to the oldest live record in the waiting queue.
  logic   r_hold_valid_r;
  rhold_t r_hold_r;
  logic   rrsp_fire;
  rhold_t r_head;
  logic   r_head_valid;
  logic   b_move;
  rhold_t rrsp_packed;

  // Only the upper triangle, the reciprocals and the permutation are kept.
  always_comb begin
    int k;
    rrsp_packed.perm    = i_rrsp.perm;
    rrsp_packed.recip   = i_rrsp.recip;
    rrsp_packed.tri_val = '0;
    k = 0;
    for (int i = 0; i < NT_MAX; i++) begin
      for (int j = i; j < NT_MAX; j++) begin
        rrsp_packed.tri_val[k] = i_rrsp.r[i][j];
        k++;
      end
    end
  end

  assign o_rrsp_ready = run_r && !r_hold_valid_r;
  assign rrsp_fire    = i_rrsp_valid && o_rrsp_ready;
  assign r_head_valid = r_hold_valid_r || rrsp_fire;
  assign r_head       = r_hold_valid_r ? r_hold_r : rrsp_packed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_hold_valid_r <= 1'b0;
    end else begin
      r_hold_valid_r <= (r_hold_valid_r && !b_move) || rrsp_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rrsp_fire) begin
      r_hold_r <= rrsp_packed;
    end
  end

  // HEAD STATE
  logic                c_valid_r;
  logic                c_granted_r;
  rec_t                c_rec_r;
  rhold_t              c_r_r;
  prep_t               c_prep_r;
  logic   [ ROB_W-1:0] c_tag_r;
  logic   [BEAT_W-1:0] c_beat_r;
  logic                c_waiting;
  logic                c_last_now;
  logic                c_can_load;
  logic                grant;

  assign c_waiting = c_valid_r && !c_granted_r;
  assign c_last_now = (grant && c_prep_r.beats_m1 == '0)
      || (c_granted_r && c_beat_r == c_prep_r.beats_m1);
  assign c_can_load = !c_valid_r || c_last_now;

  // REORDER BUFFER ALLOCATION
  // A killed record or end marker is allocated only when no vector waits
  // for a grant, so that allocation and trace order follow the record order.
  logic                     alloc_valid_r;
  jsd_robmeta_t             alloc_r;
  logic                     alloc_fire;
  logic                     b_alloc_done_r;
  logic         [ROB_W-1:0] b_tag_r;
  logic                     alloc_start;
  jsd_robmeta_t             alloc_meta;

  assign alloc_fire = alloc_valid_r && i_alloc_ready;
  assign alloc_start = b_valid && !alloc_valid_r && !b_alloc_done_r
      && (b_live ? r_head_valid : !c_waiting);

  always_comb begin
    alloc_meta           = '0;
    alloc_meta.job       = b_rec.vrec.job;
    alloc_meta.sc        = b_rec.vrec.sc;
    alloc_meta.eoj       = b_rec.vrec.eoj;
    alloc_meta.bad       = b_rec.vrec.bad;
    alloc_meta.killed    = b_rec.killed;
    alloc_meta.nt        = b_rec.vrec.vp.nt;
    alloc_meta.qam       = b_rec.vrec.vp.qam;
    alloc_meta.perm      = b_live ? r_head.perm : '0;
    alloc_meta.out_hard  = b_rec.vrec.vp.out_hard;
    alloc_meta.clip      = b_rec.vrec.vp.clip;
    alloc_meta.llr_shift = b_rec.vrec.vp.llr_shift;
    alloc_meta.sigma2inv = b_rec.vrec.sigma2inv;
    alloc_meta.exponent  = b_rec.vrec.exponent;
    alloc_meta.unbounded = b_rec.vrec.vp.unbounded;
    alloc_meta.budget    = b_rec.vrec.vp.budget;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r <= 1'b0;
    end else begin
      alloc_valid_r <= alloc_start || (alloc_valid_r && !i_alloc_ready);
    end
  end

  // The release time and kind of the entry are kept beside it, so that the
  // admission bound is fed from flops and not through the queue's read mux.
  // They still hold while the entry waits behind the head, because the queue
  // head moves on only after that. The reorder buffer reports no release for
  // an end marker, so the entry behind it carries its cost in the backlog.
  logic [CHARGE_W-1:0] alloc_cost3_r;  // with the end markers ahead
  logic [  COST_W-1:0] alloc_out3_r;  // its own
  logic                alloc_live_r;
  logic [CHARGE_W-1:0] ends_cost3;

  assign ends_cost3 = CHARGE_W'(int'(b_rec.ends) * COST_END);

  always_ff @(posedge i_clk) begin
    if (alloc_start) begin
      alloc_r       <= alloc_meta;
      alloc_cost3_r <= CHARGE_W'(int'(b_rec.cost3) + int'(ends_cost3));
      alloc_out3_r  <= b_rec.cost3;
      alloc_live_r  <= b_live;
    end
  end

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc       = alloc_r;

  // A live record moves to the head when its entry is allocated and the
  // head is free, or frees in this cycle with its last load beat.
  logic             b_move_now;
  logic [ROB_W-1:0] move_tag;

  assign b_move_now = b_valid && b_live && c_can_load && ((alloc_fire) || b_alloc_done_r);
  assign b_move     = b_move_now;
  assign move_tag   = b_alloc_done_r ? b_tag_r : i_alloc_tag;
  assign b_pop      = b_move || (alloc_fire && !b_live);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_alloc_done_r <= 1'b0;
      b_tag_r        <= '0;
    end else begin
      if (b_move) begin
        b_alloc_done_r <= 1'b0;
      end else if (alloc_fire && b_live) begin
        b_alloc_done_r <= 1'b1;
        b_tag_r        <= i_alloc_tag;
      end
    end
  end

  // CONTEXT REQUESTS
  // A granted context is masked until its request has been seen low, since
  // the engine drops it only after the first beat has arrived. The eligible
  // set is worked out a cycle ahead from the next request and mask, to keep
  // the mask off the arbiter's path.
  logic [   CONTEXTS-1:0] ctx_req_r;
  logic [   CONTEXTS-1:0] ctx_mask_r;
  logic [   CONTEXTS-1:0] ctx_mask_nxt;
  logic [   CONTEXTS-1:0] ctx_eligible_nxt;
  logic [   CONTEXTS-1:0] ctx_eligible_r;
  logic                   ctx_any_r;
  logic [   CONTEXTS-1:0] ctx_grant;
  logic [CTX_INDEX_W-1:0] ctx_index;
  logic                   admit;

  assign ctx_mask_nxt     = (ctx_mask_r & ctx_req_r) | (grant ? ctx_grant : '0);
  assign ctx_eligible_nxt = i_ctx_req & ~ctx_mask_nxt;

  jsd_rr_arb #(
      .NUM_REQ(CONTEXTS)
  ) u_ctx_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (ctx_eligible_r),
      .i_accept     (grant),
      .o_grant      (ctx_grant),
      .o_grant_index(ctx_index)
  );

  assign grant = c_waiting && admit && ctx_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_req_r    <= '0;
      ctx_mask_r   <= '0;
      ctx_eligible_r <= '0;
      ctx_any_r    <= 1'b0;
    end else begin
      ctx_req_r    <= i_ctx_req;
      ctx_mask_r   <= ctx_mask_nxt;
      ctx_eligible_r <= ctx_eligible_nxt;
      ctx_any_r    <= ctx_eligible_nxt != '0;
    end
  end

  // HEAD REGISTERS
  logic [ENG_W-1:0] c_engine_r;
  logic [CTX_W-1:0] c_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r   <= 1'b0;
      c_granted_r <= 1'b0;
      c_beat_r    <= '0;
      c_engine_r  <= '0;
      c_ctx_r     <= '0;
    end else begin
      if (b_move) begin
        c_valid_r   <= 1'b1;
        c_granted_r <= 1'b0;
        c_beat_r    <= '0;
      end else if (c_last_now) begin
        c_valid_r   <= 1'b0;
        c_granted_r <= 1'b0;
      end else if (grant) begin
        c_granted_r <= 1'b1;
        c_beat_r    <= BEAT_W'(1);
      end else if (c_granted_r) begin
        c_beat_r <= c_beat_r + 1'b1;
      end
      if (grant) begin
        c_engine_r <= ENG_W'(ctx_index >> CTX_W);
        c_ctx_r    <= ctx_index[CTX_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_move) begin
      c_rec_r <= b_rec;
      c_r_r <= r_head;
      c_prep_r <= prep_of(
          b_rec.vrec.vp.budget, b_rec.vrec.vp.nt, b_rec.vrec.vp.qam, b_rec.cost3, r_head.perm
      );
      c_tag_r <= move_tag;
    end
  end

  // ADMISSION
  // End markers are left out of the admission count, because the reorder
  // buffer gives no release pulse for them. They move the bound when they are
  // allocated, and the entry after them carries them in the backlog.
  logic adm_alloc_valid;
  logic adm_end_valid;

  assign adm_alloc_valid = alloc_fire && !o_alloc.eoj;
  assign adm_end_valid   = alloc_fire && o_alloc.eoj;

  jsd_disp_adm #(
      .COST_W     (COST_W),
      .CHARGE_W   (CHARGE_W),
      .TIME3_W    (TIME3_W),
      .END_CHARGED(COST_END != 0)
  ) u_adm (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (adm_alloc_valid),
      .i_alloc_tag     (i_alloc_tag),
      .i_alloc_cost3   (alloc_cost3_r),
      .i_alloc_out3    (alloc_out3_r),
      .i_alloc_live    (alloc_live_r),
      .i_end_valid     (adm_end_valid),
      .i_grant_valid   (grant),
      .i_grant_tag     (c_tag_r),
      .i_rel_valid     (i_rel_valid),
      .i_rel_tag       (i_rel_tag),
      .i_head_valid    (c_waiting),
      .i_head_unbounded(c_rec_r.vrec.vp.unbounded),
      .i_head_cost3    (c_prep_r.cost3),
      .i_head_deadline3(c_prep_r.deadline3),
      .i_head_search3  (c_prep_r.search3),
      .i_behind_valid  (b_alloc_done_r),
      .i_behind_cost3  (alloc_cost3_r),
      .o_admit         (admit)
  );

  // LOAD BEATS
  logic                               load_valid_r;
  jsd_load_t                          load_r;
  logic                               beat_now;
  logic      [BEAT_W-1:0]             beat_index;
  jsd_load_t                          beat;
  jsd_rval_t [NT_MAX-1:0][NT_MAX-1:0] c_r_full;

  assign beat_now   = grant || (c_granted_r && c_valid_r);
  assign beat_index = grant ? '0 : c_beat_r;
  assign c_r_full   = unpack_r(c_r_r.tri_val);

  always_comb begin
    int row;
    beat                 = '0;
    beat.engine          = grant ? ENG_W'(ctx_index >> CTX_W) : c_engine_r;
    beat.ctx             = grant ? ctx_index[CTX_W-1:0] : c_ctx_r;
    beat.pair            = beat_index;
    beat.first           = beat_index == '0;
    beat.last            = beat_index == c_prep_r.beats_m1;
    beat.hdr.clip_metric = c_rec_r.vrec.clip_metric;
    beat.hdr.nt          = c_rec_r.vrec.vp.nt;
    beat.hdr.out_hard    = c_rec_r.vrec.vp.out_hard;
    beat.hdr.unbounded   = c_rec_r.vrec.vp.unbounded;
    beat.hdr.budget      = c_rec_r.vrec.vp.budget;
    beat.hdr.perm        = c_r_r.perm;
    beat.hdr.tag         = c_tag_r;
    beat.hdr.job         = c_rec_r.vrec.job;
    for (int half = 0; half < 2; half++) begin
      row = 2 * int'(beat_index) + half;
      if (row < int'(c_rec_r.vrec.vp.nt)) begin
        beat.level[half].r     = c_r_full[row];
        beat.level[half].recip = c_r_r.recip[row];
        beat.level[half].ybar  = c_rec_r.vrec.ybar[row];
        beat.level[half].qam   = c_prep_r.level_qam[row];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
    end else begin
      load_valid_r <= beat_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_now) begin
      load_r <= beat;
    end
  end

  assign o_load_valid = load_valid_r;
  assign o_load       = load_r;

  // TRACE
  logic             trc_valid_r;
  logic [JOB_W-1:0] trc_job_r;
  logic [NSC_W-1:0] trc_sc_r;
  logic             killed_alloc;

  assign killed_alloc = alloc_fire && b_rec.killed && !b_rec.vrec.eoj;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trc_valid_r <= 1'b0;
      trc_job_r   <= '0;
      trc_sc_r    <= '0;
    end else begin
      trc_valid_r <= grant || killed_alloc;
      if (grant) begin
        trc_job_r <= c_rec_r.vrec.job;
        trc_sc_r  <= c_rec_r.vrec.sc;
      end else if (killed_alloc) begin
        trc_job_r <= b_rec.vrec.job;
        trc_sc_r  <= b_rec.vrec.sc;
      end
    end
  end

  assign o_trc_disp_valid = trc_valid_r;
  assign o_trc_disp_job   = trc_job_r;
  assign o_trc_disp_sc    = trc_sc_r;

  // UNUSED
  // The lower triangle of R, the exponent and the singular flags of the R
  // response are not needed for the search. The head is never killed, its
  // release time is kept with its other prepared values, and the end markers
  // ahead of it were counted at its allocation.
  logic unused;

  always_comb begin
    unused = ^{in_count, wait_count, i_rrsp.exponent, i_rrsp.singular, c_rec_r.killed,
               c_rec_r.cost3, c_rec_r.ends};
    for (int i = 1; i < NT_MAX; i++) begin
      for (int j = 0; j < i; j++) begin
        unused = unused ^ (^i_rrsp.r[i][j]);
      end
    end
  end

  // ASSERTIONS
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_vrec_valid,
        i_rreq_ready,
        i_rrsp_valid,
        i_jobend_ready,
        i_jobend_done_valid,
        i_alloc_ready,
        i_rel_valid,
        i_ctx_req
      }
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

  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && !i_alloc_ready |=> o_alloc_valid && $stable(
      o_alloc
  ));

  a_jobend_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_jobend_done_valid |-> a_valid && a_vrec.eoj && jobend_sent_r && !jobend_done_r
      && i_jobend_done_job == a_vrec.job);

  a_grant_to_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> $onehot(
      ctx_grant
  ) && (ctx_grant & ~ctx_req_r) == '0);

  a_grant_context_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> (ctx_grant & ctx_mask_r) == '0);

  a_eligible_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_eligible_r == (ctx_req_r & ~ctx_mask_r) && ctx_any_r == (ctx_eligible_r != '0));

  a_alloc_kept_matches_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_valid_r || b_alloc_done_r |-> b_valid && alloc_out3_r == b_rec.cost3
      && int'(alloc_cost3_r) == int'(b_rec.cost3) + int'(ends_cost3) && alloc_live_r == b_live);

  a_move_has_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_move |-> r_head_valid);

  a_one_trace_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant && killed_alloc));

  a_beats_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !o_load.last |=> o_load_valid && !o_load.first
      && o_load.pair == $past(
      o_load.pair
  ) + 1'b1);

`ifndef SYNTHESIS
  // An entry allocated right after an end marker carries the marker's cost
  // on top of its own in the backlog.
  logic alloc_after_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_after_end_r <= 1'b0;
    end else if (alloc_fire) begin
      alloc_after_end_r <= o_alloc.eoj;
    end
  end

  a_end_charged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_fire && !o_alloc.eoj && alloc_after_end_r |-> int'(alloc_cost3_r) >= int'(alloc_out3_r)
      + int'(COST_END));

  // Allocation in record order: tags come back consecutively.
  logic             tag_seen_r;
  logic [ROB_W-1:0] tag_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_seen_r <= 1'b0;
      tag_last_r <= '0;
    end else if (alloc_fire) begin
      tag_seen_r <= 1'b1;
      tag_last_r <= i_alloc_tag;
    end
  end

  a_alloc_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_fire && tag_seen_r |-> i_alloc_tag == tag_last_r + 1'b1);

  // Grants in allocation order. The tags of the live entries that are
  // allocated and not yet granted are queued, and each grant must take the
  // oldest. A distance between tags would not do, because killed entries
  // and end markers are allocated and released without a grant, so the
  // tags can wrap any number of times from one grant to the next.
  localparam int unsigned WAIT_DEPTH = 4;
  localparam int unsigned WAIT_W = $clog2(WAIT_DEPTH);

  logic [WAIT_DEPTH-1:0][ROB_W-1:0] wait_tag_r;
  logic [      WAIT_W:0]            wait_count_r;
  logic [    WAIT_W-1:0]            wait_put;
  logic                             alloc_live;

  assign alloc_live = alloc_fire && !o_alloc.eoj && !o_alloc.killed;
  assign wait_put   = WAIT_W'(wait_count_r - (WAIT_W + 1)'(grant));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
    end else begin
      wait_count_r <= wait_count_r + (WAIT_W + 1)'(alloc_live) - (WAIT_W + 1)'(grant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant) begin
      for (int i = 0; i < WAIT_DEPTH - 1; i++) begin
        wait_tag_r[i] <= wait_tag_r[i+1];
      end
    end
    if (alloc_live) begin
      wait_tag_r[wait_put] <= i_alloc_tag;
    end
  end

  a_grant_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> wait_count_r != '0 && c_tag_r == wait_tag_r[0]);

  // Only the head and one entry behind it can wait for a grant.
  a_grant_waiting_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_count_r <= 2);
`endif

endmodule
