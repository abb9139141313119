// Random test of jsd_hbuf with stub mover, QR, Q^H y and dispatch neighbours.
module jsd_hbuf_tb
  import jsd_pkg::*;
#(
    parameter int JOBS          = 24,
    parameter int KILL_PERCENT  = 25,
    parameter int READY_PERCENT = 75,
    parameter int QR_LATENCY    = 40,
    parameter int MAX_CYCLES    = 200000,
    parameter int RESET_AT      = 0,       // cycle of a reset in mid-traffic, 0 for none
    parameter int SCENARIO      = 0        // 0 random jobs, 1 killed group with its Q^H request held
);

  // RUN-TIME SETTINGS
  // A plusarg of the same name overrides each parameter below, so that the
  // coverage runs can share one build among the tests of this testbench.
  function automatic int plusarg_setting(input string name, input int value);
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  int kill_percent = plusarg_setting("KILL_PERCENT", KILL_PERCENT);
  int ready_percent = plusarg_setting("READY_PERCENT", READY_PERCENT);
  int qr_latency = plusarg_setting("QR_LATENCY", QR_LATENCY);
  int reset_at = plusarg_setting("RESET_AT", RESET_AT);
  int scenario = plusarg_setting("SCENARIO", SCENARIO);

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic       [RING_DEPTH-1:0] killed = '0;
  logic                        alloc_valid = 1'b0;
  logic                        alloc_ready;
  jsd_alloc_t                  alloc = '0;
  logic       [    SLOT_W-1:0] alloc_slot;
  logic                        hbeat_valid = 1'b0;
  logic                        hbeat_ready;
  jsd_hbeat_t                  hbeat = '0;
  logic                        qin_valid;
  logic                        qin_ready = 1'b0;
  jsd_qin_t                    qin;
  logic                        qout_valid = 1'b0;
  logic                        qout_ready;
  jsd_qout_t                   qout = '0;
  logic                        qhreq_valid = 1'b0;
  logic                        qhreq_ready;
  logic       [    SLOT_W-1:0] qhreq_slot = '0;
  logic                        qhrsp_valid;
  logic                        qhrsp_ready = 1'b0;
  jsd_qslot_t                  qhrsp;
  logic                        rreq_valid = 1'b0;
  logic                        rreq_ready;
  jsd_rreq_t                   rreq = '0;
  logic                        rrsp_valid;
  logic                        rrsp_ready = 1'b0;
  jsd_rslot_t                  rrsp;
  logic                        jobend_valid = 1'b0;
  logic                        jobend_ready;
  logic       [     JOB_W-1:0] jobend_job = '0;
  logic                        jobend_done_valid;
  logic       [     JOB_W-1:0] jobend_done_job;
  logic                        singular_valid;
  logic       [     JOB_W-1:0] singular_job;

  jsd_hbuf dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_killed           (killed),
      .i_alloc_valid      (alloc_valid),
      .o_alloc_ready      (alloc_ready),
      .i_alloc            (alloc),
      .o_alloc_slot       (alloc_slot),
      .i_hbeat_valid      (hbeat_valid),
      .o_hbeat_ready      (hbeat_ready),
      .i_hbeat            (hbeat),
      .o_qin_valid        (qin_valid),
      .i_qin_ready        (qin_ready),
      .o_qin              (qin),
      .i_qout_valid       (qout_valid),
      .o_qout_ready       (qout_ready),
      .i_qout             (qout),
      .i_qhreq_valid      (qhreq_valid),
      .o_qhreq_ready      (qhreq_ready),
      .i_qhreq_slot       (qhreq_slot),
      .o_qhrsp_valid      (qhrsp_valid),
      .i_qhrsp_ready      (qhrsp_ready),
      .o_qhrsp            (qhrsp),
      .i_rreq_valid       (rreq_valid),
      .o_rreq_ready       (rreq_ready),
      .i_rreq             (rreq),
      .o_rrsp_valid       (rrsp_valid),
      .i_rrsp_ready       (rrsp_ready),
      .o_rrsp             (rrsp),
      .i_jobend_valid     (jobend_valid),
      .o_jobend_ready     (jobend_ready),
      .i_jobend_job       (jobend_job),
      .o_jobend_done_valid(jobend_done_valid),
      .o_jobend_done_job  (jobend_done_job),
      .o_singular_valid   (singular_valid),
      .o_singular_job     (singular_job)
  );

  // SCOREBOARD
  // The linter does not follow reads through class handles, and the class
  // belongs to this testbench alone.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class group_c;
    int                           job;
    int                           slot;
    int                           nt;
    int                           nr;
    int                           nvec;
    bit                           eoj;
    bit                           has_result;
    logic       [3:0][WORD_W-1:0] beats      [$];
    jsd_rslot_t                   rs;
    jsd_qslot_t                   qs;
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  int errors = 0;
  int matrices_checked = 0;
  int qh_checked = 0;
  int r_checked = 0;
  int drops_sent = 0;
  int jobends = 0;
  int truncated = 0;
  int dropped = 0;
  int killed_jobs = 0;
  int singular_seen = 0;
  bit mover_done = 1'b0;
  int job_base = 0;  // ring index of the first job of a run

  group_c qr_expect[$];  // matrices and markers the QR must see, in order
  group_c qr_pipe[$];  // in the QR stub
  group_c y_groups[$];  // groups and markers in y order
  group_c vectors[$];  // vectors and markers in dispatch order
  group_c r_expect[$];  // R responses due
  bit vector_killed[$];
  int singular_expect[$];

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic gap(int percent);
    if (percent == 100) return;
    while (!chance(percent)) @(negedge clk);
  endtask

  // PORT DRIVERS
  task automatic allocate(group_c g);
    gap(ready_percent);
    alloc_valid = 1'b1;
    alloc = '{job: JOB_W'(g.job), nt: NT_W'(g.nt), nr: NT_W'(g.nr), nvec: REUSE_W'(g.nvec)};
    #1;
    while (!alloc_ready) begin
      @(negedge clk);
      #1;
    end
    g.slot = int'(alloc_slot);
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  task automatic qh_request(int slot);
    qhreq_valid = 1'b1;
    qhreq_slot  = SLOT_W'(slot);
    #1;
    while (!qhreq_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    qhreq_valid = 1'b0;
  endtask

  // A read whose response the response stub checks is queued for it in the
  // cycle the request is taken.
  task automatic r_request(group_c g, bit read, bit queue_response);
    rreq_valid = 1'b1;
    rreq.slot  = SLOT_W'(g.slot);
    rreq.read  = read;
    #1;
    while (!rreq_ready) begin
      @(negedge clk);
      #1;
    end
    if (queue_response) r_expect.push_back(g);
    @(negedge clk);
    rreq_valid = 1'b0;
  endtask

  // Every slot of the job is free one cycle after the done pulse.
  task automatic job_end(int job);
    jobend_valid = 1'b1;
    jobend_job   = JOB_W'(job);
    #1;
    while (!jobend_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    jobend_valid = 1'b0;
    while (!jobend_done_valid) @(negedge clk);
    if (jobend_done_job != JOB_W'(job)) fail("job end done for the wrong job");
    jobends++;
    @(negedge clk);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (dut.busy_r[s] && dut.job_r[s] == JOB_W'(job)) begin
        fail($sformatf("slot %0d of job %0d still held after its job end", s, job));
      end
    end
    killed[job] = 1'b0;
  endtask

  // Presents a QR result and returns once it is taken, with the valid still
  // high.
  task automatic present_result(group_c g);
    qout = '0;
    qout.job = JOB_W'(g.job);
    qout.eoj = g.eoj;
    if (!g.eoj) begin
      make_result(g);
      qout.slot = SLOT_W'(g.slot);
      qout.rs   = g.rs;
      qout.qs   = g.qs;
    end
    qout_valid = 1'b1;
    #1;
    while (!qout_ready) begin
      @(negedge clk);
      #1;
    end
  endtask

  // MOVER STUB
  task automatic send_beat(jsd_hbeat_t beat);
    gap(ready_percent);
    hbeat_valid = 1'b1;
    hbeat = beat;
    #1;
    while (!hbeat_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    hbeat_valid = 1'b0;
  endtask

  task automatic mover_stub();
    int groups;
    int kill_at;
    int sent;
    group_c g;
    group_c marker;
    jsd_hbeat_t beat;
    @(negedge clk);
    for (int job = job_base; job < job_base + JOBS; job++) begin
      groups  = $urandom_range(1, 6);
      kill_at = chance(kill_percent) ? $urandom_range(0, groups * 4) : -1;
      sent    = 0;
      for (int gi = 0; gi < groups && !killed[job]; gi++) begin
        g = new();
        g.job = job;
        g.nt = $urandom_range(1, NT_MAX);
        g.nr = $urandom_range(g.nt, NR_MAX);
        g.nvec = $urandom_range(1, 6);
        allocate(g);
        y_groups.push_back(g);

        for (int b = 0; b < (g.nt * g.nr + 3) / 4; b++) begin
          // A killed job's mover either stops at once or first sends the
          // rest of the matrix it has already read.
          if (sent == kill_at && !killed[job]) begin
            killed[job] = 1'b1;
            killed_jobs++;
            if (chance(50)) begin
              if (b != 0) truncated++;
              break;
            end
            dropped++;
          end
          beat      = '0;
          beat.job  = JOB_W'(job);
          beat.slot = SLOT_W'(g.slot);
          beat.last = b == (g.nt * g.nr + 3) / 4 - 1;
          for (int w = 0; w < 4; w++) beat.data[w] = $urandom();
          g.beats.push_back(beat.data);
          // the kill is sampled with the last beat, as the staging does
          if (beat.last && !killed[job]) qr_expect.push_back(g);
          send_beat(beat);
          sent++;
        end
      end
      marker = new();
      marker.job = job;
      marker.eoj = 1'b1;
      qr_expect.push_back(marker);
      y_groups.push_back(marker);
      beat     = '0;
      beat.job = JOB_W'(job);
      beat.eoj = 1'b1;
      send_beat(beat);
    end
    mover_done = 1'b1;
  endtask

  // QR STUB
  task automatic qr_in_stub();
    group_c g;
    int beat_index;
    beat_index = 0;
    forever begin
      @(negedge clk);
      qin_ready = chance(ready_percent);
      #1;
      if (qin_valid && qin_ready) begin
        if (qr_expect.size() == 0) begin
          fail("QR input with nothing expected");
          continue;
        end
        g = qr_expect[0];
        if (qin.eoj != g.eoj || qin.job != JOB_W'(g.job)) begin
          fail($sformatf(
               "QR input job %0d eoj %0d, expected job %0d eoj %0d", qin.job, qin.eoj, g.job, g.eoj
               ));
        end else if (g.eoj) begin
          if (!qin.first || !qin.last) fail("end marker not a single beat");
          void'(qr_expect.pop_front());
          qr_pipe.push_back(g);
        end else begin
          if (qin.slot != SLOT_W'(g.slot) || qin.nt != NT_W'(g.nt) || qin.nr != NT_W'(g.nr)) begin
            fail($sformatf(
                 "QR header slot %0d nt %0d nr %0d, expected %0d %0d %0d",
                 qin.slot,
                 qin.nt,
                 qin.nr,
                 g.slot,
                 g.nt,
                 g.nr
                 ));
          end
          if (qin.first != (beat_index == 0)) fail("first flag wrong");
          if (qin.last != (beat_index == g.beats.size() - 1)) fail("last flag wrong");
          if (qin.data != g.beats[beat_index]) fail($sformatf("H beat %0d data wrong", beat_index));
          beat_index++;
          if (qin.last) begin
            beat_index = 0;
            matrices_checked++;
            void'(qr_expect.pop_front());
            qr_pipe.push_back(g);
          end
        end
      end
    end
  endtask

  function automatic void make_result(group_c g);
    g.rs = '0;
    g.qs = '0;
    for (int i = 0; i < NT_MAX; i++) begin
      for (int j = i; j < NT_MAX; j++) begin
        g.rs.r[i][j] = {R_W'($urandom()), R_W'($urandom())};
      end
      g.rs.recip[i] = {1'b0, 16'($urandom()), 6'($urandom())};
      g.rs.perm[i]  = LEVEL_W'($urandom());
      for (int a = 0; a < NR_MAX; a++) begin
        g.qs.qh[i][a] = {QH_W'($urandom()), QH_W'($urandom())};
      end
    end
    g.rs.singular = chance(30) ? NT_MAX'($urandom()) : '0;
    g.rs.exponent = EXP_W'($urandom());
    g.qs.exponent = g.rs.exponent;
    g.has_result  = 1'b1;
  endfunction

  task automatic qr_out_stub();
    group_c g;
    forever begin
      @(negedge clk);
      if (qr_pipe.size() == 0) continue;
      repeat ($urandom_range(0, qr_latency)) @(negedge clk);
      g = qr_pipe.pop_front();
      present_result(g);
      if (!g.eoj && (g.rs.singular & NT_MAX'((1 << g.nt) - 1)) != '0 && !killed[g.job]) begin
        singular_expect.push_back(g.job);
      end
      @(negedge clk);
      qout_valid = 1'b0;
    end
  endtask

  // Q^H Y STUB
  // A killed job's remaining groups may or may not have had their y records
  // sent, so some are passed on as killed vectors and some are not.
  task automatic qhy_stub();
    group_c g;
    forever begin
      @(negedge clk);
      if (y_groups.size() == 0) continue;
      g = y_groups.pop_front();
      if (g.eoj) begin
        vectors.push_back(g);
        vector_killed.push_back(1'b0);
        continue;
      end
      if (!killed[g.job]) begin
        gap(ready_percent);
        qh_request(g.slot);
        forever begin
          qhrsp_ready = chance(ready_percent);
          #1;
          if (qhrsp_valid && qhrsp_ready) break;
          @(negedge clk);
        end
        if (!killed[g.job]) begin
          if (!g.has_result)
            fail($sformatf("Q^H of slot %0d answered before its QR result", g.slot));
          else if (qhrsp != g.qs) fail($sformatf("Q^H of slot %0d wrong", g.slot));
          qh_checked++;
        end
        @(negedge clk);
        qhrsp_ready = 1'b0;
        for (int v = 0; v < g.nvec; v++) begin
          vectors.push_back(g);
          vector_killed.push_back(1'b0);
        end
      end else if (chance(70)) begin
        for (int v = 0; v < (chance(50) ? g.nvec : $urandom_range(1, g.nvec)); v++) begin
          vectors.push_back(g);
          vector_killed.push_back(1'b1);
        end
      end
    end
  endtask

  // DISPATCH STUB
  task automatic disp_stub();
    group_c g;
    bit     drop;
    forever begin
      @(negedge clk);
      if (vectors.size() == 0) continue;
      g    = vectors.pop_front();
      drop = vector_killed.pop_front() || killed[g.job];
      gap(ready_percent);
      if (g.eoj) begin
        job_end(g.job);
        continue;
      end
      if (drop) drops_sent++;
      r_request(g, !drop, !drop);
    end
  endtask

  // R responses are taken apart from the requests, so requests can wait
  // in the store behind a response that is held.
  task automatic rrsp_stub();
    group_c g;
    forever begin
      @(negedge clk);
      rrsp_ready = chance(ready_percent);
      #1;
      if (rrsp_valid && rrsp_ready) begin
        if (r_expect.size() == 0) begin
          fail("R response with no request");
          continue;
        end
        g = r_expect.pop_front();
        if (!killed[g.job]) begin
          if (rrsp != g.rs) fail($sformatf("R of slot %0d wrong", g.slot));
          r_checked++;
        end
      end
    end
  endtask

  // SINGULAR MONITOR
  initial
    forever
      @(posedge clk) begin
        if (rst_n && singular_valid) begin
          singular_seen++;
          if (singular_expect.size() == 0) fail("unexpected singular report");
          else if (singular_job != JOB_W'(singular_expect.pop_front()))
            fail("singular report for the wrong job");
        end
      end

  // KILLED GROUP WITH ITS Q^H REQUEST HELD
  // Job 1 takes every slot with one-beat matrices. The Q^H request of its
  // first group waits in the store and that of its second group at the
  // port, while the QR writes all 64 matrices on consecutive cycles, which
  // leaves the store no cycle to answer. In that run the job is killed and
  // the vectors of both groups drop their references without a read. Job 2
  // waits for a slot throughout, so a slot freed too early is granted to it.
  localparam int HOLD_JOB = 1;
  localparam int NEXT_JOB = 2;

  task automatic send_matrix(group_c g);
    jsd_hbeat_t beat;
    beat      = '0;
    beat.job  = JOB_W'(g.job);
    beat.slot = SLOT_W'(g.slot);
    beat.last = 1'b1;
    for (int w = 0; w < 4; w++) beat.data[w] = $urandom();
    g.beats.push_back(beat.data);
    qr_expect.push_back(g);
    send_beat(beat);
  endtask

  task automatic send_marker(int job);
    group_c     marker;
    jsd_hbeat_t beat;
    marker     = new();
    marker.job = job;
    marker.eoj = 1'b1;
    qr_expect.push_back(marker);
    beat     = '0;
    beat.job = JOB_W'(job);
    beat.eoj = 1'b1;
    send_beat(beat);
  endtask

  // Results leave the QR stub one per cycle, with the kill after the
  // second one has been taken.
  task automatic qr_burst(ref bit kill_now);
    group_c g;
    int     taken;
    wait (qr_pipe.size() == NUM_SLOTS + 1);
    taken = 0;
    while (qr_pipe.size() != 0) begin
      g = qr_pipe.pop_front();
      present_result(g);
      @(negedge clk);
      taken++;
      if (taken == 2) kill_now = 1'b1;
    end
    qout_valid = 1'b0;
  endtask

  task automatic qh_hold_scenario();
    group_c held [NUM_SLOTS];
    group_c next_group;
    bit     kill_now;
    int     answers;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      held[s]      = new();
      held[s].job  = HOLD_JOB;
      held[s].nt   = 1;
      held[s].nr   = 1;
      held[s].nvec = s == 1 ? 2 : 1;
      allocate(held[s]);
      send_matrix(held[s]);
    end
    send_marker(HOLD_JOB);
    qh_request(held[0].slot);

    next_group      = new();
    next_group.job  = NEXT_JOB;
    next_group.nt   = 1;
    next_group.nr   = 1;
    next_group.nvec = 1;
    kill_now        = 1'b0;
    answers         = 0;
    fork
      qh_request(held[1].slot);
      allocate(next_group);
      qr_burst(kill_now);
      begin
        wait (kill_now);
        killed[HOLD_JOB] = 1'b1;
        killed_jobs++;
        r_request(held[0], 1'b0, 1'b0);
        r_request(held[1], 1'b0, 1'b0);
        r_request(held[1], 1'b0, 1'b0);
        drops_sent += 3;
      end
      while (answers < 2) begin
        @(negedge clk);
        qhrsp_ready = 1'b1;
        #1;
        if (qhrsp_valid) answers++;
      end
    join
    @(negedge clk);
    qhrsp_ready = 1'b0;
    $display("job %0d granted slot %0d", NEXT_JOB, next_group.slot);

    // the killed job ends and the next one runs normally
    fork
      qr_out_stub();
    join_none
    send_matrix(next_group);
    send_marker(NEXT_JOB);
    job_end(HOLD_JOB);
    qh_request(next_group.slot);
    qhrsp_ready = 1'b1;
    #1;
    while (!qhrsp_valid) begin
      @(negedge clk);
      #1;
    end
    if (!next_group.has_result) fail("Q^H of the next job answered before its QR result");
    else if (qhrsp != next_group.qs) fail("Q^H of the next job wrong");
    qh_checked++;
    @(negedge clk);
    qhrsp_ready = 1'b0;
    r_request(next_group, 1'b1, 1'b0);
    rrsp_ready = 1'b1;
    #1;
    while (!rrsp_valid) begin
      @(negedge clk);
      #1;
    end
    if (rrsp != next_group.rs) fail("R of the next job wrong");
    r_checked++;
    matrices_checked = NUM_SLOTS + 1;
    @(negedge clk);
    rrsp_ready = 1'b0;
    job_end(NEXT_JOB);
  endtask

  // SEQUENCE
  task automatic run_stubs();
    fork
      mover_stub();
      qr_in_stub();
      qr_out_stub();
      qhy_stub();
      disp_stub();
      rrsp_stub();
    join_none
  endtask

  // Outputs that must be low in reset.
  task automatic check_quiet(string when);
    if (alloc_ready || hbeat_ready || qin_valid || qout_ready || qhreq_ready || qhrsp_valid
        || rreq_ready || rrsp_valid || jobend_ready || jobend_done_valid || singular_valid) begin
      fail($sformatf("a valid or ready is high %s", when));
    end
  endtask

  task automatic reset_mid_traffic();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_stubs();
    repeat (reset_at) @(negedge clk);
    disable fork;
    alloc_valid = 1'b0;
    hbeat_valid = 1'b0;
    qin_ready = 1'b0;
    qout_valid = 1'b0;
    qhreq_valid = 1'b0;
    qhrsp_ready = 1'b0;
    rreq_valid = 1'b0;
    rrsp_ready = 1'b0;
    jobend_valid = 1'b0;
    killed = '0;
    qr_expect.delete();
    qr_pipe.delete();
    y_groups.delete();
    vectors.delete();
    vector_killed.delete();
    r_expect.delete();
    singular_expect.delete();
    $display("reset after %0d cycles, %0d matrices and %0d R reads checked", reset_at,
             matrices_checked, r_checked);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    job_base = JOBS;
    jobends = 0;
    mover_done = 1'b0;
  endtask

  initial begin
    int cycles;
    if (scenario == 1) begin
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      fork
        qr_in_stub();
      join_none
      cycles = 0;
      fork
        qh_hold_scenario();
        while (cycles < MAX_CYCLES) begin
          @(negedge clk);
          cycles++;
        end
      join_any
      disable fork;
      if (cycles >= MAX_CYCLES) fail("watchdog: the scenario did not finish");
      repeat (10) @(negedge clk);
      if (dut.busy_r != '0) fail($sformatf("slots still busy at the end: %h", dut.busy_r));
      if (qr_expect.size() != 0 || qr_pipe.size() != 0) fail("QR traffic left over");
      $display("scenario %0d: Q^H %0d R %0d drops %0d job ends %0d cycles %0d", scenario,
               qh_checked, r_checked, drops_sent, jobends, cycles);
      if (jobends != 2 || qh_checked == 0 || r_checked == 0) fail("scenario incomplete");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
    if (reset_at != 0) reset_mid_traffic();
    else repeat (4) @(negedge clk);
    // the stubs may start a transfer in the first cycle out of reset
    rst_n = 1'b1;
    run_stubs();
    cycles = 0;
    while (!(mover_done && jobends == JOBS) && cycles < MAX_CYCLES) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= MAX_CYCLES) fail("watchdog: the jobs did not finish");
    repeat (10) @(negedge clk);
    if (dut.busy_r != '0) fail($sformatf("slots still busy at the end: %h", dut.busy_r));
    if (!alloc_ready) fail("allocation not ready at the end");
    if (singular_expect.size() != 0) fail("singular reports missing");
    if (qr_expect.size() != 0 || qr_pipe.size() != 0) fail("QR traffic left over");
    if (r_expect.size() != 0) fail("R responses missing");
    $display(
        "jobs %0d killed %0d truncated %0d matrices %0d Q^H %0d R %0d drops %0d singular %0d cycles %0d",
        JOBS, killed_jobs, truncated, matrices_checked, qh_checked, r_checked, drops_sent,
        singular_seen, cycles);
    if (matrices_checked == 0 || qh_checked == 0 || r_checked == 0)
      fail("too little traffic checked");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // ASSERTIONS
  // Job end requests taken and not yet answered.
  int jobend_open;

  always @(posedge clk) begin
    if (!rst_n) jobend_open <= 0;
    else jobend_open <= jobend_open + int'(jobend_valid && jobend_ready) - int'(jobend_done_valid);
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !(alloc_ready || hbeat_ready || qin_valid
      || qout_ready || qhreq_ready || qhrsp_valid || rreq_ready || rrsp_valid || jobend_ready
      || jobend_done_valid || singular_valid))
  else fail("a valid or ready is high in reset");

  // Q^H requests taken and not yet answered, oldest first. A request is
  // answered once its response is presented, and a slot that a request at
  // the port or in the store still names is never granted.
  int qh_open[$];
  bit qhrsp_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      qh_open.delete();
      qhrsp_held = 1'b0;
    end else begin
      if (qhrsp_valid && !qhrsp_held) begin
        if (qh_open.size() == 0) fail("Q^H response with no request");
        else void'(qh_open.pop_front());
      end
      if (alloc_valid && alloc_ready) begin
        foreach (qh_open[i]) begin
          if (qh_open[i] == int'(alloc_slot)) begin
            fail($sformatf("slot %0d granted while its Q^H request is unanswered", alloc_slot));
          end
        end
        if (qhreq_valid && qhreq_slot == alloc_slot) begin
          fail($sformatf("slot %0d granted while a Q^H request for it waits", alloc_slot));
        end
      end
      if (qhreq_valid && qhreq_ready) qh_open.push_back(int'(qhreq_slot));
      qhrsp_held = qhrsp_valid && !qhrsp_ready;
    end
  end

  a_jobend_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) jobend_done_valid |-> jobend_open > 0)
  else fail("job end done with no job end outstanding");

endmodule
