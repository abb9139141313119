// Random read/write test of jsd_ram_2p against an array.
module jsd_ram_2p_tb #(
    parameter int DEPTH             = 16,
    parameter int WIDTH             = 32,
    parameter int EXPECT_ROWS       = 0,      // 0 expects flops
    parameter int EXPECT_COLS       = 0,
    parameter int CYCLES            = 20000,
    parameter int COLLISION_PERCENT = 20
);

  localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;
  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;

  always #5 clk = ~clk;

  jsd_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  // MODEL
  logic [WIDTH-1:0] model[DEPTH];
  int errors = 0;
  int reads = 0;
  int writes = 0;
  int collisions = 0;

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
  // the inputs already carry the following request, and must hold until
  // the next read or reset. A read beside a write of the same address must return
  // the old data.
  logic check_pending = 1'b0;
  logic held_valid = 1'b0;
  logic [WIDTH-1:0] expected;
  logic [ADDR_WIDTH-1:0] read_addr;

  task automatic step(bit read, int read_address, bit write, int write_address);
    @(negedge clk);
    rd_en   = read;
    rd_addr = ADDR_WIDTH'(read_address);
    wr_en   = write;
    wr_addr = ADDR_WIDTH'(write_address);
    wr_data = random_data();
    #1;
    if (check_pending || held_valid) begin
      if (rd_data !== expected) begin
        fail($sformatf(
             "read of %0d gave %h, expected %h%s",
             read_addr,
             rd_data,
             expected,
             check_pending ? "" : " while held"
             ));
      end
      held_valid = 1'b1;
      check_pending = 1'b0;
    end
    if (read) begin
      expected = model[read_address];
      read_addr = rd_addr;
      check_pending = 1'b1;
      reads++;
      if (write && read_address == write_address) collisions++;
    end
    if (write) begin
      model[write_address] = wr_data;
      writes++;
    end
  endtask

  initial begin
    int read_address;
    int write_address;
    bit read;
    bit write;

    rst_n   = 1'b0;
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int a = 0; a < DEPTH; a++) step(1'b0, 0, 1'b1, a);

    for (int n = 0; n < CYCLES; n++) begin
      read = $urandom_range(99) < 70;
      write = $urandom_range(99) < 70;
      read_address = $urandom_range(DEPTH - 1);
      write_address = $urandom_range(99) < COLLISION_PERCENT ? read_address :
          $urandom_range(DEPTH - 1);
      step(read, read_address, write, write_address);

      // The contents live through a reset.
      if (n == CYCLES / 2) begin
        step(1'b0, 0, 1'b0, 0);
        rst_n = 1'b0;
        held_valid = 1'b0;
        step(1'b0, 0, 1'b0, 0);
        step(1'b0, 0, 1'b0, 0);
        rst_n = 1'b1;
      end
    end
    step(1'b0, 0, 1'b0, 0);
    step(1'b0, 0, 1'b0, 0);

    if (collisions < CYCLES / 20) fail($sformatf("only %0d collisions", collisions));
    $display("reads %0d writes %0d collisions %0d", reads, writes, collisions);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
