`timescale 1ns / 1ps
// Component test of the APB driver against the behavioral completer.
`timescale 1ns / 1ps
module jsd_tb_apb_test;

  import jsd_tb_pkg::*;

  logic        i_clk;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic [2:0]  irq_set;
  int unsigned errors;

  initial i_clk = 1'b0;
  always #1.389 i_clk = ~i_clk;

  jsd_tb_apb u_apb (
    .i_clk     (i_clk),
    .o_rst_n   (rst_n),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (pready),
    .i_prdata  (prdata),
    .i_pslverr (pslverr)
  );

  jsd_tb_apb_model u_model (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_psel    (psel),
    .i_penable (penable),
    .i_pwrite  (pwrite),
    .i_paddr   (paddr),
    .i_pwdata  (pwdata),
    .i_pstrb   (pstrb),
    .o_pready  (pready),
    .o_prdata  (prdata),
    .o_pslverr (pslverr),
    .i_irq_set (irq_set)
  );

  function automatic void expect_value(string what, logic [31:0] got, logic [31:0] want,
                                       logic err, logic want_err);
    if (got !== want || err !== want_err) begin
      errors++;
      $error("%s: got 0x%08h PSLVERR %0b, expected 0x%08h PSLVERR %0b", what, got, err, want,
             want_err);
    end
  endfunction

  initial begin
    logic [31:0] data;
    logic        err;
    irq_set = '0;

    // FIRST ACCESS AFTER RESET
    u_apb.reset(5, data, err);
    expect_value("ID after reset", data, ID_VALUE, err, 1'b0);
    if (u_model.first_setup_cycle != 0) begin
      errors++;
      $error("first setup phase %0d cycles after reset", u_model.first_setup_cycle);
    end

    // READ WRITE
    u_apb.write(REG_CTRL, 32'h1, 4'hF, err);
    expect_value("CTRL write", 32'h0, 32'h0, err, 1'b0);
    u_apb.read(REG_CTRL, data, err);
    expect_value("CTRL read", data, 32'h1, err, 1'b0);
    u_apb.write(REG_CTRL, 32'h0, 4'h7, err);
    u_apb.read(REG_CTRL, data, err);
    expect_value("CTRL after partial strobe", data, 32'h1, err, 1'b0);

    // UNMAPPED
    u_apb.read(12'h050, data, err);
    expect_value("unmapped read", data, 32'h0, err, 1'b1);
    u_apb.write(12'h054, 32'hFFFF_FFFF, 4'hF, err);
    expect_value("unmapped write", 32'h0, 32'h0, err, 1'b1);

    // WRITE ONE TO CLEAR
    @(posedge i_clk);
    irq_set <= 3'b101;
    @(posedge i_clk);
    irq_set <= 3'b000;
    u_apb.read(REG_IRQ_STATUS, data, err);
    expect_value("IRQ_STATUS set", data, 32'h5, err, 1'b0);
    u_apb.write(REG_IRQ_STATUS, 32'h1, 4'hF, err);
    u_apb.read(REG_IRQ_STATUS, data, err);
    expect_value("IRQ_STATUS cleared", data, 32'h4, err, 1'b0);

    // BACK TO BACK
    for (int i = 0; i < 64; i++) begin
      u_apb.write(REG_CTRL, 32'(i & 1), 4'hF, err);
      u_apb.read(REG_CTRL, data, err);
      expect_value("CTRL toggle", data, 32'(i & 1), err, 1'b0);
    end

    // SECOND RESET
    u_apb.reset(1, data, err);
    expect_value("ID after short reset", data, ID_VALUE, err, 1'b0);
    u_apb.read(REG_CTRL, data, err);
    expect_value("CTRL after reset", data, 32'h0, err, 1'b0);

    errors += u_apb.errors + u_model.errors;
    if (u_apb.wait_states == 0) begin
      errors++;
      $error("the completer never inserted a wait state");
    end
    $display("apb test: %0d accesses, %0d wait states", u_apb.accesses, u_apb.wait_states);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "apb test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
