`timescale 1ns / 1ps
// Smoke test of jsd_dma with a behavioral AXI memory and stub channel store, y sink and chunk source.
module jsd_dma_tb
  import jsd_pkg::*;
#(
    parameter int MODE = 0,  // 0 mixed jobs, 1 read error, 2 kill, 3 read rate, 4 write error, 8 H rate
    parameter int READY_PERCENT = 75,
    parameter int ERR_Y = 0,  // mode 11 hits the y stream instead of H
    parameter bit FREE_AFTER_Y = 1'b0,  // the stub store frees a slot after its group's y
    parameter int LAT_MIN = 10,
    parameter int LAT_MAX = 60,
    parameter int SLOTS = 6,  // matrix slots the stub store hands out
    parameter int MAX_CYCLES = 400000
);

  // RUN-TIME SETTINGS
  // A plusarg of the same name overrides each parameter below, so that the
  // coverage runs can share one build among the tests of this testbench.
  function automatic int plusarg_setting(input string name, input int value);
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  int mode = plusarg_setting("MODE", MODE);
  int ready_percent = plusarg_setting("READY_PERCENT", READY_PERCENT);
  int err_y = plusarg_setting("ERR_Y", ERR_Y);
  int lat_min = plusarg_setting("LAT_MIN", LAT_MIN);
  int lat_max = plusarg_setting("LAT_MAX", LAT_MAX);
  int store_slots = plusarg_setting("SLOTS", SLOTS);
  bit free_after_y = plusarg_setting("FREE_AFTER_Y", int'(FREE_AFTER_Y)) != 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.389 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic        [RING_DEPTH-1:0] killed = '0;
  logic                         launch_valid = 1'b0;
  logic                         launch_ready;
  jsd_launch_t                  launch = '0;
  logic                         arvalid;
  logic                         arready = 1'b0;
  logic        [           3:0] arid;
  logic        [          39:0] araddr;
  logic        [           7:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic        [           3:0] arcache;
  logic        [           2:0] arprot;
  logic                         rvalid = 1'b0;
  logic                         rready;
  logic        [           3:0] rid = '0;
  logic        [         127:0] rdata = '0;
  logic        [           1:0] rresp = '0;
  logic                         rlast = 1'b0;
  logic                         awvalid;
  logic                         awready = 1'b0;
  logic        [           3:0] awid;
  logic        [          39:0] awaddr;
  logic        [           7:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic        [           3:0] awcache;
  logic        [           2:0] awprot;
  logic                         wvalid;
  logic                         wready = 1'b0;
  logic        [         127:0] wdata;
  logic        [          15:0] wstrb;
  logic                         wlast;
  logic                         bvalid = 1'b0;
  logic                         bready;
  logic        [           3:0] bid = 4'd2;
  logic        [           1:0] bresp = '0;
  logic                         alloc_valid;
  logic                         alloc_ready = 1'b0;
  jsd_alloc_t                   alloc;
  logic        [    SLOT_W-1:0] alloc_slot = '0;
  logic                         hbeat_valid;
  logic                         hbeat_ready = 1'b0;
  jsd_hbeat_t                   hbeat;
  logic                         yrec_valid;
  logic                         yrec_ready = 1'b0;
  jsd_yrec_t                    yrec;
  logic                         chunk_valid = 1'b0;
  logic                         chunk_ready;
  jsd_chunk_t                   chunk = '0;
  logic                         retire_valid;
  logic        [     JOB_W-1:0] retire_job;
  logic                         bus_err_valid;
  logic        [     JOB_W-1:0] bus_err_job;

  jsd_dma u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_killed       (killed),
      .i_launch_valid (launch_valid),
      .o_launch_ready (launch_ready),
      .i_launch       (launch),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (arready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arcache  (arcache),
      .o_axi_arprot   (arprot),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (awready),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .i_axi_bvalid   (bvalid),
      .o_axi_bready   (bready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp),
      .o_alloc_valid  (alloc_valid),
      .i_alloc_ready  (alloc_ready),
      .o_alloc        (alloc),
      .i_alloc_slot   (alloc_slot),
      .o_hbeat_valid  (hbeat_valid),
      .i_hbeat_ready  (hbeat_ready),
      .o_hbeat        (hbeat),
      .o_yrec_valid   (yrec_valid),
      .i_yrec_ready   (yrec_ready),
      .o_yrec         (yrec),
      .i_chunk_valid  (chunk_valid),
      .o_chunk_ready  (chunk_ready),
      .i_chunk        (chunk),
      .o_retire_valid (retire_valid),
      .o_retire_job   (retire_job),
      .o_bus_err_valid(bus_err_valid),
      .o_bus_err_job  (bus_err_job)
  );

  // CHECKING
  int unsigned failures = 0;
  int unsigned checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // MEMORY
  byte unsigned mem[longint];
  longint err_lo = -1;  // reads or writes in [err_lo, err_hi) answer SLVERR
  longint err_hi = -1;
  bit err_overlap = 0;  // writes answer SLVERR on a burst that overlaps the range
  int err_b_hold = 0;  // cycles an error write response is held back

  function automatic bit write_err(input longint addr, input int beats);
    if (err_overlap) return addr < err_hi && addr + 16 * beats > err_lo;
    return addr >= err_lo && addr < err_hi;
  endfunction

  function automatic byte unsigned mem_byte(input longint addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] mem_word(input longint addr);
    return {mem_byte(addr + 3), mem_byte(addr + 2), mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  // JOBS
  typedef struct {
    int     job;
    bit     bad;
    int     nt;
    int     nr;
    int     qam;
    bit     hard;
    bit     per_sc;
    int     nsc;
    int     reuse;
    longint h_addr;
    longint y_addr;
    longint o_addr;
    int     rec_bytes;
  } job_t;

  job_t jobs[$];
  bit dead[int];  // the job was killed or hit an error
  int slots[int][$];  // slots granted to the groups of a job
  int h_groups_sent[int];
  int h_beat_in_group[int];
  bit h_eoj_seen[int];
  int y_next_sc[int];
  bit y_eoj_seen[int];
  int retired[$];
  int b_pending[int];
  int r_errors = 0;

  function automatic int groups_of(input job_t j);
    return (j.nsc + j.reuse - 1) / j.reuse;
  endfunction

  function automatic longint out_bytes(input job_t j);
    return longint'(j.nsc) * j.rec_bytes;
  endfunction

  function automatic byte unsigned out_pattern(input int job, input int sc, input int i);
    return byte'(job * 37 + sc * 11 + i * 3 + 1);
  endfunction

  function automatic int job_of_addr(input longint addr);
    foreach (jobs[k]) begin
      if (addr >= jobs[k].o_addr && addr < jobs[k].o_addr + out_bytes(jobs[k]) + 16) begin
        return jobs[k].job;
      end
    end
    return -1;
  endfunction

  // Every region is read once, in address order, in whole beats.
  longint next_read[int][2];

  function automatic int check_read(input int id, input longint addr, input int beats);
    foreach (jobs[k]) begin
      automatic longint base = id == 0 ? jobs[k].h_addr : jobs[k].y_addr;
      automatic
      longint
      bytes = id == 0 ? longint'(4 * jobs[k].nr * jobs[k].nt * groups_of(
          jobs[k]
      )) : longint'(jobs[k].nsc) * 4 * (jobs[k].nr + jobs[k].per_sc);
      if (!jobs[k].bad && addr >= base && addr < base + bytes) begin
        if (!next_read.exists(k)) begin
          next_read[k][0] = jobs[k].h_addr;
          next_read[k][1] = jobs[k].y_addr;
        end
        check(addr == next_read[k][id], $sformatf(
              "job %0d stream %0d read 0x%0h, expected 0x%0h", k, id, addr, next_read[k][id]));
        check(addr + 16 * beats <= ((base + bytes + 15) & ~longint'(15)), $sformatf(
              "job %0d stream %0d read past its region", k, id));
        next_read[k][id] = addr + 16 * beats;
        return k;
      end
    end
    check(1'b0, $sformatf("read of 0x%0h outside every region", addr));
    return -1;
  endfunction

  task automatic add_job(input int nt, input int nr, input int qam, input bit hard,
                         input bit per_sc, input int nsc, input int reuse, input longint h_addr,
                         input longint y_addr, input longint o_addr, input bit bad = 1'b0);
    job_t j;
    j.job       = jobs.size();
    j.bad       = bad;
    j.nt        = nt;
    j.nr        = nr;
    j.qam       = qam;
    j.hard      = hard;
    j.per_sc    = per_sc;
    j.nsc       = nsc;
    j.reuse     = reuse;
    j.h_addr    = h_addr;
    j.y_addr    = y_addr;
    j.o_addr    = o_addr;
    j.rec_bytes = hard ? 4 + 4 * ((nt + 1) / 2) : nt * $clog2(qam);
    if (!bad) begin
      for (longint a = 0; a < longint'(4 * nr * nt * groups_of(j)); a++)
      mem[h_addr+a] = byte'($urandom);
      for (longint a = 0; a < longint'(nsc) * 4 * (nr + per_sc); a++)
      mem[y_addr+a] = byte'($urandom);
      for (longint a = -16; a < out_bytes(j) + 16; a++) mem[o_addr+a] = 8'hEE;
    end
    jobs.push_back(j);
    h_groups_sent[j.job]   = 0;
    h_beat_in_group[j.job] = 0;
    h_eoj_seen[j.job]      = 0;
    y_next_sc[j.job]       = 0;
    y_eoj_seen[j.job]      = 0;
    b_pending[j.job]       = 0;
  endtask

  function automatic jsd_launch_t launch_of(input job_t j);
    jsd_launch_t l = '0;
    l.job       = JOB_W'(j.job);
    l.bad       = j.bad;
    l.params.nt = NT_W'(j.nt);
    l.params.nr = NT_W'(j.nr);
    for (int s = 0; s < j.nt; s++) l.params.qam[s] = QAM_W'($clog2(j.qam) / 2);
    l.params.out_hard     = j.hard;
    l.params.sigma_per_sc = j.per_sc;
    l.params.irq          = 1'b0;
    l.params.clip         = 7'd20;
    l.params.llr_shift    = 6'd5;
    l.params.unbounded    = 1'b0;
    l.params.budget       = 11'd64;
    l.params.sigma2inv    = 16'h4321;
    l.params.nsc          = NSC_W'(j.nsc);
    l.params.reuse        = REUSE_W'(j.reuse);
    l.h_addr              = ADDR_W'(j.h_addr);
    l.y_addr              = ADDR_W'(j.y_addr);
    l.o_addr              = ADDR_W'(j.o_addr);
    return l;
  endfunction

  // LAUNCH
  int launched = 0;

  task automatic run_launches();
    foreach (jobs[k]) begin
      @(negedge clk);
      launch_valid = 1'b1;
      launch       = launch_of(jobs[k]);
      do @(posedge clk); while (!launch_ready);
      launched++;
      @(negedge clk);
      launch_valid = 1'b0;
    end
  endtask

  // READS PER JOB
  int ar_job_q[2][$];  // job of every read burst in flight, per ID
  int reads_of_job[int];
  bit err_next_in_flight = 0;  // a read error came back while job 1 was reading
  int last_ar_id = -1;
  int y_first_beat = -1;
  int y_last_beat = 0;

  // READ SLAVE
  typedef struct {
    int     id;
    longint addr;
    int     beats;
    int     due;
  } burst_t;

  burst_t read_q                [$];
  int     reads_outstanding = 0;
  int     read_beats = 0;
  int     first_ar = -1;
  int     bursts = 0;
  int     full_bursts = 0;
  int     last_r = 0;
  int     id_out                [2] = '{0, 0};  // read bursts in flight per ID
  int     id_out_max            [2] = '{0, 0};
  longint id_out_sum            [2] = '{0, 0};
  int     id_beats              [2] = '{0, 0};

  always @(negedge clk) begin
    arready <= rst_n && chance(ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      burst_t b;
      b.id    = arid;
      b.addr  = araddr;
      b.beats = arlen + 1;
      b.due   = cycle + $urandom_range(lat_max, lat_min);
      check(arsize == 3'd4 && arburst == 2'd1 && arcache == 4'b0011 && arprot == 3'd0,
            "AR attributes");
      check((araddr & 40'hF) == 0, "AR alignment");
      check((araddr & 40'hFFF) + 16 * (arlen + 1) <= 4096, $sformatf("AR 0x%0h crosses 4 KB", araddr
            ));
      check(arlen <= 15, "AR length");
      check(arid == 0 || arid == 1, "AR id");
      begin
        automatic int jb = check_read(arid, araddr, arlen + 1);
        ar_job_q[arid[0]].push_back(jb);
        if (jb >= 0) reads_of_job[jb] = reads_of_job.exists(jb) ? reads_of_job[jb] + 1 : 1;
      end
      read_q.push_back(b);
      last_ar_id = arid;
      bursts++;
      if (arlen == 15) full_bursts++;
      reads_outstanding++;
      id_out[arid[0]]++;
      if (id_out[arid[0]] > id_out_max[arid[0]]) id_out_max[arid[0]] = id_out[arid[0]];
      check(reads_outstanding <= 16, "more than 16 read bursts outstanding");
      if (first_ar < 0) first_ar = cycle;
    end
  end

  // Handshakes are taken at the rising edge and the next beat is driven at
  // the falling edge. Beats of the two read IDs interleave at random, each ID
  // in its own order.
  int r_beat[2] = '{0, 0};
  bit r_taken = 0;

  always @(negedge clk) begin
    if (!rvalid || r_taken) begin
      automatic int head[2] = '{-1, -1};
      automatic int pick = -1;
      r_taken = 0;
      rvalid <= 1'b0;
      rlast  <= 1'b0;
      for (int k = 0; k < read_q.size(); k++) begin
        if (head[read_q[k].id] < 0) head[read_q[k].id] = k;
      end
      for (int id = 0; id < 2; id++) begin
        if (head[id] >= 0 && cycle >= read_q[head[id]].due && (pick < 0 || chance(50))) pick = id;
      end
      if (pick >= 0 && chance(mode == 3 || mode == 8 ? 100 : 90)) begin
        automatic burst_t b = read_q[head[pick]];
        automatic longint a = b.addr + 16 * r_beat[pick];
        logic [127:0] d;
        for (int i = 0; i < 16; i++) d[8*i+:8] = mem_byte(a + i);
        rvalid <= 1'b1;
        rid    <= 4'(pick);
        rdata  <= d;
        rresp  <= (a >= err_lo && a < err_hi) ? 2'b10 : 2'b00;
        rlast  <= r_beat[pick] == b.beats - 1;
        if (r_beat[pick] == b.beats - 1) begin
          read_q.delete(head[pick]);
          r_beat[pick] = 0;
        end else begin
          r_beat[pick]++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && first_ar >= 0) begin
      id_out_sum[0] += id_out[0];
      id_out_sum[1] += id_out[1];
    end
  end

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      r_taken = 1;
      read_beats++;
      last_r = cycle;
      if (rresp != 0) begin
        r_errors++;
        if (reads_of_job.exists(1) && reads_of_job[1] > 0) err_next_in_flight = 1;
      end
      id_beats[rid[0]]++;
      if (rid[0]) begin
        if (y_first_beat < 0) y_first_beat = cycle;
        y_last_beat = cycle;
      end
      if (rlast) begin
        automatic int jb = ar_job_q[rid[0]].pop_front();
        if (jb >= 0) reads_of_job[jb]--;
        reads_outstanding--;
        id_out[rid[0]]--;
      end
    end
  end

  // WRITE SLAVE
  typedef struct {
    longint addr;
    int     beats;
    int     job;
  } wburst_t;

  wburst_t aw_q[$];
  int b_due_q[$];
  int b_job_q[$];
  bit b_err_q[$];
  int w_beat = 0;
  int w_last_cycle[int];  // last W beat of each job
  bit w_err_seen[int];  // an error write response was taken
  int w_err_gap = 0;  // cycles from the job's last W beat to its error response
  int writes_outstanding = 0;
  int kill_seen_at[int];  // cycle in which the killed bit of a job was first sampled
  bit w_held = 1'b0;

  always @(negedge clk) begin
    awready <= rst_n && chance(ready_percent);
    wready  <= rst_n && chance(ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      wburst_t b;
      b.addr  = awaddr;
      b.beats = awlen + 1;
      b.job   = job_of_addr(awaddr);
      check(
          awid == 4'd2 && awsize == 3'd4 && awburst == 2'd1 && awcache == 4'b0011 && awprot == 3'd0,
          "AW attributes");
      check((awaddr & 40'hFFF) + 16 * (awlen + 1) <= 4096, $sformatf("AW 0x%0h crosses 4 KB", awaddr
            ));
      check(b.job >= 0, $sformatf("AW 0x%0h outside every output region", awaddr));
      aw_q.push_back(b);
      writes_outstanding++;
      check(writes_outstanding <= 16, "more than 16 write bursts outstanding");
      if (b.job >= 0) b_pending[b.job]++;
    end
    // The killed bits reach the write engine through one register, so a W
    // beat first presented in the cycle after a kill is sampled may still
    // have strobes set. From the next cycle on, every new beat of the job has
    // none.
    for (int e = 0; e < RING_DEPTH; e++) begin
      if (rst_n && killed[e] && !kill_seen_at.exists(e)) kill_seen_at[e] = cycle;
    end
    if (rst_n && wvalid && !w_held && aw_q.size() != 0 && kill_seen_at.exists(aw_q[0].job)
        && cycle >= kill_seen_at[aw_q[0].job] + 2) begin
      check(wstrb == '0, $sformatf(
            "W beat of job %0d with strobes set first presented %0d cycles after its kill", aw_q[0]
            .job, cycle - kill_seen_at[aw_q[0].job]));
    end
    w_held = rst_n && wvalid && !wready;
    if (rst_n && wvalid && wready) begin
      check(aw_q.size() != 0, "W beat before its address");
      if (aw_q.size() != 0) begin
        automatic longint a = aw_q[0].addr + 16 * w_beat;
        check(wlast == (w_beat == aw_q[0].beats - 1), "WLAST placement");
        for (int i = 0; i < 16; i++) begin
          if (wstrb[i]) begin
            automatic int jb = job_of_addr(a + i);
            check(
                jb >= 0 && a + i >= jobs[jb < 0 ? 0 : jb].o_addr
                  && a + i < jobs[jb < 0 ? 0 : jb].o_addr + out_bytes(
                jobs[jb<0?0 : jb]), $sformatf(
                "write strobe outside the output region at 0x%0h", a + i));
            mem[a+i] = wdata[8*i+:8];
          end
        end
        if (w_beat == aw_q[0].beats - 1) begin
          b_err_q.push_back(write_err(aw_q[0].addr, aw_q[0].beats));
          b_due_q.push_back(cycle + $urandom_range(30, 2) + (b_err_q[$] ? err_b_hold : 0));
          b_job_q.push_back(aw_q[0].job);
          if (aw_q[0].job >= 0) w_last_cycle[aw_q[0].job] = cycle;
          void'(aw_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end
  end

  bit b_taken = 0;

  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      b_taken = 1;
      if (b_job_q[0] >= 0) b_pending[b_job_q[0]]--;
      if (b_err_q[0] && b_job_q[0] >= 0) begin
        w_err_seen[b_job_q[0]] = 1;
        w_err_gap = cycle - w_last_cycle[b_job_q[0]];
      end
      void'(b_due_q.pop_front());
      void'(b_job_q.pop_front());
      void'(b_err_q.pop_front());
      writes_outstanding--;
    end
  end

  always @(negedge clk) begin
    if (!bvalid || b_taken) begin
      b_taken = 0;
      bvalid <= 1'b0;
      if (b_due_q.size() != 0 && cycle >= b_due_q[0] && chance(ready_percent)) begin
        bvalid <= 1'b1;
        bresp  <= b_err_q[0] ? 2'b10 : 2'b00;
      end
    end
  end

  // CHANNEL STORE STUB
  int slots_used = 0;
  int next_slot = 0;
  int free_due[$];

  always @(negedge clk) begin
    while (free_due.size() != 0 && cycle >= free_due[0]) begin
      void'(free_due.pop_front());
      slots_used--;
    end
    alloc_ready <= rst_n && slots_used < store_slots && chance(ready_percent);
    alloc_slot  <= SLOT_W'(next_slot);
    hbeat_ready <= rst_n && chance(ready_percent);
    yrec_ready  <= rst_n && chance(ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && alloc_valid && alloc_ready) begin
      automatic int   jb = alloc.job;
      automatic int   g = slots.exists(jb) ? slots[jb].size() : 0;
      automatic job_t j = jobs[jb];
      automatic int   nvec = j.nsc - g * j.reuse < j.reuse ? j.nsc - g * j.reuse : j.reuse;
      check(!j.bad, "allocation for a bad job");
      check(g < groups_of(j), "too many allocations");
      check(alloc.nt == NT_W'(j.nt) && alloc.nr == NT_W'(j.nr), "allocation sizes");
      check(alloc.nvec == REUSE_W'(nvec), $sformatf(
            "allocation nvec %0d, expected %0d", alloc.nvec, nvec));
      slots[jb].push_back(next_slot);
      next_slot = (next_slot + 1) % NUM_SLOTS;
      slots_used++;
    end
  end

  // H SINK
  always @(posedge clk) begin
    if (rst_n && hbeat_valid && hbeat_ready) begin
      automatic int   jb = hbeat.job;
      automatic job_t j = jobs[jb];
      check(!h_eoj_seen[jb], "H beat after the job's end marker");
      if (hbeat.eoj) begin
        h_eoj_seen[jb] = 1;
        // The store frees the slots of groups whose H never came.
        if (slots.exists(jb)) slots_used -= slots[jb].size() - h_groups_sent[jb];
        check(dead.exists(jb) || j.bad || h_groups_sent[jb] == groups_of(j), "H end marker early");
      end else begin
        automatic int g = h_groups_sent[jb];
        automatic int n = h_beat_in_group[jb];
        automatic int words = j.nr * j.nt;
        check(g < slots[jb].size(), "H beat of a group without a slot");
        if (g < slots[jb].size()) check(hbeat.slot == SLOT_W'(slots[jb][g]), "H beat slot");
        check(hbeat.last == (4 * n + 4 >= words), "H beat last flag");
        if (!dead.exists(jb)) begin
          for (int w = 0; w < 4; w++) begin
            automatic
            logic [31:0]
            want = 4 * n + w < words ? mem_word(
                j.h_addr + 4 * (longint'(g) * words + 4 * n + w)
            ) : 32'd0;
            check(hbeat.data[w] == want, $sformatf(
                  "job %0d group %0d beat %0d word %0d: 0x%0h, expected 0x%0h",
                  jb,
                  g,
                  n,
                  w,
                  hbeat.data[w],
                  want
                  ));
          end
        end
        if (hbeat.last) begin
          h_groups_sent[jb]++;
          h_beat_in_group[jb] = 0;
          if (!free_after_y) free_due.push_back(cycle + $urandom_range(60, 5));
        end else begin
          h_beat_in_group[jb]++;
        end
      end
    end
  end

  // Y SINK
  always @(posedge clk) begin
    if (rst_n && yrec_valid && yrec_ready) begin
      automatic int   jb = yrec.job;
      automatic job_t j = jobs[jb];
      check(!y_eoj_seen[jb], "y record after the job's end marker");
      if (yrec.eoj) begin
        y_eoj_seen[jb] = 1;
        check(yrec.bad == j.bad, "bad flag of the y end marker");
        check(dead.exists(jb) || j.bad || y_next_sc[jb] == j.nsc, "y end marker early");
      end else begin
        automatic int v = y_next_sc[jb];
        automatic int g = v / j.reuse;
        automatic longint rec = j.y_addr + longint'(v) * 4 * (j.nr + j.per_sc);
        check(yrec.sc == NSC_W'(v), "y record order");
        check(h_groups_sent[jb] > g, "y record before its group's H");
        if (g < slots[jb].size()) check(yrec.slot == SLOT_W'(slots[jb][g]), "y record slot");
        check(yrec.group_last == ((v + 1) % j.reuse == 0 || v == j.nsc - 1), "group_last");
        check(
            yrec.nr == NT_W'(j.nr) && yrec.vp.nt == NT_W'(j.nt) && yrec.vp.budget == 11'd64
              && yrec.vp.clip == 7'd20 && yrec.vp.llr_shift == 6'd5 && yrec.vp.out_hard == j.hard,
            "y record parameters");
        if (!dead.exists(jb)) begin
          for (int a = 0; a < j.nr; a++) begin
            check(yrec.y[a] == mem_word(rec + 4 * a), $sformatf(
                  "job %0d sc %0d y[%0d]: 0x%0h, expected 0x%0h",
                  jb,
                  v,
                  a,
                  yrec.y[a],
                  mem_word(
                      rec + 4 * a
                  )
                  ));
          end
          check(yrec.sigma2inv == (j.per_sc ? mem_word(rec + 4 * j.nr) & 32'hFFFF : 32'h4321),
                $sformatf("job %0d sc %0d sigma2inv", jb, v));
        end
        if (free_after_y && yrec.group_last) free_due.push_back(cycle + $urandom_range(60, 5));
        y_next_sc[jb]++;
      end
    end
  end

  // CHUNK SOURCE
  task automatic run_chunks();
    foreach (jobs[k]) begin
      job_t j = jobs[k];
      while (launched <= k) @(posedge clk);
      if (!j.bad) begin
        // The reorder buffer sends no record of a killed job once it knows
        for (int v = 0; v < j.nsc && !dead.exists(j.job); v++) begin
          for (int first = 0; first < j.rec_bytes; first += 16) begin
            int n = j.rec_bytes - first < 16 ? j.rec_bytes - first : 16;
            @(negedge clk);
            while (!chance(ready_percent)) @(negedge clk);
            chunk_valid    = 1'b1;
            chunk          = '0;
            chunk.job      = JOB_W'(j.job);
            chunk.nbytes   = 5'(n);
            chunk.vec_last = first + 16 >= j.rec_bytes;
            for (int i = 0; i < n; i++) chunk.data[i] = out_pattern(j.job, v, first + i);
            do @(posedge clk); while (!chunk_ready);
            @(negedge clk);
            chunk_valid = 1'b0;
          end
        end
      end
      while (!(h_eoj_seen[j.job] && y_eoj_seen[j.job])) @(negedge clk);
      @(negedge clk);
      chunk_valid  = 1'b1;
      chunk        = '0;
      chunk.job    = JOB_W'(j.job);
      chunk.eoj    = 1'b1;
      chunk.bad    = j.bad;
      chunk.killed = dead.exists(j.job);
      do @(posedge clk); while (!chunk_ready);
      @(negedge clk);
      chunk_valid = 1'b0;
    end
  endtask

  // RETIREMENT AND KILLS
  function automatic bit region_ok(input job_t j, input bit partial_ok);
    for (longint i = 0; i < out_bytes(j); i++) begin
      byte unsigned want = out_pattern(j.job, int'(i / j.rec_bytes), int'(i % j.rec_bytes));
      byte unsigned got = mem_byte(j.o_addr + i);
      if (got != want && !(partial_ok && got == 8'hEE)) return 1'b0;
    end
    for (longint i = 1; i <= 16; i++) begin
      if (mem_byte(j.o_addr - i) != 8'hEE || mem_byte(j.o_addr + out_bytes(j) + i - 1) != 8'hEE)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && retire_valid) begin
      automatic int jb = retire_job;
      check(jb == retired.size(), $sformatf("retirement of job %0d out of order", jb));
      check(h_eoj_seen[jb] && y_eoj_seen[jb], "retirement before both end markers");
      check(b_pending[jb] == 0, $sformatf("job %0d retired with write responses outstanding", jb));
      check(!w_err_seen.exists(jb) || dead.exists(jb), $sformatf(
            "job %0d retired before its write error was reported", jb));
      check(!reads_of_job.exists(jb) || reads_of_job[jb] == 0, $sformatf(
            "job %0d retired with %0d read bursts outstanding", jb, reads_of_job[jb]));
      if (!jobs[jb].bad) begin
        check(region_ok(jobs[jb], dead.exists(jb)), $sformatf("output region of job %0d", jb));
      end
      retired.push_back(jb);
      killed[jb] <= 1'b0;
      kill_seen_at.delete(jb);
    end
    if (rst_n && bus_err_valid) begin
      dead[bus_err_job] = 1'b1;
      killed[bus_err_job] <= 1'b1;
    end
  end

  // JOB BOOKKEEPING AFTER A RESET
  task automatic forget_jobs();
    free_due.delete();
    slots_used = 0;
    next_slot  = 0;
    launched   = 0;
    jobs.delete();
    next_read.delete();
    dead.delete();
    slots.delete();
    retired.delete();
    reads_of_job.delete();
    killed = '0;
    kill_seen_at.delete();
  endtask

  // SCENARIOS
  initial begin
    int rate_x1000;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (mode == 5) begin
      // Traffic is cut by a reset of the block and the memory together.
      add_job(4, 4, 16, 0, 0, 64, 4, 40'h00_8000_0000, 40'h00_8010_0000, 40'h00_8020_0000);
      add_job(3, 3, 64, 0, 1, 37, 5, 40'h00_8000_0FD0, 40'h00_8011_0FE0, 40'h00_8021_0FF0);
      add_job(8, 8, 16, 0, 1, 20, 3, 40'h00_8000_3000, 40'h00_8013_0F00, 40'h00_8023_0000);
      fork
        run_launches();
        run_chunks();
      join_none
      while (read_beats < 100) @(posedge clk);
      disable fork;
      @(negedge clk);
      rst_n        = 1'b0;
      launch_valid = 1'b0;
      chunk_valid  = 1'b0;
      rvalid       = 1'b0;
      bvalid       = 1'b0;
      read_q.delete();
      aw_q.delete();
      b_due_q.delete();
      b_job_q.delete();
      b_err_q.delete();
      free_due.delete();
      r_beat = '{0, 0};
      w_beat = 0;
      reads_outstanding = 0;
      id_out = '{0, 0};
      ar_job_q[0].delete();
      ar_job_q[1].delete();
      writes_outstanding = 0;
      forget_jobs();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end

    if (mode == 9) begin
      // An H-heavy job killed with 16 read bursts in flight, the newest one
      // H, so that its H reads end last. Then a reset of the block alone
      // once it has retired. The memory keeps its queues.
      add_job(8, 8, 16, 0, 0, 512, 1, 40'h10_0000_0000, 40'h10_1000_0000, 40'h10_2000_0000);
      fork
        run_launches();
        run_chunks();
      join_none
      while (!(reads_outstanding == 16 && id_out[0] >= 12 && last_ar_id == 0) && cycle < MAX_CYCLES)
      @(posedge clk);
      check(reads_outstanding == 16 && id_out[0] >= 12, $sformatf(
            "the killed job had %0d read bursts in flight, %0d of them H",
            reads_outstanding,
            id_out[0]
            ));
      @(negedge clk);
      dead[0]   = 1'b1;
      killed[0] = 1'b1;
      while (retired.size() == 0 && cycle < MAX_CYCLES) @(posedge clk);
      check(reads_outstanding == 0 && read_q.size() == 0, $sformatf(
            "killed job retired with %0d read bursts in flight", reads_outstanding));
      disable fork;
      @(negedge clk);
      rst_n = 1'b0;
      forget_jobs();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end

    case (mode)
      6, 7: begin
        // Random shapes, with regions placed a few beats before a 4 KB line.
        for (int k = 0; k < 16; k++) begin
          automatic int nt = $urandom_range(8, 1);
          automatic int nr = $urandom_range(8, nt);
          automatic int qam = 4 << (2 * $urandom_range(5, 0));
          automatic longint base = 40'h20_0000_0000 + 40'h10_0000 * k;
          automatic longint skew = 40'h1000 - 16 * $urandom_range(20, 0);
          add_job(nt, nr, qam, $urandom_range(1, 0), $urandom_range(1, 0), $urandom_range(40, 1),
                  $urandom_range(9, 1), base + skew, base + 40'h4_0000 + skew,
                  base + 40'h8_0000 + skew, $urandom_range(7, 0) == 0);
        end
      end
      3: begin
        add_job(4, 4, 16, 0, 0, 2048, 4, 40'h10_0000_0000, 40'h10_1000_0000, 40'h10_2000_0000);
      end
      8: begin
        add_job(8, 8, 16, 0, 0, 512, 1, 40'h10_0000_0000, 40'h10_1000_0000, 40'h10_2000_0000);
      end
      10: begin
        add_job(8, 8, 16, 0, 0, 512, 1, 40'h10_0000_0000, 40'h10_1000_0000, 40'h10_2000_0000);
        add_job(4, 4, 16, 0, 1, 64, 4, 40'h00_8000_0000, 40'h00_8010_0000, 40'h00_8020_0000);
      end
      11: begin
        add_job(4, 4, 16, 0, 0, 64, 4, 40'h10_0000_0000, 40'h10_1000_0000, 40'h10_2000_0000);
        add_job(4, 4, 16, 0, 0, 512, 4, 40'h00_8000_0000, 40'h00_8010_0000, 40'h00_8020_0000);
      end
      13: begin
        add_job(4, 4, 16, 0, 0, 64, 4, 40'h00_8000_0000, 40'h00_8010_0000, 40'h00_8020_0000);
        add_job(3, 3, 64, 0, 1, 37, 5, 40'h00_8000_0FD0, 40'h00_8011_0FE0, 40'h00_8021_0FF0);
      end
      12: begin
        // 16 groups of 255 vectors, with the store holding a slot until its y has left
        add_job(2, 8, 4, 0, 0, 4080, 255, 40'h10_0000_0000, 40'h10_1000_0000, 40'h10_2000_0000);
      end
      default: begin
        add_job(4, 4, 16, 0, 0, 64, 4, 40'h00_8000_0000, 40'h00_8010_0000, 40'h00_8020_0000);
        add_job(3, 3, 64, 0, 1, 37, 5, 40'h00_8000_0FD0, 40'h00_8011_0FE0, 40'h00_8021_0FF0);
        add_job(2, 2, 4, 0, 0, 8, 1, 40'h00_9000_0000, 40'h00_9010_0000, 40'h00_9020_0000, 1'b1);
        add_job(1, 1, 4, 1, 0, 5, 1, 40'h00_8000_2000, 40'h00_8012_0000, 40'h00_8022_0000);
        add_job(8, 8, 16, 0, 1, 20, 3, 40'h00_8000_3000, 40'h00_8013_0F00,
                40'h00_8023_0008 & ~40'hF);
        add_job(3, 4, 4, 1, 0, 33, 33, 40'h00_8000_8000, 40'h00_8014_0000, 40'h00_8024_0FF0);
      end
    endcase

    if (mode == 1) begin
      // SLVERR on the second matrix read of job 1
      err_lo = jobs[1].h_addr + 16;
      err_hi = jobs[1].h_addr + 32;
    end else if (mode == 7) begin
      // SLVERR inside the y region of job 5, and kills of random jobs below
      err_lo = jobs[5].y_addr + 32;
      err_hi = jobs[5].y_addr + 48;
    end else if (mode == 4) begin
      err_lo = jobs[0].o_addr + 256;
      err_hi = jobs[0].o_addr + 257;
    end else if (mode == 13) begin
      // SLVERR on the last burst of the last job, answered long after its data
      err_lo      = jobs[1].o_addr + out_bytes(jobs[1]) - 1;
      err_hi      = err_lo + 1;
      err_overlap = 1;
      err_b_hold  = 400;
    end else if (mode == 11) begin
      // SLVERR on the last beat of job 0's last burst
      err_lo = (err_y ? jobs[0].y_addr : jobs[0].h_addr) + 63 * 16;
      err_hi = err_lo + 16;
    end

    fork
      run_launches();
      run_chunks();
      if (mode == 7) begin
        repeat (3) begin
          automatic int victim;
          repeat ($urandom_range(400, 50)) @(posedge clk);
          victim = launched > 0 ? $urandom_range(launched - 1, 0) : 0;
          @(negedge clk);
          if (launched > 0 && retired.size() <= victim && !jobs[victim].bad) begin
            dead[victim]   = 1'b1;
            killed[victim] = 1'b1;
          end
        end
      end
      if (mode == 2) begin
        while (h_groups_sent[1] < 2) @(posedge clk);
        @(negedge clk);
        dead[1]   = 1'b1;
        killed[1] = 1'b1;
      end
      if (mode == 10) begin
        // Kill job 0 while y is parked ahead of its H
        while (!(u_dut.u_rbuf.stored_r[1] >= jsd_dma_pkg::LAND_PARK
            && u_dut.u_rbuf.held_r[1] >= jsd_dma_pkg::LAND_RESERVE) && cycle < MAX_CYCLES)
        @(posedge clk);
        check(h_groups_sent[0] < groups_of(jobs[0]), "job 0 sent all of its H before y parked");
        @(negedge clk);
        dead[0]   = 1'b1;
        killed[0] = 1'b1;
      end
    join

    while (retired.size() < jobs.size() && cycle < MAX_CYCLES) @(posedge clk);
    check(retired.size() == jobs.size(), $sformatf(
          "only %0d of %0d jobs retired", retired.size(), jobs.size()));
    repeat (50) @(posedge clk);
    check(reads_outstanding == 0 && writes_outstanding == 0, "AXI traffic left over");
    check(u_dut.u_rbuf.free_r == '1, $sformatf(
          "landing blocks not free at the end: mask 0x%06h", u_dut.u_rbuf.free_r));

    if (mode == 1) begin
      check(r_errors > 0, "no read error was injected");
      check(dead.exists(1) && dead.size() == 1, "exactly job 1 is reported");
    end
    if (mode == 4) check(dead.exists(0) && dead.size() == 1, "write error reported for job 0");
    if (mode == 10) check(dead.exists(0) && dead.size() == 1, "exactly job 0 is killed");
    if (mode == 13) begin
      check(w_err_seen.exists(1) && w_err_seen.size() == 1, "no write error was injected on job 1");
      check(w_err_gap >= err_b_hold, $sformatf(
            "error response %0d cycles after the last beat", w_err_gap));
      check(dead.exists(1) && dead.size() == 1, "exactly job 1 is reported");
    end
    if (mode == 11) begin
      check(r_errors > 0, "no read error was injected");
      check(err_next_in_flight, "job 1 had no read burst in flight at the error");
      check(dead.exists(0) && dead.size() == 1, "exactly job 0 is reported");
    end
    if (mode == 12) begin
      rate_x1000 = 1000 * id_beats[1] / (y_last_beat - y_first_beat);
      $display("y beats %0d in %0d cycles, %0d.%03d beats per cycle, at most %0d bursts in flight",
               id_beats[1], y_last_beat - y_first_beat, rate_x1000 / 1000, rate_x1000 % 1000,
               id_out_max[1]);
      check(rate_x1000 >= 800, "y read rate below 0.8 beat per cycle");
    end
    if (mode == 3 || mode == 8) begin
      rate_x1000 = 1000 * read_beats / (last_r - first_ar);
      $display("read beats %0d in %0d cycles, %0d.%03d beats per cycle", read_beats,
               last_r - first_ar, rate_x1000 / 1000, rate_x1000 % 1000);
      check(rate_x1000 >= 800, "read rate below 0.8 beat per cycle");
      $display("%0d of %0d read bursts have 16 beats", full_bursts, bursts);
      check(full_bursts * 10 >= bursts * 9, "fewer than 90% of the read bursts are full");
    end
    if (mode == 3 || mode == 8 || mode == 12) begin
      for (int id = 0; id < 2; id++) begin
        automatic longint avg_x10 = 10 * id_out_sum[id] / (last_r - first_ar);
        $display("%s reads: %0d beats, at most %0d bursts in flight, %0d.%0d on average",
                 id == 0 ? "H" : "y", id_beats[id], id_out_max[id], avg_x10 / 10, avg_x10 % 10);
      end
    end
    if (mode == 8) begin
      // Cover point of the landing buffer: the H stream alone fills every
      // outstanding burst once y has run ahead.
      check(id_out_max[0] >= 16, "the H stream never had 16 bursts in flight");
      check(rate_x1000 >= 900, "read rate below 0.9 beat per cycle");
    end

    if (failures == 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d of %0d checks", failures, checks);
    end
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > MAX_CYCLES + 1000) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d jobs retired", cycle, retired.size());
      $error("watchdog");
      $finish;
    end
  end

endmodule
