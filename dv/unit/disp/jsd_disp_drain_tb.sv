// Engine latency against the dispatcher's load and drain allowance, with four results queued.
module jsd_disp_drain_tb;
  import jsd_pkg::*;

  localparam int unsigned NT = 8;
  localparam int unsigned CODE = 6;  // 4096-QAM
  localparam int unsigned BUDGET = 8;  // of the last of the four vectors
  localparam int unsigned DIAG_SHIFT = 10;  // diagonal of 2^10 with an exact reciprocal
  localparam int unsigned ROUNDS = 16;
  localparam int unsigned MAX_CYCLES = 20000;
  // Load beats, 8 cycles to the root turn and the end turn, and three
  // results of n = 6 beats ahead at n + 2 cycles each, ended in the three
  // cycles before, then its own n + 2.
  localparam int unsigned CASE_OVERHEAD = NT / 2 + 8 + 4 * (6 + 2) - 3;

  logic                  clk;
  logic                  rst_n;
  logic [NUM_CTX-1:0]    ctx_req;
  logic                  load_valid;
  jsd_load_t             load;
  logic                  res_valid;
  jsd_res_t              res;
  logic [RING_DEPTH-1:0] killed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign killed = '0;

  jsd_eng u_eng (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_killed     (killed),
    .o_ctx_req    (ctx_req),
    .i_load_valid (load_valid),
    .i_load       (load),
    .o_res_valid  (res_valid),
    .i_res_ready  (1'b1),
    .o_res        (res),
    .o_perf_busy  (),
    .o_perf_visit ()
  );

  // The dispatcher is idle. It is instantiated for its allowance only.
  jsd_disp #(
    .ENGINES (1)
  ) u_disp (
    .i_clk               (clk),
    .i_rst_n             (rst_n),
    .i_killed            (killed),
    .i_vrec_valid        (1'b0),
    .o_vrec_ready        (),
    .i_vrec              ('0),
    .o_rreq_valid        (),
    .i_rreq_ready        (1'b0),
    .o_rreq              (),
    .i_rrsp_valid        (1'b0),
    .o_rrsp_ready        (),
    .i_rrsp              ('0),
    .o_jobend_valid      (),
    .i_jobend_ready      (1'b0),
    .o_jobend_job        (),
    .i_jobend_done_valid (1'b0),
    .i_jobend_done_job   ('0),
    .i_ctx_req           ('0),
    .o_load_valid        (),
    .o_load              (),
    .o_alloc_valid       (),
    .i_alloc_ready       (1'b0),
    .o_alloc             (),
    .i_alloc_tag         ('0),
    .i_rel_valid         (1'b0),
    .i_rel_tag           ('0),
    .i_rel_end_valid     (1'b0),
    .o_trc_disp_valid    (),
    .o_trc_disp_job      (),
    .o_trc_disp_sc       ()
  );

  // CYCLE COUNT AND RESULTS
  longint cycle;
  longint grant_at[ROB_DEPTH];
  int     budget_of[ROB_DEPTH];
  longint worst;
  int     errors;
  int     left;  // vectors whose last beat has not been seen

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && res_valid && res.last) begin
      longint over;
      over = cycle - grant_at[res.tag] - 4 * longint'(budget_of[res.tag]);
      if (over > worst) worst = over;
      if (over > longint'(u_disp.LOAD_DRAIN_CYCLES)) begin
        errors++;
        $display("ERROR tag %0d: last result beat %0d cycles after its first load beat, allowance 4 x %0d + %0d",
                 res.tag, cycle - grant_at[res.tag], budget_of[res.tag], u_disp.LOAD_DRAIN_CYCLES);
      end
      if (res.killed) begin
        errors++;
        $display("ERROR tag %0d came back killed", res.tag);
      end
      left--;
    end
  end

  // LOAD BEATS
  // R is diagonal with 2^10 on the diagonal, ybar is zero, and every level
  // is 4096-QAM, so a soft search of budget 8 to 11 visits exactly its
  // budget and its result is six beats.
  function automatic jsd_load_t beat_of(int unsigned ctx, int unsigned pair, int unsigned tag,
                                        int unsigned budget);
    jsd_load_t b;
    b = '0;
    b.engine = '0;
    b.ctx = CTX_W'(ctx);
    b.pair = 2'(pair);
    b.first = pair == 0;
    b.last = pair == NT / 2 - 1;
    b.hdr.clip_metric = METRIC_MAX;
    b.hdr.nt = NT_W'(NT);
    b.hdr.out_hard = 1'b0;
    b.hdr.unbounded = 1'b0;
    b.hdr.budget = BUDGET_W'(budget);
    for (int k = 0; k < NT_MAX; k++) begin
      b.hdr.perm[k] = LEVEL_W'(k);
    end
    b.hdr.tag = ROB_W'(tag);
    b.hdr.job = '0;
    for (int h = 0; h < 2; h++) begin
      b.level[h].qam = QAM_W'(CODE);
      b.level[h].r[2*pair+h].re = R_W'(1 << DIAG_SHIFT);
      b.level[h].recip.mant = 16'h8000;
      b.level[h].recip.shift = RECIP_SHIFT_W'(15 + DIAG_SHIFT);
    end
    return b;
  endfunction

  // Four vectors go back to back to four contexts in turn, with budgets
  // that fall by one from the first to the last. For one of the sixteen
  // alignments of start and first context, the four searches end in four
  // consecutive cycles and the last of them waits for three six-beat
  // results.
  task automatic send_round(int unsigned round);
    for (int k = 0; k < 4; k++) begin
      int unsigned ctx;
      int unsigned tag;
      int unsigned budget;
      ctx = (round / 4 + k) % NUM_CTX;
      tag = (4 * round + k) % ROB_DEPTH;
      budget = BUDGET + 3 - k;
      budget_of[tag] = budget;
      for (int pair = 0; pair < NT / 2; pair++) begin
        @(posedge clk);
        if (pair == 0 && !ctx_req[ctx]) begin
          errors++;
          $display("ERROR context %0d does not request at cycle %0d", ctx, cycle);
        end
        load_valid <= 1'b1;
        load <= beat_of(ctx, pair, tag, budget);
        if (pair == 0) grant_at[tag] = cycle + 1;  // the beat is on the bus at the next edge
      end
    end
    @(posedge clk);
    load_valid <= 1'b0;
    left += 4;
  endtask

  initial begin
    cycle = 0;
    worst = 0;
    errors = 0;
    left = 0;
    load_valid = 1'b0;
    load = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      wait (ctx_req == '1 && left == 0);
      repeat (1 + round % 4) @(posedge clk);
      send_round(round);
    end
    wait (left == 0);
    repeat (10) @(posedge clk);
    $display("drain: worst last result beat %0d cycles past 4 x budget from the first load beat, allowance %0d",
             worst, u_disp.LOAD_DRAIN_CYCLES);
    if (worst < longint'(CASE_OVERHEAD)) begin
      $display("drain: the case of four queued results was not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED (cycle watchdog at %0d cycles)", MAX_CYCLES);
    $finish;
  end

endmodule
