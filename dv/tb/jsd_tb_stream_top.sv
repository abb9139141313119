`timescale 1ns / 1ps
// Top-level testbench of the stream build, driven by a generated test file.
module jsd_tb_stream_top
  import jsd_tb_pkg::*;
#(
  parameter int unsigned ENGINES   = 12,
  parameter string       TEST_FILE = ""
);

  localparam int unsigned IN_DATA_W  = 64;
  localparam int unsigned IN_USER_W  = 18;
  localparam int unsigned OUT_DATA_W = 64;
  localparam int unsigned OUT_USER_W = 6;
  localparam int unsigned DRAIN_LIMIT = 20000;  // cycles for the last discarded input

  // CLOCK AND RESET
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #1.389 i_clk = ~i_clk;

  // DUT SIGNALS
  logic                    apb_psel;
  logic                    apb_penable;
  logic                    apb_pwrite;
  logic [11:0]             apb_paddr;
  logic [31:0]             apb_pwdata;
  logic [3:0]              apb_pstrb;
  logic [2:0]              apb_pprot;
  logic                    apb_pready;
  logic [31:0]             apb_prdata;
  logic                    apb_pslverr;
  logic                    irq;

  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic [IN_DATA_W-1:0]    s_axis_tdata;
  logic [IN_USER_W-1:0]    s_axis_tuser;
  logic                    s_axis_tlast;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic [OUT_DATA_W-1:0]   m_axis_tdata;
  logic [OUT_DATA_W/8-1:0] m_axis_tkeep;
  logic [OUT_USER_W-1:0]   m_axis_tuser;
  logic                    m_axis_tlast;

  logic                    trc_disp_valid;
  logic [5:0]              trc_disp_job;
  logic [15:0]             trc_disp_sc;
  logic                    trc_rel_valid;
  logic [5:0]              trc_rel_job;
  logic [15:0]             trc_rel_sc;

  // DUT
  jsd_top #(
    .ENGINES (ENGINES)
  ) u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_apb_psel       (apb_psel),
    .i_apb_penable    (apb_penable),
    .i_apb_pwrite     (apb_pwrite),
    .i_apb_paddr      (apb_paddr),
    .i_apb_pwdata     (apb_pwdata),
    .i_apb_pstrb      (apb_pstrb),
    .i_apb_pprot      (apb_pprot),
    .o_apb_pready     (apb_pready),
    .o_apb_prdata     (apb_prdata),
    .o_apb_pslverr    (apb_pslverr),
    .o_irq            (irq),
    .i_s_axis_tvalid  (s_axis_tvalid),
    .o_s_axis_tready  (s_axis_tready),
    .i_s_axis_tdata   (s_axis_tdata),
    .i_s_axis_tuser   (s_axis_tuser),
    .i_s_axis_tlast   (s_axis_tlast),
    .o_m_axis_tvalid  (m_axis_tvalid),
    .i_m_axis_tready  (m_axis_tready),
    .o_m_axis_tdata   (m_axis_tdata),
    .o_m_axis_tkeep   (m_axis_tkeep),
    .o_m_axis_tuser   (m_axis_tuser),
    .o_m_axis_tlast   (m_axis_tlast),
    .o_trc_disp_valid (trc_disp_valid),
    .o_trc_disp_job   (trc_disp_job),
    .o_trc_disp_sc    (trc_disp_sc),
    .o_trc_rel_valid  (trc_rel_valid),
    .o_trc_rel_job    (trc_rel_job),
    .o_trc_rel_sc     (trc_rel_sc)
  );

  // APB DRIVER
  jsd_tb_apb u_apb (
    .i_clk     (i_clk),
    .o_rst_n   (i_rst_n),
    .o_psel    (apb_psel),
    .o_penable (apb_penable),
    .o_pwrite  (apb_pwrite),
    .o_paddr   (apb_paddr),
    .o_pwdata  (apb_pwdata),
    .o_pstrb   (apb_pstrb),
    .o_pprot   (apb_pprot),
    .i_pready  (apb_pready),
    .i_prdata  (apb_prdata),
    .i_pslverr (apb_pslverr)
  );

  // STREAMS
  jsd_tb_axis_source #(
    .DATA_W (IN_DATA_W),
    .USER_W (IN_USER_W)
  ) u_source (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .o_tvalid (s_axis_tvalid),
    .i_tready (s_axis_tready),
    .o_tdata  (s_axis_tdata),
    .o_tuser  (s_axis_tuser),
    .o_tlast  (s_axis_tlast)
  );

  jsd_tb_axis_sink #(
    .DATA_W (OUT_DATA_W),
    .USER_W (OUT_USER_W)
  ) u_sink (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_tvalid (m_axis_tvalid),
    .o_tready (m_axis_tready),
    .i_tdata  (m_axis_tdata),
    .i_tkeep  (m_axis_tkeep),
    .i_tuser  (m_axis_tuser),
    .i_tlast  (m_axis_tlast)
  );

  jsd_tb_kill_check #(
    .STREAM (1'b1),
    .KEEP_W (OUT_DATA_W / 8),
    .USER_W (OUT_USER_W)
  ) u_kill_check (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_psel    (apb_psel),
    .i_penable (apb_penable),
    .i_pwrite  (apb_pwrite),
    .i_paddr   (apb_paddr),
    .i_pwdata  (apb_pwdata),
    .i_pstrb   (apb_pstrb),
    .i_pready  (apb_pready),
    .i_arvalid (1'b0),
    .i_arready (1'b0),
    .i_arid    (4'd0),
    .i_araddr  (40'd0),
    .i_rvalid  (1'b0),
    .i_rready  (1'b0),
    .i_rid     (4'd0),
    .i_rresp   (2'd0),
    .i_rlast   (1'b0),
    .i_awvalid (1'b0),
    .i_awready (1'b0),
    .i_awaddr  (40'd0),
    .i_wvalid  (1'b0),
    .i_wready  (1'b0),
    .i_wstrb   (16'd0),
    .i_wlast   (1'b0),
    .i_bvalid  (1'b0),
    .i_bready  (1'b0),
    .i_bresp   (2'd0),
    .i_tvalid  (m_axis_tvalid),
    .i_tready  (m_axis_tready),
    .i_tkeep   (m_axis_tkeep),
    .i_tuser   (m_axis_tuser),
    .i_tlast   (m_axis_tlast)
  );

  // The trace checker's read-order check has no AXI reads to follow here.
  jsd_tb_trace u_trace (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_disp_valid (trc_disp_valid),
    .i_disp_job   (trc_disp_job),
    .i_disp_sc    (trc_disp_sc),
    .i_rel_valid  (trc_rel_valid),
    .i_rel_job    (trc_rel_job),
    .i_rel_sc     (trc_rel_sc),
    .i_arvalid    (1'b0),
    .i_arready    (1'b0),
    .i_arid       (4'd0),
    .i_araddr     (40'd0),
    .i_arlen      (8'd0)
  );

  // SEQUENCER AND CHECK BOOKKEEPING
  `include "jsd_tb_seq.svh"

  // utilization window
  longint unsigned window_cycle;
  longint unsigned window_in;
  longint unsigned window_out;
  longint unsigned window_in_stalls;

  function automatic int unsigned total_errors();
    return errors + u_apb.errors + u_trace.errors + u_source.errors + u_sink.errors
           + u_kill_check.errors;
  endfunction

  // JOB RESULT CHECK
  task automatic check_job(input int j, input logic [31:0] status);
    job_t job;
    bit   killed;
    job    = jobs().list[j];
    killed = (status & ST_KILL_MASK) != 0;
    jobs().list[j].killed = killed;
    if (job.bad) begin
      if (job.disp_count != 0) fail($sformatf("bad job %0d dispatched vectors", job.seq));
    end else if (!killed) begin
      if (job.disp_count != job.nsc || job.rel_count != job.nsc)
        fail($sformatf("job %0d: %0d dispatched and %0d released of %0d", job.seq,
                       job.disp_count, job.rel_count, job.nsc));
    end
    u_sink.check_job(j, status);
  endtask

  // SEQUENCER HOOKS
  task automatic top_command(input string cmd, input string line, input int unsigned line_no,
                             input int n, input cmd_args_t a, output bit known);
    known = 1'b1;
    case (cmd)
      // SETTINGS
      "seed": begin
        u_source.reseed(int'(a[0]));
        u_sink.reseed(int'(a[0]));
      end
      "ready_low": u_sink.ready_low_pct = int'(a[0]);
      "valid_gap": u_source.gap_pct = int'(a[0]);
      "stall": begin
        longint unsigned first;
        // Stretches start on an aligned block of four, so the cycles outside
        // them keep the pattern of three ready cycles in four.
        first = (cycle + 8 + 3) & ~longint'(3);
        if (a[0] == 0 || a[1] > a[0] || a[0] % 4 != 0 || a[1] % 4 != 0)
          fail($sformatf("line %0d: stall period %0d and length %0d must be multiples of four, the length at most the period",
                         line_no, a[0], a[1]));
        u_sink.set_stall(first, int'(a[0]), int'(a[1]), int'(a[2]));
        for (longint unsigned i = 0; i < a[2]; i++)
          if (a[1] != 0) u_trace.add_held(first + i * a[0], first + i * a[0] + a[1] - 1);
        $display("tb: output held %0d cycles of every %0d, %0d times from cycle %0d", a[1], a[0],
                 a[2], first);
      end

      // tready low at every rising edge from a1 to a2 - 1 after mark a0. The
      // sink decides each cycle's tready at the edge before it.
      "outlow": begin
        longint unsigned first, last;
        first = event_mark[(a[0] < 3) ? a[0] : 0] + a[1];
        last  = event_mark[(a[0] < 3) ? a[0] : 0] + a[2] - 1;
        if (first == 0) first = 1;
        if (a[0] >= 3 || a[2] <= a[1])
          fail($sformatf("line %0d: no tready window from %0d to %0d after mark %0d", line_no,
                         a[1], a[2], a[0]));
        u_sink.set_stall(first - 1, int'(last - first + 1), int'(last - first + 1), 1);
        u_trace.add_held(first, last);
        $display("tb: output tready low at edges %0d to %0d", first, last);
      end

      // STREAMS
      "ib": u_source.push(a[1][IN_DATA_W-1:0], a[2][IN_USER_W-1:0], a[3][0], int'(a[0]));
      "ob": u_sink.expect_beat(int'(a[0]), a[1][OUT_DATA_W-1:0], a[2][OUT_DATA_W/8-1:0], a[3][0]);
      "hold": u_source.hold();
      "window": begin
        window_cycle     = cycle;
        window_in        = u_source.accepted;
        window_out       = u_sink.beats;
        window_in_stalls = u_source.stalls;
      end
      default: known = 1'b0;
    endcase
  endtask

  function automatic bit cover_value(input string name, inout longint unsigned least,
                                     output longint unsigned value);
    // A build with fewer engines than the shipped one has fewer contexts to
    // fill, so the figure asks for all of them at most.
    if (name == "inflight" && least > 4 * ENGINES) begin
      $display("tb: cover point inflight needs %0d, capped at the %0d contexts of %0d engines",
               least, 4 * ENGINES, ENGINES);
      least = 4 * ENGINES;
    end
    case (name)
      "inflight":       value = u_trace.max_inflight;
      "aborted":        value = jobs().aborted_seen;
      "abort_staged":   value = u_kill_check.staged_aborts;
      "apb_waits":      value = u_apb.wait_states;
      "apb_max_waits":  value = u_apb.max_waits;
      "null_close":     value = u_sink.null_closes;
      "in_stalls":      value = u_source.stalls;
      "out_stalls":     value = u_sink.stalls;
      "reset_in_busy":  value = u_source.reset_in_busy;
      "reset_out_busy": value = u_sink.reset_out_busy;
      "held_in_reset":  value = u_source.held_in_reset;
      "reset_access_held": value = reset_access_held;
      "reset_access_waiting": value = reset_access_waiting;
      "end_run":        value = u_trace.max_run;
      "end_run_checked": value = u_trace.run_checked;
      "end_run_open":   value = u_trace.max_open_run;
      "end_run_open_checked": value = u_trace.max_open_checked;
      default: begin
        value = 0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  // The source and the sink follow the reset themselves.
  function automatic void after_reset();
  endfunction

  // Reads CYCLES and BUSY and prints the stream rates since the window line.
  task automatic read_util_counters(output longint unsigned cycles, output longint unsigned busy);
    logic [31:0]     lo, hi;
    logic            slverr;
    longint unsigned span;
    u_apb.read(12'h034, lo, slverr);
    u_apb.read(12'h038, hi, slverr);
    cycles = {hi, lo};
    u_apb.read(12'h03C, lo, slverr);
    u_apb.read(12'h040, hi, slverr);
    busy = {hi, lo};
    span = cycle - window_cycle;
    if (window_cycle != 0 && span != 0)
      $display("tb: over the window, %0d.%02d input beats and %0d.%02d output beats per cycle, input stalled %0d.%01d%% of the cycles",
               (u_source.accepted - window_in) / span,
               (u_source.accepted - window_in) * 100 / span % 100,
               (u_sink.beats - window_out) / span, (u_sink.beats - window_out) * 100 / span % 100,
               (u_source.stalls - window_in_stalls) * 100 / span,
               (u_source.stalls - window_in_stalls) * 1000 / span % 10);
  endtask

  // MAIN
  initial begin
    run_test_file();

    // FINAL CHECKS
    // Killed jobs at the end may still be discarding input, which the block
    // must take through their tlast beats.
    u_apb.idle(16);
    for (int i = 0; i < DRAIN_LIMIT && u_source.pending() != 0; i++) u_apb.idle(1);
    if (u_source.pending() != 0)
      fail($sformatf("%0d input beats never taken", u_source.pending()));
    final_trace_checks();
    u_sink.final_check();
    u_kill_check.final_check();

    $display("tb: %0d cycles, %0d APB accesses (%0d wait states, at most %0d in one), %0d vectors dispatched, %0d released",
             cycle, u_apb.accesses, u_apb.wait_states, u_apb.max_waits, u_trace.dispatched,
             u_trace.released);
    $display("tb: max %0d vectors in flight, max latency %0d cycles (bounded budgets), %0d jobs aborted",
             u_trace.max_inflight, u_trace.max_latency, jobs().aborted_seen);
    $display("tb: input %0d beats taken, %0d stall cycles, %0d cycles offered in reset, %0d resets inside a job's input",
             u_source.accepted, u_source.stalls, u_source.held_in_reset, u_source.reset_in_busy);
    $display("tb: output %0d beats taken, %0d stall cycles, %0d null closes, %0d resets inside a packet",
             u_sink.beats, u_sink.stalls, u_sink.null_closes, u_sink.reset_out_busy);
    if (u_sink.stall_period != 0)
      $display("tb: output tready held low %0d cycles", u_sink.held_cycles);
    if (total_errors() != 0) begin
      $display("TEST FAILED: %s, %0d errors", test_path, total_errors());
      $fatal(1, "tb: test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
