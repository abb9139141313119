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
    input  logic                     i_rel_end_valid,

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
  // The end chunk of a job holds back the entries behind it like a data
  // chunk: it takes a place in the stream data mover's chunk queue, or a
  // cycle and a write-address place in the mm write engine.
  localparam int unsigned COST_END = COST_CHUNK;
  // On a running output the mm write engine takes an end chunk in one cycle
  // of its input, and the job's last partial beat that it pushes is already
  // counted in the chunks of its records, because every region starts
  // 16-byte aligned. The bound charges it that cycle only.
  localparam int unsigned COST_END_RUN = OUT_BYTES < CHUNK_BYTES ? COST_CHUNK : 3;
  localparam int unsigned COST_ROW = 6;  // two cycles per row on the row port
  localparam int unsigned COST_SOFT = COST_CHUNK > COST_ROW ? COST_CHUNK : COST_ROW;
  localparam int unsigned MAX_CHUNKS = 7;  // largest count of the 3-bit chunk counter

  // The head's own search end plus its largest record must fit its deadline.
  if (LOAD_DRAIN_CYCLES + MAX_CHUNKS * COST_SOFT / 3 + 1 > DEADLINE_SLACK) begin : g_overhead_check
    $error("jsd_disp: LOAD_DRAIN_CYCLES leaves no room for the output of a record");
  end

  // The admission compares the bound with the deadline less the output time,
  // which must not go below zero, and takes one cycle off every charge.
  if (2 ** COST_W > 3 * DEADLINE_SLACK || COST_KILLED < 3 || COST_CHUNK < 3) begin : g_charge_check
    $error("jsd_disp: a release time is out of the range that the admission takes");
  end

  // R as held here, upper triangle only.
  typedef struct packed {
    logic [NT_MAX-1:0][LEVEL_W-1:0] perm;
    jsd_recip_t [NT_MAX-1:0]        recip;
    jsd_rval_t [R_TRI-1:0]          tri_val;
  } rhold_t;

  // Values worked out once per vector for the head.
  typedef struct packed {
    logic [COST_W-1:0]            step3;      // output time less one cycle
    logic [TIME3_W-1:0]           alone3;     // search end plus step3
    logic [TIME3_W-1:0]           room3;      // deadline less output time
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

  // The search end of an unbounded vector is zero, which keeps the select on
  // its flag off the path of the release bound. The sums that the bound and
  // the check would add to the head's output time are formed here.
  function automatic prep_t prep_of(logic [BUDGET_W-1:0] budget, logic unbounded,
                                    logic [NT_W-1:0] nt, logic [NT_MAX-1:0][QAM_W-1:0] qam,
                                    logic [COST_W-1:0] cost3, logic [NT_MAX-1:0][LEVEL_W-1:0] perm);
    prep_t p;
    logic [TIME3_W-1:0] budget12;
    budget12 = (TIME3_W'(budget) << 3) + (TIME3_W'(budget) << 2);
    p.step3 = cost3 - COST_W'(3);
    p.deadline3 = budget12 + TIME3_W'(3 * DEADLINE_SLACK);
    p.search3 = unbounded ? '0 : budget12 + TIME3_W'(3 * LOAD_DRAIN_CYCLES);
    p.alone3 = p.search3 + TIME3_W'(p.step3);
    p.room3 = p.deadline3 - TIME3_W'(cost3);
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

  // INTAKE
  logic                   wait_valid;
  logic                   wait_pop;
  jsd_vrec_t              wait_vrec;
  logic                   wait_killed;
  logic      [COST_W-1:0] wait_cost3;
  logic                   wait_live;
  logic                   wait_move;

  jsd_disp_intake #(
      .COST_W     (COST_W),
      .COST_KILLED(COST_KILLED),
      .COST_CHUNK (COST_CHUNK),
      .COST_END   (COST_END),
      .COST_SOFT  (COST_SOFT)
  ) u_intake (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (run_r),
      .i_killed           (i_killed),
      .i_vrec_valid       (i_vrec_valid),
      .o_vrec_ready       (o_vrec_ready),
      .i_vrec             (i_vrec),
      .o_rreq_valid       (o_rreq_valid),
      .i_rreq_ready       (i_rreq_ready),
      .o_rreq             (o_rreq),
      .o_jobend_valid     (o_jobend_valid),
      .i_jobend_ready     (i_jobend_ready),
      .o_jobend_job       (o_jobend_job),
      .i_jobend_done_valid(i_jobend_done_valid),
      .i_jobend_done_job  (i_jobend_done_job),
      .o_wait_valid       (wait_valid),
      .i_wait_pop         (wait_pop),
      .o_wait_vrec        (wait_vrec),
      .o_wait_killed      (wait_killed),
      .o_wait_cost3       (wait_cost3)
  );

  assign wait_live = !wait_vrec.eoj && !wait_killed;

  // R RESPONSE HOLD
  // Responses come in the order of the live records, so the held response
  // always belongs to the oldest live record in the waiting queue.
  logic   r_hold_valid_r;
  rhold_t r_hold_r;
  logic   rrsp_fire;
  rhold_t r_head;
  logic   r_head_valid;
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
      r_hold_valid_r <= (r_hold_valid_r && !wait_move) || rrsp_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rrsp_fire) begin
      r_hold_r <= rrsp_packed;
    end
  end

  // HEAD STATE
  logic                   head_valid_r;
  logic                   head_granted_r;
  jsd_vrec_t              head_vrec_r;
  rhold_t                 head_r_r;
  prep_t                  head_prep_r;
  logic      [ ROB_W-1:0] head_tag_r;
  logic      [BEAT_W-1:0] head_beat_r;
  logic                   head_waiting;
  logic                   head_last_now;
  logic                   head_can_load;
  logic                   grant;

  // The admission check reads its own copy of the unbounded flag, because
  // the other one fans out to the entry table and the load beat.
  (* keep *)logic                   head_unbounded_r;

  assign head_waiting = head_valid_r && !head_granted_r;
  assign head_last_now = (grant && head_prep_r.beats_m1 == '0)
      || (head_granted_r && head_beat_r == head_prep_r.beats_m1);
  assign head_can_load = !head_valid_r || head_last_now;

  // REORDER BUFFER ALLOCATION
  // A killed record or end marker is allocated only when no vector waits
  // for a grant, so that allocation and trace order follow the record order.
  logic                     alloc_valid_r;
  jsd_robmeta_t             alloc_r;
  logic                     alloc_fire;
  logic                     wait_alloc_done_r;
  logic         [ROB_W-1:0] wait_alloc_tag_r;
  logic                     alloc_start;
  jsd_robmeta_t             alloc_meta;

  assign alloc_fire = alloc_valid_r && i_alloc_ready;
  assign alloc_start = wait_valid && !alloc_valid_r && !wait_alloc_done_r
      && (wait_live ? r_head_valid : !head_waiting);

  always_comb begin
    alloc_meta           = '0;
    alloc_meta.job       = wait_vrec.job;
    alloc_meta.sc        = wait_vrec.sc;
    alloc_meta.eoj       = wait_vrec.eoj;
    alloc_meta.bad       = wait_vrec.bad;
    alloc_meta.killed    = wait_killed;
    alloc_meta.nt        = wait_vrec.vp.nt;
    alloc_meta.qam       = wait_vrec.vp.qam;
    alloc_meta.perm      = wait_live ? r_head.perm : '0;
    alloc_meta.out_hard  = wait_vrec.vp.out_hard;
    alloc_meta.clip      = wait_vrec.vp.clip;
    alloc_meta.llr_shift = wait_vrec.vp.llr_shift;
    alloc_meta.sigma2inv = wait_vrec.sigma2inv;
    alloc_meta.exponent  = wait_vrec.exponent;
    alloc_meta.unbounded = wait_vrec.vp.unbounded;
    alloc_meta.budget    = wait_vrec.vp.budget;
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
  // head moves on only after that.
  logic [COST_W-1:0] alloc_cost3_r;
  logic              alloc_live_r;

  always_ff @(posedge i_clk) begin
    if (alloc_start) begin
      alloc_r       <= alloc_meta;
      alloc_cost3_r <= wait_cost3;
      alloc_live_r  <= wait_live;
    end
  end

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc       = alloc_r;

  // A live record moves to the head when its entry is allocated and the
  // head is free, or frees in this cycle with its last load beat.
  logic [ROB_W-1:0] move_tag;

  assign wait_move = wait_valid && wait_live && head_can_load && (alloc_fire || wait_alloc_done_r);
  assign move_tag  = wait_alloc_done_r ? wait_alloc_tag_r : i_alloc_tag;
  assign wait_pop  = wait_move || (alloc_fire && !wait_live);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_alloc_done_r <= 1'b0;
      wait_alloc_tag_r  <= '0;
    end else begin
      if (wait_move) begin
        wait_alloc_done_r <= 1'b0;
      end else if (alloc_fire && wait_live) begin
        wait_alloc_done_r <= 1'b1;
        wait_alloc_tag_r  <= i_alloc_tag;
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

  assign grant = head_waiting && admit && ctx_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_req_r      <= '0;
      ctx_mask_r     <= '0;
      ctx_eligible_r <= '0;
      ctx_any_r      <= 1'b0;
    end else begin
      ctx_req_r      <= i_ctx_req;
      ctx_mask_r     <= ctx_mask_nxt;
      ctx_eligible_r <= ctx_eligible_nxt;
      ctx_any_r      <= ctx_eligible_nxt != '0;
    end
  end

  // HEAD REGISTERS
  logic [ENG_W-1:0] head_engine_r;
  logic [CTX_W-1:0] head_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r   <= 1'b0;
      head_granted_r <= 1'b0;
      head_beat_r    <= '0;
      head_engine_r  <= '0;
      head_ctx_r     <= '0;
    end else begin
      if (wait_move) begin
        head_valid_r   <= 1'b1;
        head_granted_r <= 1'b0;
        head_beat_r    <= '0;
      end else if (head_last_now) begin
        head_valid_r   <= 1'b0;
        head_granted_r <= 1'b0;
      end else if (grant) begin
        head_granted_r <= 1'b1;
        head_beat_r    <= BEAT_W'(1);
      end else if (head_granted_r) begin
        head_beat_r <= head_beat_r + 1'b1;
      end
      if (grant) begin
        head_engine_r <= ENG_W'(ctx_index >> CTX_W);
        head_ctx_r    <= ctx_index[CTX_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wait_move) begin
      head_vrec_r <= wait_vrec;
      head_unbounded_r <= wait_vrec.vp.unbounded;
      head_r_r <= r_head;
      head_prep_r <= prep_of(
          wait_vrec.vp.budget,
          wait_vrec.vp.unbounded,
          wait_vrec.vp.nt,
          wait_vrec.vp.qam,
          wait_cost3,
          r_head.perm
      );
      head_tag_r <= move_tag;
    end
  end

  // ADMISSION
  // Every allocation is an admission item, end markers included, and the
  // reorder buffer reports the release of each.
  jsd_disp_adm #(
      .COST_W      (COST_W),
      .COST_END    (COST_END),
      .COST_END_RUN(COST_END_RUN),
      .TIME3_W     (TIME3_W)
  ) u_adm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc_valid    (alloc_fire),
      .i_alloc_tag      (i_alloc_tag),
      .i_alloc_cost3    (alloc_cost3_r),
      .i_alloc_live     (alloc_live_r),
      .i_alloc_end      (o_alloc.eoj),
      .i_grant_valid    (grant),
      .i_grant_tag      (head_tag_r),
      .i_rel_valid      (i_rel_valid),
      .i_rel_tag        (i_rel_tag),
      .i_rel_end_valid  (i_rel_end_valid),
      .i_head_valid     (head_waiting),
      .i_head_unbounded (head_unbounded_r),
      .i_grant_unbounded(head_vrec_r.vp.unbounded),
      .i_head_step3     (head_prep_r.step3),
      .i_head_alone3    (head_prep_r.alone3),
      .i_head_room3     (head_prep_r.room3),
      .i_head_deadline3 (head_prep_r.deadline3),
      .i_head_search3   (head_prep_r.search3),
      .i_behind_valid   (wait_alloc_done_r),
      .i_behind_cost3   (alloc_cost3_r),
      .o_admit          (admit)
  );

  // LOAD BEATS
  logic                               load_valid_r;
  jsd_load_t                          load_r;
  logic                               beat_now;
  logic      [BEAT_W-1:0]             beat_index;
  jsd_load_t                          beat;
  jsd_rval_t [NT_MAX-1:0][NT_MAX-1:0] head_r_full;

  assign beat_now = grant || (head_granted_r && head_valid_r);
  assign beat_index = grant ? '0 : head_beat_r;
  assign head_r_full = unpack_r(head_r_r.tri_val);

  always_comb begin
    int row;
    beat                 = '0;
    beat.engine          = grant ? ENG_W'(ctx_index >> CTX_W) : head_engine_r;
    beat.ctx             = grant ? ctx_index[CTX_W-1:0] : head_ctx_r;
    beat.pair            = beat_index;
    beat.first           = beat_index == '0;
    beat.last            = beat_index == head_prep_r.beats_m1;
    beat.hdr.clip_metric = head_vrec_r.clip_metric;
    beat.hdr.nt          = head_vrec_r.vp.nt;
    beat.hdr.out_hard    = head_vrec_r.vp.out_hard;
    beat.hdr.unbounded   = head_vrec_r.vp.unbounded;
    beat.hdr.budget      = head_vrec_r.vp.budget;
    beat.hdr.lookahead   = head_vrec_r.vp.lookahead;
    beat.hdr.perm        = head_r_r.perm;
    beat.hdr.tag         = head_tag_r;
    beat.hdr.job         = head_vrec_r.job;
    for (int half = 0; half < 2; half++) begin
      row = 2 * int'(beat_index) + half;
      if (row < int'(head_vrec_r.vp.nt)) begin
        beat.level[half].r     = head_r_full[row];
        beat.level[half].recip = head_r_r.recip[row];
        beat.level[half].ybar  = head_vrec_r.ybar[row];
        beat.level[half].qam   = head_prep_r.level_qam[row];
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

  assign killed_alloc = alloc_fire && wait_killed && !wait_vrec.eoj;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trc_valid_r <= 1'b0;
      trc_job_r   <= '0;
      trc_sc_r    <= '0;
    end else begin
      trc_valid_r <= grant || killed_alloc;
      if (grant) begin
        trc_job_r <= head_vrec_r.job;
        trc_sc_r  <= head_vrec_r.sc;
      end else if (killed_alloc) begin
        trc_job_r <= wait_vrec.job;
        trc_sc_r  <= wait_vrec.sc;
      end
    end
  end

  assign o_trc_disp_valid = trc_valid_r;
  assign o_trc_disp_job   = trc_job_r;
  assign o_trc_disp_sc    = trc_sc_r;

  // UNUSED
  // The lower triangle of R, the exponent and the singular flags of the R
  // response are not needed for the search. The head is always a live vector,
  // and its slot, scale and exponent went out with its R request and entry.
  logic unused;

  always_comb begin
    unused = ^{i_rrsp.exponent, i_rrsp.singular, head_vrec_r.slot, head_vrec_r.eoj, head_vrec_r.bad,
               head_vrec_r.sigma2inv, head_vrec_r.exponent};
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
        i_rel_end_valid,
        i_ctx_req
      }
  ));

  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && !i_alloc_ready |=> o_alloc_valid && $stable(
      o_alloc
  ));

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
      alloc_valid_r || wait_alloc_done_r |-> wait_valid && alloc_cost3_r == wait_cost3
      && alloc_live_r == wait_live);

  a_move_has_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_move |-> r_head_valid);

  a_one_trace_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant && killed_alloc));

  a_beats_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !o_load.last |=> o_load_valid && !o_load.first
      && o_load.pair == $past(
      o_load.pair
  ) + 1'b1);

`ifndef SYNTHESIS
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
      grant |-> wait_count_r != '0 && head_tag_r == wait_tag_r[0]);

  // Only the head and one entry behind it can wait for a grant.
  a_grant_waiting_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_count_r <= 2);
`endif

endmodule
