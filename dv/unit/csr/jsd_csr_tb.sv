`timescale 1ns / 1ps
// Directed smoke test of jsd_csr with a stub mover on the launch and retire side.
module jsd_csr_tb
  import jsd_pkg::*;
#(
    parameter int unsigned ENGINES = 12
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.389 clk = ~clk;

  // DUT
  logic                         psel = 1'b0;
  logic                         penable = 1'b0;
  logic                         pwrite = 1'b0;
  logic        [APB_ADDR_W-1:0] paddr = '0;
  logic        [          31:0] pwdata = '0;
  logic        [           3:0] pstrb = '0;
  logic                         pready;
  logic        [          31:0] prdata;
  logic                         pslverr;
  logic                         irq;
  logic                         launch_valid;
  logic                         launch_ready = 1'b0;
  jsd_launch_t                  launch;
  logic        [RING_DEPTH-1:0] killed;
  logic                         retire_valid = 1'b0;
  logic        [     JOB_W-1:0] retire_job = '0;
  logic                         bus_err_valid = 1'b0;
  logic        [     JOB_W-1:0] bus_err_job = '0;
  logic                         singular_valid = 1'b0;
  logic        [     JOB_W-1:0] singular_job = '0;
  logic        [     ENG_W-1:0] perf_busy = '0;
  logic        [     ENG_W-1:0] perf_visit = '0;
  logic                         perf_vector = 1'b0;

  jsd_csr #(
      .ENGINES(ENGINES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_apb_psel      (psel),
      .i_apb_penable   (penable),
      .i_apb_pwrite    (pwrite),
      .i_apb_paddr     (paddr),
      .i_apb_pwdata    (pwdata),
      .i_apb_pstrb     (pstrb),
      .o_apb_pready    (pready),
      .o_apb_prdata    (prdata),
      .o_apb_pslverr   (pslverr),
      .o_irq           (irq),
      .o_launch_valid  (launch_valid),
      .i_launch_ready  (launch_ready),
      .o_launch        (launch),
      .o_killed        (killed),
      .i_retire_valid  (retire_valid),
      .i_retire_job    (retire_job),
      .i_bus_err_valid (bus_err_valid),
      .i_bus_err_job   (bus_err_job),
      .i_singular_valid(singular_valid),
      .i_singular_job  (singular_job),
      .i_perf_busy     (perf_busy),
      .i_perf_visit    (perf_visit),
      .i_perf_vector   (perf_vector)
  );

  // CHECKING
  int unsigned failures = 0;
  int unsigned checks = 0;

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      failures++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  // APB
  // Drives on the falling edge and samples on the rising edge.
  task automatic drive_setup(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'd0;
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int unsigned waits = 0;
    // The setup phase starts on a falling edge.
    if (clk) @(negedge clk);
    drive_setup(write, addr, wdata, strb);
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 100) begin
        $error("APB access to 0x%0h never completed", addr);
        $finish;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic want_err = 1'b0);
    logic [31:0] unused_data;
    logic err;
    apb(1'b1, addr, data, 4'hF, unused_data, err);
    expect_eq($sformatf("PSLVERR of write 0x%0h", addr), 64'(err), 64'(want_err));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] want,
                          input logic want_err = 1'b0);
    logic [31:0] data;
    logic err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    expect_eq($sformatf("read 0x%0h", addr), 64'(data), 64'(want));
    expect_eq($sformatf("PSLVERR of read 0x%0h", addr), 64'(err), 64'(want_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, 4'h0, data, err);
  endtask

  // DESCRIPTORS
  typedef logic [7:0][31:0] desc_words_t;

  function automatic desc_words_t good_desc(input int unsigned nt, input int unsigned nr,
                                            input int unsigned qam, input int unsigned nsc,
                                            input int unsigned reuse, input logic irq_req);
    desc_words_t d = '0;
    d[0] = 32'(nt) | (32'(nr) << 4) | (32'(irq_req) << 10) | (32'd12 << 16) | (32'd3 << 24);
    d[1] = 32'd32 | (32'h1234 << 16);
    d[2] = 32'(nsc) | (32'(reuse) << 16);
    for (int s = 0; s < int'(nt); s++) d[3] |= 32'(qam) << (4 * s);
    d[4] = 32'h8000_0000;
    d[5] = 32'h8010_0000;
    d[6] = 32'h8020_0000;
    d[7] = 32'h0000_0000;
    return d;
  endfunction

  task automatic write_desc(input int unsigned entry, input desc_words_t d);
    for (int w = 0; w < 8; w++) begin
      wr(12'h800 + 12'(32 * entry) + 12'(4 * w), d[w]);
    end
  endtask

  // STUB MOVER
  jsd_launch_t launched[$];

  always @(posedge clk) begin
    if (rst_n && launch_valid && launch_ready) begin
      launched.push_back(launch);
    end
  end

  task automatic retire(input int unsigned job);
    @(negedge clk);
    retire_valid = 1'b1;
    retire_job   = JOB_W'(job);
    @(negedge clk);
    retire_valid = 1'b0;
  endtask

  task automatic pulse_bus_err(input int unsigned job);
    @(negedge clk);
    bus_err_valid = 1'b1;
    bus_err_job   = JOB_W'(job);
    @(negedge clk);
    bus_err_valid = 1'b0;
  endtask

  task automatic pulse_singular(input int unsigned job);
    @(negedge clk);
    singular_valid = 1'b1;
    singular_job   = JOB_W'(job);
    @(negedge clk);
    singular_valid = 1'b0;
  endtask

  task automatic wait_launches(input int unsigned count);
    int unsigned cycles = 0;
    while (launched.size() < count) begin
      @(posedge clk);
      cycles++;
      if (cycles > 2000) begin
        $error("only %0d of %0d launches seen", launched.size(), count);
        $finish;
      end
    end
  endtask

  function automatic logic [31:0] stat_word(input int unsigned job, input int unsigned flags);
    return 32'(job) | (32'(flags) << STAT_DONE);
  endfunction

  localparam int unsigned F_DONE = 1;
  localparam int unsigned F_ABORTED = 2;
  localparam int unsigned F_BAD = 4;
  localparam int unsigned F_SINGULAR = 8;
  localparam int unsigned F_BUS = 16;

  // TEST
  logic [31:0] data;
  logic [31:0] data_hi;
  desc_words_t d;

  initial begin
    repeat (5) @(posedge clk);
    @(negedge clk);

    // Access in the first cycle after reset: setup phase with reset released.
    rst_n = 1'b1;
    rd_check(REG_ID, ID_VALUE);
    rd_check(REG_VERSION, {8'(ENGINES), 4'($clog2(ENGINES)), 4'd0, 16'h0101});
    rd_check(REG_CTRL, 32'd0);
    rd_check(REG_STATUS, 32'd0);
    rd_check(12'h028, 32'd0, 1'b1);
    rd_check(12'h600, 32'd0, 1'b1);
    wr(12'h02C, 32'hFFFF_FFFF, 1'b1);
    wr(REG_ID, 32'h1, 1'b0);
    rd_check(REG_ID, ID_VALUE);

    // RING WINDOW WITH STROBES
    wr(12'h800 + 12'd36, 32'hA5A5_5A5A);
    begin
      logic err;
      apb(1'b1, 12'h800 + 12'd36, 32'h1122_3344, 4'b0101, data, err);
    end
    rd_check(12'h800 + 12'd36, 32'hA522_5A44);

    // ONE GOOD JOB, LAUNCHED ONLY WHEN ENABLED
    launch_ready = 1'b1;
    d = good_desc(4, 4, 2, 256, 4, 1'b1);
    write_desc(0, d);
    wr(REG_PROD_IDX, 32'd1);
    rd_check(REG_STATUS, 32'd1);
    rd_check(12'h400, 32'd0);
    repeat (40) @(posedge clk);
    expect_eq("launch while disabled", 64'(launched.size()), 64'd0);
    wr(REG_CTRL, 32'd1);
    wait_launches(1);
    expect_eq("job index", 64'(launched[0].job), 64'd0);
    expect_eq("good job", 64'(launched[0].bad), 64'd0);
    expect_eq("nt", 64'(launched[0].params.nt), 64'd4);
    expect_eq("nr", 64'(launched[0].params.nr), 64'd4);
    expect_eq("qam", 64'(launched[0].params.qam), 64'(24'o2222));
    expect_eq("budget", 64'(launched[0].params.budget), 64'd32);
    expect_eq("unbounded", 64'(launched[0].params.unbounded), 64'd0);
    expect_eq("clip", 64'(launched[0].params.clip), 64'd12);
    expect_eq("llr_shift", 64'(launched[0].params.llr_shift), 64'd3);
    expect_eq("sigma2inv", 64'(launched[0].params.sigma2inv), 64'h1234);
    expect_eq("nsc", 64'(launched[0].params.nsc), 64'd256);
    expect_eq("reuse", 64'(launched[0].params.reuse), 64'd4);
    expect_eq("h_addr", 64'(launched[0].h_addr), 64'h80000000);
    expect_eq("y_addr", 64'(launched[0].y_addr), 64'h80100000);
    expect_eq("o_addr", 64'(launched[0].o_addr), 64'h80200000);

    // Retirement sets the status words and DONE, and o_irq follows the enable.
    wr(REG_IRQ_ENABLE, 32'h7);
    retire(0);
    rd_check(REG_CONS_IDX, 32'd1);
    rd_check(REG_STATUS, 32'd0);
    rd_check(12'h400, stat_word(0, F_DONE));
    rd_check(REG_LAST_STAT, stat_word(0, F_DONE));
    rd_check(REG_IRQ_STATUS, 32'd1);
    expect_eq("o_irq after DONE", 64'(irq), 64'd1);
    wr(REG_IRQ_STATUS, 32'd1);
    rd_check(REG_IRQ_STATUS, 32'd0);
    @(posedge clk);
    expect_eq("o_irq after clear", 64'(irq), 64'd0);

    // BAD DESCRIPTORS BETWEEN GOOD ONES
    launched.delete();
    write_desc(1, good_desc(2, 1, 1, 8, 1, 1'b0));  // nr below nt
    d = good_desc(2, 2, 7, 8, 1, 1'b0);  // QAM code 7
    write_desc(2, d);
    d = good_desc(2, 2, 1, 8, 1, 1'b0);
    d[1] = 32'hFFFF | (32'h10 << 16);  // unbounded budget is legal
    write_desc(3, d);
    d = good_desc(2, 2, 1, 8, 1, 1'b0);
    d[1] = 32'd1025;  // budget over 1024
    write_desc(4, d);
    d = good_desc(2, 2, 1, 8, 1, 1'b0);
    d[4] = 32'hFFFF_FFF0;
    d[7] = 32'h0000_00FF;  // H region runs past 2^40
    write_desc(5, d);
    d = good_desc(2, 2, 1, 8, 1, 1'b0);
    d[4] = 32'hFFFF_FFE0;
    d[7] = 32'h0000_00FF;  // 2 x 2 x 4 bytes x 8 groups ends above 2^40 too
    write_desc(6, d);
    d = good_desc(1, 1, 1, 4, 1, 1'b0);
    d[4] = 32'hFFFF_FFF0;
    d[7] = 32'h0000_00FF;  // four one-word matrices end exactly at 2^40
    d[5] = 32'h0;
    write_desc(7, d);
    d = good_desc(2, 2, 1, 8, 1, 1'b0);
    d[0] |= 32'h0000_1000;  // reserved bit
    write_desc(8, d);
    d = good_desc(2, 2, 1, 8, 1, 1'b0);
    d[6] = 32'h8020_0004;  // misaligned output
    write_desc(9, d);
    wr(REG_PROD_IDX, 32'd10);
    wait_launches(9);
    expect_eq("bad nr", 64'(launched[0].bad), 64'd1);
    expect_eq("bad qam", 64'(launched[1].bad), 64'd1);
    expect_eq("unbounded good", 64'(launched[2].bad), 64'd0);
    expect_eq("unbounded flag", 64'(launched[2].params.unbounded), 64'd1);
    expect_eq("bad budget", 64'(launched[3].bad), 64'd1);
    expect_eq("bad region", 64'(launched[4].bad), 64'd1);
    expect_eq("bad region end", 64'(launched[5].bad), 64'd1);
    expect_eq("region ending at 2^40", 64'(launched[6].bad), 64'd0);
    expect_eq("bad reserved", 64'(launched[7].bad), 64'd1);
    expect_eq("bad alignment", 64'(launched[8].bad), 64'd1);
    for (int j = 1; j < 10; j++) begin
      retire(j);
    end
    rd_check(12'h400 + 12'd4, stat_word(1, F_DONE | F_BAD));
    rd_check(12'h400 + 12'd12, stat_word(3, F_DONE));
    rd_check(12'h400 + 12'd28, stat_word(7, F_DONE));
    rd_check(REG_LAST_STAT, stat_word(9, F_DONE | F_BAD));
    rd_check(REG_IRQ_STATUS, 32'd2);
    wr(REG_IRQ_STATUS, 32'h7);

    // DOORBELL RULES
    wr(REG_PROD_IDX, 32'd10 + 32'd65, 1'b1);  // 65 rung
    wr(REG_PROD_IDX, 32'd9, 1'b1);  // behind CONS_IDX
    rd_check(REG_PROD_IDX, 32'd10);
    wr(REG_PROD_IDX, 32'd10);

    // ABORT, BUS ERROR AND SINGULAR
    launched.delete();
    wr(REG_CTRL, 32'd0);
    for (int j = 10; j < 14; j++) write_desc(j, good_desc(2, 2, 1, 8, 1, 1'b0));
    wr(REG_PROD_IDX, 32'd12);
    wr(REG_CTRL, 32'd1);
    wait_launches(2);
    pulse_singular(10);
    pulse_singular(11);
    pulse_bus_err(11);
    expect_eq("killed by bus error", 64'(killed), 64'(1) << 11);
    wr(REG_ABORT, 32'd1);
    expect_eq("killed after abort", 64'(killed), (64'(1) << 11) | (64'(1) << 10));
    wr(REG_PROD_IDX, 32'd14);
    wait_launches(4);
    expect_eq("later jobs live", 64'(killed), (64'(1) << 11) | (64'(1) << 10));
    pulse_singular(12);
    for (int j = 10; j < 14; j++) retire(j);
    rd_check(12'h400 + 12'd40, stat_word(10, F_DONE | F_ABORTED));
    rd_check(12'h400 + 12'd44, stat_word(11, F_DONE | F_BUS));
    rd_check(12'h400 + 12'd48, stat_word(12, F_DONE | F_SINGULAR));
    rd_check(12'h400 + 12'd52, stat_word(13, F_DONE));
    rd_check(REG_IRQ_STATUS, 32'h6);
    expect_eq("killed cleared", 64'(killed), 64'd0);

    // Ringing an entry again clears its old status word.
    write_desc(14, good_desc(2, 2, 1, 8, 1, 1'b0));
    wr(REG_PROD_IDX, 32'd15);
    rd_check(12'h400 + 12'd56, 32'd0);
    wait_launches(5);
    retire(14);

    // ABORT IN THE CYCLE OF A RETIREMENT
    launched.delete();
    write_desc(15, good_desc(2, 2, 1, 8, 1, 1'b0));
    write_desc(16, good_desc(2, 2, 1, 8, 1, 1'b0));
    wr(REG_PROD_IDX, 32'd17);
    wait_launches(2);
    fork
      wr(REG_ABORT, 32'd1);
      begin
        wait (psel && penable && paddr == REG_ABORT);
        retire_valid = 1'b1;
        retire_job   = JOB_W'(15);
        @(negedge clk);
        retire_valid = 1'b0;
      end
    join
    expect_eq("abort spares the retiring job", 64'(killed), 64'(1) << 16);
    retire(16);
    rd_check(12'h400 + 12'd60, stat_word(15, F_DONE));
    rd_check(12'h400 + 12'd64, stat_word(16, F_DONE | F_ABORTED));
    wr(REG_IRQ_STATUS, 32'h7);

    // A write with a strobe low outside the ring is ignored without error.
    begin
      logic err;
      apb(1'b1, REG_CTRL, 32'd0, 4'b1110, data, err);
      expect_eq("partial strobe write error", 64'(err), 64'd0);
    end
    rd_check(REG_CTRL, 32'd1);

    // PERFORMANCE COUNTERS
    wr(REG_PERF_CTRL, 32'd1);
    @(negedge clk);
    perf_busy   = 4'd12;
    perf_visit  = 4'd3;
    perf_vector = 1'b1;
    repeat (10) @(negedge clk);
    perf_busy   = 4'd0;
    perf_visit  = 4'd0;
    perf_vector = 1'b0;
    wr(REG_PERF_CTRL, 32'd0);
    rd_check(REG_BUSY_LO, 32'd120);
    rd_check(REG_BUSY_HI, 32'd0);
    rd_check(REG_PAIRS_LO, 32'd30);
    rd_check(REG_PAIRS_HI, 32'd0);
    rd_check(REG_VECTORS, 32'd10);
    rd(REG_CYCLES_LO, data);
    rd(REG_CYCLES_HI, data_hi);
    expect_eq("cycles counted", 64'(data > 32'd10 && data < 32'd40), 64'd1);
    wr(REG_PERF_CTRL, 32'd2);
    rd_check(REG_CYCLES_LO, 32'd0);
    rd_check(REG_PERF_CTRL, 32'd0);

    // COUNTER CARRY
    // The low halves are forced just below their wrap, which no test could
    // reach by counting, and each high half must take the carry.
    // The step check of the counters is off while the value jumps.
    @(negedge clk);
    $assertoff(0, u_dut.g_count_checks);
    force u_dut.count_r = {3{32'd0, 32'hFFFF_FFF8, 1'b0}};
    @(negedge clk);
    release u_dut.count_r;
    @(negedge clk);
    $asserton(0, u_dut.g_count_checks);
    wr(REG_PERF_CTRL, 32'd1);
    @(negedge clk);
    perf_busy  = 4'd12;
    perf_visit = 4'd3;
    repeat (10) @(negedge clk);
    perf_busy  = 4'd0;
    perf_visit = 4'd0;
    wr(REG_PERF_CTRL, 32'd0);
    rd_check(REG_BUSY_LO, 32'h70);
    rd_check(REG_BUSY_HI, 32'd1);
    rd_check(REG_PAIRS_LO, 32'h16);
    rd_check(REG_PAIRS_HI, 32'd1);
    rd(REG_CYCLES_LO, data);
    rd(REG_CYCLES_HI, data_hi);
    expect_eq("cycles across the wrap", 64'(data > 32'd2 && data < 32'd32 && data_hi == 32'd1),
              64'd1);
    wr(REG_PERF_CTRL, 32'd2);
    rd_check(REG_BUSY_HI, 32'd0);

    // RESET WITH JOBS IN FLIGHT
    launch_ready = 1'b0;
    wr(REG_IRQ_STATUS, 32'h7);
    for (int j = 17; j < 22; j++) write_desc(j, good_desc(2, 2, 1, 8, 1, 1'b1));
    wr(REG_PROD_IDX, 32'd22);
    wr(REG_ABORT, 32'd1);
    wr(REG_PERF_CTRL, 32'd1);
    repeat (30) @(posedge clk);
    expect_eq("launch waiting before reset", 64'(launch_valid), 64'd1);
    @(negedge clk);
    rst_n = 1'b0;
    launch_ready = 1'b1;
    @(posedge clk);
    expect_eq("launch valid low in reset", 64'(launch_valid), 64'd0);
    @(negedge clk);
    rst_n = 1'b1;
    rd_check(REG_PROD_IDX, 32'd0);
    rd_check(REG_CONS_IDX, 32'd0);
    rd_check(REG_STATUS, 32'd0);
    rd_check(REG_CTRL, 32'd0);
    rd_check(REG_IRQ_ENABLE, 32'd0);
    rd_check(REG_IRQ_STATUS, 32'd0);
    rd_check(REG_LAST_STAT, 32'd0);
    rd_check(12'h400 + 12'd4, 32'd0);
    rd_check(REG_PERF_CTRL, 32'd0);
    rd_check(REG_CYCLES_LO, 32'd0);
    expect_eq("killed after reset", 64'(killed), 64'd0);
    expect_eq("no launch after reset", 64'(launch_valid), 64'd0);

    // The ring keeps its contents over a reset.
    launched.delete();
    wr(REG_CTRL, 32'd1);
    wr(REG_PROD_IDX, 32'd1);
    wait_launches(1);
    expect_eq("launch after reset", 64'(launched[0].job), 64'd0);
    expect_eq("ring kept over reset", 64'(launched[0].params.nsc), 64'd256);

    // RING WRITE LEFT BY A RESET
    // In the block the reset input gates PSEL at once and reaches this unit
    // through a register, so a waiting ring access is dropped one cycle
    // before the unit enters reset. Its write must not land.
    wr(12'h800 + 12'd72, 32'h1111_2222);
    @(negedge clk);
    drive_setup(1'b1, 12'h800 + 12'd72, 32'hDEAD_BEEF, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    expect_eq("ring write waits", 64'(pready), 64'd0);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;  // reset copy of the unit, one edge after the input
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    rd_check(12'h800 + 12'd72, 32'h1111_2222);
    rd_check(REG_PROD_IDX, 32'd0);

    // ACCESS KEPT UP THROUGH A RESET
    // The requester keeps its access phase up while the reset input is low.
    // The block gates PSEL with the reset input, and the unit's reset copy
    // falls and rises one edge after it. The write must never complete, nor
    // must the access after the reset pick up the captured setup.
    wr(REG_IRQ_ENABLE, 32'd0);
    @(negedge clk);
    drive_setup(1'b1, REG_IRQ_ENABLE, 32'd7, 4'hF);
    @(negedge clk);
    psel    = 1'b0;  // reset input low, PSEL gated
    penable = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    psel = 1'b1;  // reset input high again, the unit one edge later
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20; cycle++) begin
      @(posedge clk);
      expect_eq("kept access never completes", 64'(pready), 64'd0);
    end

    // Only a reset ends the hanging access.
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    rd_check(REG_IRQ_ENABLE, 32'd0);

    // SETUP IN THE LAST EDGE OF THE UNIT'S RESET
    // The block opens PSEL one edge before the unit leaves reset, so a setup
    // phase seen at that edge is taken.
    @(negedge clk);
    rst_n = 1'b0;
    drive_setup(1'b1, REG_IRQ_ENABLE, 32'd5, 4'hF);
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    expect_eq("first access after reset completes", 64'(pready), 64'd1);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(REG_IRQ_ENABLE, 32'd5);

    if (failures == 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d of %0d checks", failures, checks);
    end
    $finish;
  end

  initial begin
    #2ms;
    $error("watchdog");
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
