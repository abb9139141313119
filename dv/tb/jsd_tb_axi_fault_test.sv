`timescale 1ns / 1ps
// Planted faults on the AXI protocol checker, each of which must be reported.
module jsd_tb_axi_fault_test;

  import jsd_tb_pkg::*;

  logic        i_clk;
  logic        rst_n;
  logic        arvalid;
  logic        arready;
  logic [3:0]  arid;
  logic [39:0] araddr;
  logic [7:0]  arlen;
  logic [2:0]  arsize;
  logic [1:0]  arburst;
  logic        rvalid;
  logic        rready;
  logic        rlast;
  logic        awvalid;
  logic        awready;
  logic [3:0]  awid;
  logic [39:0] awaddr;
  logic [7:0]  awlen;
  logic        wvalid;
  logic        wready;
  logic        wlast;
  logic        bvalid;
  logic        bready;
  int unsigned errors;
  int unsigned seen;

  initial i_clk = 1'b0;
  always #1.389 i_clk = ~i_clk;

  jsd_tb_axi_check u_check (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_arvalid (arvalid),
    .i_arready (arready),
    .i_arid    (arid),
    .i_araddr  (araddr),
    .i_arlen   (arlen),
    .i_arsize  (arsize),
    .i_arburst (arburst),
    .i_arcache (4'b0011),
    .i_arprot  (3'b000),
    .i_rvalid  (rvalid),
    .i_rready  (rready),
    .i_rid     (4'd0),
    .i_rlast   (rlast),
    .i_awvalid (awvalid),
    .i_awready (awready),
    .i_awid    (awid),
    .i_awaddr  (awaddr),
    .i_awlen   (awlen),
    .i_awsize  (3'd4),
    .i_awburst (2'd1),
    .i_awcache (4'b0011),
    .i_awprot  (3'b000),
    .i_wvalid  (wvalid),
    .i_wready  (wready),
    .i_wdata   (128'd0),
    .i_wstrb   (16'hFFFF),
    .i_wlast   (wlast),
    .i_bvalid  (bvalid),
    .i_bready  (bready)
  );

  // One cycle of the given signals, all handshakes completing at once.
  task automatic idle_bus();
    arvalid = 1'b0;
    arready = 1'b1;
    arid    = 4'd0;
    araddr  = 40'h1000;
    arlen   = 8'd0;
    arsize  = 3'd4;
    arburst = 2'd1;
    rvalid  = 1'b0;
    rready  = rst_n;
    rlast   = 1'b0;
    awvalid = 1'b0;
    awready = 1'b1;
    awid    = 4'd2;
    awaddr  = 40'h2000;
    awlen   = 8'd0;
    wvalid  = 1'b0;
    wready  = 1'b1;
    wlast   = 1'b0;
    bvalid  = 1'b0;
    bready  = rst_n;
  endtask

  task automatic cycle();
    @(negedge i_clk);
    idle_bus();
  endtask

  task automatic expect_faults(string what, int unsigned count);
    @(negedge i_clk);
    idle_bus();
    if (u_check.errors - seen != count) begin
      errors++;
      $error("%s: checker reported %0d faults, expected %0d", what, u_check.errors - seen,
             count);
    end
    seen = u_check.errors;
  endtask

  initial begin
    rst_n = 1'b0;
    idle_bus();
    seen = 0;
    repeat (3) @(negedge i_clk);
    rst_n = 1'b1;
    idle_bus();

    // CLEAN
    arvalid = 1'b1;
    arlen   = 8'd3;
    cycle();
    rvalid = 1'b1;
    rlast  = 1'b1;
    cycle();
    awvalid = 1'b1;
    awlen   = 8'd1;
    wvalid  = 1'b1;
    cycle();
    wvalid = 1'b1;
    wlast  = 1'b1;
    cycle();
    bvalid = 1'b1;
    expect_faults("clean bursts", 0);
    u_check.planted = 1'b1;

    // READ ADDRESS FAULTS
    arvalid = 1'b1;
    araddr  = 40'h1F80;
    arlen   = 8'd15;
    expect_faults("read burst across 4 KB", 1);
    arvalid = 1'b1;
    arlen   = 8'd16;
    expect_faults("arlen 16", 1);
    arvalid = 1'b1;
    araddr  = 40'h1004;
    expect_faults("misaligned read", 1);
    arvalid = 1'b1;
    arid    = 4'd2;
    expect_faults("read ID 2", 1);
    arvalid = 1'b1;
    arsize  = 3'd3;
    expect_faults("arsize 3", 1);
    arvalid = 1'b1;
    arburst = 2'd2;
    expect_faults("WRAP burst", 1);

    // The six faulty reads above were accepted, so their data drains first.
    for (int i = 0; i < 6; i++) begin
      rvalid = 1'b1;
      rlast  = 1'b1;
      cycle();
    end
    expect_faults("draining the faulty reads", 0);

    // OUTSTANDING LIMIT
    for (int i = 0; i < 16; i++) begin
      arvalid = 1'b1;
      cycle();
    end
    arvalid = 1'b1;
    expect_faults("17 reads outstanding", 1);
    for (int i = 0; i < 17; i++) begin
      rvalid = 1'b1;
      rlast  = 1'b1;
      cycle();
    end
    rvalid = 1'b1;
    rlast  = 1'b1;
    expect_faults("read data with nothing outstanding", 1);

    // WRITE FAULTS
    wvalid = 1'b1;
    wlast  = 1'b1;
    expect_faults("write data ahead of its address", 2);
    awvalid = 1'b1;
    awlen   = 8'd1;
    cycle();
    wvalid = 1'b1;
    wlast  = 1'b1;
    expect_faults("wlast on the first of two beats", 1);
    awvalid = 1'b1;
    awaddr  = 40'h2FF0;
    awlen   = 8'd1;
    expect_faults("write burst across 4 KB", 1);
    awvalid = 1'b1;
    awid    = 4'd0;
    expect_faults("write ID 0", 1);
    bvalid = 1'b1;
    cycle();
    bvalid = 1'b1;
    cycle();
    bvalid = 1'b1;
    cycle();
    bvalid = 1'b1;
    expect_faults("write response with nothing outstanding", 1);

    // RESET OUTPUTS
    rst_n = 1'b0;
    cycle();
    arvalid = 1'b1;
    wvalid  = 1'b1;
    expect_faults("valids in reset", 2);
    rst_n = 1'b1;

    $display("axi fault test: %0d faults planted and seen", u_check.errors);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "axi fault test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
