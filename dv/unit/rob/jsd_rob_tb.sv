// Unit test of jsd_rob against records computed from the specification.
module jsd_rob_tb;
  import jsd_pkg::*;

  localparam int unsigned ENGINES = NUM_ENGINES;
  localparam int unsigned MAX_ITEMS = 4096;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned RESULT_GAP = 8;  // cycles from allocation to the first beat

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic         [RING_DEPTH-1:0] killed;
  logic                          alloc_valid;
  logic                          alloc_ready;
  jsd_robmeta_t                  alloc;
  logic         [     ROB_W-1:0] alloc_tag;
  logic         [   ENGINES-1:0] res_valid;
  logic         [   ENGINES-1:0] res_ready;
  jsd_res_t     [   ENGINES-1:0] res;
  logic                          chunk_valid;
  logic                          chunk_ready;
  jsd_chunk_t                    chunk;
  logic                          rel_valid;
  logic         [     ROB_W-1:0] rel_tag;
  logic         [     JOB_W-1:0] rel_job;
  logic         [     NSC_W-1:0] rel_sc;
  logic                          rel_end_valid;

  always #1 clk = ~clk;

  jsd_rob #(
      .ENGINES(ENGINES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_killed     (killed),
      .i_alloc_valid(alloc_valid),
      .o_alloc_ready(alloc_ready),
      .i_alloc      (alloc),
      .o_alloc_tag  (alloc_tag),
      .i_res_valid  (res_valid),
      .o_res_ready  (res_ready),
      .i_res        (res),
      .o_chunk_valid(chunk_valid),
      .i_chunk_ready(chunk_ready),
      .o_chunk      (chunk),
      .o_rel_valid  (rel_valid),
      .o_rel_tag    (rel_tag),
      .o_rel_job    (rel_job),
      .o_rel_sc     (rel_sc),
      .o_rel_end_valid(rel_end_valid)
  );

  // CASE FILES
  jsd_robmeta_t        alloc_mem                                                [MAX_ITEMS];
  logic         [ 3:0] count_mem                                                [MAX_ITEMS];
  jsd_res_t            result_mem                                               [MAX_ITEMS];
  jsd_chunk_t          chunk_mem                                                [MAX_ITEMS];
  logic         [27:0] rel_mem                                                  [MAX_ITEMS];
  int                  allocs;
  int                  results;
  int                  chunks;
  int                  rels;
  int                  kill_job;
  int                  late_job;  // killed while its records leave
  int                  first_beat                                               [MAX_ITEMS];
  int                  ready_pct;
  int                  want_full;  // the test must see every entry in use
  int                  gap_max;  // idle cycles of an engine between results
  int                  min_rate;  // releases per 1000 cycles, 0 for no check
  int                  peak;
  int                  reset_at;  // cycle of a reset in mid-traffic, 0 for none
  int                  garbage;  // out-of-range record on the idle allocation bus in reset
  string               dir;

  initial begin
    int fd;
    int beat_index;
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = 0;
    end
    if (!$value$plusargs("garbage=%d", garbage)) begin
      garbage = 0;
    end
    if (!$value$plusargs("case=%s", dir)) begin
      $fatal(1, "no +case= directory");
    end
    if (!$value$plusargs("ready=%d", ready_pct)) begin
      ready_pct = 75;
    end
    if (!$value$plusargs("full=%d", want_full)) begin
      want_full = 0;
    end
    if (!$value$plusargs("gap=%d", gap_max)) begin
      gap_max = 60;
    end
    if (!$value$plusargs("min_rate=%d", min_rate)) begin
      min_rate = 0;
    end
    $readmemh({dir, "/alloc.hex"}, alloc_mem);
    $readmemh({dir, "/count.hex"}, count_mem);
    $readmemh({dir, "/result.hex"}, result_mem);
    $readmemh({dir, "/chunk.hex"}, chunk_mem);
    $readmemh({dir, "/rel.hex"}, rel_mem);
    fd = $fopen({dir, "/params.txt"}, "r");
    if (fd == 0 || $fscanf(
            fd, "%d %d %d %d %d %d", allocs, results, chunks, rels, kill_job, late_job
        ) != 6) begin
      $fatal(1, "cannot read params.txt");
    end
    $fclose(fd);
    beat_index = 0;
    for (int a = 0; a < allocs; a++) begin
      first_beat[a] = beat_index;
      beat_index += int'(count_mem[a]);
    end
  end

  // ALLOCATION
  int allocated;
  int alloc_cycle[MAX_ITEMS];
  int cycle;

  // The garbage record has every field at its maximum, so a stage that took it
  // as valid would see more than BITS_MAX bits.
  jsd_robmeta_t garbage_record;

  always_comb begin
    garbage_record        = '1;
    garbage_record.eoj    = 1'b0;
    garbage_record.killed = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated   <= 0;
      alloc_valid <= garbage == 0;
      alloc       <= garbage != 0 ? garbage_record : alloc_mem[0];
      cycle       <= 0;
    end else begin
      cycle <= cycle + 1;
      if (alloc_valid && alloc_ready) begin
        if (alloc_tag != ROB_W'(allocated)) begin
          $error("allocation %0d got tag %0d", allocated, alloc_tag);
        end
        alloc_cycle[allocated] <= cycle;
        allocated <= allocated + 1;
      end
      if (!alloc_valid || alloc_ready) begin
        int next;
        next = allocated + int'(alloc_valid && alloc_ready);
        alloc_valid <= next < allocs && ($urandom % 100) < 85;
        alloc       <= alloc_mem[next];
      end
    end
  end

  // ENGINES
  // Every result goes to a random engine, which sends it some time after
  // its allocation. Engines finish in any order.
  int engine_queue[ENGINES] [$];
  int engine_beat [ENGINES];
  int engine_wait [ENGINES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= '0;
      for (int e = 0; e < ENGINES; e++) begin
        engine_queue[e].delete();
        engine_beat[e] <= 0;
        engine_wait[e] <= $urandom % (gap_max + 1);
      end
      for (int a = 0; a < allocs; a++) begin
        if (count_mem[a] != 0) begin
          engine_queue[$urandom%ENGINES].push_back(a);
        end
      end
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (res_valid[e] && res_ready[e]) begin
          int a;
          a = engine_queue[e][0];
          if (engine_beat[e] + 1 == int'(count_mem[a])) begin
            void'(engine_queue[e].pop_front());
            engine_beat[e] <= 0;
            engine_wait[e] <= $urandom % (gap_max + 1);
            res_valid[e]   <= 1'b0;
          end else begin
            engine_beat[e] <= engine_beat[e] + 1;
            res[e]         <= result_mem[first_beat[a]+engine_beat[e]+1];
          end
        end else if (!res_valid[e] && engine_queue[e].size() != 0) begin
          int a;
          a = engine_queue[e][0];
          if (engine_wait[e] != 0) begin
            engine_wait[e] <= engine_wait[e] - 1;
          end else if (a < allocated && cycle - alloc_cycle[a] >= RESULT_GAP) begin
            res_valid[e] <= 1'b1;
            res[e]       <= result_mem[first_beat[a]];
          end
        end
      end
    end
  end

  // SINK AND CHECKS
  // The late job may lose any tail of whole records once it is killed, but
  // no record of it may start three cycles or more after the kill.
  int   received;
  int   released;
  int   ends_expected;  // end chunks of the case
  int   ends_reported;
  logic end_taken_q;  // an end chunk was taken in the last cycle
  int   errors;
  int   first_rel;
  int   last_rel;
  int   late_at;
  logic late_started;
  logic late_in_record;
  logic chunk_valid_q;
  logic chunk_fire_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      killed         <= RING_DEPTH'(1) << kill_job;
      late_at        <= -1;
      late_started   <= 1'b0;
      late_in_record <= 1'b0;
      chunk_valid_q  <= 1'b0;
      chunk_fire_q   <= 1'b0;
    end else begin
      chunk_valid_q <= chunk_valid;
      chunk_fire_q  <= chunk_valid && chunk_ready;
      if (cycle == late_at) begin
        killed[late_job] <= 1'b1;
      end
      if (chunk_valid && chunk_ready && int'(chunk.job) == late_job && !chunk.eoj) begin
        if (!late_started) begin
          late_started <= 1'b1;
          late_at      <= cycle + 1 + int'($urandom % 4);
        end
        late_in_record <= !chunk.vec_last;
      end
      if (chunk_valid && (!chunk_valid_q || chunk_fire_q) && int'(chunk.job) == late_job
          && !chunk.eoj && !late_in_record && late_at >= 0 && cycle >= late_at + 3) begin
        $error("a record of job %0d started after its kill", late_job);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_ready   <= 1'b0;
      received      <= 0;
      released      <= 0;
      ends_reported <= 0;
      end_taken_q   <= 1'b0;
      errors        <= 0;
      peak          <= 0;
    end else begin
      // every end chunk is reported in the next cycle, and never with a release
      end_taken_q <= chunk_valid && chunk_ready && chunk.eoj;
      if (rel_end_valid != end_taken_q || (rel_end_valid && rel_valid)) begin
        $error("end report %0d with release %0d, an end chunk was %0staken in the cycle before",
               rel_end_valid, rel_valid, end_taken_q ? "" : "not ");
        errors <= errors + 1;
      end
      if (rel_end_valid) begin
        ends_reported <= ends_reported + 1;
      end
      chunk_ready <= ($urandom % 100) < ready_pct;
      if (int'(u_dut.count_r) > peak) begin
        peak <= int'(u_dut.count_r);
      end
      if (chunk_valid && chunk_ready) begin
        jsd_chunk_t exp;
        logic       same;
        int         index;
        index = received;
        // Records of the late job that were dropped are skipped.
        if (killed[late_job] && int'(chunk.job) != late_job) begin
          while (index < chunks && int'(chunk_mem[index].job) == late_job
                 && !chunk_mem[index].eoj) begin
            index++;
          end
        end
        if (chunk.eoj && int'(chunk.job) == late_job) begin
          while (index < chunks && !chunk_mem[index].eoj) begin
            index++;
          end
        end
        exp = chunk_mem[index];
        if (exp.eoj && int'(exp.job) == late_job) begin
          exp.killed = killed[late_job];
        end
        same = chunk.job == exp.job && chunk.eoj == exp.eoj && chunk.killed == exp.killed
            && chunk.bad == exp.bad && chunk.vec_last == exp.vec_last
            && chunk.nbytes == exp.nbytes;
        for (int b = 0; b < CHUNK_BYTES; b++) begin
          if (b < int'(exp.nbytes) && chunk.data[b] != exp.data[b]) begin
            same = 1'b0;
          end
        end
        if (index >= chunks || !same) begin
          $error(
              "chunk %0d: got job %0d eoj %0d killed %0d bad %0d last %0d nbytes %0d data %h, expected job %0d eoj %0d killed %0d bad %0d last %0d nbytes %0d data %h",
              index, chunk.job, chunk.eoj, chunk.killed, chunk.bad, chunk.vec_last, chunk.nbytes,
              chunk.data, exp.job, exp.eoj, exp.killed, exp.bad, exp.vec_last, exp.nbytes,
              exp.data);
          errors <= errors + 1;
        end
        received <= index + 1;
      end
      if (rel_valid) begin
        if (released == 0) begin
          first_rel <= cycle;
        end
        last_rel <= cycle;
        if (released >= rels || {rel_tag, rel_job, rel_sc} != rel_mem[released]) begin
          $error("release %0d: got tag %0d job %0d sc %0d, expected %h", released, rel_tag,
                 rel_job, rel_sc, rel_mem[released]);
          errors <= errors + 1;
        end
        released <= released + 1;
      end
    end
  end

  // RUN
  initial begin
    int cycles;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;
    cycles = 0;
    ends_expected = 0;
    for (int i = 0; i < chunks; i++) begin
      if (chunk_mem[i].eoj) begin
        ends_expected++;
      end
    end
    while ((received < chunks || released < rels || ends_reported < ends_expected)
           && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
      // Everything restarts after a reset, and the checks start over.
      if (reset_at != 0 && cycles == reset_at) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    repeat (100) @(posedge clk);
    if (received != chunks || released != rels || ends_reported != ends_expected) begin
      $error("watchdog: %0d of %0d chunks, %0d of %0d releases, %0d of %0d end reports after %0d cycles",
             received, chunks, released, rels, ends_reported, ends_expected, cycles);
    end else if (errors != 0) begin
      $error("%0d mismatches", errors);
    end else if (min_rate != 0 && (rels - 1) * 1000 < min_rate * (last_rel - first_rel)) begin
      $error("%0d releases in %0d cycles, below %0d per 1000 cycles", rels, last_rel - first_rel,
             min_rate);
    end else if (want_full != 0 && peak != int'(ROB_DEPTH)) begin
      $error("peak occupancy %0d, the test needs a full buffer", peak);
    end else begin
      $display("jsd_rob: %0d entries, %0d beats, %0d chunks, %0d releases, %0d end reports, %0d cycles, peak %0d",
               allocs, results, chunks, rels, ends_reported, cycles, peak);
      if (rels > 1) begin
        $display("jsd_rob: %0d releases per 1000 cycles",
                 (rels - 1) * 1000 / (last_rel - first_rel + 1));
      end
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
