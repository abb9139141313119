// Unit testbench of jsd_qrd against the model's sorted QR.
module jsd_qrd_tb;
  import jsd_pkg::*;

  localparam real RECIP_TOLERANCE = 2.0 ** -12;

  typedef struct {
    bit          eoj;
    int unsigned job;
    int unsigned slot;
    int unsigned nt;
    int unsigned nr;
    int unsigned exponent;
    logic [31:0] words[NT_MAX*NR_MAX];
    int unsigned perm[NT_MAX];
    logic [7:0]  singular;
    logic [35:0] r[NT_MAX][NT_MAX];
    logic [35:0] qh[NT_MAX][NR_MAX];
  } record_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic rst_n_before;  // reset as sampled at the previous edge

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic      qin_valid;
  logic      qin_ready;
  jsd_qin_t  qin;
  logic      qout_valid;
  logic      qout_ready;
  jsd_qout_t qout;

  jsd_qrd u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_qin_valid (qin_valid),
      .o_qin_ready (qin_ready),
      .i_qin       (qin),
      .o_qout_valid(qout_valid),
      .i_qout_ready(qout_ready),
      .o_qout      (qout)
  );

  // SETTINGS
  string       case_path;
  string       out_path;
  int unsigned gap_percent;
  int unsigned stall_percent;
  int unsigned target_cycles;
  int unsigned reset_at;
  longint      watchdog_cycles;

  // STATE
  record_t     records[$];
  record_t     expected[$];
  int          out_fd;
  int unsigned errors;
  int unsigned checked;
  int unsigned matrices_checked;
  int unsigned markers_checked;
  longint      cycle;
  longint      output_cycles[$];

  // CASE FILE
  task automatic read_records(string path);
    int          fd;
    int          code;
    int          declared;
    string       tag;
    string       rest;
    record_t     item;
    int unsigned job;
    int unsigned slot;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    declared = -1;
    while ($fscanf(fd, "%s", tag) == 1) begin
      code = 1;
      case (tag)
        "#": code = $fgets(rest, fd);
        "j": code = $fscanf(fd, "%h %h", job, slot);
        "x": begin
          item = '{default: 0};
          code = $fscanf(fd, "%h %h", item.job, item.slot);
          item.eoj = 1'b1;
          records.push_back(item);
        end
        "m": begin
          item = '{default: 0};
          item.job  = job;
          item.slot = slot;
          code = $fscanf(fd, "%h %h", item.nt, item.nr);
        end
        "h": for (int w = 0; w < item.nt * item.nr; w++) code = $fscanf(fd, "%h", item.words[w]);
        "e": code = $fscanf(fd, "%h", item.exponent);
        "p": for (int k = 0; k < item.nt; k++) code = $fscanf(fd, "%h", item.perm[k]);
        "s": code = $fscanf(fd, "%h", item.singular);
        "r": begin
          for (int i = 0; i < item.nt; i++) begin
            for (int j = 0; j < item.nt; j++) code = $fscanf(fd, "%h", item.r[i][j]);
          end
        end
        "q": begin
          for (int i = 0; i < item.nt; i++) begin
            for (int a = 0; a < item.nr; a++) code = $fscanf(fd, "%h", item.qh[i][a]);
          end
          records.push_back(item);
        end
        "z": code = $fscanf(fd, "%h", declared);
        default: $fatal(1, "%s: unknown tag %s", path, tag);
      endcase
      if (code <= 0) $fatal(1, "%s: short line at tag %s", path, tag);
    end
    $fclose(fd);
    if (declared != records.size()) begin
      $fatal(1, "%s: %0d records read, the file declares %0d", path, records.size(), declared);
    end
  endtask

  // DRIVER
  // Beats are driven from a clocked block, so the driver and the DUT see the
  // same handshake in either simulator.
  jsd_qin_t    beats[$];
  int unsigned first_beat[$];  // of every record
  int unsigned beat_index;
  int unsigned restart_beat;

  function automatic void build_beats();
    foreach (records[n]) begin
      record_t  item;
      jsd_qin_t beat;
      int       count;
      item = records[n];
      first_beat.push_back(beats.size());
      beat = '0;
      beat.job  = JOB_W'(item.job);
      beat.slot = SLOT_W'(item.slot);
      if (item.eoj) begin
        beat.eoj   = 1'b1;
        beat.first = 1'b1;
        beat.last  = 1'b1;
        beats.push_back(beat);
      end else begin
        beat.nt = NT_W'(item.nt);
        beat.nr = NT_W'(item.nr);
        count   = (item.nt * item.nr + 3) / 4;
        for (int b = 0; b < count; b++) begin
          beat.first = b == 0;
          beat.last  = b == count - 1;
          for (int w = 0; w < 4; w++) begin
            beat.data[w] = 4 * b + w < item.nt * item.nr ? item.words[4*b+w] : $urandom;
          end
          beats.push_back(beat);
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      qin_valid  <= 1'b0;
      beat_index <= restart_beat;
    end else begin
      int unsigned next;
      next = beat_index + int'(qin_valid && qin_ready);
      beat_index <= next;
      if (!qin_valid || qin_ready) begin
        if (next < beats.size() && $urandom_range(99) >= gap_percent) begin
          qin_valid <= 1'b1;
          qin       <= beats[next];
        end else begin
          qin_valid <= 1'b0;
        end
      end
    end
  end

  // CHECKER
  function automatic void mismatch(int unsigned index, string what, longint got, longint want);
    errors++;
    if (errors <= 30) begin
      $display("ERROR record %0d: %s is %0h, the model gives %0h", index, what, got, want);
    end
  endfunction

  function automatic void check_recip(int unsigned index, int unsigned level, jsd_recip_t recip,
                                      int diagonal);
    real ratio;
    if (diagonal == 0) begin
      if (!recip.zero || recip.mant != '0 || recip.shift != '0) begin
        mismatch(index, $sformatf("recip[%0d] of a zero diagonal", level), longint'(recip),
                 longint'({1'b1, {(RECIP_MANT_W + RECIP_SHIFT_W) {1'b0}}}));
      end
      return;
    end
    ratio = real'(recip.mant) * real'(diagonal) / (2.0 ** recip.shift);
    if (recip.zero || recip.mant < 16'h8000 || ratio - 1.0 >= RECIP_TOLERANCE
        || 1.0 - ratio >= RECIP_TOLERANCE) begin
      errors++;
      if (errors <= 30) begin
        $display("ERROR record %0d: recip[%0d] of %0d is zero %0d mant %0h shift %0d, ratio %f",
                 index, level, diagonal, recip.zero, recip.mant, recip.shift, ratio);
      end
    end
  endfunction

  function automatic void check_output(record_t want, jsd_qout_t got, int unsigned index);
    // A marker carries its job. Its slot and data are not specified.
    if (got.eoj != want.eoj || int'(got.job) != want.job
        || (!want.eoj && int'(got.slot) != want.slot)) begin
      mismatch(index, "{eoj, job, slot}", {got.eoj, got.job, got.slot},
               {want.eoj, JOB_W'(want.job), SLOT_W'(want.slot)});
      return;
    end
    if (want.eoj) begin
      markers_checked++;
      return;
    end
    matrices_checked++;
    if (got.rs.exponent != EXP_W'(want.exponent)) begin
      mismatch(index, "R exponent", got.rs.exponent, want.exponent);
    end
    if (got.qs.exponent != EXP_W'(want.exponent)) begin
      mismatch(index, "Q exponent", got.qs.exponent, want.exponent);
    end
    for (int k = 0; k < want.nt; k++) begin
      if (got.rs.perm[k] != LEVEL_W'(want.perm[k])) begin
        mismatch(index, $sformatf("perm[%0d]", k), got.rs.perm[k], want.perm[k]);
      end
      if (got.rs.singular[k] != want.singular[k]) begin
        mismatch(index, $sformatf("singular[%0d]", k), got.rs.singular[k], want.singular[k]);
      end
      for (int j = k; j < want.nt; j++) begin
        if (36'(got.rs.r[k][j]) != want.r[k][j]) begin
          mismatch(index, $sformatf("R[%0d][%0d]", k, j), longint'(got.rs.r[k][j]), longint'(want.r[k][j]));
        end
      end
      for (int a = 0; a < want.nr; a++) begin
        if (36'(got.qs.qh[k][a]) != want.qh[k][a]) begin
          mismatch(index, $sformatf("QH[%0d][%0d]", k, a), longint'(got.qs.qh[k][a]),
                   longint'(want.qh[k][a]));
        end
      end
      check_recip(index, k, got.rs.recip[k], int'($signed(want.r[k][k][R_W-1:0])));
    end
  endfunction

  // Components are taken from the packed bits, because formatting a signed
  // struct field in place printed wrong values in one simulator.
  function automatic string components(logic [35:0] value);
    logic signed [17:0] re;
    logic signed [17:0] im;
    re = value[17:0];
    im = value[35:18];
    return $sformatf(" %0d %0d", int'(re), int'(im));
  endfunction

  // The design's own R and Q^H go to a file for the residual check.
  task automatic write_output(jsd_qout_t got, record_t want, int unsigned index);
    string line;
    line = $sformatf("o %0d %0d %0d %0d", index, want.nt, want.nr, int'(got.rs.exponent));
    for (int k = 0; k < want.nt; k++) line = {line, $sformatf(" %0d", int'(got.rs.perm[k]))};
    for (int i = 0; i < want.nt; i++) begin
      for (int j = i; j < want.nt; j++) begin
        line = {line, components(36'(got.rs.r[i][j]))};
      end
    end
    for (int i = 0; i < want.nt; i++) begin
      for (int a = 0; a < want.nr; a++) begin
        line = {line, components(36'(got.qs.qh[i][a]))};
      end
    end
    $fdisplay(out_fd, "%s", line);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (qout_valid && qout_ready) begin
        if (expected.size() == 0) begin
          errors++;
          $display("ERROR output with no record outstanding");
        end else begin
          record_t want;
          want = expected.pop_front();
          check_output(want, qout, checked);
          if (!want.eoj && out_fd != 0) write_output(qout, want, checked);
          if (!want.eoj) output_cycles.push_back(cycle);
          checked++;
        end
      end
      if (cycle > watchdog_cycles) begin
        $display("ERROR watchdog: %0d of %0d records after %0d cycles", checked, records.size(), cycle);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
    end
  end

  always @(posedge clk) begin
    qout_ready <= rst_n && $urandom_range(99) >= stall_percent;
  end

  // The input must not accept in any cycle of reset. The output valid may
  // still be high in the first one.
  always @(posedge clk) rst_n_before <= rst_n;

  always @(posedge clk) begin
    if (!rst_n && (qin_ready || (qout_valid && !rst_n_before))) begin
      errors++;
      $display("ERROR handshake open in reset: qin ready %b, qout valid %b", qin_ready, qout_valid);
    end
  end

  // THROUGHPUT
  task automatic report_rate();
    int  first;
    real rate;
    if (output_cycles.size() < 16) begin
      errors++;
      $display("ERROR a rate needs at least 16 matrices, got %0d", output_cycles.size());
      return;
    end
    first = output_cycles.size() / 4;
    rate = real'(output_cycles[$] - output_cycles[first])
        / real'(output_cycles.size() - 1 - first);
    $display("throughput %0.2f cycles per %0dx%0d matrix over the last %0d matrices, target %0d",
             rate, records[0].nr, records[0].nt, output_cycles.size() - first, target_cycles);
    if (rate > real'(target_cycles)) begin
      errors++;
      $display("ERROR throughput %0.2f cycles per matrix misses the target of %0d", rate, target_cycles);
    end
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("cases=%s", case_path)) $fatal(1, "+cases=FILE is required");
    if (!$value$plusargs("out=%s", out_path)) out_path = "";
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 25;
    if (!$value$plusargs("rate=%d", target_cycles)) target_cycles = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400_000;
    read_records(case_path);
    out_fd = 0;
    if (out_path != "") begin
      out_fd = $fopen(out_path, "w");
      if (out_fd == 0) $fatal(1, "cannot write %s", out_path);
    end
    expected = records;
    errors = 0;
    checked = 0;
    matrices_checked = 0;
    markers_checked = 0;
    build_beats();
    restart_beat = 0;
    qin = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // A reset in mid-traffic drops every record in flight. Sending starts
    // again at the oldest record without an output, in the first cycle
    // after the reset where the gap allows.
    if (reset_at != 0) begin
      wait (checked >= reset_at);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      expected = records[checked:$];
      restart_beat = first_beat[checked];
      output_cycles.delete();
      $display("reset after %0d records, sending again from record %0d", reset_at, checked);
      rst_n <= 1'b1;
    end
    wait (checked == records.size());
    repeat (20) @(posedge clk);
    if (qout_valid) begin
      errors++;
      $display("ERROR output valid after the last record");
    end
    if (target_cycles != 0) report_rate();
    if (out_fd != 0) $fclose(out_fd);

    $display("%0d matrices and %0d end-of-job markers checked", matrices_checked, markers_checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
