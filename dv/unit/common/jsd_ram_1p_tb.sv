// Random read/write test of jsd_ram_1p against an array.
module jsd_ram_1p_tb #(
    parameter int DEPTH       = 20,
    parameter int WIDTH       = 16,
    parameter int MACRO_DEPTH = 0,
    parameter int MACRO_WIDTH = 0,
    parameter int EXPECT_ROWS = 0,     // 0 expects flops
    parameter int EXPECT_COLS = 0,
    parameter int OPERATIONS  = 20000
);

  localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  always #5 clk = ~clk;

  jsd_ram_1p #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .MACRO_DEPTH(MACRO_DEPTH),
      .MACRO_WIDTH(MACRO_WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // MODEL
  logic [WIDTH-1:0] model[DEPTH];
  int errors = 0;
  int reads = 0;
  int writes = 0;

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  // MAPPING
  // The tile grid is read from the wrapper, so a flop build or another
  // macro than the one expected stops the test.
  if (EXPECT_ROWS != 0) begin : g_expect_macros
    initial begin
      if (dut.g_macros.ROWS != EXPECT_ROWS || dut.g_macros.COLS != EXPECT_COLS) begin
        fail($sformatf(
             "tiles %0d x %0d, expected %0d x %0d",
             dut.g_macros.ROWS,
             dut.g_macros.COLS,
             EXPECT_ROWS,
             EXPECT_COLS
             ));
      end
    end
  end else begin : g_expect_flops
    initial begin
      if ($bits(dut.g_flops.mem_r[0]) != WIDTH) fail("flop array has the wrong width");
    end
  end

  // STIMULUS AND CHECKS
  // A read issued on one falling edge is checked after the next one, when
  // the inputs already carry the following request. The data must then
  // hold until the next access or reset.
  logic check_pending = 1'b0;
  logic held_valid = 1'b0;
  logic [WIDTH-1:0] expected;
  logic [ADDR_WIDTH-1:0] read_addr;

  task automatic step(bit enable, bit write, int address);
    @(negedge clk);
    en    = enable;
    we    = write;
    addr  = ADDR_WIDTH'(address);
    wdata = random_data();
    #1;
    if (check_pending || held_valid) begin
      if (rdata !== expected) begin
        fail($sformatf(
             "read of %0d gave %h, expected %h%s",
             read_addr,
             rdata,
             expected,
             check_pending ? "" : " while held"
             ));
      end
      held_valid = 1'b1;
      check_pending = 1'b0;
    end
    if (enable && write) begin
      model[address] = wdata;
      held_valid = 1'b0;
      writes++;
    end else if (enable) begin
      expected = model[address];
      read_addr = addr;
      check_pending = 1'b1;
      reads++;
    end
  endtask

  initial begin
    int choice;

    rst_n = 1'b0;
    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b1, a);
    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b0, a);

    for (int n = 0; n < OPERATIONS; n++) begin
      choice = $urandom_range(99);
      step(choice < 80, choice < 40, $urandom_range(DEPTH - 1));

      // The contents live through a reset.
      if (n == OPERATIONS / 2) begin
        step(1'b0, 1'b0, 0);
        rst_n = 1'b0;
        held_valid = 1'b0;
        step(1'b0, 1'b0, 0);
        step(1'b0, 1'b0, 0);
        rst_n = 1'b1;
      end
    end
    step(1'b0, 1'b0, 0);
    step(1'b0, 1'b0, 0);

    if (reads < OPERATIONS / 4 || writes < OPERATIONS / 4) fail("too few reads or writes");
    $display("reads %0d writes %0d", reads, writes);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
