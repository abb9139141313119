// Random push/pop test of jsd_fifo and jsd_skid against a queue.
module jsd_queue_tb #(
    parameter bit SKID         = 1'b0,
    parameter int WIDTH        = 16,
    parameter int DEPTH        = 4,
    parameter int CYCLES       = 20000,
    parameter int PUSH_PERCENT = 60,
    parameter int POP_PERCENT  = 60
);

  // RUN-TIME SETTINGS
  // A plusarg of the same name overrides each parameter below, so that the
  // coverage runs can share one build among the tests of this testbench.
  function automatic int plusarg_setting(input string name, input int value);
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  int push_percent = plusarg_setting("PUSH_PERCENT", PUSH_PERCENT);
  int pop_percent = plusarg_setting("POP_PERCENT", POP_PERCENT);
  bit streaming = plusarg_setting("PUSH_PERCENT", PUSH_PERCENT) >= 100
      && plusarg_setting("POP_PERCENT", POP_PERCENT) >= 100;

  localparam int CAPACITY = SKID ? 2 : DEPTH;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int RESET_CYCLE = CYCLES / 2;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   push_valid;
  logic                   push_ready;
  logic [      WIDTH-1:0] push_data;
  logic                   pop_valid;
  logic                   pop_ready;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  always #5 clk = ~clk;

  // DUT
  if (SKID) begin : g_skid
    jsd_skid #(
        .WIDTH(WIDTH)
    ) dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_push_valid(push_valid),
        .o_push_ready(push_ready),
        .i_push_data (push_data),
        .o_pop_valid (pop_valid),
        .i_pop_ready (pop_ready),
        .o_pop_data  (pop_data)
    );
    assign count = '0;
  end else begin : g_fifo
    jsd_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_push_valid(push_valid),
        .o_push_ready(push_ready),
        .i_push_data (push_data),
        .o_pop_valid (pop_valid),
        .i_pop_ready (pop_ready),
        .o_pop_data  (pop_data),
        .o_count     (count)
    );
  end

  // SCOREBOARD
  logic [WIDTH-1:0] model[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int full_cycles = 0;
  int stall_cycles = 0;
  int wait_cycles = 0;
  logic push_fired = 1'b0;
  logic first_after_reset = 1'b0;
  logic last_stalled = 1'b0;
  logic [WIDTH-1:0] last_pop_data;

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

  // STIMULUS
  // Inputs change on the falling edge. A changed ready or valid must not
  // reach the other side in the same cycle.
  initial begin
    logic ready_before;
    logic valid_before;

    rst_n      = 1'b0;
    push_valid = 1'b0;
    push_data  = '0;
    pop_ready  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      ready_before = push_ready;
      valid_before = pop_valid;

      if (!push_valid || push_fired) begin
        push_valid = ($urandom_range(99) < push_percent);
        push_data  = random_data();
      end
      pop_ready = ($urandom_range(99) < pop_percent);

      #1;
      if (push_ready !== ready_before) fail("push ready follows the pop side in the same cycle");
      if (pop_valid !== valid_before) fail("pop valid follows the push side in the same cycle");

      if (cycle == RESET_CYCLE) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        model.delete();
        rst_n      = 1'b1;
        push_valid = 1'b1;
        push_data  = random_data();
      end
    end

    // DRAIN
    @(negedge clk);
    push_valid = 1'b0;
    pop_ready  = 1'b1;
    repeat (DEPTH + 8) @(negedge clk);
    if (model.size() != 0) fail($sformatf("%0d entries never came out", model.size()));

    // TEST COVERAGE
    if (streaming) begin
      if (pushes < CYCLES - 8)
        fail($sformatf("%0d pushes in %0d streaming cycles", pushes, CYCLES));
    end else begin
      if (pushes < CYCLES / 10) fail($sformatf("only %0d pushes", pushes));
      if (full_cycles == 0) fail("the queue was never full");
      if (stall_cycles == 0) fail("the output never stalled with data");
    end

    $display("pushes %0d pops %0d full cycles %0d stalled cycles %0d", pushes, pops, full_cycles,
             stall_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // CHECKS
  always @(posedge clk) begin
    push_fired <= 1'b0;
    if (!rst_n) begin
      first_after_reset <= 1'b1;
      last_stalled      <= 1'b0;
      wait_cycles       <= 0;
    end else begin
      first_after_reset <= 1'b0;

      if (first_after_reset) begin
        if (pop_valid !== 1'b0) fail("output valid in the first cycle after reset");
        if (push_ready !== 1'b1) fail("input not ready in the first cycle after reset");
      end

      // Capacity and count
      if (push_ready !== (model.size() < CAPACITY)) begin
        fail($sformatf("push ready %b with %0d entries", push_ready, model.size()));
      end
      if (!SKID && int'(count) != model.size()) begin
        fail($sformatf("count %0d, model %0d", count, model.size()));
      end
      if (model.size() == CAPACITY) full_cycles++;
      if (pop_valid && model.size() == 0) fail("output valid with nothing stored");

      // Data held while stalled
      if (last_stalled && pop_valid !== 1'b1) fail("valid dropped while stalled");
      if (last_stalled && pop_data !== last_pop_data) fail("data changed while stalled");
      last_stalled  <= pop_valid && !pop_ready;
      last_pop_data <= pop_data;
      if (pop_valid && !pop_ready) stall_cycles++;

      // Data and order
      if (pop_valid && pop_ready) begin
        pops++;
        if (model.size() == 0) begin
          fail("pop with an empty model");
        end else begin
          if (pop_data !== model[0]) fail($sformatf("popped %h, expected %h", pop_data, model[0]));
          void'(model.pop_front());
        end
      end
      if (push_valid && push_ready) begin
        pushes++;
        push_fired <= 1'b1;
        model.push_back(push_data);
      end

      // Progress
      if (model.size() != 0 && !pop_valid) begin
        wait_cycles <= wait_cycles + 1;
        if (wait_cycles > 4) fail("stored data not offered within 4 cycles");
      end else begin
        wait_cycles <= 0;
      end
    end
  end

endmodule
