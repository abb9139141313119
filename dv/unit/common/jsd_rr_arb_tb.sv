// Random test of jsd_rr_arb against a round-robin model.
module jsd_rr_arb_tb #(
    parameter int NUM_REQ        = 5,
    parameter int CYCLES         = 20000,
    parameter int REQ_PERCENT    = 30,
    parameter int ACCEPT_PERCENT = 70
);

  localparam int INDEX_WIDTH = NUM_REQ > 1 ? $clog2(NUM_REQ) : 1;
  localparam int RESET_CYCLE = CYCLES / 2;
  localparam int SATURATED_START = CYCLES - 20 * NUM_REQ;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [    NUM_REQ-1:0] req;
  logic                   accept;
  logic [    NUM_REQ-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;

  always #5 clk = ~clk;

  jsd_rr_arb #(
      .NUM_REQ(NUM_REQ)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .i_accept     (accept),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  // MODEL
  int errors = 0;
  int pointer = 0;
  int accepted[NUM_REQ];
  int saturated[NUM_REQ];
  int wrapped = 0;

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  function automatic int expected_winner(logic [NUM_REQ-1:0] requests);
    for (int offset = 0; offset < NUM_REQ; offset++) begin
      int candidate = (pointer + offset) % NUM_REQ;
      if (requests[candidate]) return candidate;
    end
    return -1;
  endfunction

  // STIMULUS AND CHECKS
  // A requester keeps its request until it is accepted, but now and then
  // withdraws it. The last cycles request from everyone at once.
  initial begin
    int winner;
    int taken;

    rst_n  = 1'b0;
    req    = '0;
    accept = 1'b0;
    taken  = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (cycle == RESET_CYCLE) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n   = 1'b1;
        pointer = 0;
      end

      if (taken >= 0) req[taken] = 1'b0;
      taken = -1;
      for (int i = 0; i < NUM_REQ; i++) begin
        if (cycle >= SATURATED_START) begin
          req[i] = 1'b1;
        end else if (req[i]) begin
          req[i] = $urandom_range(99) >= 5;
        end else begin
          req[i] = $urandom_range(99) < REQ_PERCENT;
        end
      end
      accept = 1'b0;
      #1;
      winner = expected_winner(req);

      if (winner < 0) begin
        if (grant !== '0) fail($sformatf("grant %b with no request", grant));
      end else begin
        if (grant !== NUM_REQ'(1) << winner) begin
          fail($sformatf(
               "requests %b pointer %0d: grant %b, expected %0d", req, pointer, grant, winner));
        end
        if (grant_index !== INDEX_WIDTH'(winner)) begin
          fail($sformatf("grant index %0d, expected %0d", grant_index, winner));
        end
        accept = cycle >= SATURATED_START || $urandom_range(99) < ACCEPT_PERCENT;
      end

      @(posedge clk);
      if (accept) begin
        accepted[winner]++;
        if (cycle >= SATURATED_START) saturated[winner]++;
        if (winner < pointer) wrapped++;
        pointer = (winner + 1) % NUM_REQ;
        taken   = winner;
      end
    end

    // FAIRNESS UNDER FULL LOAD
    for (int i = 0; i < NUM_REQ; i++) begin
      if (saturated[i] < 19 || saturated[i] > 21) begin
        fail($sformatf(
             "requester %0d won %0d of %0d saturated cycles", i, saturated[i], 20 * NUM_REQ));
      end
      if (accepted[i] == 0) fail($sformatf("requester %0d never accepted", i));
    end
    if (NUM_REQ > 1 && wrapped == 0) fail("the pointer never wrapped");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
