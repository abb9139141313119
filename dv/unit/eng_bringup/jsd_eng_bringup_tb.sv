// Bring-up testbench: one engine loaded straight from a vector file and checked beat by beat.
module jsd_eng_bringup_tb;
  import jsd_pkg::*;

  localparam int unsigned ENGINE = 5;
  localparam int unsigned MAX_VECTORS = 4096;
  localparam int unsigned MAX_BEATS = 4 * MAX_VECTORS;
  localparam longint unsigned WATCHDOG = 4_000_000;

  logic                       clk;
  logic                       rst_n;
  logic      [RING_DEPTH-1:0] killed;
  logic      [   NUM_CTX-1:0] ctx_req;
  logic                       load_valid;
  jsd_load_t                  load;
  logic                       res_valid;
  logic                       res_ready;
  jsd_res_t                   res;
  logic                       perf_busy;
  logic                       perf_visit;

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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // VECTOR FILE
  jsd_load_t       load_beat    [  MAX_BEATS];
  jsd_res_t        exp_beat     [  MAX_BEATS];
  int unsigned     load_first   [MAX_VECTORS];
  int unsigned     load_count   [MAX_VECTORS];
  int unsigned     exp_first    [MAX_VECTORS];
  int unsigned     exp_count    [MAX_VECTORS];
  int unsigned     num_vectors;
  longint unsigned total_visits;

  task automatic read_vectors(string path);
    int          fd;
    int          nload;
    int          nres;
    int          nvis;
    int unsigned lb;
    int unsigned rb;
    string       tag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d\n", num_vectors));
    lb           = 0;
    rb           = 0;
    total_visits = 0;
    for (int unsigned v = 0; v < num_vectors; v++) begin
      void'($fscanf(fd, "%s %d %d %d\n", tag, nload, nres, nvis));
      load_first[v] = lb;
      load_count[v] = nload;
      exp_first[v]  = rb;
      exp_count[v]  = nres;
      total_visits += nvis;
      for (int b = 0; b < nload; b++) begin
        void'($fscanf(fd, "%h\n", load_beat[lb]));
        lb++;
      end
      for (int b = 0; b < nres; b++) begin
        void'($fscanf(fd, "%h\n", exp_beat[rb]));
        rb++;
      end
    end
    $fclose(fd);
  endtask

  // STIMULUS
  int unsigned     ready_pct;
  int unsigned     gap_pct;
  int unsigned     kill_pct;
  longint unsigned reset_at;
  int unsigned     dropped;
  int unsigned     trace_every;
  int unsigned     killed_results;
  int unsigned     next_vector;
  int unsigned     tag_vector     [         64];
  bit              tag_busy       [         64];
  longint unsigned cycle;
  longint unsigned visit_cycles;
  longint unsigned busy_cycles;
  int unsigned     got_beats      [MAX_VECTORS];
  int unsigned     done_vectors;
  int unsigned     errors;

  // A gap cycle carries a beat for another engine half of the time, which
  // the engine must ignore. Every signal gets one assignment per cycle.
  task automatic send_vector(int unsigned v, int unsigned c, int unsigned tag);
    jsd_load_t beat;
    for (int unsigned b = 0; b < load_count[v]; b++) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        beat        = load_beat[$urandom_range(load_first[v]+load_count[v]-1)];
        beat.engine = ENG_W'(ENGINE + 1 + $urandom_range(3));
        beat.ctx    = CTX_W'($urandom_range(NUM_CTX - 1));
        load_valid <= $urandom_range(1);
        load       <= beat;
        @(posedge clk);
      end
      beat         = load_beat[load_first[v]+b];
      beat.engine  = ENG_W'(ENGINE);
      beat.ctx     = CTX_W'(c);
      beat.hdr.tag = ROB_W'(tag);
      beat.hdr.job = JOB_W'(tag);
      if (trace_every != 0) begin
        $display("load vector %0d beat %0d pair %0d first %0d last %0d to context %0d", v, b,
                 beat.pair, beat.first, beat.last, c);
      end
      load_valid <= 1'b1;
      load       <= beat;
      @(posedge clk);
    end
    load_valid <= 1'b0;
  endtask

  initial begin
    string path;
    int    c;
    int    tag;
    if (!$value$plusargs("VECTORS=%s", path)) $fatal(1, "no +VECTORS");
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 75;
    if (!$value$plusargs("GAP=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("KILL=%d", kill_pct)) kill_pct = 0;
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("TRACE=%d", trace_every)) trace_every = 0;
    if ($bits(jsd_load_t) != 828 || $bits(jsd_res_t) != 538) begin
      $fatal(1, "record widths changed: load %0d result %0d", $bits(jsd_load_t), $bits(jsd_res_t));
    end
    read_vectors(path);
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    killed     = '0;
    load_valid = 1'b0;
    load       = '0;
    rst_n      = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    next_vector = 0;
    while (next_vector < num_vectors) begin
      if (reset_at != 0 && cycle >= reset_at) begin
        reset_at = 0;
        mid_reset();
      end
      c = -1;
      for (int i = 0; i < NUM_CTX; i++) begin
        if (ctx_req[i] && c < 0) c = i;
      end
      tag = -1;
      for (int i = 0; i < 64; i++) begin
        if (!tag_busy[i] && tag < 0) tag = i;
      end
      if (c >= 0 && tag >= 0) begin
        tag_vector[tag] = next_vector;
        tag_busy[tag]   = 1'b1;
        if ($urandom_range(99) < kill_pct) begin
          fork
            begin
              automatic int kill_tag = tag;
              repeat ($urandom_range(200)) @(posedge clk);
              killed[kill_tag] <= 1'b1;
            end
          join_none
        end
        send_vector(next_vector, c, tag);
        next_vector++;
        @(posedge clk);
      end else begin
        @(posedge clk);
      end
    end
  end

  // Vectors in flight are lost in a reset, so they leave the count.
  task automatic mid_reset();
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      #0;
    end
    for (int t = 0; t < 64; t++) begin
      if (tag_busy[t]) begin
        tag_busy[t] = 1'b0;
        dropped++;
        done_vectors++;
        got_beats[tag_vector[t]] = exp_count[tag_vector[t]];
      end
    end
    killed <= '0;
    rst_n  <= 1'b1;
    @(posedge clk);
    if (ctx_req != '0) begin
      errors++;
      $error("context request in the first cycle after reset");
    end
  endtask

  logic rst_n_q = 1'b1;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q && (res_valid || ctx_req != '0)) begin
      errors++;
      $error("result valid or request during reset");
    end
  end

  // RESULT CHECK
  always @(posedge clk) begin
    if (!rst_n) begin
      res_ready <= 1'b0;
    end else begin
      res_ready <= $urandom_range(99) < ready_pct;
    end
  end

  initial begin
    int unsigned v;
    int unsigned b;
    jsd_res_t    want;
    cycle          = 0;
    visit_cycles   = 0;
    busy_cycles    = 0;
    done_vectors   = 0;
    killed_results = 0;
    dropped        = 0;
    errors         = 0;
    foreach (got_beats[i]) got_beats[i] = 0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      cycle++;
      if (perf_visit) visit_cycles++;
      if (perf_busy) busy_cycles++;
      if (rst_n && res_valid && res_ready) begin
        v        = tag_vector[res.tag];
        b        = got_beats[v];
        want     = exp_beat[exp_first[v]+b];
        want.tag = res.tag;
        want.job = res.tag;
        if (res.killed && b == 0) begin
          want        = '0;
          want.tag    = res.tag;
          want.job    = res.tag;
          want.killed = 1'b1;
          want.first  = 1'b1;
          want.last   = 1'b1;
          if (!killed[res.tag]) begin
            errors++;
            $error("vector %0d killed without a kill", v);
          end
          killed_results++;
        end
        if (b >= exp_count[v] || res !== want) begin
          errors++;
          $display("vector %0d beat %0d mismatch", v, b);
          $display("  got  metric %0d xml %h killed %0d first %0d last %0d beat %0d", res.metric,
                   res.xml, res.killed, res.first, res.last, res.beat);
          $display("  want metric %0d xml %h killed %0d first %0d last %0d beat %0d", want.metric,
                   want.xml, want.killed, want.first, want.last, want.beat);
          for (int j = 0; j < LLR_LANES; j++) begin
            if (res.lanes[j] !== want.lanes[j]) begin
              $display("  lane %0d got %0d/%0d want %0d/%0d", j, res.lanes[j].no_counter,
                       res.lanes[j].delta, want.lanes[j].no_counter, want.lanes[j].delta);
            end
          end
          $error("result mismatch");
        end
        got_beats[v]++;
        if (got_beats[v] == exp_count[v] || res.killed) begin
          got_beats[v] = exp_count[v];
          killed[res.tag] <= 1'b0;
          done_vectors++;
          tag_busy[res.tag] = 1'b0;
        end
      end
      if (done_vectors == num_vectors && num_vectors != 0) begin
        $display(
            "visits %0d (model %0d), cycles %0d, busy slots %0d, cycles per visit per context %0.2f",
            visit_cycles, total_visits, cycle, busy_cycles, 4.0 * busy_cycles / visit_cycles);
        $display("killed results %0d, dropped in reset %0d", killed_results, dropped);
        // Every turn of a searching context is a visit, apart from the
        // root turn and the turn that finds the end.
        if (kill_pct == 0 && dropped == 0 && busy_cycles != visit_cycles + 2 * num_vectors) begin
          errors++;
          $error("busy turns %0d, expected visits plus two per vector", busy_cycles);
        end
        if (visit_cycles != total_visits && kill_pct == 0 && dropped == 0) begin
          errors++;
          $error("visit count differs from the model");
        end
        $display("%0d vectors checked, %0d errors", num_vectors - dropped, errors);
        if (errors != 0) $fatal(1, "TEST FAILED");
        $display("TEST PASSED");
        $finish;
      end
      if (trace_every != 0 && cycle % trace_every == 0) begin
        $display("cycle %0d visits %0d busy %0d req %b res_valid %0d done %0d", cycle,
                 visit_cycles, busy_cycles, ctx_req, res_valid, done_vectors);
      end
      if (cycle > WATCHDOG) begin
        $fatal(1, "TEST FAILED: watchdog, %0d of %0d vectors done", done_vectors, num_vectors);
      end
    end
  end

endmodule
