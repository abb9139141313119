`timescale 1ns / 1ps
// Unit test of jsd_sif with a stream source and sink and stubs of the registers, store, y path and reorder buffer.
module jsd_sif_tb
  import jsd_pkg::*;
#(
    parameter int MODE = 0,  // 0 mixed, 1 malformed, 2 abort, 3 rate, 4 reset, 5 staged kills
    parameter int JOBS = 40,
    parameter int READY_PERCENT = 75,
    parameter int VALID_PERCENT = 80,
    parameter int SLOTS = 6,  // matrix slots the stub store hands out
    parameter int MIN_RATE = 98,  // percent of one beat per cycle, rate mode
    parameter int MAX_CYCLES = 400000
);

  localparam int MODE_MIXED = 0;
  localparam int MODE_MALFORMED = 1;
  localparam int MODE_ABORT = 2;
  localparam int MODE_RATE = 3;
  localparam int MODE_RESET = 4;
  localparam int MODE_STAGED_KILL = 5;

  // RUN-TIME SETTINGS
  // A plusarg of the same name overrides each parameter below, so that the
  // coverage runs can share one build among the tests of this testbench.
  function automatic int plusarg_setting(input string name, input int value);
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  int mode = plusarg_setting("MODE", MODE);
  int ready_percent = plusarg_setting("READY_PERCENT", READY_PERCENT);
  int valid_percent = plusarg_setting("VALID_PERCENT", VALID_PERCENT);
  int slots = plusarg_setting("SLOTS", SLOTS);
  bit full_rate = plusarg_setting("MODE", MODE) == MODE_RATE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic port_rst_n = 1'b1;  // gates the stream ports, see the mid-traffic reset

  always #1.389 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic        [RING_DEPTH-1:0] killed = '0;
  logic                         launch_valid = 1'b0;
  logic                         launch_ready;
  jsd_launch_t                  launch = '0;
  logic                         s_tvalid = 1'b0;
  logic                         s_tready;
  logic                         unit_s_tready;
  logic        [          63:0] s_tdata = '0;
  logic        [          17:0] s_tuser = '0;
  logic                         s_tlast = 1'b0;
  logic                         m_tvalid;
  logic                         unit_m_tvalid;
  logic                         m_tready = 1'b0;
  logic        [          63:0] m_tdata;
  logic        [           7:0] m_tkeep;
  logic        [           5:0] m_tuser;
  logic                         m_tlast;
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

  jsd_sif u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_killed       (killed),
      .i_launch_valid (launch_valid),
      .o_launch_ready (launch_ready),
      .i_launch       (launch),
      .i_s_axis_tvalid(s_tvalid && port_rst_n),
      .o_s_axis_tready(unit_s_tready),
      .i_s_axis_tdata (s_tdata),
      .i_s_axis_tuser (s_tuser),
      .i_s_axis_tlast (s_tlast),
      .o_m_axis_tvalid(unit_m_tvalid),
      .i_m_axis_tready(m_tready && port_rst_n),
      .o_m_axis_tdata (m_tdata),
      .o_m_axis_tkeep (m_tkeep),
      .o_m_axis_tuser (m_tuser),
      .o_m_axis_tlast (m_tlast),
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

  // The block's top gates its stream ports with the reset input, one edge
  // before the reset copy of the unit falls, and the mid-traffic reset of
  // the reset mode does the same.
  assign s_tready = unit_s_tready && port_rst_n;
  assign m_tvalid = unit_m_tvalid && port_rst_n;

  // CHECKING
  int unsigned failures = 0;
  int unsigned checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Test data is a hash of its place, so expected values need no storage.
  function automatic logic [31:0] mix(input int unsigned a, input int unsigned b,
                                      input int unsigned c, input int unsigned d);
    logic [31:0] h;
    h = 32'h9E37_79B9 ^ a;
    h = (h ^ (h >> 15)) * 32'h85EB_CA6B + b;
    h = (h ^ (h >> 13)) * 32'hC2B2_AE35 + c;
    h = (h ^ (h >> 16)) * 32'h27D4_EB2F + d;
    return h ^ (h >> 15);
  endfunction

  // JOBS
  localparam int KIND_NONE = 0;
  localparam int KIND_MISSING = 1;
  localparam int KIND_WRONG_KIND = 2;
  localparam int KIND_WRONG_SC = 3;
  localparam int KIND_EARLY_LAST = 4;
  localparam int KIND_LATE_LAST = 5;
  localparam int KIND_COUNT = 6;

  localparam int KILL_NONE_AT = 0;
  localparam int KILL_BEFORE_LAUNCH = 1;
  localparam int KILL_MID_INPUT = 2;
  localparam int KILL_MID_OUTPUT = 3;
  localparam int KILL_AFTER_INPUT = 4;
  localparam int KILL_ON_REQUEST = 5;

  typedef struct {
    bit          bad;
    int          nt;
    int          nr;
    int          qam[8];
    bit          hard;
    bit          per_sc;
    int          nsc;
    int          reuse;
    logic [15:0] sigma;
    int          rec_bytes;
    int          malform;    // KIND_*
    int          kill_mode;  // KILL_*
    int          kill_beat;  // input beat or output beat that triggers the kill
  } job_t;

  int phase = 0;  // a reset starts a new phase, with job numbers from 0
  job_t jobs[$];

  function automatic int ring_of(input int serial);
    return serial % RING_DEPTH;
  endfunction

  function automatic int groups_of(input job_t j);
    return (j.nsc + j.reuse - 1) / j.reuse;
  endfunction

  function automatic logic [31:0] h_word(input int serial, input int group, input int w);
    return mix(phase, serial, group, w);
  endfunction

  function automatic logic [31:0] y_word(input int serial, input int sc, input int a);
    return mix(phase + 100, serial, sc, a);
  endfunction

  function automatic logic [15:0] sc_sigma(input int serial, input int sc);
    return 16'(mix(phase + 200, serial, sc, 0));
  endfunction

  function automatic logic [7:0] rec_byte(input int serial, input int sc, input int k);
    return 8'(mix(phase + 300, serial, sc, k));
  endfunction

  function automatic int qam_bits(input int code);
    return 2 * code;
  endfunction

  function automatic job_t random_job();
    job_t j;
    j.bad = 1'b0;
    j.nt = $urandom_range(1, 8);
    j.nr = $urandom_range(j.nt, 8);
    for (int s = 0; s < 8; s++) begin
      j.qam[s] = s < j.nt ? $urandom_range(1, 6) : 0;
    end
    j.hard = chance(30);
    j.per_sc = chance(40);
    j.nsc = chance(20) ? 1 : $urandom_range(1, 40);
    j.reuse = chance(20) ? 1 : $urandom_range(1, 10);
    j.sigma = 16'($urandom);
    j.malform = KIND_NONE;
    j.kill_mode = KILL_NONE_AT;
    j.kill_beat = 0;
    return j;
  endfunction

  function automatic job_t fixed_job(input int nt, input int nr, input int code, input bit hard,
                                     input bit per_sc, input int nsc, input int reuse);
    job_t j;
    j = random_job();
    j.nt = nt;
    j.nr = nr;
    for (int s = 0; s < 8; s++) begin
      j.qam[s] = s < nt ? code : 0;
    end
    j.hard = hard;
    j.per_sc = per_sc;
    j.nsc = nsc;
    j.reuse = reuse;
    return j;
  endfunction

  function automatic int record_bytes(input job_t j);
    int bytes;
    if (j.hard) begin
      return 4 + 4 * ((j.nt + 1) / 2);
    end
    bytes = 0;
    for (int s = 0; s < j.nt; s++) begin
      bytes += qam_bits(j.qam[s]);
    end
    return bytes;
  endfunction

  // INPUT BEATS
  typedef struct {
    int          serial;
    logic [63:0] data;
    logic [17:0] user;
    logic        last;
  } beat_t;

  beat_t src_q[$];  // every job's input in launch order
  int input_beats[int];  // beats of each job as sent

  function automatic beat_t make_beat(input int serial, input int kind, input int sc,
                                      input logic [31:0] w0, input logic [31:0] w1);
    beat_t b;
    b.serial = serial;
    b.data = {w1, w0};
    b.user = {2'(kind), 16'(sc)};
    b.last = 1'b0;
    return b;
  endfunction

  // Unused words of a record's last beat carry junk, which must be ignored.
  function automatic void add_input(input int serial);
    job_t  j;
    beat_t beats[$];
    beat_t b;
    int    m;
    int    pos;
    j = jobs[serial];
    if (j.bad) begin
      input_beats[serial] = 0;
      return;
    end
    m = j.nr * j.nt;
    for (int g = 0; g < groups_of(j); g++) begin
      for (int w = 0; w < m; w += 2) begin
        beats.push_back(make_beat(serial, KIND_H, g * j.reuse, h_word(serial, g, w),
                                  w + 1 < m ? h_word(serial, g, w + 1) : $urandom));
      end
      for (int sc = g * j.reuse; sc < j.nsc && sc < (g + 1) * j.reuse; sc++) begin
        for (int a = 0; a < j.nr; a += 2) begin
          beats.push_back(make_beat(serial, KIND_Y, sc, y_word(serial, sc, a),
                                    a + 1 < j.nr ? y_word(serial, sc, a + 1) : $urandom));
        end
        if (j.per_sc) begin
          beats.push_back(make_beat(serial, KIND_SIGMA, sc, {16'($urandom), sc_sigma(serial, sc)
                                    }, $urandom));
        end
      end
    end
    beats[beats.size()-1].last = 1'b1;

    // Faults of the record checks
    pos = beats.size() > 1 ? $urandom_range(0, beats.size() - 2) : 0;
    case (j.malform)
      KIND_MISSING: begin
        if (beats.size() > 1) beats.delete(pos);
      end
      KIND_WRONG_KIND: begin
        beats[pos].user[17:16] = beats[pos].user[17:16] + 2'($urandom_range(1, 3));
      end
      KIND_WRONG_SC: begin
        beats[pos].user[15:0] = beats[pos].user[15:0] ^ (16'd1 << $urandom_range(0, 15));
      end
      KIND_EARLY_LAST: begin
        beats[pos].last = 1'b1;
        while (beats.size() > pos + 1) void'(beats.pop_back());
      end
      KIND_LATE_LAST: begin
        beats[beats.size()-1].last = 1'b0;
        for (int extra = $urandom_range(1, 3); extra > 0; extra--) begin
          b = make_beat(serial, $urandom_range(0, 3), $urandom, $urandom, $urandom);
          beats.push_back(b);
        end
        beats[beats.size()-1].last = 1'b1;
      end
      default: ;
    endcase

    input_beats[serial] = beats.size();
    foreach (beats[k]) src_q.push_back(beats[k]);
  endfunction

  // A single-beat job whose one beat is also its last cannot take every fault.
  function automatic void pick_fault(inout job_t j, input int kind);
    j.malform = kind;
    if (kind == KIND_MISSING || kind == KIND_EARLY_LAST) begin
      if (j.nr * j.nt <= 2 && j.nsc == 1 && !j.per_sc) begin
        j.nsc = 3;
      end
    end
  endfunction

  // STAGED KILL JOBS
  // Each killed job is killed by the directed sequence, with the output held:
  // 0 with its first beat waiting and the next data beat staged, 1 with its
  // first beat waiting and its tlast beat staged, 3 behind the waiting tlast
  // beat of job 2, and 4 with its own tlast beat waiting.
  localparam int STAGED_KILL_JOBS = 6;

  function automatic job_t staged_kill_job(input int n);
    job_t j;
    case (n)
      0: j = fixed_job(2, 2, 2, 1'b0, 1'b0, 24, 2);
      1: j = fixed_job(4, 4, 2, 1'b0, 1'b0, 1, 1);
      2, 4: j = fixed_job(1, 1, 1, 1'b1, 1'b0, 1, 1);
      3: j = fixed_job(2, 2, 2, 1'b0, 1'b0, 6, 2);
      default: j = fixed_job(2, 2, 2, 1'b0, 1'b0, 5, 1);
    endcase
    j.bad = 1'b0;
    if (n != 2 && n != 5) j.kill_mode = KILL_ON_REQUEST;
    return j;
  endfunction

  // JOB LIST
  task automatic build_jobs(input int count);
    job_t j;
    jobs.delete();
    src_q.delete();
    input_beats.delete();
    for (int n = 0; n < count; n++) begin
      case (mode)
        MODE_RATE: begin
          if (n == 0) j = fixed_job(4, 4, 2, 1'b0, 1'b0, 256, 4);
          else if (n == 1) j = fixed_job(2, 2, 3, 1'b1, 1'b1, 256, 8);
          else j = fixed_job(1, 1, 4, 1'b0, 1'b0, 128, 1);
        end
        MODE_MALFORMED: begin
          j = random_job();
          if (n % 2 == 1) pick_fault(j, 1 + (n / 2) % (KIND_COUNT - 1));
        end
        MODE_ABORT: begin
          j = random_job();
          j.nsc = $urandom_range(4, 40);
          j.kill_mode = n % 5;
          j.kill_beat = $urandom_range(0, 6);
        end
        MODE_STAGED_KILL: begin
          j = staged_kill_job(n);
        end
        default: begin
          j = random_job();
          j.bad = chance(10);
        end
      endcase
      j.rec_bytes = record_bytes(j);
      jobs.push_back(j);
    end
    foreach (jobs[k]) add_input(k);
  endtask

  // RESET AND TEST STATE
  // Every job of a phase gets its ring entry from 0, since the stub
  // registers restart at reset.
  int launched;
  int retired;
  int serial_of_ring[RING_DEPTH];
  bit killed_job[int];
  bit kill_request[int];  // kills of the directed sequence
  int kill_seen_at[int];  // cycle in which the sink side first sampled the killed bit
  int beats_out[int];  // beats of each job taken, null beats included
  bit bus_err_seen[int];
  int slot_job[int];  // serial of each granted slot, -1 when free
  int slot_group[int];
  int slot_words[int];
  bit slot_complete[int];
  int slot_refs[int];
  int alloc_groups[int];
  int group_slot[int][int];
  int h_next_group[int];
  bit h_eoj_seen[int];
  int y_next_sc[int];
  bit y_eoj_seen[int];
  int out_bytes_seen[int];
  bit out_closed[int];
  bit out_null_close[int];
  int in_taken[int];
  int out_serial;  // job whose packet the sink expects next
  int rob_serial;
  int rob_sc;
  int rob_chunk;

  task automatic clear_state();
    launched = 0;
    retired = 0;
    foreach (serial_of_ring[e]) serial_of_ring[e] = -1;
    killed_job.delete();
    kill_request.delete();
    kill_seen_at.delete();
    beats_out.delete();
    bus_err_seen.delete();
    for (int s = 0; s < slots; s++) begin
      slot_job[s] = -1;
      slot_refs[s] = 0;
    end
    alloc_groups.delete();
    group_slot.delete();
    h_next_group.delete();
    h_eoj_seen.delete();
    y_next_sc.delete();
    y_eoj_seen.delete();
    out_bytes_seen.delete();
    out_closed.delete();
    out_null_close.delete();
    in_taken.delete();
    out_serial = 0;
    rob_serial = 0;
    rob_sc = 0;
    rob_chunk = 0;
  endtask

  // REGISTER STUB
  // Launches jobs in ring order, keeps the killed bits and takes retirements.
  logic [RING_DEPTH-1:0] killed_nxt;

  always @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
      killed <= '0;
    end else begin
      killed_nxt = killed;

      if (launch_valid && launch_ready) begin
        launched++;
      end
      if (launch_valid && !launch_ready) begin
        // held
      end else if (launched < jobs.size() && (launched - retired) < RING_DEPTH
                   && (full_rate || chance(60))) begin
        job_t j;
        j = jobs[launched];
        launch_valid <= 1'b1;
        launch <= '0;
        launch.job <= JOB_W'(ring_of(launched));
        launch.bad <= j.bad;
        launch.params.nt <= NT_W'(j.nt);
        launch.params.nr <= NT_W'(j.nr);
        for (int s = 0; s < 8; s++) launch.params.qam[s] <= QAM_W'(j.qam[s]);
        launch.params.out_hard <= j.hard;
        launch.params.sigma_per_sc <= j.per_sc;
        launch.params.clip <= 7'd12;
        launch.params.budget <= 11'd32;
        launch.params.sigma2inv <= j.sigma;
        launch.params.nsc <= 16'(j.nsc);
        launch.params.reuse <= 8'(j.reuse);
        launch.h_addr <= 40'($urandom);
        serial_of_ring[ring_of(launched)] = launched;
      end else begin
        launch_valid <= 1'b0;
      end

      // Bus errors kill their jobs, as the registers do
      if (bus_err_valid) begin
        automatic int s = serial_of_ring[bus_err_job];
        check(s >= 0 && jobs[s].malform != KIND_NONE, $sformatf(
              "bus error for job %0d, which had no malformed record", s));
        check(!bus_err_seen.exists(s), $sformatf("second bus error for job %0d", s));
        bus_err_seen[s] = 1'b1;
        if (!killed_job.exists(s)) begin
          killed_job[s] = 1'b1;
          killed_nxt[bus_err_job] = 1'b1;
        end
      end

      // Aborts, timed by the job's own traffic
      for (int s = retired; s < jobs.size() && s < retired + RING_DEPTH; s++) begin
        automatic bit hit = 1'b0;
        case (jobs[s].kill_mode)
          KILL_BEFORE_LAUNCH: hit = s >= launched;
          KILL_MID_INPUT:
          hit = in_taken.exists(s) && in_taken[s] >= jobs[s].kill_beat
              && in_taken[s] < input_beats[s];
          KILL_MID_OUTPUT:
          hit = out_bytes_seen.exists(s) && out_bytes_seen[s] > 0 && !out_closed.exists(s);
          KILL_AFTER_INPUT: hit = in_taken.exists(s) && in_taken[s] == input_beats[s];
          KILL_ON_REQUEST: hit = kill_request.exists(s);
          default: hit = 1'b0;
        endcase
        if (hit && !killed_job.exists(s) && !(s < launched && serial_of_ring[ring_of(s)] != s)) begin
          killed_job[s] = 1'b1;
          killed_nxt[ring_of(s)] = 1'b1;
        end
      end

      if (retire_valid) begin
        automatic int s = serial_of_ring[retire_job];
        check(retire_job == JOB_W'(ring_of(retired)), $sformatf(
              "job %0d retired, expected ring entry %0d", retire_job, ring_of(retired)));
        if (s >= 0) begin
          check_retired(s);
        end
        killed_nxt[retire_job] = 1'b0;
        retired++;
      end
      killed <= killed_nxt;
    end
  end

  // A job retires once its packet is closed, or with no packet at all.
  function automatic void check_retired(input int s);
    job_t j;
    j = jobs[s];
    check(h_eoj_seen.exists(s) && y_eoj_seen.exists(s), $sformatf(
          "job %0d retired before both end markers", s));
    if (j.bad) begin
      check(!out_bytes_seen.exists(s), $sformatf("bad job %0d sent output", s));
    end else if (!killed_job.exists(s)) begin
      check(out_closed.exists(s) && out_bytes_seen[s] == j.nsc * j.rec_bytes, $sformatf(
            "job %0d retired with %0d of %0d output bytes", s,
            out_bytes_seen.exists(s) ? out_bytes_seen[s] : 0, j.nsc * j.rec_bytes));
      check(j.malform == KIND_NONE, $sformatf("malformed job %0d was not killed", s));
    end else begin
      check(!out_bytes_seen.exists(s) || out_closed.exists(s), $sformatf(
            "killed job %0d retired with its packet open", s));
    end
  endfunction

  // STREAM SOURCE
  int src_index;
  int rate_first_in;
  int rate_last_in;
  int rate_in_beats;

  always @(posedge clk) begin
    if (s_tvalid && s_tready && rst_n) begin
      automatic beat_t b = src_q[src_index];
      in_taken[b.serial] = in_taken.exists(b.serial) ? in_taken[b.serial] + 1 : 1;
      if (b.serial == 0) begin
        if (rate_in_beats == 0) rate_first_in = cycle;
        rate_last_in = cycle;
        rate_in_beats++;
      end
      src_index++;
    end
    if (s_tvalid && !(s_tready && rst_n)) begin
      // held
    end else if (src_index < src_q.size() && (full_rate || chance(valid_percent))) begin
      s_tvalid <= 1'b1;
      s_tdata  <= src_q[src_index].data;
      s_tuser  <= src_q[src_index].user;
      s_tlast  <= src_q[src_index].last;
    end else begin
      s_tvalid <= 1'b0;
      s_tdata  <= 'x;
      s_tuser  <= 'x;
      s_tlast  <= 1'bx;
    end
  end

  // STORE STUB, SLOT ALLOCATION
  function automatic int free_slot();
    for (int s = 0; s < slots; s++) begin
      if (slot_job[s] < 0) return s;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready <= 1'b0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        automatic int s = serial_of_ring[alloc.job];
        automatic int g = alloc_groups.exists(s) ? alloc_groups[s] : 0;
        automatic job_t j = jobs[s];
        automatic int left = j.nsc - g * j.reuse;
        check(!j.bad && g < groups_of(j), $sformatf("allocation %0d of job %0d is one too many", g,
                                                    s));
        check(alloc.nt == NT_W'(j.nt) && alloc.nr == NT_W'(j.nr), $sformatf(
              "allocation of job %0d has the wrong size", s));
        check(alloc.nvec == REUSE_W'(left < j.reuse ? left : j.reuse), $sformatf(
              "allocation %0d of job %0d has %0d vectors", g, s, alloc.nvec));
        check(slot_job[alloc_slot] < 0, "slot granted twice");
        slot_job[alloc_slot] = s;
        slot_group[alloc_slot] = g;
        slot_words[alloc_slot] = 0;
        slot_complete[alloc_slot] = 1'b0;
        slot_refs[alloc_slot] = alloc.nvec;
        group_slot[s][g] = alloc_slot;
        alloc_groups[s] = g + 1;
      end
      begin
        automatic int f = free_slot();
        alloc_ready <= f >= 0 && (full_rate || chance(ready_percent));
        alloc_slot <= f >= 0 ? SLOT_W'(f) : '0;
      end
    end
  end

  // The stub grants from its pool only, so a slot freed this cycle waits one.
  function automatic void free_slots_of(input int serial);
    for (int s = 0; s < slots; s++) begin
      if (slot_job[s] == serial) slot_job[s] = -1;
    end
  endfunction

  // STORE STUB, H BEATS
  always @(posedge clk) begin
    if (!rst_n) begin
      hbeat_ready <= 1'b0;
    end else begin
      if (hbeat_valid && hbeat_ready) begin
        automatic int s = serial_of_ring[hbeat.job];
        check(s >= 0, "H beat of a job that was not launched");
        if (hbeat.eoj) begin
          automatic int groups = groups_of(jobs[s]);
          check(!h_eoj_seen.exists(s), $sformatf("second H end marker of job %0d", s));
          if (!killed_job.exists(s) && !jobs[s].bad && jobs[s].malform == KIND_NONE) begin
            check(h_next_group.exists(s) && h_next_group[s] == groups, $sformatf(
                  "job %0d ended its H after %0d of %0d matrices", s,
                  h_next_group.exists(s) ? h_next_group[s] : 0, groups));
          end
          h_eoj_seen[s] = 1'b1;
        end else begin
          automatic int slot = hbeat.slot;
          automatic job_t j = jobs[s];
          automatic int m = j.nr * j.nt;
          automatic int g = slot_group[slot];
          check(slot_job[slot] == s, $sformatf("H beat of job %0d in slot %0d, not its own", s,
                                               slot));
          check(!h_eoj_seen.exists(s), $sformatf("H beat of job %0d after its end marker", s));
          check(g == (h_next_group.exists(s) ? h_next_group[s] : 0), $sformatf(
                "H of job %0d group %0d out of order", s, g));
          // A missing beat shifts the words behind it until the record check trips
          for (int w = 0; w < 4 && j.malform != KIND_MISSING; w++) begin
            automatic int index = slot_words[slot] + w;
            automatic logic [31:0] want = index < m ? h_word(s, g, index) : '0;
            check(hbeat.data[w] == want, $sformatf(
                  "job %0d group %0d H word %0d is %h, expected %h", s, g, index, hbeat.data[w],
                  want));
          end
          slot_words[slot] += 4;
          check(hbeat.last == (slot_words[slot] >= m), $sformatf(
                "job %0d group %0d last flag wrong at word %0d", s, g, slot_words[slot]));
          if (hbeat.last) begin
            slot_complete[slot] = 1'b1;
            h_next_group[s] = g + 1;
          end
        end
      end
      hbeat_ready <= full_rate || chance(ready_percent);
    end
  end

  // Y PATH STUB
  always @(posedge clk) begin
    if (!rst_n) begin
      yrec_ready <= 1'b0;
    end else begin
      if (yrec_valid && yrec_ready) begin
        automatic int s = serial_of_ring[yrec.job];
        automatic job_t j = jobs[s];
        check(s >= 0, "y record of a job that was not launched");
        check(yrec.nr == NT_W'(j.nr) && yrec.vp.nt == NT_W'(j.nt)
              && yrec.vp.out_hard == j.hard, $sformatf("y record of job %0d has wrong parameters",
                                                        s));
        if (yrec.eoj) begin
          check(h_eoj_seen.exists(s), $sformatf("y end marker of job %0d before its H end", s));
          check(!y_eoj_seen.exists(s), $sformatf("second y end marker of job %0d", s));
          check(yrec.bad == j.bad, $sformatf("y end marker of job %0d has bad %0b", s, yrec.bad));
          if (!killed_job.exists(s) && !j.bad && j.malform == KIND_NONE) begin
            check(y_next_sc.exists(s) && y_next_sc[s] == j.nsc, $sformatf(
                  "job %0d ended its y records after %0d of %0d", s,
                  y_next_sc.exists(s) ? y_next_sc[s] : 0, j.nsc));
          end
          y_eoj_seen[s] = 1'b1;
          free_slots_of(s);
        end else begin
          automatic int sc = y_next_sc.exists(s) ? y_next_sc[s] : 0;
          automatic int g = sc / j.reuse;
          automatic int slot;
          check(!j.bad && yrec.sc == NSC_W'(sc), $sformatf(
                "job %0d y record for subcarrier %0d, expected %0d", s, yrec.sc, sc));
          check(group_slot.exists(s) && group_slot[s].exists(g), $sformatf(
                "job %0d y record %0d has no slot", s, sc));
          slot = group_slot[s][g];
          check(yrec.slot == SLOT_W'(slot), $sformatf("job %0d y record %0d in slot %0d, not %0d",
                                                      s, sc, yrec.slot, slot));
          check(slot_complete[slot] && slot_job[slot] == s, $sformatf(
                "job %0d y record %0d ahead of its matrix", s, sc));
          check(yrec.group_last == (sc == j.nsc - 1 || sc % j.reuse == j.reuse - 1), $sformatf(
                "job %0d y record %0d group_last %0b", s, sc, yrec.group_last));
          for (int a = 0; a < NR_MAX; a++) begin
            automatic logic [31:0] want = a < j.nr ? y_word(s, sc, a) : '0;
            check(yrec.y[a] == want, $sformatf("job %0d y record %0d word %0d is %h, expected %h",
                                               s, sc, a, yrec.y[a], want));
          end
          check(yrec.sigma2inv == (j.per_sc ? sc_sigma(s, sc) : j.sigma), $sformatf(
                "job %0d y record %0d 1/sigma^2 %h", s, sc, yrec.sigma2inv));
          y_next_sc[s] = sc + 1;
          slot_refs[slot]--;
          if (slot_refs[slot] == 0) slot_job[slot] = -1;
        end
      end
      yrec_ready <= full_rate || chance(ready_percent);
    end
  end

  // REORDER BUFFER STUB
  // Records follow their y records in the other modes. In the rate mode they
  // are sent at once, so that the egress alone sets the pace.
  function automatic bit record_ready(input int s, input int sc);
    if (full_rate) return !jobs[s].bad && sc < jobs[s].nsc && s < launched;
    return y_next_sc.exists(s) && y_next_sc[s] > sc;
  endfunction

  function automatic jsd_chunk_t next_chunk(output bit valid);
    jsd_chunk_t c;
    job_t j;
    int s;
    c = '0;
    valid = 1'b0;
    s = rob_serial;
    if (s >= jobs.size() || s >= launched) return c;
    j = jobs[s];
    c.job = JOB_W'(ring_of(s));
    if (record_ready(s, rob_sc)) begin
      int start;
      start = rob_chunk * CHUNK_BYTES;
      c.nbytes = 5'(j.rec_bytes - start < CHUNK_BYTES ? j.rec_bytes - start : CHUNK_BYTES);
      c.vec_last = start + CHUNK_BYTES >= j.rec_bytes;
      for (int k = 0; k < CHUNK_BYTES; k++) begin
        c.data[k] = k < int'(c.nbytes) ? rec_byte(s, rob_sc, start + k) : 8'($urandom);
      end
      valid = 1'b1;
    end else if (y_eoj_seen.exists(s) && (rob_sc >= jobs[s].nsc || !record_ready(s, rob_sc))
                 && (!full_rate || rob_sc >= jobs[s].nsc || j.bad)) begin
      c.eoj = 1'b1;
      c.killed = killed_job.exists(s);
      c.bad = j.bad;
      valid = 1'b1;
    end
    return c;
  endfunction

  int rate_first_out;
  int rate_last_out;
  int rate_out_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else begin
      if (chunk_valid && chunk_ready) begin
        if (chunk.eoj) begin
          rob_serial++;
          rob_sc = 0;
          rob_chunk = 0;
        end else if (chunk.vec_last) begin
          rob_sc++;
          rob_chunk = 0;
        end else begin
          rob_chunk++;
        end
      end
      if (!(chunk_valid && !chunk_ready)) begin
        automatic bit valid;
        automatic jsd_chunk_t c;
        c = next_chunk(valid);
        // A record whose job is killed before its first chunk is dropped
        while (valid && !c.eoj && rob_chunk == 0 && killed_job.exists(rob_serial)) begin
          rob_sc++;
          c = next_chunk(valid);
        end
        if (valid && (full_rate || chance(valid_percent))) begin
          chunk_valid <= 1'b1;
          chunk <= c;
        end else begin
          chunk_valid <= 1'b0;
        end
      end
    end
  end

  // STREAM SINK
  // While step_packets is set, the sink holds its ready low after every
  // tlast beat until the directed sequence clears sink_hold.
  int null_closes = 0;
  int killed_silent = 0;
  bit sink_hold = 1'b0;
  bit step_packets = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_tready <= 1'b0;
    end else begin
      if (m_tvalid && m_tready) begin
        automatic int s;
        // Jobs that send nothing are passed over
        while (out_serial < jobs.size() && (jobs[out_serial].bad || (killed_job.exists(out_serial)
               && !out_bytes_seen.exists(out_serial) && m_tuser != JOB_W'(ring_of(out_serial)))))
        begin
          out_serial++;
        end
        s = out_serial;
        check(s < jobs.size() && m_tuser == JOB_W'(ring_of(s)), $sformatf(
              "output beat of ring entry %0d, expected job %0d", m_tuser, s));
        if (s < jobs.size()) begin
          automatic int seen = out_bytes_seen.exists(s) ? out_bytes_seen[s] : 0;
          automatic int total = jobs[s].nsc * jobs[s].rec_bytes;
          automatic int kept = 0;
          for (int b = 0; b < 8; b++) begin
            if (m_tkeep[b]) begin
              automatic int index = seen + b;
              automatic int sc = index / jobs[s].rec_bytes;
              automatic logic [7:0] want = rec_byte(s, sc, index % jobs[s].rec_bytes);
              check(index < total && m_tdata[8*b+:8] == want, $sformatf(
                    "job %0d output byte %0d is %h, expected %h", s, index, m_tdata[8*b+:8], want));
              kept++;
            end else begin
              check(m_tdata[8*b+:8] == 8'h00, $sformatf("job %0d null byte not zero", s));
            end
          end
          check(m_tkeep == 8'hFF || m_tlast, $sformatf("job %0d partial beat without tlast", s));
          check((m_tkeep & (m_tkeep + 8'd1)) == 8'h00, $sformatf(
                "job %0d tkeep %b is not low bytes", s, m_tkeep));
          out_bytes_seen[s] = seen + kept;
          beats_out[s] = beats_out.exists(s) ? beats_out[s] + 1 : 1;
          if (m_tkeep == 8'h00) begin
            check(m_tlast && seen > 0 && killed_job.exists(s), $sformatf(
                  "empty beat of job %0d that is not a kill close", s));
            out_null_close[s] = 1'b1;
            null_closes++;
          end else if (m_tlast) begin
            check(seen + kept == total, $sformatf("job %0d tlast after %0d of %0d bytes", s,
                                                  seen + kept, total));
          end
          if (m_tlast) begin
            out_closed[s] = 1'b1;
            out_serial++;
            if (step_packets) sink_hold = 1'b1;
          end
          if (s == 0) begin
            if (rate_out_beats == 0) rate_first_out = cycle;
            rate_last_out = cycle;
            rate_out_beats++;
          end
        end
      end
      m_tready <= !sink_hold && (full_rate || chance(ready_percent));
    end
  end

  // KILLED OUTPUT
  // The killed bits reach the egress through one register, so a beat first
  // presented in the cycle after a kill is sampled may still carry data. From
  // the next cycle on, a newly presented beat of the job is the null beat.
  bit out_held = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_held = 1'b0;
    end else begin
      for (int e = 0; e < RING_DEPTH; e++) begin
        automatic int s = serial_of_ring[e];
        if (killed[e] && s >= 0 && !kill_seen_at.exists(s)) kill_seen_at[s] = cycle;
      end
      if (m_tvalid && !out_held) begin
        automatic int s = serial_of_ring[m_tuser];
        if (s >= 0 && kill_seen_at.exists(s) && cycle >= kill_seen_at[s] + 2) begin
          check(m_tkeep == 8'h00 && m_tlast, $sformatf(
                "data beat of job %0d first presented %0d cycles after its kill was seen", s,
                cycle - kill_seen_at[s]));
        end
      end
      out_held = m_tvalid && !m_tready;
    end
  end

  // RESET CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!s_tready && !m_tvalid && !alloc_valid && !hbeat_valid && !yrec_valid && !chunk_ready
            && !retire_valid && !bus_err_valid && !launch_ready, "a port is active in reset");
    end
  end

  // PORT RESET
  // Once armed, the ports go into reset at the edge after one that saw an
  // input beat wait.
  bit port_reset_armed = 1'b0;

  always @(posedge clk) begin
    if (port_reset_armed && s_tvalid && !s_tready) begin
      port_rst_n <= 1'b0;
      port_reset_armed = 1'b0;
    end
  end

  // RUN
  task automatic reset_for(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic start_phase(input int count);
    build_jobs(count);
    clear_state();
    src_index = 0;
    rate_in_beats = 0;
    rate_out_beats = 0;
  endtask

  task automatic wait_done(input int limit);
    int start;
    start = cycle;
    while (retired < jobs.size()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        check(1'b0, $sformatf("watchdog: %0d of %0d jobs retired after %0d cycles", retired,
                              jobs.size(), limit));
        return;
      end
    end
    repeat (20) @(posedge clk);
    check(src_index == src_q.size(), $sformatf("%0d of %0d input beats taken", src_index,
                                               src_q.size()));
    for (int s = 0; s < jobs.size(); s++) begin
      if (jobs[s].malform != KIND_NONE && jobs[s].kill_mode == KILL_NONE_AT) begin
        check(bus_err_seen.exists(s), $sformatf("malformed job %0d (fault %0d) gave no bus error",
                                                s, jobs[s].malform));
      end
      if (killed_job.exists(s) && !out_bytes_seen.exists(s)) killed_silent++;
    end
  endtask

  // DIRECTED KILLS
  task automatic wait_presented(input int serial);
    int start;
    start = cycle;
    while (!(m_tvalid && m_tuser == JOB_W'(ring_of(serial)))) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        check(1'b0, $sformatf("watchdog: no beat of job %0d presented", serial));
        return;
      end
    end
  endtask

  // The egress gets 16 cycles to stage what it can behind the waiting beat.
  task automatic kill_held(input int serial, input int retire_count);
    int start;
    repeat (16) @(posedge clk);
    check(m_tvalid && !m_tready, $sformatf("no beat waits when job %0d is killed", serial));
    kill_request[serial] = 1'b1;
    repeat (4) @(posedge clk);
    sink_hold = 1'b0;
    start = cycle;
    while (retired < retire_count) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        check(1'b0, $sformatf("watchdog: %0d of %0d jobs retired", retired, retire_count));
        return;
      end
    end
  endtask

  task automatic staged_kills();
    wait_presented(0);
    kill_held(0, 1);
    wait_presented(1);
    kill_held(1, 2);
    wait_presented(2);
    kill_held(3, 4);
    wait_presented(4);
    kill_held(4, 5);
    step_packets = 1'b0;
    sink_hold = 1'b0;
  endtask

  // Waiting beat and null beat for jobs 0 and 1, whole packets of jobs 2
  // and 4 with no null beat, and nothing of job 3
  function automatic void check_staged_kills();
    for (int s = 0; s < 2; s++) begin
      check(beats_out.exists(s) && beats_out[s] == 2 && out_null_close.exists(s), $sformatf(
            "job %0d sent %0d beats, expected its waiting beat and the null beat", s,
            beats_out.exists(s) ? beats_out[s] : 0));
    end
    for (int s = 2; s <= 4; s += 2) begin
      check(beats_out.exists(s) && beats_out[s] == 1 && out_closed.exists(s)
            && !out_null_close.exists(s), $sformatf(
            "job %0d sent %0d beats, expected its one tlast beat", s,
            beats_out.exists(s) ? beats_out[s] : 0));
    end
    check(!beats_out.exists(3), "job 3, killed before its first beat, sent a beat");
    check(beats_out.exists(5) && beats_out[5] == 5 && !killed_job.exists(5), $sformatf(
          "job 5 sent %0d of 5 beats", beats_out.exists(5) ? beats_out[5] : 0));
  endfunction

  initial begin
    // Reset alone, with traffic offered on both sides
    phase = 0;
    start_phase(mode == MODE_RATE ? 3 : mode == MODE_STAGED_KILL ? STAGED_KILL_JOBS : JOBS);
    if (mode == MODE_STAGED_KILL) begin
      sink_hold = 1'b1;
      step_packets = 1'b1;
    end
    rst_n = 1'b0;
    repeat (mode == MODE_RESET ? 30 : 5) @(posedge clk);
    rst_n <= 1'b1;

    if (mode == MODE_RESET) begin
      // Reset in mid-traffic on both streams
      while (!(src_index > src_q.size() / 3 && out_bytes_seen.size() > 2)) begin
        @(posedge clk);
        if (cycle > MAX_CYCLES) break;
      end
      check(src_index > 0 && out_bytes_seen.size() > 0, "no traffic before the reset");

      // The reset falls while an input beat waits, first at the ports
      port_reset_armed = 1'b1;
      @(negedge port_rst_n);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      phase = 1;
      start_phase(JOBS);
      // The source offers the first beat in the first cycle after reset
      s_tvalid <= 1'b1;
      s_tdata  <= src_q[0].data;
      s_tuser  <= src_q[0].user;
      s_tlast  <= src_q[0].last;
      port_rst_n <= 1'b1;
      rst_n    <= 1'b1;
      #0.1;
      check(s_tready, "input not ready in the first cycle after reset");
      @(posedge clk);
      #0.1;
      check(src_index == 1, "the first beat after reset was not taken");
    end

    if (mode == MODE_STAGED_KILL) begin
      staged_kills();
    end

    wait_done(MAX_CYCLES);

    // COVER
    if (mode == MODE_ABORT) begin
      check(null_closes > 0, "no killed packet was closed by an empty beat");
      check(killed_silent > 0, "no killed job went without output");
    end
    if (mode == MODE_STAGED_KILL) begin
      check_staged_kills();
    end
    if (mode == MODE_MALFORMED) begin
      for (int k = 1; k < KIND_COUNT; k++) begin
        automatic int hits = 0;
        foreach (jobs[s]) if (jobs[s].malform == k && bus_err_seen.exists(s)) hits++;
        check(hits > 0, $sformatf("fault kind %0d was never caught", k));
      end
    end
    if (mode == MODE_RATE) begin
      automatic int in_rate = 100 * rate_in_beats / (rate_last_in - rate_first_in + 1);
      automatic int out_rate = 100 * rate_out_beats / (rate_last_out - rate_first_out + 1);
      $display("input: %0d beats in %0d cycles (%0d%%)", rate_in_beats,
               rate_last_in - rate_first_in + 1, in_rate);
      $display("output: %0d beats in %0d cycles (%0d%%)", rate_out_beats,
               rate_last_out - rate_first_out + 1, out_rate);
      check(in_rate >= MIN_RATE, "input below one beat per cycle");
      check(out_rate >= MIN_RATE, "output below one beat per cycle");
    end

    $display("%0d checks, %0d failures, %0d null closes, %0d silent kills", checks, failures,
             null_closes, killed_silent);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES + 1000) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
