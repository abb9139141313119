// Unit test of jsd_qhy against records computed from the specification.
module jsd_qhy_tb;
  import jsd_pkg::*;

  localparam int unsigned MAX_RECORDS = 512;
  localparam int unsigned WATCHDOG = 200000;

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic       [RING_DEPTH-1:0] killed;
  logic                        yrec_valid;
  logic                        yrec_ready;
  jsd_yrec_t                   yrec;
  logic                        qhreq_valid;
  logic                        qhreq_ready;
  logic       [    SLOT_W-1:0] qhreq_slot;
  logic                        qhrsp_valid;
  logic                        qhrsp_ready;
  jsd_qslot_t                  qhrsp;
  logic                        vrec_valid;
  logic                        vrec_ready;
  jsd_vrec_t                   vrec;

  always #1 clk = ~clk;

  jsd_qhy u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_killed     (killed),
      .i_yrec_valid (yrec_valid),
      .o_yrec_ready (yrec_ready),
      .i_yrec       (yrec),
      .o_qhreq_valid(qhreq_valid),
      .i_qhreq_ready(qhreq_ready),
      .o_qhreq_slot (qhreq_slot),
      .i_qhrsp_valid(qhrsp_valid),
      .o_qhrsp_ready(qhrsp_ready),
      .i_qhrsp      (qhrsp),
      .o_vrec_valid (vrec_valid),
      .i_vrec_ready (vrec_ready),
      .o_vrec       (vrec)
  );

  // CASE FILES
  jsd_yrec_t        yrec_mem                                                 [MAX_RECORDS];
  jsd_vrec_t        vrec_mem                                                 [MAX_RECORDS];
  logic       [3:0] kind_mem                                                 [MAX_RECORDS];
  jsd_qslot_t       qslot_mem                                                [         64];
  int               records;
  int               groups;
  int               reset_at;  // cycle of a reset in mid-traffic, 0 for none
  string            dir;
  int               valid_pct;
  int               ready_pct;
  int               delay_max;
  int               min_rate;  // vectors per 1000 cycles, 0 for no check

  initial begin
    int fd;
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = 0;
    end
    if (!$value$plusargs("case=%s", dir)) begin
      $fatal(1, "no +case= directory");
    end
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 80;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 75;
    if (!$value$plusargs("delay=%d", delay_max)) delay_max = 8;
    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 0;
    $readmemh({dir, "/yrec.hex"}, yrec_mem);
    $readmemh({dir, "/vrec.hex"}, vrec_mem);
    $readmemh({dir, "/kind.hex"}, kind_mem);
    $readmemh({dir, "/qslot.hex"}, qslot_mem);
    fd = $fopen({dir, "/params.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d %d", records, groups) != 2) begin
      $fatal(1, "cannot read params.txt");
    end
    $fclose(fd);
  end

  // SOURCE
  int sent;
  int kill_at[RING_DEPTH];  // records sent before the job is killed, -1 for never

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent       <= 0;
      yrec_valid <= 1'b1;
      yrec       <= yrec_mem[0];
      killed     <= '0;
    end else begin
      if (yrec_valid && yrec_ready) begin
        sent <= sent + 1;
      end
      if (!yrec_valid || yrec_ready) begin
        int next;
        next = sent + int'(yrec_valid && yrec_ready);
        yrec_valid <= next < records && ($urandom % 100) < valid_pct;
        yrec       <= yrec_mem[next];
      end
      for (int j = 0; j < RING_DEPTH; j++) begin
        if (kill_at[j] >= 0 && sent >= kill_at[j]) begin
          killed[j] <= 1'b1;
        end
      end
    end
  end

  // CHANNEL STORE STUB
  // Requests queue up and are answered in order after a random delay,
  // killed groups included.
  logic [SLOT_W-1:0] pending_slot[$];
  int                delay;
  int                requests;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qhreq_ready <= 1'b0;
      qhrsp_valid <= 1'b0;
      pending_slot.delete();
      delay    <= 0;
      requests <= 0;
    end else begin
      qhreq_ready <= ($urandom % 100) < ready_pct;
      if (qhreq_valid && qhreq_ready) begin
        pending_slot.push_back(qhreq_slot);
        requests <= requests + 1;
      end
      if (qhrsp_valid && qhrsp_ready) begin
        qhrsp_valid <= 1'b0;
        delay       <= $urandom % (delay_max + 1);
      end else if (!qhrsp_valid && pending_slot.size() != 0) begin
        if (delay == 0) begin
          qhrsp_valid <= 1'b1;
          qhrsp       <= qslot_mem[pending_slot.pop_front()];
        end else begin
          delay <= delay - 1;
        end
      end
    end
  end

  // SINK AND CHECK
  int received;
  int errors;
  int first_cycle;
  int last_cycle;
  int now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vrec_ready <= 1'b0;
      received   <= 0;
      errors     <= 0;
      now        <= 0;
    end else begin
      now <= now + 1;
      if (vrec_valid && vrec_ready) begin
        if (received == 0) begin
          first_cycle <= now;
        end
        last_cycle <= now;
      end
      vrec_ready <= ($urandom % 100) < ready_pct;
      if (vrec_valid && vrec_ready) begin
        jsd_vrec_t exp;
        logic      loose;
        exp   = vrec_mem[received];
        loose = kind_mem[received] == 4'd1;
        if (received >= records) begin
          $error("extra record job %0d sc %0d", vrec.job, vrec.sc);
          errors <= errors + 1;
        end else if (vrec.job != exp.job || vrec.sc != exp.sc || vrec.eoj != exp.eoj
                     || (!loose && !exp.eoj && vrec != exp)
                     || (exp.eoj && vrec.bad != exp.bad)
                     || (!loose && !exp.eoj && vrec.slot != exp.slot)) begin
          $error(
              "record %0d: got job %0d sc %0d eoj %0d C %0d ybar0 %0d/%0d, expected job %0d sc %0d eoj %0d C %0d ybar0 %0d/%0d",
              received, vrec.job, vrec.sc, vrec.eoj, vrec.clip_metric, vrec.ybar[0].re,
              vrec.ybar[0].im, exp.job, exp.sc, exp.eoj, exp.clip_metric, exp.ybar[0].re,
              exp.ybar[0].im);
          errors <= errors + 1;
        end
        received <= received + 1;
      end
    end
  end

  // RUN
  initial begin
    int cycles;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    for (int j = 0; j < RING_DEPTH; j++) begin
      kill_at[j] = -1;
    end
    for (int r = 0; r < records; r++) begin
      if ((kind_mem[r] == 4'd1 || kind_mem[r] == 4'd3) && kill_at[yrec_mem[r].job] < 0) begin
        kill_at[yrec_mem[r].job] = r + int'($urandom % 16);
      end
    end
    @(negedge clk);
    rst_n  = 1'b1;
    cycles = 0;
    while (received < records && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
      // Everything restarts after a reset, and the checks start over.
      if (reset_at != 0 && cycles == reset_at) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    repeat (50) @(posedge clk);
    if (received != records) begin
      $error("watchdog: %0d of %0d records after %0d cycles", received, records, cycles);
    end else if (errors != 0) begin
      $error("%0d mismatching records", errors);
    end else if (requests > groups) begin
      $error("%0d Q^H requests for %0d groups", requests, groups);
    end else if (min_rate != 0 && (records - 1) * 1000 < min_rate * (last_cycle - first_cycle)) begin
      $error("%0d records in %0d cycles, below %0d per 1000 cycles", records,
             last_cycle - first_cycle, min_rate);
    end else begin
      $display("jsd_qhy: %0d records per 1000 cycles",
               (records - 1) * 1000 / (last_cycle - first_cycle + 1));
      $display("jsd_qhy: %0d records, %0d requests for %0d groups, %0d cycles", records, requests,
               groups, cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
