// Bookkeeping and sequencer shared by the testbench tops. The top defines
// total_errors, check_job, top_command, cover_value, after_reset and
// read_util_counters, and holds u_apb and u_trace.

// CHECK BOOKKEEPING
int unsigned     errors;
longint unsigned cycle;
longint unsigned timeout_cycles = 64'd2_000_000;
string           test_path;
logic            rst_prev_n = 1'b1;  // no reset seen before the first edge
int unsigned     need_aborted;
longint unsigned reads_full_cycles;  // cycles with every read credit taken, counted by the mm top
int unsigned     reset_access_held;  // accesses up in the cycle the reset fell and the one after
int unsigned     reset_access_waiting;  // accesses waiting for PREADY when the reset fell

// TIMED ACCESSES
// Rising edges are counted from the falling edges, so that a process woken
// at a rising edge reads the same number whatever order the simulator runs
// it in. The marks are the edges that completed the last doorbell and the
// last ABORT write, and the number of a rising edge equals cycle after it.
longint unsigned falling_edges;
longint unsigned event_mark[3];  // 0: time zero, 1: last doorbell, 2: last ABORT write

always @(negedge i_clk) falling_edges++;

function automatic longint unsigned rising_edge_now();
  return falling_edges + 1;
endfunction

function automatic void fail(string what);
  errors++;
  $error("tb: %s", what);
endfunction

// WATCHDOG
always @(posedge i_clk) begin
  cycle++;
  if (cycle > timeout_cycles) begin
    $display("TEST FAILED: %s, watchdog expired after %0d cycles", test_path, cycle);
    $fatal(1, "tb: watchdog");
  end
end

