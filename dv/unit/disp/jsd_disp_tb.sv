// Test of jsd_disp with stub channel store, engines and reorder buffer.
// SCENARIO 0 runs random jobs, 1 the 8x8 4096-QAM budget-128 burst into 48
// idle contexts, 2 the utilization operating point, 3 a killed job
// queued behind a long search and ahead of a small-budget job, and 4 killed
// jobs of 56 to 68 vectors between live ones, so that 59 to 71 entries are
// allocated from one grant to the next and the tags wrap in between. 5 runs
// forty short 8x8 4096-QAM soft jobs at budget 8 while the output is held in
// the first 128 cycles of 40 periods of 256. 6 runs the same output and
// vectors with END_RUN bad jobs after each live job, so that the end markers
// of a whole run wait in the reorder buffer ahead of the next job's first
// vector. 7 holds the output from the last release of a live job until a
// run of END_RUN bad jobs has been allocated and the budget-1 vector after
// it waits at the head, so that the run is still there when that vector is
// dispatched. With OUT_BYTES under a chunk the output is the stream data
// mover's chunk queue in front of a narrower port.
module jsd_disp_tb
  import jsd_pkg::*;
#(
    parameter int SCENARIO      = 0,
    parameter int JOBS          = 16,
    parameter int READY_PERCENT = 75,      // stub readies on the internal ports
    parameter int OUT_EXACT     = 1,       // output ready exactly three cycles in four
    parameter int ENGINE_EXTRA  = 28,      // cycles past 4 x budget from first beat to result
    parameter int CONTEXTS_USED = 48,      // contexts that ever request
    parameter int MAX_CYCLES    = 400000,
    parameter int RESET_AT      = 0,       // cycle of a reset in mid-traffic, 0 for none
    parameter int OUT_BYTES     = CHUNK_BYTES,  // bytes per output beat
    parameter int END_RUN       = 12       // bad jobs after each live job in scenario 6
);

  localparam int ENGINES = NUM_ENGINES;
  localparam int CONTEXTS = ENGINES * NUM_CTX;

  logic clk;
  logic rst_n = 1'b0;
  int   cyc = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial forever @(posedge clk) cyc <= cyc + 1;

  // DUT
  logic         [RING_DEPTH-1:0] killed = '0;
  logic                          vrec_valid = 1'b0;
  logic                          vrec_ready;
  jsd_vrec_t                     vrec = '0;
  logic                          rreq_valid;
  logic                          rreq_ready = 1'b0;
  jsd_rreq_t                     rreq;
  logic                          rrsp_valid = 1'b0;
  logic                          rrsp_ready;
  jsd_rslot_t                    rrsp = '0;
  logic                          jobend_valid;
  logic                          jobend_ready = 1'b0;
  logic         [     JOB_W-1:0] jobend_job;
  logic                          jobend_done_valid = 1'b0;
  logic         [     JOB_W-1:0] jobend_done_job = '0;
  logic         [  CONTEXTS-1:0] ctx_req = '0;
  logic                          load_valid;
  jsd_load_t                     load;
  logic                          alloc_valid;
  logic                          alloc_ready = 1'b0;
  jsd_robmeta_t                  alloc;
  logic         [     ROB_W-1:0] alloc_tag = '0;
  logic                          rel_valid = 1'b0;
  logic         [     ROB_W-1:0] rel_tag = '0;
  logic                          rel_end_valid = 1'b0;
  logic                          trc_valid;
  logic         [     JOB_W-1:0] trc_job;
  logic         [     NSC_W-1:0] trc_sc;

  jsd_disp #(
      .ENGINES  (ENGINES),
      .OUT_BYTES(OUT_BYTES)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_killed           (killed),
      .i_vrec_valid       (vrec_valid),
      .o_vrec_ready       (vrec_ready),
      .i_vrec             (vrec),
      .o_rreq_valid       (rreq_valid),
      .i_rreq_ready       (rreq_ready),
      .o_rreq             (rreq),
      .i_rrsp_valid       (rrsp_valid),
      .o_rrsp_ready       (rrsp_ready),
      .i_rrsp             (rrsp),
      .o_jobend_valid     (jobend_valid),
      .i_jobend_ready     (jobend_ready),
      .o_jobend_job       (jobend_job),
      .i_jobend_done_valid(jobend_done_valid),
      .i_jobend_done_job  (jobend_done_job),
      .i_ctx_req          (ctx_req),
      .o_load_valid       (load_valid),
      .o_load             (load),
      .o_alloc_valid      (alloc_valid),
      .i_alloc_ready      (alloc_ready),
      .o_alloc            (alloc),
      .i_alloc_tag        (alloc_tag),
      .i_rel_valid        (rel_valid),
      .i_rel_tag          (rel_tag),
      .i_rel_end_valid    (rel_end_valid),
      .o_trc_disp_valid   (trc_valid),
      .o_trc_disp_job     (trc_job),
      .o_trc_disp_sc      (trc_sc)
  );

  // RECORDS
  // The linter does not follow reads through class handles, and the
  // classes belong to this testbench alone.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class group_c;
    int         slot;
    jsd_rslot_t rs;
  endclass

  class vec_c;
    jsd_vrec_t vr;
    group_c    grp;
    bit        dropped;  // the R request dropped the reference
    int        tag;
    int        chunks;
    int        grant_cycle;
    int        ready_cycle;  // result at the reorder buffer
    bit        ready;
    bit        granted;
    bit        after_run;  // first vector behind a run of end markers
    bit        hold_from;  // its release starts the output hold
    bit        hold_until;  // the hold ends once it waits at the head
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  int errors = 0;
  int vectors_total = 0;
  int live_granted = 0;
  int killed_seen = 0;
  int beats_checked = 0;
  int bounded_checked = 0;
  int max_latency_margin = -1000000;  // worst (latency - bound), must stay <= 0
  int run_checked = 0;  // vectors checked right behind a run of end markers
  int run_margin = -1000000;  // their worst (latency - bound)
  int released = 0;
  int grant_cycles[$];
  bit source_done = 1'b0;

  vec_c source_q[$];  // to send on the vector port
  vec_c rreq_q[$];  // R requests expected, in order (live and killed)
  vec_c rsp_q[$];  // R responses to send
  vec_c alloc_q[$];  // allocations expected, in order
  vec_c trace_q[$];  // dispatch trace expected, in order
  vec_c rob_q[$];  // allocated, not released
  vec_c by_tag[ROB_DEPTH];

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int chunks_of(bit out_hard, int nt, logic [NT_MAX-1:0][QAM_W-1:0] qam, bit eoj,
                                   bit is_killed);
    int bytes;
    if (eoj) return 1;
    if (is_killed) return 0;
    if (out_hard) bytes = 4 + 4 * ((nt + 1) / 2);
    else begin
      bytes = 0;
      for (int s = 0; s < nt; s++) bytes += 2 * int'(qam[s]);
    end
    return (bytes + 15) / 16;
  endfunction

  // JOB GENERATION
  function automatic group_c new_group(int nt);
    group_c g;
    int order[NT_MAX];
    logic [LEVEL_W-1:0] pick;
    int tmp;
    g = new();
    g.slot = $urandom_range(0, NUM_SLOTS - 1);
    g.rs = '0;
    for (int i = 0; i < NT_MAX; i++) order[i] = i;
    for (int i = nt - 1; i > 0; i--) begin
      pick = LEVEL_W'($urandom_range(0, i));
      tmp = order[i];
      order[i] = order[pick];
      order[pick] = tmp;
    end
    for (int i = 0; i < NT_MAX; i++) begin
      for (int j = 0; j < NT_MAX; j++) begin
        g.rs.r[i][j] = {R_W'($urandom()), R_W'($urandom())};
      end
      g.rs.recip[i] = {1'b0, 16'($urandom()), 6'($urandom())};
      g.rs.perm[i]  = i < nt ? LEVEL_W'(order[i]) : '0;
    end
    g.rs.singular = NT_MAX'($urandom());
    g.rs.exponent = EXP_W'($urandom());
    return g;
  endfunction

  task automatic add_job(int job, int nt, int qam_code, bit hard, bit unbounded, int budget,
                         int nsc, int reuse, bit bad);
    vec_c v;
    group_c g;
    jsd_vparams_t vp;
    if (job >= RING_DEPTH || budget > BUDGET_LIMIT)
      $fatal(1, "job %0d or budget %0d out of range", job, budget);
    vp = '0;
    vp.nt = NT_W'(nt);
    for (int s = 0; s < nt; s++) begin
      vp.qam[s] = QAM_W'(qam_code > 0 ? qam_code : $urandom_range(1, 6));
    end
    vp.out_hard  = hard;
    vp.clip      = CLIP_W'($urandom_range(1, 127));
    vp.llr_shift = SHIFT_W'($urandom());
    vp.unbounded = unbounded;
    vp.budget    = unbounded ? '0 : BUDGET_W'(budget);
    for (int sc = 0; sc < (bad ? 0 : nsc); sc++) begin
      if (sc % reuse == 0) g = new_group(nt);
      v = new();
      v.grp = g;
      v.vr = '0;
      v.vr.job = JOB_W'(job);
      v.vr.sc = NSC_W'(sc);
      v.vr.slot = SLOT_W'(g.slot);
      v.vr.vp = vp;
      v.vr.sigma2inv = SIGMA_W'($urandom());
      v.vr.exponent = g.rs.exponent;
      v.vr.clip_metric = METRIC_W'($urandom());
      for (int k = 0; k < NT_MAX; k++) begin
        v.vr.ybar[k] = {YBAR_W'($urandom()), YBAR_W'($urandom())};
      end
      source_q.push_back(v);
    end
    v = new();
    v.vr = '0;
    v.vr.job = JOB_W'(job);
    v.vr.eoj = 1'b1;
    v.vr.bad = bad;
    v.vr.vp = vp;
    source_q.push_back(v);
  endtask

  // VECTOR SOURCE
  // In the random scenario some jobs are killed part way through.
  int kill_job = -1;
  int kill_after = 0;

  task automatic source_stub();
    vec_c v;
    int   sent_of_job;
    sent_of_job = 0;
    while (source_q.size() != 0) begin
      @(negedge clk);
      v = source_q.pop_front();
      if (int'(v.vr.job) == kill_job && sent_of_job == kill_after) killed[kill_job] = 1'b1;
      vrec_valid = 1'b1;
      vrec = v.vr;
      #1;
      while (!vrec_ready) begin
        @(negedge clk);
        #1;
      end
      rreq_q.push_back(v);
      vectors_total++;
      sent_of_job = v.vr.eoj ? 0 : sent_of_job + 1;
      @(negedge clk);
      vrec_valid = 1'b0;
      if (SCENARIO == 0 && !chance(READY_PERCENT)) @(negedge clk);
    end
    source_done = 1'b1;
  endtask

  // CHANNEL STORE STUB
  bit killed_sticky[RING_DEPTH];

  task automatic store_req_stub();
    vec_c v;
    forever begin
      @(negedge clk);
      rreq_ready   = chance(READY_PERCENT);
      jobend_ready = chance(READY_PERCENT);
      #1;
      if (rreq_valid && rreq_ready) begin
        while (rreq_q.size() != 0 && rreq_q[0].vr.eoj) begin
          fail("R request before the job end of an earlier marker");
          void'(rreq_q.pop_front());
        end
        if (rreq_q.size() == 0) begin
          fail("unexpected R request");
          continue;
        end
        v = rreq_q.pop_front();
        if (rreq.slot != v.vr.slot) fail("R request for the wrong slot");
        v.dropped = !rreq.read;
        if (v.dropped && !killed[v.vr.job]) fail("reference dropped for a live job");
        if (!v.dropped && killed_sticky[v.vr.job]) fail("R read after the job was seen killed");
        if (v.dropped) killed_sticky[v.vr.job] = 1'b1;
        v.chunks = chunks_of(v.vr.vp.out_hard, int'(v.vr.vp.nt), v.vr.vp.qam, v.vr.eoj, v.dropped);
        alloc_q.push_back(v);
        trace_q.push_back(v);
        if (!v.dropped) rsp_q.push_back(v);
      end
      if (jobend_valid && jobend_ready) begin
        if (rreq_q.size() == 0 || !rreq_q[0].vr.eoj || rreq_q[0].vr.job != jobend_job) begin
          fail("job end out of order");
        end else begin
          v = rreq_q.pop_front();
          v.chunks = 1;
          fork
            begin
              automatic logic [JOB_W-1:0] job = v.vr.job;
              repeat ($urandom_range(1, 20)) @(negedge clk);
              jobend_done_valid = 1'b1;
              jobend_done_job   = job;
              @(negedge clk);
              jobend_done_valid = 1'b0;
              alloc_q.push_back(v);
            end
          join_none
        end
      end
    end
  endtask

  task automatic store_rsp_stub();
    vec_c v;
    forever begin
      @(negedge clk);
      if (rsp_q.size() == 0) continue;
      v = rsp_q.pop_front();
      @(negedge clk);
      rrsp_valid = 1'b1;
      rrsp = v.grp.rs;
      #1;
      while (!rrsp_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      rrsp_valid = 1'b0;
    end
  endtask

  // REORDER BUFFER STUB
  int next_tag = 0;

  task automatic check_meta(vec_c v);
    jsd_robmeta_t m;
    m = '0;
    m.job = v.vr.job;
    m.sc = v.vr.sc;
    m.eoj = v.vr.eoj;
    m.bad = v.vr.bad;
    m.killed = v.vr.eoj ? killed[v.vr.job] : v.dropped;
    m.nt = v.vr.vp.nt;
    m.qam = v.vr.vp.qam;
    m.perm = (v.vr.eoj || v.dropped) ? '0 : v.grp.rs.perm;
    m.out_hard = v.vr.vp.out_hard;
    m.clip = v.vr.vp.clip;
    m.llr_shift = v.vr.vp.llr_shift;
    m.sigma2inv = v.vr.sigma2inv;
    m.exponent = v.vr.exponent;
    m.unbounded = v.vr.vp.unbounded;
    m.budget = v.vr.vp.budget;
    if (alloc != m)
      fail($sformatf("allocation of job %0d sc %0d eoj %0d differs", v.vr.job, v.vr.sc, v.vr.eoj));
  endtask

  initial
    forever
      @(posedge clk) begin
        if (!rst_n) begin
          next_tag = 0;
          alloc_tag   <= '0;
          alloc_ready <= 1'b0;
        end else begin
          if (alloc_valid && alloc_ready) begin
            if (alloc_q.size() == 0) fail("unexpected allocation");
            else begin
              automatic vec_c v = alloc_q.pop_front();
              check_meta(v);
              v.tag = next_tag;
              by_tag[next_tag] = v;
              rob_q.push_back(v);
              if (v.vr.eoj || v.dropped) begin
                v.ready = 1'b1;
                v.ready_cycle = cyc;
              end
              if (v.dropped && !v.vr.eoj) killed_seen++;
              next_tag = (next_tag + 1) % ROB_DEPTH;
            end
          end
          alloc_tag   <= ROB_W'(next_tag);
          alloc_ready <= (rob_q.size() < ROB_DEPTH - 1) && chance(READY_PERCENT);
        end
      end

  // Output: the head entry, once its result is in, sends one chunk in
  // every ready cycle and is released with its last chunk.
  //
  // With OUT_BYTES under a chunk, the head sends a chunk in every cycle in
  // which the stream data mover's queue of MOVER_DEPTH chunks has room. The
  // mover model follows the microarchitecture (Stream data mover): a chunk
  // is taken into a byte buffer once at most one beat is left there, beats go
  // to the port through a two-entry register slice, and the end chunk of a
  // job is taken only with the buffer empty. It then puts the job's
  // retirement into the slice, which takes a cycle at the slice's output.
  localparam int MOVER_DEPTH = 16;
  localparam int CHUNK_BEATS = CHUNK_BYTES / OUT_BYTES;
  localparam bit MOVER = OUT_BYTES < CHUNK_BYTES;
  localparam int HOLD_START = 3000;
  localparam int HOLD_PERIOD = 256;
  localparam int HOLD_LENGTH = 128;
  localparam int HOLD_COUNT = 40;

  typedef enum int {
    SLICE_NONE,
    SLICE_BEAT,
    SLICE_RETIRE
  } slice_e;

  int head_sent = 0;
  bit out_ready;
  bit mover_q[$];  // 1 for an end chunk
  int buffer_beats = 0;
  slice_e slice_out = SLICE_NONE;
  slice_e slice_skid = SLICE_NONE;
  int held_late = 0;  // vectors late with a held cycle in their window

  // HELD OUTPUT OF SCENARIO 7
  // Requests from the posedge processes are applied at the negedge, and the
  // hold of every cycle is logged for the window check at release.
  bit hold_on = 1'b0;
  bit hold_start_req = 1'b0;
  bit hold_stop_req = 1'b0;
  bit hold_log[int];
  int holds_done = 0;
  int run_waiting_min = 1000000;  // end markers still unreleased when a hold ends

  initial
    forever
      @(negedge clk) begin
        if (hold_start_req) hold_on = 1'b1;
        if (hold_stop_req) hold_on = 1'b0;
        hold_start_req = 1'b0;
        hold_stop_req  = 1'b0;
        if (SCENARIO == 7) hold_log[cyc] = hold_on;
      end

  function automatic bit held(int c);
    if (SCENARIO == 7) return hold_log.exists(c) && hold_log[c];
    return (SCENARIO == 5 || SCENARIO == 6) && c >= HOLD_START && c < HOLD_START + HOLD_PERIOD * HOLD_COUNT
        && (c - HOLD_START) % HOLD_PERIOD < HOLD_LENGTH;
  endfunction

  initial
    forever
      @(posedge clk) begin
        if (SCENARIO == 7 && rst_n && hold_on && !hold_stop_req && dut.head_waiting
            && by_tag[dut.head_tag_r] != null && by_tag[dut.head_tag_r].hold_until) begin
          automatic int waiting = 0;
          foreach (rob_q[i]) if (rob_q[i].vr.eoj) waiting++;
          foreach (mover_q[i]) if (mover_q[i]) waiting++;
          if (waiting < run_waiting_min) run_waiting_min = waiting;
          holds_done++;
          hold_stop_req = 1'b1;
        end
      end

  function automatic bit window_held(int first, int last);
    for (int c = first; c <= last; c++) begin
      if (held(c)) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial
    forever
      @(posedge clk) begin
        if (!rst_n || !MOVER) begin
          mover_q.delete();
          buffer_beats = 0;
          slice_out = SLICE_NONE;
          slice_skid = SLICE_NONE;
        end else begin
          automatic bit     push_ready = slice_skid == SLICE_NONE;
          automatic bit     out_free = slice_out == SLICE_NONE || slice_out == SLICE_RETIRE
              || (!held(cyc) && cyc % 4 != 3);
          automatic slice_e push = SLICE_NONE;
          automatic int     base = buffer_beats;
          if (push_ready && buffer_beats != 0) begin
            push = SLICE_BEAT;
            base = buffer_beats - 1;
          end
          if (mover_q.size() != 0 && !mover_q[0] && base <= 1) begin
            void'(mover_q.pop_front());
            base += CHUNK_BEATS;
          end else if (mover_q.size() != 0 && mover_q[0] && buffer_beats == 0 && push_ready) begin
            void'(mover_q.pop_front());
            push = SLICE_RETIRE;
          end
          buffer_beats = base;
          if (out_free) begin
            if (slice_skid != SLICE_NONE) begin
              slice_out  = slice_skid;
              slice_skid = SLICE_NONE;
            end else begin
              slice_out = push;
            end
          end else if (push != SLICE_NONE) begin
            slice_skid = push;
          end
        end
      end

  initial
    forever
      @(posedge clk) begin
        rel_valid <= 1'b0;
        rel_end_valid <= 1'b0;
        if (!rst_n) begin
          head_sent = 0;
        end else begin
          if (MOVER) out_ready = mover_q.size() < MOVER_DEPTH;
          else out_ready = !held(cyc) && ((OUT_EXACT != 0) ? (cyc % 4 != 3) : chance(75));
          if (rob_q.size() != 0 && rob_q[0].ready) begin
            if (rob_q[0].chunks == 0 || out_ready) begin
              if (rob_q[0].chunks != 0) begin
                head_sent++;
                if (MOVER) mover_q.push_back(rob_q[0].vr.eoj);
              end
              if (head_sent >= rob_q[0].chunks) begin
                automatic vec_c v = rob_q.pop_front();
                if (v.hold_from) hold_start_req = 1'b1;
                rel_valid <= !v.vr.eoj;
                rel_end_valid <= v.vr.eoj;
                rel_tag <= ROB_W'(v.tag);
                head_sent = 0;
                released++;
                // the vector leaves in the cycle the release is seen
                if (!v.vr.eoj && !v.dropped && !v.vr.vp.unbounded && window_held(
                        v.grant_cycle, v.grant_cycle + 4 * int'(v.vr.vp.budget) + 64
                    )) begin
                  // the bound is given only while the output takes three beats in four
                  if (cyc + 1 - v.grant_cycle > 4 * int'(v.vr.vp.budget) + 64) held_late++;
                end else if (!v.vr.eoj && !v.dropped && !v.vr.vp.unbounded) begin
                  automatic
                  int
                  margin = (cyc + 1 - v.grant_cycle) - (4 * int'(v.vr.vp.budget) + 64);
                  bounded_checked++;
                  if (margin > max_latency_margin) max_latency_margin = margin;
                  if (v.after_run) begin
                    run_checked++;
                    if (margin > run_margin) run_margin = margin;
                  end
                  if (margin > 0) begin
                    fail($sformatf(
                         "job %0d sc %0d left %0d cycles after dispatch, bound %0d",
                         v.vr.job,
                         v.vr.sc,
                         cyc + 1 - v.grant_cycle,
                         4 * int'(v.vr.vp.budget) + 64
                         ));
                  end
                end
              end
            end
          end
        end
      end

  // TRACE
  initial
    forever
      @(posedge clk) begin
        if (rst_n && trc_valid) begin
          if (trace_q.size() == 0) fail("unexpected dispatch trace");
          else begin
            automatic vec_c v = trace_q.pop_front();
            if (trc_job != v.vr.job || trc_sc != v.vr.sc) begin
              fail($sformatf(
                   "trace job %0d sc %0d, expected job %0d sc %0d",
                   trc_job,
                   trc_sc,
                   v.vr.job,
                   v.vr.sc
                   ));
            end
            if (!v.dropped) begin
              v.grant_cycle = cyc;
              grant_cycles.push_back(cyc);
            end
          end
        end
      end

  // ENGINE STUB
  // A context drops its request in the cycle after its first beat and
  // raises it again after its result is in.
  typedef enum int {
    CTX_IDLE,
    CTX_LOAD,
    CTX_SEARCH
  } ctx_state_e;

  ctx_state_e ctx_state           [CONTEXTS];
  vec_c       ctx_vec             [CONTEXTS];
  int         ctx_beat            [CONTEXTS];
  int         ctx_done_at         [CONTEXTS];
  longint     busy_sum = 0;
  longint     busy_window = 0;
  int         window_cycles = 0;
  int         window_start = 0;
  int         stall_cycles = 0;

  function automatic jsd_load_t expected_beat(vec_c v, int m, int c);
    jsd_load_t b;
    int nt;
    int row;
    nt = int'(v.vr.vp.nt);
    b = '0;
    b.engine = ENG_W'(c / NUM_CTX);
    b.ctx = CTX_W'(c % NUM_CTX);
    b.pair = 2'(m);
    b.first = m == 0;
    b.last = m == (nt + 1) / 2 - 1;
    b.hdr.clip_metric = v.vr.clip_metric;
    b.hdr.nt = v.vr.vp.nt;
    b.hdr.out_hard = v.vr.vp.out_hard;
    b.hdr.unbounded = v.vr.vp.unbounded;
    b.hdr.budget = v.vr.vp.budget;
    b.hdr.perm = v.grp.rs.perm;
    b.hdr.tag = ROB_W'(v.tag);
    b.hdr.job = v.vr.job;
    for (int h = 0; h < 2; h++) begin
      row = 2 * m + h;
      if (row < nt) begin
        for (int j = row; j < NT_MAX; j++) b.level[h].r[j] = v.grp.rs.r[row][j];
        b.level[h].recip = v.grp.rs.recip[row];
        b.level[h].ybar  = v.vr.ybar[row];
        b.level[h].qam   = v.vr.vp.qam[v.grp.rs.perm[row]];
      end
    end
    return b;
  endfunction

  initial begin
    for (int c = 0; c < CONTEXTS; c++) ctx_state[c] = CTX_IDLE;
  end

  initial
    forever
      @(posedge clk) begin
        if (!rst_n) begin
          ctx_req <= '0;
          for (int c = 0; c < CONTEXTS; c++) ctx_state[c] = CTX_IDLE;
        end else begin
          // beats
          if (load_valid) begin
            automatic int c = int'(load.engine) * NUM_CTX + int'(load.ctx);
            if (c >= CONTEXTS) fail("load beat to a context that does not exist");
            else if (load.first) begin
              if (ctx_state[c] != CTX_IDLE || !ctx_req[c])
                fail($sformatf("context %0d granted without a request", c));
              ctx_vec[c] = by_tag[load.hdr.tag];
              if (ctx_vec[c] == null || ctx_vec[c].granted || ctx_vec[c].dropped || ctx_vec[c].vr.eoj)
                fail($sformatf("tag %0d granted without a live entry waiting", load.hdr.tag));
              else ctx_vec[c].granted = 1'b1;
              ctx_state[c] = CTX_LOAD;
              ctx_beat[c] = 0;
              live_granted++;
              ctx_req[c] <= 1'b0;
            end
            if (c < CONTEXTS && ctx_state[c] == CTX_LOAD) begin
              if (load != expected_beat(ctx_vec[c], ctx_beat[c], c)) begin
                fail($sformatf(
                     "load beat %0d of tag %0d to context %0d differs", ctx_beat[c], load.hdr.tag, c
                     ));
              end
              beats_checked++;
              ctx_beat[c]++;
              if (load.last) begin
                ctx_state[c] = CTX_SEARCH;
                if (ctx_vec[c].vr.vp.unbounded) ctx_done_at[c] = cyc + $urandom_range(20, 600);
                else if (SCENARIO == 0)
                  ctx_done_at[c] = cyc + $urandom_range(
                      4 * ctx_vec[c].vr.vp.nt, 4 * ctx_vec[c].vr.vp.budget
                  ) + ENGINE_EXTRA - ctx_beat[c];
                else
                  ctx_done_at[c] = cyc + 4 * int'(ctx_vec[c].vr.vp.budget) + ENGINE_EXTRA - ctx_beat[c];
              end
            end
          end
          // results
          for (int c = 0; c < CONTEXTS; c++) begin
            if (ctx_state[c] != CTX_IDLE) busy_sum++;
            if (ctx_state[c] == CTX_SEARCH && cyc >= ctx_done_at[c]) begin
              ctx_vec[c].ready = 1'b1;
              ctx_vec[c].ready_cycle = cyc;
              ctx_state[c] = CTX_IDLE;
            end
            if (ctx_state[c] == CTX_IDLE && !ctx_req[c]) begin
              // idle contexts come up staggered after reset in the random case
              if (c < CONTEXTS_USED && (SCENARIO != 0 || chance(50))) ctx_req[c] <= 1'b1;
            end
          end
          if (dut.head_waiting && dut.ctx_eligible_r != '0 && !dut.admit) stall_cycles++;
        end
      end

  // SEQUENCE
  task automatic make_jobs(int first_job);
    case (SCENARIO)
      1: begin
        add_job(first_job, 8, 6, 1'b0, 1'b0, 128, 100, 1, 1'b0);
      end
      2: begin
        add_job(first_job, 4, 2, 1'b0, 1'b0, 32, 3000, 4, 1'b0);
      end
      3: begin
        add_job(first_job, 1, 1, 1'b1, 1'b0, 100, 1, 1, 1'b0);
        add_job(first_job + 1, 2, 1, 1'b1, 1'b0, 50, 40, 1, 1'b0);
        add_job(first_job + 2, 2, 1, 1'b1, 1'b0, 2, 40, 1, 1'b0);
        kill_job   = first_job + 1;
        kill_after = 0;
      end
      4: begin
        for (int k = 0; k <= 12; k++) begin
          add_job(first_job + 2 * k, 2, 1, 1'b1, 1'b0, 4, 2, 1, 1'b0);
          add_job(first_job + 2 * k + 1, 2, 1, 1'b1, 1'b0, 4, 56 + k, 1, 1'b0);
          killed[first_job+2*k+1] = 1'b1;
        end
        add_job(first_job + 26, 2, 1, 1'b1, 1'b0, 4, 2, 1, 1'b0);
      end
      5: begin
        for (int job = first_job; job < first_job + 40; job++) begin
          add_job(job, 8, 6, 1'b0, 1'b0, 8, 16, 16, 1'b0);
        end
      end
      6: begin
        // ring indices wrap, as they do in the block
        for (int k = 0; k < 20; k++) begin
          automatic int job = (first_job + k * (END_RUN + 1)) % RING_DEPTH;
          automatic int first = source_q.size();
          add_job(job, 8, 6, 1'b0, 1'b0, 8, 13 + 3 * (k % 4), 16, 1'b0);
          if (k != 0) source_q[first].after_run = 1'b1;
          for (int b = 1; b <= END_RUN; b++) begin
            add_job((job + b) % RING_DEPTH, 8, 6, 1'b0, 1'b0, 8, 1, 1, 1'b1);
          end
        end
      end
      7: begin
        // a live job at budget 8, a run of bad jobs and a 1x1 vector at budget 1
        for (int k = 0; k < 3; k++) begin
          automatic int job = (first_job + k * (END_RUN + 2)) % RING_DEPTH;
          automatic int first;
          add_job(job, 8, 6, 1'b0, 1'b0, 8, 16, 16, 1'b0);
          // The hold starts with the last vector's chunks still to come, so
          // that the data mover's queue holds data chunks of two vectors.
          source_q[$-2].hold_from = 1'b1;
          for (int b = 1; b <= END_RUN; b++) begin
            add_job((job + b) % RING_DEPTH, 8, 6, 1'b0, 1'b0, 8, 1, 1, 1'b1);
          end
          first = source_q.size();
          add_job((job + END_RUN + 1) % RING_DEPTH, 1, 6, 1'b0, 1'b0, 1, 4, 1, 1'b0);
          source_q[first].after_run  = 1'b1;
          source_q[first].hold_until = 1'b1;
        end
      end
      default: begin
        for (int job = first_job; job < first_job + JOBS; job++) begin
          automatic int nt = $urandom_range(1, NT_MAX);
          automatic bit unb = chance(15);
          add_job(job, nt, 0, chance(30), unb, $urandom_range(nt, chance(20) ? 300 : 40),
                  $urandom_range(1, 40), $urandom_range(1, 6), chance(10));
        end
        kill_job   = first_job + $urandom_range(1, JOBS - 1);
        kill_after = $urandom_range(0, 20);
      end
    endcase
  endtask

  task automatic run_stubs();
    fork
      source_stub();
      store_req_stub();
      store_rsp_stub();
    join_none
  endtask

  task automatic reset_mid_traffic();
    make_jobs(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_stubs();
    repeat (RESET_AT) @(negedge clk);
    disable fork;
    $display("reset after %0d cycles with %0d vectors sent and %0d released", RESET_AT,
             vectors_total, released);
    vrec_valid = 1'b0;
    rreq_ready = 1'b0;
    rrsp_valid = 1'b0;
    jobend_ready = 1'b0;
    jobend_done_valid = 1'b0;
    rst_n = 1'b0;
    killed = '0;
    foreach (killed_sticky[j]) killed_sticky[j] = 1'b0;
    source_q.delete();
    rreq_q.delete();
    rsp_q.delete();
    alloc_q.delete();
    trace_q.delete();
    rob_q.delete();
    grant_cycles.delete();
    vectors_total = 0;
    released = 0;
    source_done = 1'b0;
    foreach (by_tag[t]) by_tag[t] = null;
    repeat (3) begin
      @(negedge clk);
      if (vrec_ready || rreq_valid || rrsp_ready || jobend_valid || load_valid || alloc_valid
          || trc_valid) begin
        fail("a valid or ready is high in reset");
      end
    end
  endtask

  initial begin
    int cycles;
    longint busy_end;
    if (RESET_AT != 0) reset_mid_traffic();
    else repeat (4) @(negedge clk);
    make_jobs(RESET_AT != 0 ? JOBS : 0);
    // the source may start a transfer in the first cycle out of reset
    rst_n = 1'b1;
    run_stubs();
    cycles   = 0;
    busy_end = 0;
    while (!(source_done && released == vectors_total && rob_q.size() == 0) && cycles < MAX_CYCLES) begin
      @(negedge clk);
      cycles++;
      if (SCENARIO == 2 && cycles == 1000) begin
        busy_window  = busy_sum;
        window_start = cyc;
      end
      if (SCENARIO == 2 && cycles > 1000 && !source_done) begin
        window_cycles = cyc - window_start;
        busy_end = busy_sum;
      end
    end
    if (cycles >= MAX_CYCLES) fail("watchdog: the vectors did not all leave");
    if (SCENARIO == 2) begin
      // from cycle 1000 until the last vector has entered
      automatic real util = real'(busy_end - busy_window) / real'(CONTEXTS) / real'(window_cycles);
      $display("utilization of the contexts %0.3f over %0d cycles, admission stalls %0d", util,
               window_cycles, stall_cycles);
      if (util < 0.90) fail("context utilization under 90%");
      if (stall_cycles != 0) fail("admission held back a grant at the operating point");
    end
    $display(
        "vectors %0d granted %0d killed %0d beats %0d bounded %0d worst margin %0d stalls %0d cycles %0d",
        vectors_total, live_granted, killed_seen, beats_checked, bounded_checked,
        max_latency_margin, stall_cycles, cycles);
    if (SCENARIO == 1 && grant_cycles.size() >= 48) begin
      $display("grants after the first: 8th at %0d, 48th at %0d, last at %0d cycles",
               grant_cycles[7] - grant_cycles[0], grant_cycles[47] - grant_cycles[0],
               grant_cycles[$] - grant_cycles[0]);
    end
    if (SCENARIO == 5 || SCENARIO == 6) begin
      $display("%0d vectors late with a held cycle in their window", held_late);
      if (bounded_checked < 100) fail("fewer than 100 vectors checked outside the held stretches");
      if (held_late == 0) fail("no vector was held up by the stretches");
    end
    if (SCENARIO == 6) begin
      $display("%0d vectors checked behind a run of %0d end markers, worst margin %0d", run_checked,
               END_RUN, run_margin);
      if (run_checked < 5) fail("fewer than 5 vectors checked behind a run of end markers");
    end
    if (SCENARIO == 7) begin
      $display("%0d holds, at least %0d end markers waiting at the end of each", holds_done,
               run_waiting_min);
      $display("%0d vectors checked behind a run of %0d end markers, worst margin %0d", run_checked,
               END_RUN, run_margin);
      if (holds_done != 3) fail("the output hold did not end behind every run");
      if (run_waiting_min < 25) fail("fewer than 25 end markers waited when a hold ended");
      if (run_checked != 3) fail("a vector behind a run had a held cycle in its window");
    end
    if (trace_q.size() != 0 || alloc_q.size() != 0) fail("trace or allocation missing");
    if (beats_checked == 0) fail("no load beat checked");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
