// Unit testbench of one jsd_eng against the model's search.
module jsd_eng_tb;
  import jsd_pkg::*;

  localparam int unsigned ENGINE = 0;
  localparam int unsigned MAX_VECTORS = 1024;
  localparam int unsigned HOLD_MARGIN = 8;  // cycles a context counts as held after its result

  typedef struct {
    int unsigned nt;
    bit          hard;
    bit          lookahead;
    bit          unbounded;
    int unsigned budget;
    int unsigned clip_metric;
    int unsigned perm[NT_MAX];
    int unsigned code[NT_MAX];
    logic [35:0] r[NT_MAX][NT_MAX];
    jsd_recip_t  recip[NT_MAX];
    logic [55:0] ybar[NT_MAX];
    int unsigned xml_i[NT_MAX];
    int unsigned xml_q[NT_MAX];
    int unsigned metric;
    int unsigned bits;
    logic [24:0] lanes[BITS_MAX];
    int unsigned visits;
  } vector_t;

  typedef struct {
    int unsigned visit;  // visit of the vector that carries the probe, from 1
    int unsigned level;  // from 1
    int unsigned rank_i;
    int unsigned rank_q;
    int unsigned pam_i;
    int unsigned pam_q;
    bit          over;
  } probe_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic rst_n_before;  // reset as sampled at the previous edge

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic [RING_DEPTH-1:0] killed;
  logic [NUM_CTX-1:0]    ctx_req;
  logic                  load_valid;
  jsd_load_t             load;
  logic                  res_valid;
  logic                  res_ready;
  jsd_res_t              res;
  logic                  perf_busy;
  logic                  perf_visit;

  jsd_eng #(
      .ENGINE_ID(ENGINE)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_killed    (killed),
      .o_ctx_req   (ctx_req),
      .i_load_valid(load_valid),
      .i_load      (load),
      .o_res_valid (res_valid),
      .i_res_ready (res_ready),
      .o_res       (res),
      .o_perf_busy (perf_busy),
      .o_perf_visit(perf_visit)
  );

  // SETTINGS
  string       case_path;
  int unsigned reset_at;
  int unsigned kill_percent;
  int unsigned kill_mid_percent;  // vectors killed while one of their visits is in flight
  bit          serial;  // one vector at a time, into the lowest free context
  int          overhead_limit;  // cycles from load to result beyond 4 per visit, -1 for none
  bit          reset_idle;
  bit          probe_check;  // compare the enumerator's probes with the case file
  int unsigned ready_percent;
  int unsigned gap_percent;
  int unsigned foreign_percent;
  int unsigned grant_percent;
  bit          junk;
  longint      watchdog_cycles;

  // STATE
  vector_t     vectors[$];
  probe_t      probes_expected[MAX_VECTORS][$];
  int unsigned waiting[$];  // vectors not yet granted, oldest first
  bit          in_reset;
  bit          reset_done;
  int unsigned errors;
  int unsigned done;
  longint      cycle;
  int          tag_vector[ROB_DEPTH];  // -1 when the tag is free
  int unsigned vector_job[MAX_VECTORS];
  int unsigned beats_seen[MAX_VECTORS];
  longint      load_cycle[MAX_VECTORS];
  longint      kill_cycle[MAX_VECTORS];  // -1 when the vector is not killed
  bit          vector_killed[MAX_VECTORS];
  int unsigned kills_fired;
  int unsigned killed_results;
  int unsigned release_jobs[$];  // killed bits to clear at this edge
  longint      result_cycle[MAX_VECTORS];
  int          ctx_vector[NUM_CTX];  // last vector loaded, -1 before the first
  bit          ctx_pending[NUM_CTX];  // granted, request not yet dropped
  longint      ctx_since[NUM_CTX];  // cycle of the first load beat
  longint      visits_counted;
  longint      visits_expected;
  longint      busy_cycles;
  longint      held_cycles;
  longint      overhead_max;
  longint      bound_slack_min;
  bit          visit_history[4];
  int unsigned held_history[4];
  int          mid_vector;  // vector to be killed in mid-visit, -1 for none
  int unsigned mid_target;  // visit number of that vector that the kill follows
  int unsigned mid_seen;
  int unsigned mid_delay;  // edges from the visit's issue to the kill
  longint      mid_fire;

  // CASE FILE
  task automatic read_vectors(string path);
    int      fd;
    int      code;
    int      declared;
    string   tag;
    string   rest;
    vector_t item;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    declared = -1;
    while ($fscanf(fd, "%s", tag) == 1) begin
      code = 1;
      case (tag)
        "#": code = $fgets(rest, fd);
        "v": begin
          item = '{default: 0};
          code = $fscanf(fd, "%h %h %h %h %h", item.nt, item.hard, item.unbounded, item.budget,
                         item.clip_metric);
        end
        "o": begin
          int unsigned lookahead;
          code = $fscanf(fd, "%h", lookahead);
          item.lookahead = lookahead[0];
        end
        "p": begin
          probe_t probe;
          int unsigned over;
          code = $fscanf(fd, "%h %h %h %h %h %h %h", probe.visit, probe.level, probe.rank_i,
                         probe.rank_q, probe.pam_i, probe.pam_q, over);
          probe.over = over[0];
          if (vectors.size() >= MAX_VECTORS) $fatal(1, "%s: over %0d vectors", path, MAX_VECTORS);
          probes_expected[vectors.size()].push_back(probe);
        end
        "a": for (int k = 0; k < item.nt; k++) code = $fscanf(fd, "%h", item.perm[k]);
        "k": begin
          for (int k = 0; k < item.nt; k++) begin
            code = $fscanf(fd, "%h", item.code[k]);
            item.bits += 2 * item.code[k];
          end
        end
        "r": begin
          for (int i = 0; i < item.nt; i++) begin
            for (int j = 0; j < item.nt; j++) code = $fscanf(fd, "%h", item.r[i][j]);
          end
        end
        "c": begin
          for (int k = 0; k < item.nt; k++) begin
            int unsigned zero;
            int unsigned mant;
            int unsigned shift;
            code = $fscanf(fd, "%h %h %h", zero, mant, shift);
            item.recip[k].zero  = zero[0];
            item.recip[k].mant  = RECIP_MANT_W'(mant);
            item.recip[k].shift = RECIP_SHIFT_W'(shift);
          end
        end
        "y": for (int k = 0; k < item.nt; k++) code = $fscanf(fd, "%h", item.ybar[k]);
        "x": for (int k = 0; k < item.nt; k++) code = $fscanf(fd, "%h %h", item.xml_i[k], item.xml_q[k]);
        "m": code = $fscanf(fd, "%h", item.metric);
        "l": if (!item.hard) for (int n = 0; n < item.bits; n++) code = $fscanf(fd, "%h", item.lanes[n]);
        "n": begin
          code = $fscanf(fd, "%h", item.visits);
          vectors.push_back(item);
        end
        "z": code = $fscanf(fd, "%h", declared);
        default: $fatal(1, "%s: unknown tag %s", path, tag);
      endcase
      if (code <= 0) $fatal(1, "%s: short line at tag %s", path, tag);
    end
    $fclose(fd);
    if (declared != vectors.size() || vectors.size() > MAX_VECTORS) begin
      $fatal(1, "%s: %0d vectors read, the file declares %0d", path, vectors.size(), declared);
    end
  endtask

  function automatic int unsigned result_beats(vector_t item);
    return item.hard ? 1 : (item.bits + LLR_LANES - 1) / LLR_LANES;
  endfunction

  // LOAD BUS
  function automatic jsd_level_t level_of(vector_t item, int unsigned row);
    jsd_level_t level;
    level = junk ? jsd_level_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                 $urandom, $urandom, $urandom, $urandom}) : '0;
    if (row >= item.nt) return level;
    for (int j = 0; j < NT_MAX; j++) begin
      if (j >= row && j < item.nt) level.r[j] = item.r[row][j];
      else if (!junk) level.r[j] = '0;
    end
    level.recip = item.recip[row];
    level.ybar  = item.ybar[row];
    level.qam   = QAM_W'(item.code[row]);
    return level;
  endfunction

  function automatic jsd_load_t foreign_beat();
    jsd_load_t beat;
    beat = jsd_load_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                        $urandom, $urandom, $urandom, $urandom, $urandom});
    beat.engine = ENG_W'(1 + $urandom_range(NUM_ENGINES - 2));
    return beat;
  endfunction

  task automatic idle_cycle();
    if ($urandom_range(99) < foreign_percent) begin
      load_valid <= 1'b1;
      load       <= foreign_beat();
    end else begin
      load_valid <= 1'b0;
      load       <= junk ? foreign_beat() : '0;
    end
    @(posedge clk);
  endtask

  task automatic send_vector(int unsigned v, int unsigned ctx);
    vector_t   item;
    jsd_load_t beat;
    int        pairs;
    item  = vectors[v];
    pairs = (item.nt + 1) / 2;
    for (int m = 0; m < pairs && !in_reset; m++) begin
      if (m > 0) begin
        while ($urandom_range(99) < gap_percent) idle_cycle();
      end
      if (in_reset) break;
      beat = junk ? foreign_beat() : '0;
      beat.engine = ENG_W'(ENGINE);
      beat.ctx    = CTX_W'(ctx);
      beat.pair   = 2'(m);
      beat.first  = m == 0;
      beat.last   = m == pairs - 1;
      if (m == 0) begin
        beat.hdr = '0;
        beat.hdr.clip_metric = METRIC_W'(item.clip_metric);
        beat.hdr.nt        = NT_W'(item.nt);
        beat.hdr.out_hard  = item.hard;
        beat.hdr.unbounded = item.unbounded;
        beat.hdr.lookahead = item.lookahead;
        beat.hdr.budget    = item.unbounded && junk ? BUDGET_W'($urandom) : BUDGET_W'(item.budget);
        for (int k = 0; k < NT_MAX; k++) begin
          beat.hdr.perm[k] = k < item.nt ? LEVEL_W'(item.perm[k]) : junk ? LEVEL_W'($urandom) : '0;
        end
        beat.hdr.tag = ROB_W'(v % ROB_DEPTH);
        beat.hdr.job = JOB_W'(vector_job[v]);
      end
      beat.level[0] = level_of(item, 2 * m);
      beat.level[1] = level_of(item, 2 * m + 1);
      load_valid <= 1'b1;
      load       <= beat;
      if (m == 0) begin
        ctx_vector[ctx]  = v;
        ctx_pending[ctx] = 1'b1;
        ctx_since[ctx]   = longint'(1) << 40;
      end
      @(posedge clk);
    end
  endtask

  function automatic bit vectors_in_flight();
    foreach (tag_vector[t]) begin
      if (tag_vector[t] >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic dispatch_all();
    int free_ctx[$];
    while (done < vectors.size()) begin
      int unsigned next;
      free_ctx.delete();
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_req[c] && !ctx_pending[c]) free_ctx.push_back(c);
      end
      next = waiting.size() != 0 ? waiting[0] : 0;
      // Kills in mid-visit need the visits of one vector alone on the engine.
      if ((serial || kill_mid_percent != 0) && vectors_in_flight()) begin
        idle_cycle();
      end else if (!in_reset && waiting.size() != 0 && free_ctx.size() != 0
          && tag_vector[next % ROB_DEPTH] < 0 && $urandom_range(99) < grant_percent) begin
        int unsigned ctx;
        ctx = serial ? free_ctx[0] : free_ctx[$urandom_range(free_ctx.size() - 1)];
        void'(waiting.pop_front());
        tag_vector[next % ROB_DEPTH] = next;
        // The job is unique among the vectors in flight, so a kill hits one.
        vector_job[next] = (7 * next + 3) % RING_DEPTH;
        send_vector(next, ctx);
      end else begin
        idle_cycle();
      end
    end
    load_valid <= 1'b0;
  endtask

  // A reset in mid-traffic drops every vector that has no complete result.
  // They are dispatched again after it, oldest first.
  task automatic reset_in_traffic();
    int unsigned lost[$];
    wait (done >= reset_at);
    @(posedge clk);
    in_reset = 1'b1;
    rst_n <= 1'b0;
    killed <= '0;
    repeat (3) @(posedge clk);
    foreach (tag_vector[t]) begin
      if (tag_vector[t] >= 0) begin
        lost.push_back(tag_vector[t]);
        beats_seen[tag_vector[t]] = 0;
        result_cycle[tag_vector[t]] = -1;
        kill_cycle[tag_vector[t]] = -1;
        vector_killed[tag_vector[t]] = 1'b0;
        tag_vector[t] = -1;
      end
    end
    lost.sort();
    waiting = {lost, waiting};
    foreach (ctx_vector[c]) begin
      ctx_vector[c]  = -1;
      ctx_pending[c] = 1'b0;
    end
    $display("reset after %0d results, %0d vectors in flight dispatched again", done, lost.size());
    reset_done = 1'b1;
    rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  // RESULT CHECK
  function automatic void fail(int v, string what, longint got, longint want);
    errors++;
    if (errors <= 40) $display("ERROR vector %0d: %s is %0h, the model gives %0h", v, what, got, want);
  endfunction

  function automatic void check_beat(jsd_res_t beat);
    int          v;
    int unsigned index;
    int unsigned count;
    vector_t     item;
    v = tag_vector[beat.tag];
    if (v < 0) begin
      errors++;
      $display("ERROR result beat with tag %0d, which has no vector", beat.tag);
      return;
    end
    item  = vectors[v];
    index = beats_seen[v];
    count = result_beats(item);
    if (int'(beat.job) != vector_job[v]) fail(v, "job", beat.job, vector_job[v]);
    if (!beat.killed && vector_killed[v] && kill_mid_percent != 0) begin
      fail(v, "killed after a kill in mid-visit", 0, 1);
    end
    if (beat.killed) begin
      if (!vector_killed[v]) fail(v, "killed", 1, 0);
      if (index != 0 || !beat.first || !beat.last || beat.beat != 0) begin
        fail(v, "{first, last, beat} of a killed result", {beat.first, beat.last, beat.beat}, 12'h600);
      end
      killed_results++;
      release_jobs.push_back(vector_job[v]);
      tag_vector[beat.tag] = -1;
      done++;
      return;
    end
    if (int'(beat.beat) != index) fail(v, "beat", beat.beat, index);
    if (beat.first != (index == 0)) fail(v, $sformatf("first of beat %0d", index), beat.first, index == 0);
    if (beat.last != (index == count - 1)) begin
      fail(v, $sformatf("last of beat %0d", index), beat.last, index == count - 1);
    end
    if (index == 0) begin
      if (beat.metric != METRIC_W'(item.metric)) fail(v, "ML metric", beat.metric, item.metric);
      for (int k = 0; k < item.nt; k++) begin
        if (beat.xml[k][1] != PAM_W'(item.xml_i[k])) begin
          fail(v, $sformatf("in-phase level of level %0d", k + 1), beat.xml[k][1], item.xml_i[k]);
        end
        if (beat.xml[k][0] != PAM_W'(item.xml_q[k])) begin
          fail(v, $sformatf("quadrature level of level %0d", k + 1), beat.xml[k][0], item.xml_q[k]);
        end
      end
    end
    if (!item.hard) begin
      for (int j = 0; j < LLR_LANES; j++) begin
        int unsigned bit_index;
        bit_index = LLR_LANES * index + j;
        if (bit_index < item.bits && 25'(beat.lanes[j]) != item.lanes[bit_index]) begin
          fail(v, $sformatf("lane of bit %0d {no_counter, delta}", bit_index), 25'(beat.lanes[j]),
               item.lanes[bit_index]);
        end
      end
    end
    beats_seen[v]++;
    if (beats_seen[v] >= count) begin
      longint span;
      tag_vector[beat.tag] = -1;
      done++;
      if (vector_killed[v]) release_jobs.push_back(vector_job[v]);

      // A context visits at most once every four cycles.
      span = result_cycle[v] - load_cycle[v];
      if (item.visits > 0 && span < 4 * (longint'(item.visits) - 1)) begin
        fail(v, $sformatf("cycles from load to result for %0d visits", item.visits), span,
             4 * (item.visits - 1));
      end
      if (span - 4 * longint'(item.visits) > overhead_max) overhead_max = span - 4 * longint'(item.visits);
      if (overhead_limit >= 0 && span - 4 * longint'(item.visits) > overhead_limit) begin
        fail(v, "cycles from load to result beyond 4 per visit", span - 4 * longint'(item.visits),
             overhead_limit);
      end
      if (!item.unbounded && 4 * longint'(item.budget) + 64 - span < bound_slack_min) begin
        bound_slack_min = 4 * longint'(item.budget) + 64 - span;
      end
    end
  endfunction

  always @(posedge clk) rst_n_before <= rst_n;

  always @(posedge clk) begin
    if (rst_n) begin
      res_ready <= $urandom_range(99) < ready_percent;
    end else begin
      res_ready <= 1'b0;
    end
  end

  always @(posedge clk) begin
    int unsigned held_now;
    int unsigned window_visits;
    int unsigned window_held;
    if (!rst_n) begin
      cycle <= 0;
      // Both must be low from the second cycle of reset. A request takes
      // beats, so the idle reset test also wants it low in the first one.
      if ((res_valid || ctx_req != '0) && !rst_n_before) begin
        errors++;
        $display("ERROR result valid %b or context requests %b in reset", res_valid, ctx_req);
      end
      if (ctx_req != '0 && rst_n_before && reset_idle) begin
        errors++;
        $display("ERROR contexts request %b in the first cycle of reset", ctx_req);
      end
    end else begin
      cycle <= cycle + 1;

      // The first beat is timed where the engine samples it.
      if (load_valid && int'(load.engine) == ENGINE && load.first) begin
        ctx_since[load.ctx] = cycle;
        if (tag_vector[load.hdr.tag] >= 0) begin
          load_cycle[tag_vector[load.hdr.tag]] = cycle;
          kill_cycle[tag_vector[load.hdr.tag]] =
              $urandom_range(99) < kill_percent ? cycle + 1 + $urandom_range(200) : -1;
          mid_vector = -1;
          if ($urandom_range(99) < kill_mid_percent
              && vectors[tag_vector[load.hdr.tag]].visits > 0) begin
            mid_vector = tag_vector[load.hdr.tag];
            mid_target = 1 + $urandom_range(vectors[mid_vector].visits - 1);
            mid_seen   = 0;
            mid_delay  = $urandom_range(2);
            mid_fire   = -1;
          end
        end
      end

      // A kill raised 0 to 2 edges after a visit's issue is seen while that
      // visit is in S2 to S4. The vector must end at its next turn.
      if (mid_vector >= 0 && perf_visit) begin
        mid_seen++;
        if (mid_seen == mid_target) mid_fire = cycle + mid_delay;
      end
      if (mid_vector >= 0 && mid_fire == cycle) begin
        killed[vector_job[mid_vector]] <= 1'b1;
        vector_killed[mid_vector] = 1'b1;
        kills_fired++;
        mid_vector = -1;
      end

      // A context drops its request in the cycle after the first beat. It
      // raises it again once the engine has captured the result, which can
      // be before the result reaches the bus, so that edge is not checked.
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_vector[c] >= 0 && cycle > ctx_since[c]) begin
          if (!ctx_req[c]) ctx_pending[c] = 1'b0;
          if (ctx_req[c] && ctx_pending[c]) begin
            errors++;
            if (errors <= 40) $display("ERROR context %0d kept its request after the first beat", c);
            ctx_pending[c] = 1'b0;
          end
        end
      end

      if (res_valid) begin
        int v;
        v = tag_vector[res.tag];
        if (v >= 0 && result_cycle[v] < 0) result_cycle[v] = cycle;
      end
      if (res_valid && res_ready) check_beat(res);
      foreach (release_jobs[i]) killed[release_jobs[i]] <= 1'b0;
      release_jobs.delete();

      // kills a random time after the load
      foreach (tag_vector[t]) begin
        if (tag_vector[t] >= 0 && kill_cycle[tag_vector[t]] == cycle) begin
          killed[vector_job[tag_vector[t]]] <= 1'b1;
          vector_killed[tag_vector[t]] = 1'b1;
          kills_fired++;
        end
      end

      // visit rate, with a margin after each result
      held_now = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_vector[c] >= 0 && (result_cycle[ctx_vector[c]] < 0
                                   || cycle <= result_cycle[ctx_vector[c]] + HOLD_MARGIN)) begin
          held_now++;
        end
      end
      visit_history[3] = visit_history[2];
      visit_history[2] = visit_history[1];
      visit_history[1] = visit_history[0];
      visit_history[0] = perf_visit;
      held_history[3] = held_history[2];
      held_history[2] = held_history[1];
      held_history[1] = held_history[0];
      held_history[0] = held_now;
      window_visits = 0;
      window_held = 0;
      for (int i = 0; i < 4; i++) begin
        window_visits += visit_history[i];
        if (held_history[i] > window_held) window_held = held_history[i];
      end
      if (window_visits > window_held) begin
        errors++;
        if (errors <= 40) begin
          $display("ERROR %0d visits in the 4 cycles up to %0d with at most %0d contexts loaded",
                   window_visits, cycle, window_held);
        end
      end
      if (perf_visit) visits_counted++;
      if (perf_busy) busy_cycles++;
      if (held_now != 0) held_cycles++;
      if (perf_busy && held_now == 0) begin
        errors++;
        if (errors <= 40) $display("ERROR busy at cycle %0d with no context loaded", cycle);
      end

      if (cycle > watchdog_cycles) begin
        $display("ERROR watchdog: %0d of %0d vectors after %0d cycles", done, vectors.size(), cycle);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
    end
  end

  // PROBE MONITOR
  // The probe that u_pen reports in S1 is held per context until the S4
  // update of the same turn, four cycles before the context's next S1.
  // Visits are counted per vector at that update.
  typedef struct {
    bit          made;
    int unsigned level;
    int unsigned pam_i;
    int unsigned pam_q;
  } turn_probe_t;

  turn_probe_t turn_probe[NUM_CTX];
  int unsigned vector_visits[MAX_VECTORS];
  int unsigned vector_probes[MAX_VECTORS];

  function automatic void probe_error(int v, string text);
    errors++;
    if (errors <= 40) $display("ERROR vector %0d visit %0d: %s", v, vector_visits[v], text);
  endfunction

  function automatic string probe_text(int unsigned level, int unsigned pam_i, int unsigned pam_q,
                                       bit over);
    return $sformatf("level %0d PAM levels (%0d, %0d) %s", level, pam_i, pam_q,
                     over ? "over" : "within");
  endfunction

  function automatic void check_probe_update();
    int          ctx;
    int          v;
    bit          expected;
    probe_t      want;
    turn_probe_t seen;
    bit          over;
    ctx = int'(u_dut.u_pen.i_upd_ctx);
    v   = ctx_vector[ctx];
    if (v < 0) begin
      errors++;
      $display("ERROR visit update of context %0d, which has no vector", ctx);
      return;
    end
    vector_visits[v]++;
    seen = turn_probe[ctx];
    over = u_dut.u_pen.i_upd_probe_over;
    expected = vector_probes[v] < probes_expected[v].size()
        && probes_expected[v][vector_probes[v]].visit == vector_visits[v];
    if (expected) want = probes_expected[v][vector_probes[v]];
    if (u_dut.u_pen.i_upd_probe != seen.made) begin
      probe_error(v, $sformatf("probe flag %0d at S4, %0d at S1", u_dut.u_pen.i_upd_probe, seen.made));
    end
    if (seen.level != int'(u_dut.u_pen.i_upd_level) + 1) begin
      probe_error(v, $sformatf("level %0d at S1, %0d at S4", seen.level, u_dut.u_pen.i_upd_level + 1));
    end
    if (seen.made && !expected) begin
      probe_error(v, {"probe at ", probe_text(seen.level, seen.pam_i, seen.pam_q, over),
                      ", the model makes none"});
    end else if (!seen.made && expected) begin
      probe_error(v, {"no probe, the model probes ranks ",
                      $sformatf("(%0d, %0d) at ", want.rank_i, want.rank_q),
                      probe_text(want.level, want.pam_i, want.pam_q, want.over)});
    end else if (seen.made && (seen.level != want.level || seen.pam_i != want.pam_i
                               || seen.pam_q != want.pam_q || over != want.over)) begin
      probe_error(v, {"probe at ", probe_text(seen.level, seen.pam_i, seen.pam_q, over),
                      $sformatf(", the model probes ranks (%0d, %0d) at ", want.rank_i, want.rank_q),
                      probe_text(want.level, want.pam_i, want.pam_q, want.over)});
    end
    if (expected) vector_probes[v]++;
  endfunction

  always @(posedge clk) begin
    if (probe_check && rst_n) begin
      if (u_dut.u_pen.i_upd_valid) check_probe_update();
      if (u_dut.u_pen.i_s1_valid) begin
        turn_probe[u_dut.u_pen.i_s1_ctx] = '{
            made: u_dut.u_pen.o_s1_probe,
            level: int'(u_dut.u_pen.i_s1_level) + 1,
            pam_i: int'(u_dut.u_pen.o_s1_probe_pam[1]),
            pam_q: int'(u_dut.u_pen.o_s1_probe_pam[0])
        };
      end
    end
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("cases=%s", case_path)) $fatal(1, "+cases=FILE is required");
    if (!$value$plusargs("probes=%d", probe_check)) probe_check = 1'b0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 75;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
    if (!$value$plusargs("foreign=%d", foreign_percent)) foreign_percent = 20;
    if (!$value$plusargs("grant=%d", grant_percent)) grant_percent = 60;
    if (!$value$plusargs("junk=%d", junk)) junk = 1'b0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("kill=%d", kill_percent)) kill_percent = 0;
    if (!$value$plusargs("kill_mid=%d", kill_mid_percent)) kill_mid_percent = 0;
    if (!$value$plusargs("serial=%d", serial)) serial = 1'b0;
    if (!$value$plusargs("overhead_limit=%d", overhead_limit)) overhead_limit = -1;
    if (!$value$plusargs("reset_idle=%d", reset_idle)) reset_idle = 1'b0;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 1_000_000;
    if (probe_check && (reset_at != 0 || kill_percent != 0 || kill_mid_percent != 0 || reset_idle)) begin
      $fatal(1, "+probes=1 needs searches that run to their end");
    end
    read_vectors(case_path);
    foreach (tag_vector[i]) tag_vector[i] = -1;
    foreach (ctx_vector[c]) begin
      ctx_vector[c]  = -1;
      ctx_pending[c] = 1'b0;
    end
    foreach (result_cycle[v]) begin
      result_cycle[v]  = -1;
      kill_cycle[v]    = -1;
      vector_killed[v] = 1'b0;
      vector_visits[v] = 0;
      vector_probes[v] = 0;
    end
    foreach (turn_probe[c]) turn_probe[c] = '{default: 0};
    kills_fired = 0;
    killed_results = 0;
    mid_vector = -1;
    errors = 0;
    done = 0;
    visits_counted = 0;
    visits_expected = 0;
    busy_cycles = 0;
    held_cycles = 0;
    overhead_max = 0;
    bound_slack_min = 1 << 30;
    foreach (visit_history[i]) begin
      visit_history[i] = 1'b0;
      held_history[i] = 0;
    end
    foreach (vectors[v]) visits_expected += vectors[v].visits;
    killed = '0;
    load_valid = 1'b0;
    load = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // a second reset while every context requests
    if (reset_idle) begin
      wait (ctx_req == '1);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
    end

    foreach (vectors[v]) waiting.push_back(v);
    in_reset = 1'b0;
    reset_done = 1'b0;
    fork
      dispatch_all();
    join_none
    if (reset_at != 0) reset_in_traffic();
    wait (done == vectors.size());
    repeat (30) @(posedge clk);
    if (res_valid) begin
      errors++;
      $display("ERROR result valid after the last vector");
    end
    if (kill_percent != 0 || kill_mid_percent != 0) begin
      $display("%0d kills, %0d killed results", kills_fired, killed_results);
    end
    if (reset_done || kills_fired != 0) begin
      $display("visit count not compared, because a reset or kill ended searches early");
    end else if (visits_counted != visits_expected) begin
      errors++;
      $display("ERROR the engine counted %0d visits, the model %0d", visits_counted, visits_expected);
    end
    if (probe_check) begin
      int unsigned probes_seen;
      probes_seen = 0;
      foreach (vectors[v]) begin
        probes_seen += vector_probes[v];
        if (vector_visits[v] != vectors[v].visits) begin
          fail(v, "visits at the enumerator", vector_visits[v], vectors[v].visits);
        end
        if (vector_probes[v] != probes_expected[v].size()) begin
          fail(v, "probes compared", vector_probes[v], probes_expected[v].size());
        end
      end
      $display("probe monitor: %0d probes compared with the model", probes_seen);
    end

    $display("%0d vectors, %0d visits in %0d cycles with a context loaded, %0.2f cycles per visit",
             done, visits_counted, held_cycles, real'(held_cycles) / real'(visits_counted));
    $display("busy %0d cycles, search overhead beyond 4 cycles per visit at most %0d cycles",
             busy_cycles, overhead_max);
    if (bound_slack_min < (1 << 30)) begin
      $display("least slack of a bounded vector against 4 x budget + 64 from load to result: %0d cycles",
               bound_slack_min);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