// ASSERTIONS AT START
// The block's reset copies take the reset input at the first edge, so until
// then its units may hold any state, and an assertion of a unit would judge
// that state. Assertions start once the reset has been low at two edges.
// After a first reset of one edge the units take their reset at the next
// edge, where the copies already read high again, so a unit's disable iff
// lets it judge the start state there. Assertions then start one edge later.
initial begin
  $assertoff(0);
  @(posedge i_clk iff i_rst_n === 1'b0);
  @(posedge i_clk);
  if (i_rst_n !== 1'b0) @(posedge i_clk);
  $asserton(0);
end

// RESET OUTPUTS
always @(posedge i_clk) begin
  if (!i_rst_n && rst_prev_n === 1'b0) begin
    if (apb_pready !== 1'b0) fail("PREADY not low in reset");
    if (irq !== 1'b0) fail("o_irq not low in reset");
    if (trc_disp_valid !== 1'b0 || trc_rel_valid !== 1'b0) fail("trace valid not low in reset");
  end
  if (i_rst_n && rst_prev_n === 1'b1) begin
    if ($isunknown({irq, trc_disp_valid, trc_rel_valid})) fail("unknown irq or trace valid");
  end
  rst_prev_n <= i_rst_n;
end

// SEQUENCER
// Runs the test file up to its end line. Commands that only one top knows
// go to its top_command.
task automatic run_test_file();
  int              fd;
  string           line;
  string           cmd;
  int              n;
  longint unsigned a0, a1, a2, a3, a4, a5, a6, a7, a8, a9, a10;
  logic [31:0]     rdata;
  logic            slverr;
  int unsigned     line_no;
  bit              ended;
  bit              known;
  cmd_args_t       args;

  need_aborted = 0;
  line_no = 0;
  ended = 1'b0;
  test_path = TEST_FILE;
  void'($value$plusargs("test=%s", test_path));
  if (test_path.len() == 0) $fatal(1, "tb: no test file, set TEST_FILE or +test=FILE");
  fd = $fopen(test_path, "r");
  if (fd == 0) $fatal(1, "tb: cannot open %s", test_path);

  while (!ended && $fgets(line, fd) > 0) begin
    line_no++;
    cmd = "";
    n = $sscanf(line, "%s", cmd);
    if (n < 1 || cmd.len() == 0 || cmd.getc(0) == "#") continue;
    a0 = 0; a1 = 0; a2 = 0; a3 = 0; a4 = 0; a5 = 0; a6 = 0; a7 = 0; a8 = 0; a9 = 0; a10 = 0;
    n = $sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h %h", cmd, a0, a1, a2, a3, a4, a5, a6,
                a7, a8, a9, a10);

    case (cmd)
      "timeout": timeout_cycles = a0;

      // JOBS
      "job": begin
        job_t job;
        job = '{default: 0};
        job.seq    = int'(a0);
        job.entry  = int'(a1);
        job.budget = int'(a2);
        job.nsc    = int'(a3);
        job.h_lo   = a4;
        job.h_len  = a5;
        job.y_lo   = a6;
        job.y_len  = a7;
        job.o_lo   = a8;
        job.o_len  = a9;
        job.bad    = a10[0];
        jobs().list.push_back(job);
      end

      // APB
      "wr": begin
        u_apb.write(a0[11:0], a1[31:0], a2[3:0], slverr);
        if (slverr !== a3[0])
          fail($sformatf("line %0d: write 0x%03h gave PSLVERR %0b", line_no, a0, slverr));
        if (a0[11:2] == REG_PROD_IDX[11:2] && !slverr) begin
          event_mark[1] = rising_edge_now();
          on_doorbell();
        end
        if (a0[11:2] == REG_ABORT[11:2] && a1[0] && !slverr) event_mark[2] = rising_edge_now();
      end
      // The next access, with no wait state, completes at edge a1 after mark a0.
      "at": begin
        longint unsigned target;
        target = (a0 < 3) ? event_mark[a0] + a1 : 0;
        if (a0 >= 3 || rising_edge_now() + 2 > target)
          fail($sformatf("line %0d: an access cannot complete %0d cycles after mark %0d, at edge %0d, from edge %0d",
                         line_no, a1, a0, target, rising_edge_now()));
        else u_apb.idle(int'(target - 2 - rising_edge_now()));
      end
      "rd": begin
        u_apb.read(a0[11:0], rdata, slverr);
        if ((rdata & a2[31:0]) !== (a1[31:0] & a2[31:0]) || slverr !== a3[0])
          fail($sformatf("line %0d: read 0x%03h gave 0x%08h PSLVERR %0b, expected 0x%08h mask 0x%08h PSLVERR %0b",
                         line_no, a0, rdata, slverr, a1, a2, a3[0]));
      end
      "poll": begin
        longint unsigned start;
        start = cycle;
        forever begin
          u_apb.read(a0[11:0], rdata, slverr);
          if ((rdata & a2[31:0]) === (a1[31:0] & a2[31:0])) break;
          if (cycle - start > a3) begin
            fail($sformatf("line %0d: 0x%03h stayed 0x%08h for %0d cycles, waiting for 0x%08h",
                           line_no, a0, rdata, a3, a1));
            break;
          end
          u_apb.idle(8);
        end
      end
      "idle": u_apb.idle(int'(a0));
      "waitdisp": begin
        longint unsigned start;
        start = cycle;
        while (u_trace.dispatched < a0 && cycle - start <= a1) u_apb.idle(1);
        if (u_trace.dispatched < a0)
          fail($sformatf("line %0d: %0d vectors dispatched, waited for %0d", line_no,
                         u_trace.dispatched, a0));
      end
      "rate": measure_rate(line_no, a0, a1, a2, a3);
      "reset", "reset_edges": begin
        if (cmd == "reset") u_apb.reset(int'(a0), rdata, slverr);
        else u_apb.reset_edges(int'(a0), rdata, slverr);
        check_after_reset(line_no, rdata, slverr);
      end
      "rstacc": reset_in_access(line_no, a0[0], a1[11:0], a2[31:0], a3[31:0], int'(a4),
                                int'(a5), int'(a6));

      // RESULTS
      "stat": begin
        int j;
        j = jobs().find_seq(int'(a0));
        if (j < 0) begin
          fail($sformatf("line %0d: job %0d not registered", line_no, a0));
        end else begin
          u_apb.read(REG_JOB_STAT + 12'(4 * jobs().list[j].entry), rdata, slverr);
          if (rdata !== a1[31:0] && !(a2 != 0 && rdata === a2[31:0])) begin
            fail($sformatf("line %0d: job %0d status 0x%08h, expected 0x%08h%s", line_no, a0,
                           rdata, a1, (a2 != 0) ? $sformatf(" or 0x%08h", a2) : ""));
          end
          if (rdata[ST_ABORTED]) jobs().aborted_seen++;
          check_job(j, rdata);
        end
      end
      "need": need_aborted = int'(a0);
      "cover": begin
        string           name;
        longint unsigned value;
        void'($sscanf(line, "%s %s %h", cmd, name, a0));
        if (!cover_value(name, a0, value)) begin
          fail($sformatf("line %0d: unknown cover point '%s'", line_no, name));
        end else if (value < a0) begin
          fail($sformatf("line %0d: cover point %s reached %0d, needs %0d", line_no, name, value,
                         a0));
        end
      end
      "util": begin
        logic [31:0]     version;
        longint unsigned cycles, busy;
        u_apb.read(REG_VERSION, version, slverr);
        read_util_counters(cycles, busy);
        if (cycles == 0 || version[31:24] == 0) begin
          fail($sformatf("line %0d: no utilization window (%0d cycles, %0d engines)", line_no,
                         cycles, version[31:24]));
        end else begin
          $display("tb: engine utilization %0d.%01d%% over %0d cycles, %0d engines",
                   busy * 100 / (cycles * version[31:24]),
                   (busy * 1000 / (cycles * version[31:24])) % 10, cycles, version[31:24]);
          if (busy * 100 < a0 * cycles * version[31:24])
            fail($sformatf("line %0d: engine utilization below %0d%%", line_no, a0));
        end
      end
      "irq": begin
        u_apb.idle(2);
        if (irq !== a0[0]) fail($sformatf("line %0d: o_irq %0b, expected %0b", line_no, irq, a0[0]));
      end
      "end": ended = 1'b1;
      default: begin
        args = '{a0, a1, a2, a3, a4, a5, a6, a7, a8, a9, a10};
        top_command(cmd, line, line_no, n, args, known);
        if (!known) fail($sformatf("line %0d: unknown command '%s'", line_no, cmd));
      end
    endcase
  end
  $fclose(fd);
  if (!ended) fail("test file has no end line");
endtask

// First access after a reset, and the bookkeeping of the jobs it abandons
function automatic void check_after_reset(input int unsigned line_no, input logic [31:0] id,
                                          input logic slverr);
  if (id !== ID_VALUE || slverr !== 1'b0)
    fail($sformatf("line %0d: first access after reset read ID 0x%08h PSLVERR %0b", line_no, id,
                   slverr));
  jobs().clear();
  u_trace.dispatched = 0;
  after_reset();
endfunction

// RESET DURING AN ACCESS
// A ring window access is under way when the reset falls (see reset_in_access
// of the APB requester). It may complete only at the first edge that samples
// the reset low, where the block's logic is not yet in reset. A write takes
// effect exactly when it completed, so the word reads back as the new value
// or as the old one. A read that completed returns the old value.
task automatic reset_in_access(input int unsigned line_no, input logic write,
                               input logic [11:0] addr, input logic [31:0] new_value,
                               input logic [31:0] old_value, input int unsigned lead,
                               input int unsigned hold, input int unsigned edges);
  bit          done;
  int          done_edge;
  logic [1:0]  up;
  int unsigned waits;
  realtime     fall_time;
  logic [31:0] rdata, id, value, expected;
  logic        slverr, id_slverr;
  u_apb.reset_in_access(write, addr, new_value, lead, hold, edges, done, done_edge, up, waits,
                        fall_time, rdata, slverr, id, id_slverr);
  $display("tb: reset fell at %0t, %s 0x%03h set up %0d cycles before with %0d wait states before the fall, held %0d cycles into it, up in cycles 0 and 1: %b, %s",
           fall_time, write ? "write" : "read", addr, lead, waits, hold, {up[0], up[1]},
           done ? $sformatf("completed at edge %0d", done_edge) : "never completed");
  if (up == 2'b11) reset_access_held++;
  if (lead >= 2 && waits == lead - 1) reset_access_waiting++;
  if (done && done_edge >= 2)
    fail($sformatf("line %0d: access to 0x%03h completed at edge %0d of the reset", line_no, addr,
                   done_edge));
  if (done && slverr !== 1'b0)
    fail($sformatf("line %0d: access to 0x%03h around the reset gave PSLVERR", line_no, addr));
  if (done && !write && rdata !== old_value)
    fail($sformatf("line %0d: read of 0x%03h around the reset returned 0x%08h, holds 0x%08h",
                   line_no, addr, rdata, old_value));
  check_after_reset(line_no, id, id_slverr);

  expected = (write && done) ? new_value : old_value;
  u_apb.read(addr, value, slverr);
  if (slverr !== 1'b0 || value !== expected)
    fail($sformatf("line %0d: 0x%03h reads 0x%08h after the reset, the %s %s, expected 0x%08h",
                   line_no, addr, value, write ? "write" : "read",
                   done ? "completed" : "never completed", expected));
endtask

// DISPATCH RATE
// Waits for dispatch first, then for dispatch last, at most limit cycles in
// all, and prints the vectors per cycle between the two, also for each half
// of the window. More than max_cycles between them fails.
task automatic measure_rate(input int unsigned line_no, input longint unsigned first,
                            input longint unsigned last, input longint unsigned max_cycles,
                            input longint unsigned limit);
  longint unsigned start, at_first, at_middle, at_last, middle;
  start  = cycle;
  middle = (first + last) / 2;
  while (u_trace.dispatched < first && cycle - start <= limit) u_apb.idle(1);
  at_first = cycle;
  while (u_trace.dispatched < middle && cycle - start <= limit) u_apb.idle(1);
  at_middle = cycle;
  while (u_trace.dispatched < last && cycle - start <= limit) u_apb.idle(1);
  at_last = cycle;
  if (u_trace.dispatched < last || last <= first) begin
    fail($sformatf("line %0d: %0d vectors dispatched, waited for %0d", line_no,
                   u_trace.dispatched, last));
    return;
  end
  $display("tb: dispatches %0d to %0d in %0d cycles, %0d.%04d vectors per cycle (halves %0d.%04d and %0d.%04d)",
           first, last, at_last - at_first, (last - first) / (at_last - at_first),
           (last - first) * 10000 / (at_last - at_first) % 10000,
           (middle - first) / (at_middle - at_first),
           (middle - first) * 10000 / (at_middle - at_first) % 10000,
           (last - middle) / (at_last - at_middle),
           (last - middle) * 10000 / (at_last - at_middle) % 10000);
  if (at_last - at_first > max_cycles)
    fail($sformatf("line %0d: dispatches %0d to %0d took %0d cycles, at most %0d allowed", line_no,
                   first, last, at_last - at_first, max_cycles));
endtask

// Jobs registered and not yet rung are rung by this PROD_IDX write.
function automatic void on_doorbell();
  jsd_tb_jobs all;
  all = jobs();
  foreach (all.list[j]) begin
    if (all.list[j].ring_cycle == 0) begin
      all.list[j].ring_cycle   = cycle;
      all.list[j].full_at_ring = reads_full_cycles;
    end
  end
endfunction

// Final checks of the trace and the abort count
task automatic final_trace_checks();
  if (jobs().aborted_seen < need_aborted)
    fail($sformatf("%0d jobs aborted, the test needs %0d", jobs().aborted_seen, need_aborted));
  u_trace.late_check();
  if (u_trace.inflight.size() != 0)
    fail($sformatf("%0d dispatched vectors never left", u_trace.inflight.size()));
endtask
