`timescale 1ns / 1ps
// Top-level testbench of the mm build, driven by a generated test file.
module jsd_tb_top
  import jsd_tb_pkg::*;
  import jsd_tb_perf_pkg::*;
#(
  parameter int unsigned ENGINES   = 12,
  parameter string       TEST_FILE = ""
);

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned ID_W   = 4;
  localparam int unsigned PERF_EDGE_CYCLES = 4;

  // CLOCK AND RESET
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #1.389 i_clk = ~i_clk;

  // DUT SIGNALS
  logic              apb_psel;
  logic              apb_penable;
  logic              apb_pwrite;
  logic [11:0]       apb_paddr;
  logic [31:0]       apb_pwdata;
  logic [3:0]        apb_pstrb;
  logic [2:0]        apb_pprot;
  logic              apb_pready;
  logic [31:0]       apb_prdata;
  logic              apb_pslverr;
  logic              irq;

  logic              axi_arvalid;
  logic              axi_arready;
  logic [ID_W-1:0]   axi_arid;
  logic [ADDR_W-1:0] axi_araddr;
  logic [7:0]        axi_arlen;
  logic [2:0]        axi_arsize;
  logic [1:0]        axi_arburst;
  logic [3:0]        axi_arcache;
  logic [2:0]        axi_arprot;
  logic              axi_rvalid;
  logic              axi_rready;
  logic [ID_W-1:0]   axi_rid;
  logic [127:0]      axi_rdata;
  logic [1:0]        axi_rresp;
  logic              axi_rlast;
  logic              axi_awvalid;
  logic              axi_awready;
  logic [ID_W-1:0]   axi_awid;
  logic [ADDR_W-1:0] axi_awaddr;
  logic [7:0]        axi_awlen;
  logic [2:0]        axi_awsize;
  logic [1:0]        axi_awburst;
  logic [3:0]        axi_awcache;
  logic [2:0]        axi_awprot;
  logic              axi_wvalid;
  logic              axi_wready;
  logic [127:0]      axi_wdata;
  logic [15:0]       axi_wstrb;
  logic              axi_wlast;
  logic              axi_bvalid;
  logic              axi_bready;
  logic [ID_W-1:0]   axi_bid;
  logic [1:0]        axi_bresp;

  logic              trc_disp_valid;
  logic [5:0]        trc_disp_job;
  logic [15:0]       trc_disp_sc;
  logic              trc_rel_valid;
  logic [5:0]        trc_rel_job;
  logic [15:0]       trc_rel_sc;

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
    .o_axi_arvalid    (axi_arvalid),
    .i_axi_arready    (axi_arready),
    .o_axi_arid       (axi_arid),
    .o_axi_araddr     (axi_araddr),
    .o_axi_arlen      (axi_arlen),
    .o_axi_arsize     (axi_arsize),
    .o_axi_arburst    (axi_arburst),
    .o_axi_arcache    (axi_arcache),
    .o_axi_arprot     (axi_arprot),
    .i_axi_rvalid     (axi_rvalid),
    .o_axi_rready     (axi_rready),
    .i_axi_rid        (axi_rid),
    .i_axi_rdata      (axi_rdata),
    .i_axi_rresp      (axi_rresp),
    .i_axi_rlast      (axi_rlast),
    .o_axi_awvalid    (axi_awvalid),
    .i_axi_awready    (axi_awready),
    .o_axi_awid       (axi_awid),
    .o_axi_awaddr     (axi_awaddr),
    .o_axi_awlen      (axi_awlen),
    .o_axi_awsize     (axi_awsize),
    .o_axi_awburst    (axi_awburst),
    .o_axi_awcache    (axi_awcache),
    .o_axi_awprot     (axi_awprot),
    .o_axi_wvalid     (axi_wvalid),
    .i_axi_wready     (axi_wready),
    .o_axi_wdata      (axi_wdata),
    .o_axi_wstrb      (axi_wstrb),
    .o_axi_wlast      (axi_wlast),
    .i_axi_bvalid     (axi_bvalid),
    .o_axi_bready     (axi_bready),
    .i_axi_bid        (axi_bid),
    .i_axi_bresp      (axi_bresp),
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

  // MEMORY
  jsd_tb_axi_mem #(
    .ADDR_W (ADDR_W),
    .ID_W   (ID_W)
  ) u_mem (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arvalid (axi_arvalid),
    .o_arready (axi_arready),
    .i_arid    (axi_arid),
    .i_araddr  (axi_araddr),
    .i_arlen   (axi_arlen),
    .o_rvalid  (axi_rvalid),
    .i_rready  (axi_rready),
    .o_rid     (axi_rid),
    .o_rdata   (axi_rdata),
    .o_rresp   (axi_rresp),
    .o_rlast   (axi_rlast),
    .i_awvalid (axi_awvalid),
    .o_awready (axi_awready),
    .i_awid    (axi_awid),
    .i_awaddr  (axi_awaddr),
    .i_awlen   (axi_awlen),
    .i_wvalid  (axi_wvalid),
    .o_wready  (axi_wready),
    .i_wdata   (axi_wdata),
    .i_wstrb   (axi_wstrb),
    .i_wlast   (axi_wlast),
    .o_bvalid  (axi_bvalid),
    .i_bready  (axi_bready),
    .o_bid     (axi_bid),
    .o_bresp   (axi_bresp)
  );

  // CHECKERS
  jsd_tb_axi_check #(
    .ADDR_W (ADDR_W),
    .ID_W   (ID_W)
  ) u_axi_check (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arvalid (axi_arvalid),
    .i_arready (axi_arready),
    .i_arid    (axi_arid),
    .i_araddr  (axi_araddr),
    .i_arlen   (axi_arlen),
    .i_arsize  (axi_arsize),
    .i_arburst (axi_arburst),
    .i_arcache (axi_arcache),
    .i_arprot  (axi_arprot),
    .i_rvalid  (axi_rvalid),
    .i_rready  (axi_rready),
    .i_rid     (axi_rid),
    .i_rlast   (axi_rlast),
    .i_awvalid (axi_awvalid),
    .i_awready (axi_awready),
    .i_awid    (axi_awid),
    .i_awaddr  (axi_awaddr),
    .i_awlen   (axi_awlen),
    .i_awsize  (axi_awsize),
    .i_awburst (axi_awburst),
    .i_awcache (axi_awcache),
    .i_awprot  (axi_awprot),
    .i_wvalid  (axi_wvalid),
    .i_wready  (axi_wready),
    .i_wdata   (axi_wdata),
    .i_wstrb   (axi_wstrb),
    .i_wlast   (axi_wlast),
    .i_bvalid  (axi_bvalid),
    .i_bready  (axi_bready)
  );

  jsd_tb_kill_check #(
    .STREAM (1'b0),
    .ADDR_W (ADDR_W),
    .ID_W   (ID_W)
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
    .i_arvalid (axi_arvalid),
    .i_arready (axi_arready),
    .i_arid    (axi_arid),
    .i_araddr  (axi_araddr),
    .i_rvalid  (axi_rvalid),
    .i_rready  (axi_rready),
    .i_rid     (axi_rid),
    .i_rresp   (axi_rresp),
    .i_rlast   (axi_rlast),
    .i_awvalid (axi_awvalid),
    .i_awready (axi_awready),
    .i_awaddr  (axi_awaddr),
    .i_wvalid  (axi_wvalid),
    .i_wready  (axi_wready),
    .i_wstrb   (axi_wstrb),
    .i_wlast   (axi_wlast),
    .i_bvalid  (axi_bvalid),
    .i_bready  (axi_bready),
    .i_bresp   (axi_bresp),
    .i_tvalid  (1'b0),
    .i_tready  (1'b0),
    .i_tkeep   (8'd0),
    .i_tuser   (6'd0),
    .i_tlast   (1'b0)
  );

  jsd_tb_trace #(
    .ADDR_W (ADDR_W)
  ) u_trace (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_disp_valid (trc_disp_valid),
    .i_disp_job   (trc_disp_job),
    .i_disp_sc    (trc_disp_sc),
    .i_rel_valid  (trc_rel_valid),
    .i_rel_job    (trc_rel_job),
    .i_rel_sc     (trc_rel_sc),
    .i_arvalid    (axi_arvalid),
    .i_arready    (axi_arready),
    .i_arid       (axi_arid),
    .i_araddr     (axi_araddr),
    .i_arlen      (axi_arlen)
  );

  jsd_tb_port_log #(
    .ADDR_W (ADDR_W),
    .ID_W   (ID_W)
  ) u_port_log (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (apb_psel),
    .i_penable    (apb_penable),
    .i_pwrite     (apb_pwrite),
    .i_paddr      (apb_paddr),
    .i_pready     (apb_pready),
    .i_arvalid    (axi_arvalid),
    .i_arready    (axi_arready),
    .i_arid       (axi_arid),
    .i_araddr     (axi_araddr),
    .i_arlen      (axi_arlen),
    .i_rvalid     (axi_rvalid),
    .i_rready     (axi_rready),
    .i_rid        (axi_rid),
    .i_rlast      (axi_rlast),
    .i_awvalid    (axi_awvalid),
    .i_awready    (axi_awready),
    .i_awaddr     (axi_awaddr),
    .i_awlen      (axi_awlen),
    .i_wvalid     (axi_wvalid),
    .i_wready     (axi_wready),
    .i_wlast      (axi_wlast),
    .i_bvalid     (axi_bvalid),
    .i_bready     (axi_bready),
    .i_disp_valid (trc_disp_valid),
    .i_disp_job   (trc_disp_job),
    .i_disp_sc    (trc_disp_sc),
    .i_rel_valid  (trc_rel_valid),
    .i_rel_job    (trc_rel_job),
    .i_rel_sc     (trc_rel_sc)
  );

  // COVERAGE AND ENGINE BUSY COUNT
  jsd_tb_cover #(
    .ENGINES (ENGINES),
    .ID_W    (ID_W)
  ) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (apb_psel),
    .i_penable    (apb_penable),
    .i_pwrite     (apb_pwrite),
    .i_paddr      (apb_paddr),
    .i_pwdata     (apb_pwdata),
    .i_pstrb      (apb_pstrb),
    .i_pready     (apb_pready),
    .i_prdata     (apb_prdata),
    .i_pslverr    (apb_pslverr),
    .i_irq        (irq),
    .i_arvalid    (axi_arvalid),
    .i_arready    (axi_arready),
    .i_arid       (axi_arid),
    .i_rvalid     (axi_rvalid),
    .i_rready     (axi_rready),
    .i_rid        (axi_rid),
    .i_rresp      (axi_rresp),
    .i_rlast      (axi_rlast),
    .i_awvalid    (axi_awvalid),
    .i_awready    (axi_awready),
    .i_bvalid     (axi_bvalid),
    .i_bready     (axi_bready),
    .i_bresp      (axi_bresp),
    .i_disp_valid (trc_disp_valid),
    .i_disp_job   (trc_disp_job),
    .i_rel_valid  (trc_rel_valid)
  );

  jsd_tb_perf_window #(
    .EDGE_CYCLES (PERF_EDGE_CYCLES)
  ) u_perf_window (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_psel    (apb_psel),
    .i_penable (apb_penable),
    .i_pwrite  (apb_pwrite),
    .i_paddr   (apb_paddr),
    .i_pwdata  (apb_pwdata),
    .i_pstrb   (apb_pstrb),
    .i_pready  (apb_pready)
  );

  // SEQUENCER AND CHECK BOOKKEEPING
  `include "jsd_tb_seq.svh"

  function automatic int unsigned total_errors();
    return errors + u_apb.errors + u_axi_check.errors + u_trace.errors + u_kill_check.errors
           + mem().stray_writes + perf().errors;
  endfunction

  // FIRST H READ OF EACH JOB
  longint unsigned max_h_wait_full;  // most cycles a first H read waited with 16 reads outstanding

  // Every cycle with all 16 read bursts outstanding is counted, so that the
  // wait of a job's first H burst can be set against the credits.
  always @(posedge i_clk) begin
    jsd_tb_jobs all;
    if (i_rst_n) begin
      if (u_axi_check.out_rd >= 16) reads_full_cycles++;
      if (axi_arvalid && axi_arready && axi_arid == 0) begin
        all = jobs();
        foreach (all.list[j]) begin
          if (!all.list[j].bad && all.list[j].h_first_cycle == 0 && all.list[j].ring_cycle != 0
              && all.list[j].h_lo == longint'(axi_araddr)) begin
            all.list[j].h_first_cycle = cycle;
            all.list[j].full_at_h     = reads_full_cycles;
            break;
          end
        end
      end
    end
  end

  // JOB RESULT CHECK
  task automatic check_job(input int j, input logic [31:0] status);
    job_t            job;
    bit              killed;
    int unsigned     mismatches;
    int unsigned     missing;
    longint unsigned rec_bytes;
    job       = jobs().list[j];
    killed    = (status & ST_KILL_MASK) != 0;
    jobs().list[j].killed = killed;
    rec_bytes = (job.nsc == 0) ? 1 : job.o_len / job.nsc;
    mismatches = 0;
    missing    = 0;

    if (job.bad) begin
      if (job.disp_count != 0) fail($sformatf("bad job %0d dispatched vectors", job.seq));
      for (longint unsigned a = job.o_lo; a < job.o_lo + job.o_len; a++) begin
        if (mem().written.exists(a)) missing++;
      end
      if (missing != 0) fail($sformatf("bad job %0d wrote %0d bytes", job.seq, missing));
      return;
    end

    if (!killed) begin
      if (job.disp_count != job.nsc || job.rel_count != job.nsc)
        fail($sformatf("job %0d: %0d dispatched and %0d released of %0d", job.seq,
                       job.disp_count, job.rel_count, job.nsc));
      if (job.h_read != ((job.h_len + 15) & ~64'd15) || job.y_read != ((job.y_len + 15) & ~64'd15))
        fail($sformatf("job %0d read 0x%0h of H and 0x%0h of y, expected 0x%0h and 0x%0h",
                       job.seq, job.h_read, job.y_read, job.h_len, job.y_len));
    end

    for (longint unsigned a = job.o_lo; a < job.o_lo + job.o_len; a++) begin
      if (!mem().expect_byte.exists(a)) continue;
      if (!mem().written.exists(a)) begin
        if (!killed) begin
          if (missing == 0)
            $display("tb: job %0d first unwritten byte 0x%0h (subcarrier %0d byte %0d)",
                     job.seq, a, (a - job.o_lo) / rec_bytes, (a - job.o_lo) % rec_bytes);
          missing++;
        end
      end else if (mem().data[a] !== mem().expect_byte[a]) begin
        if (mismatches < 8)
          $display("tb: job %0d byte 0x%0h (subcarrier %0d byte %0d) is %02h, expected %02h",
                   job.seq, a, (a - job.o_lo) / rec_bytes, (a - job.o_lo) % rec_bytes,
                   mem().data[a], mem().expect_byte[a]);
        mismatches++;
      end
    end
    if (missing != 0 || mismatches != 0)
      fail($sformatf("job %0d output: %0d bytes missing, %0d wrong", job.seq, missing,
                     mismatches));
  endtask

  // BUSY COUNTER AGAINST THE ENGINE MONITORS
  // Reads CYCLES and BUSY and checks both against the monitors' count over
  // the same window, allowing the counter pipeline at each edge.
  task automatic read_perf(output longint unsigned cycles, output longint unsigned busy);
    logic [31:0]     lo, hi;
    logic            slverr;
    longint unsigned read_from, read_to;
    longint unsigned busy_lo, busy_hi, cycles_lo, cycles_hi;
    read_from = u_perf_window.now_index();
    u_apb.read(REG_CYCLES_LO, lo, slverr);
    u_apb.read(REG_CYCLES_HI, hi, slverr);
    cycles = {hi, lo};
    u_apb.read(REG_BUSY_LO, lo, slverr);
    u_apb.read(REG_BUSY_HI, hi, slverr);
    busy = {hi, lo};
    read_to = u_perf_window.now_index();
    u_apb.idle(PERF_EDGE_CYCLES + 2);
    u_perf_window.bounds(read_from, read_to, busy_lo, busy_hi, cycles_lo, cycles_hi);
    $display("tb: BUSY %0d over CYCLES %0d, engine monitors count %0d to %0d over %0d to %0d",
             busy, cycles, busy_lo, busy_hi, cycles_lo, cycles_hi);
    if (busy < busy_lo || busy > busy_hi)
      fail($sformatf("BUSY counter %0d outside the engine monitors' %0d to %0d", busy, busy_lo,
                     busy_hi));
    if (cycles < cycles_lo || cycles > cycles_hi)
      fail($sformatf("CYCLES counter %0d outside %0d to %0d", cycles, cycles_lo, cycles_hi));
  endtask

  // SEQUENCER HOOKS
  task automatic top_command(input string cmd, input string line, input int unsigned line_no,
                             input int n, input cmd_args_t a, output bit known);
    known = 1'b1;
    case (cmd)
      // SETTINGS
      "seed": u_mem.reseed(int'(a[0]));
      "ready_low": u_mem.ready_low_pct = int'(a[0]);
      "latency": begin
        u_mem.lat_max      = int'(a[0]);
        u_mem.lat_long_pct = int'(a[1]);
        if (n >= 4) u_mem.lat_min = int'(a[2]);
      end
      "wlatency": u_mem.b_latency = int'(a[0]);
      "stall": begin
        longint unsigned first;
        // Stretches start on an aligned block of four, so the cycles outside
        // them keep the pattern of three ready cycles in four.
        first = (cycle + 8 + 3) & ~longint'(3);
        if (a[0] == 0 || a[1] > a[0] || a[0] % 4 != 0 || a[1] % 4 != 0)
          fail($sformatf("line %0d: stall period %0d and length %0d must be multiples of four, the length at most the period",
                         line_no, a[0], a[1]));
        u_mem.set_stall(first, int'(a[0]), int'(a[1]), int'(a[2]), a[3][2:0]);
        for (longint unsigned i = 0; i < a[2]; i++)
          if (a[1] != 0) u_trace.add_held(first + i * a[0], first + i * a[0] + a[1] - 1);
        $display("tb: output held %0d cycles of every %0d, %0d times from cycle %0d", a[1], a[0],
                 a[2], first);
      end

      // MEMORY IMAGE AND EXPECTATIONS
      "m": mem().load_word(a[0], a[1][31:0]);
      "region": begin
        range_t r;
        r.lo = a[0];
        r.hi = a[0] + a[1];
        r.resp = RESP_OKAY;
        mem().out_region.push_back(r);
      end
      "rderr", "wrerr": begin
        range_t r;
        r.lo = a[0];
        r.hi = a[0] + a[1];
        r.resp = a[2][1:0];
        if (cmd == "rderr") mem().rd_err.push_back(r);
        else mem().wr_err.push_back(r);
      end
      "e": begin
        mem().expect_byte[a[1]] = a[2][7:0];
        mem().expect_job[a[1]]  = int'(a[0]);
      end

      // FIRST H READ
      "hwait": check_h_wait(line_no, int'(a[0]), int'(a[1]), int'(a[2]), a[3]);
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
      "inflight":      value = u_trace.max_inflight;
      "out_rd":        value = u_mem.max_out_rd;
      "out_wr":        value = u_mem.max_out_wr;
      "slow_reads":    value = u_mem.rd_long_latency;
      "id_switches":   value = u_mem.rd_id_switches;
      "rd_err":        value = u_mem.rd_err_beats;
      "wr_err":        value = u_mem.wr_err_bursts;
      "aborted":       value = jobs().aborted_seen;
      "abort_staged":  value = u_kill_check.staged_aborts;
      "apb_waits":     value = u_apb.wait_states;
      "apb_max_waits": value = u_apb.max_waits;
      "abort_half":    value = u_cover.aborts_half;
      "h_wait_full":   value = max_h_wait_full;
      "reset_access_held": value = reset_access_held;
      "reset_access_waiting": value = reset_access_waiting;
      "end_run":       value = u_trace.max_run;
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

  function automatic void after_reset();
    mem().clear_written();
    mem().out_region.delete();
  endfunction

  task automatic read_util_counters(output longint unsigned cycles, output longint unsigned busy);
    read_perf(cycles, busy);
  endtask

  // The first H read of every job from first_seq to last_seq must follow its
  // doorbell within the delay of the job base_seq plus extra cycles. The
  // cycles in which all 16 read bursts were outstanding are printed with it.
  task automatic check_h_wait(input int unsigned line_no, input int base_seq,
                              input int first_seq, input int last_seq,
                              input longint unsigned extra);
    int              base;
    longint unsigned base_delay, delay, worst;
    base  = jobs().find_seq(base_seq);
    worst = 0;
    if (base < 0 || jobs().list[base].h_first_cycle == 0) begin
      fail($sformatf("line %0d: job %0d has no first H read", line_no, base_seq));
      return;
    end
    base_delay = jobs().list[base].h_first_cycle - jobs().list[base].ring_cycle;
    $display("tb: job %0d, first H read %0d cycles after its doorbell into an idle block",
             base_seq, base_delay);
    for (int seq = first_seq; seq <= last_seq; seq++) begin
      int j;
      j = jobs().find_seq(seq);
      if (j < 0 || jobs().list[j].h_first_cycle == 0) begin
        fail($sformatf("line %0d: job %0d has no first H read", line_no, seq));
        continue;
      end
      delay = jobs().list[j].h_first_cycle - jobs().list[j].ring_cycle;
      if (delay > worst) worst = delay;
      if (jobs().list[j].full_at_h - jobs().list[j].full_at_ring > max_h_wait_full)
        max_h_wait_full = jobs().list[j].full_at_h - jobs().list[j].full_at_ring;
      $display("tb: job %0d, first H read %0d cycles after its doorbell, %0d of them with 16 reads outstanding",
               seq, delay, jobs().list[j].full_at_h - jobs().list[j].full_at_ring);
    end
    $display("tb: worst first H read %0d cycles after the doorbell, %0d over the idle block, limit %0d",
             worst, worst - base_delay, base_delay + extra);
    if (worst > base_delay + extra)
      fail($sformatf("line %0d: first H read %0d cycles after the doorbell, limit %0d", line_no,
                     worst, base_delay + extra));
  endtask

  // MAIN
  initial begin
    run_test_file();

    // FINAL CHECKS
    u_apb.idle(16);
    begin
      longint unsigned cycles, busy;
      read_perf(cycles, busy);
    end
    final_trace_checks();
    u_kill_check.final_check();
    if (u_axi_check.out_wr != 0)
      fail($sformatf("%0d write bursts without response at the end", u_axi_check.out_wr));

    $display("tb: %0d cycles, %0d APB accesses (%0d wait states, at most %0d in one), %0d vectors dispatched, %0d released",
             cycle, u_apb.accesses, u_apb.wait_states, u_apb.max_waits, u_trace.dispatched,
             u_trace.released);
    $display("tb: max %0d vectors in flight, max latency %0d cycles (bounded budgets), %0d jobs aborted",
             u_trace.max_inflight, u_trace.max_latency, jobs().aborted_seen);
    $display("tb: axi max outstanding %0d reads %0d writes, %0d read beats, %0d write beats",
             u_mem.max_out_rd, u_mem.max_out_wr, u_mem.rd_beats, u_mem.wr_beats);
    $display("tb: axi %0d read ID switches, %0d slow reads, %0d error read beats, %0d error write bursts",
             u_mem.rd_id_switches, u_mem.rd_long_latency, u_mem.rd_err_beats, u_mem.wr_err_bursts);
    $display("tb: axi at the end %0d reads and %0d writes outstanding, memory holds %0d read and %0d write bursts",
             u_axi_check.out_rd, u_axi_check.out_wr, u_mem.rd_q.size(), u_mem.aw_q.size() + u_mem.b_q.size());
    if (u_mem.stall_period != 0)
      $display("tb: write readies held low %0d cycles, write responses held back %0d cycles",
               u_mem.held_w_cycles, u_mem.held_b_cycles);
    if (total_errors() != 0) begin
      $display("TEST FAILED: %s, %0d errors", test_path, total_errors());
      $fatal(1, "tb: test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
