`timescale 1ns / 1ps
// Component test of the trace and read-order checker, with planted faults.
module jsd_tb_trace_test;

  import jsd_tb_pkg::*;

  logic        i_clk;
  logic        rst_n;
  logic        disp_valid;
  logic [5:0]  disp_job;
  logic [15:0] disp_sc;
  logic        rel_valid;
  logic [5:0]  rel_job;
  logic [15:0] rel_sc;
  logic        arvalid;
  logic [3:0]  arid;
  logic [39:0] araddr;
  logic [7:0]  arlen;
  int unsigned errors;

  initial i_clk = 1'b0;
  always #1.389 i_clk = ~i_clk;

  jsd_tb_trace u_trace (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_disp_valid (disp_valid),
    .i_disp_job   (disp_job),
    .i_disp_sc    (disp_sc),
    .i_rel_valid  (rel_valid),
    .i_rel_job    (rel_job),
    .i_rel_sc     (rel_sc),
    .i_arvalid    (arvalid),
    .i_arready    (1'b1),
    .i_arid       (arid),
    .i_araddr     (araddr),
    .i_arlen      (arlen)
  );

  task automatic add_job(int unsigned seq, int unsigned entry, int unsigned budget,
                         int unsigned nsc, longint unsigned h_lo, longint unsigned y_lo,
                         bit bad);
    job_t job;
    job = '{default: 0};
    job.seq    = seq;
    job.entry  = entry;
    job.budget = budget;
    job.nsc    = nsc;
    job.h_lo   = h_lo;
    job.h_len  = 40;
    job.y_lo   = y_lo;
    job.y_len  = 300;
    job.bad    = bad;
    jobs().list.push_back(job);
  endtask

  task automatic step();
    @(negedge i_clk);
    disp_valid = 1'b0;
    rel_valid  = 1'b0;
    arvalid    = 1'b0;
  endtask

  task automatic dispatch(int unsigned entry, int unsigned sc);
    disp_valid = 1'b1;
    disp_job   = 6'(entry);
    disp_sc    = 16'(sc);
  endtask

  task automatic release_vector(int unsigned entry, int unsigned sc);
    rel_valid = 1'b1;
    rel_job   = 6'(entry);
    rel_sc    = 16'(sc);
  endtask

  task automatic read(int unsigned id, longint unsigned addr, int unsigned len);
    arvalid = 1'b1;
    arid    = 4'(id);
    araddr  = 40'(addr);
    arlen   = 8'(len);
  endtask

  // Expects the checker to count exactly the given number of new errors.
  task automatic expect_errors(string what, int unsigned count, ref int unsigned baseline);
    step();
    if (u_trace.errors - baseline != count) begin
      errors++;
      $error("%s: checker reported %0d errors, expected %0d", what, u_trace.errors - baseline,
             count);
    end
    baseline = u_trace.errors;
  endtask

  initial begin
    int unsigned seen;
    rst_n = 1'b0;
    disp_valid = 1'b0;
    rel_valid = 1'b0;
    arvalid = 1'b0;
    seen = 0;
    repeat (3) step();
    rst_n = 1'b1;

    // Job 5: budget 4, three vectors. Job 6 is bad. Job 7: unbounded, two vectors.
    add_job(0, 5, 4, 3, 40'h1000, 40'h8000, 1'b0);
    add_job(1, 6, 0, 0, 0, 0, 1'b1);
    add_job(2, 7, 16'hFFFF, 2, 40'h2000, 40'h9000, 1'b0);

    // CLEAN TRAFFIC
    read(0, 40'h1000, 2);
    step();
    read(1, 40'h8000, 15);
    dispatch(5, 0);
    step();
    dispatch(5, 1);
    read(1, 40'h8100, 2);
    step();
    release_vector(5, 0);
    dispatch(5, 2);
    read(0, 40'h2000, 2);
    step();
    release_vector(5, 1);
    dispatch(7, 0);
    step();
    release_vector(5, 2);
    step();
    dispatch(7, 1);
    repeat (300) step();
    release_vector(7, 0);
    step();
    release_vector(7, 1);
    expect_errors("clean traffic", 0, seen);
    if (jobs().list[0].disp_count != 3 || jobs().list[0].rel_count != 3
        || jobs().list[2].rel_count != 2 || jobs().list[0].h_read != 48
        || jobs().list[0].y_read != 304) begin
      errors++;
      $error("job counts wrong");
    end

    // RUNS STILL INSIDE
    // Job 10 leaves its vector, and job 36 starts behind 25 bad jobs while
    // the output of job 10 has not been taken. Job 40 starts behind two bad
    // jobs after the output of job 37 was taken, which is not counted.
    jobs().clear();
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    add_job(0, 10, 1, 1, 40'h1000, 40'h8000, 1'b0);
    for (int i = 0; i < 25; i++) add_job(1 + i, 11 + i, 0, 0, 0, 0, 1'b1);
    add_job(26, 36, 1, 1, 40'h2000, 40'h9000, 1'b0);
    add_job(27, 37, 1, 1, 40'h3000, 40'hA000, 1'b0);
    add_job(28, 38, 0, 0, 0, 0, 1'b1);
    add_job(29, 39, 0, 0, 0, 0, 1'b1);
    add_job(30, 40, 1, 1, 40'h4000, 40'hB000, 1'b0);
    dispatch(10, 0);
    step();
    release_vector(10, 0);
    step();
    dispatch(36, 0);
    step();
    release_vector(36, 0);
    step();
    dispatch(37, 0);
    step();
    release_vector(37, 0);
    step();
    jobs().list[27].out_done = 1'b1;
    step();
    dispatch(40, 0);
    step();
    release_vector(40, 0);
    expect_errors("first vectors behind runs", 0, seen);
    if (u_trace.open_firsts != 1 || u_trace.max_open_run != 25 || u_trace.open_long != 1
        || u_trace.open_long_checked != 1 || u_trace.max_open_checked != 25
        || u_trace.left_firsts != 1) begin
      errors++;
      $error("runs still inside: %0d counted, longest %0d, %0d checked, %0d after the output left",
             u_trace.open_firsts, u_trace.max_open_run, u_trace.open_long_checked,
             u_trace.left_firsts);
    end

    // PLANTED FAULTS
    u_trace.planted = 1'b1;
    jobs().clear();
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    add_job(0, 1, 4, 4, 40'h1000, 40'h8000, 1'b0);
    add_job(1, 2, 4, 2, 40'h3000, 40'h9000, 1'b0);

    dispatch(1, 1);
    expect_errors("dispatch skipping subcarrier 0", 1, seen);
    dispatch(1, 0);
    step();
    release_vector(1, 0);
    expect_errors("release in order", 0, seen);
    dispatch(1, 1);
    step();
    dispatch(1, 2);
    step();
    release_vector(1, 2);
    expect_errors("release out of order", 1, seen);
    repeat (80) step();
    release_vector(1, 2);
    expect_errors("release past 4 x budget + 64, before the status", 0, seen);
    u_trace.late_check();
    expect_errors("release past 4 x budget + 64", 1, seen);
    dispatch(1, 3);
    step();
    release_vector(1, 3);
    expect_errors("release within the bound", 0, seen);
    dispatch(2, 0);
    step();
    dispatch(2, 0);
    expect_errors("dispatch twice", 1, seen);
    release_vector(2, 1);
    expect_errors("release of the wrong subcarrier", 1, seen);
    release_vector(2, 0);
    expect_errors("release of a vector never dispatched", 1, seen);
    read(0, 40'h1010, 0);
    expect_errors("read not at the region start", 1, seen);
    read(0, 40'h1000, 3);
    expect_errors("read past the region", 1, seen);
    read(1, 40'h9000, 0);
    step();
    read(1, 40'h8000, 0);
    expect_errors("read of an earlier job", 1, seen);

    $display("trace test: %0d checker errors planted and seen", u_trace.errors);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "trace test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
