// AXI4 read and write engine of the mm build.
module jsd_dma
  import jsd_pkg::*;
  import jsd_dma_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_killed,

    // LAUNCH
    input  logic        i_launch_valid,
    output logic        o_launch_ready,
    input  jsd_launch_t i_launch,

    // AXI READ
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [    ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // AXI WRITE
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,

    // SLOT ALLOCATION
    output logic                    o_alloc_valid,
    input  logic                    i_alloc_ready,
    output jsd_alloc_t              o_alloc,
    input  logic       [SLOT_W-1:0] i_alloc_slot,

    // H AND Y RECORDS
    output logic       o_hbeat_valid,
    input  logic       i_hbeat_ready,
    output jsd_hbeat_t o_hbeat,
    output logic       o_yrec_valid,
    input  logic       i_yrec_ready,
    output jsd_yrec_t  o_yrec,

    // OUTPUT
    input  logic       i_chunk_valid,
    output logic       o_chunk_ready,
    input  jsd_chunk_t i_chunk,

    // JOB EVENTS
    output logic             o_retire_valid,
    output logic [JOB_W-1:0] o_retire_job,
    output logic             o_bus_err_valid,
    output logic [JOB_W-1:0] o_bus_err_job
);

  localparam int unsigned JOBS = 4;  // jobs between launch and retirement
  localparam int unsigned JPTR_W = $clog2(JOBS) + 1;
  localparam int unsigned USERS = 5;

  localparam int unsigned U_HFETCH = 0;
  localparam int unsigned U_HPACK = 1;
  localparam int unsigned U_YFETCH = 2;
  localparam int unsigned U_YPACK = 3;
  localparam int unsigned U_WRITE = 4;

  // JOB TABLE
  // Each part walks the launched jobs with its own pointer. The write
  // engine is always the last to leave a job, but every pointer is checked
  // before an entry is reused.
  jsd_launch_t                          jobs_r      [JOBS];
  logic        [JPTR_W-1:0]             job_wr_r;
  logic        [ USERS-1:0][JPTR_W-1:0] job_rd_r;
  logic        [ USERS-1:0]             job_valid;
  logic        [ USERS-1:0]             job_pop;
  logic                                 launch_fire;

  always_comb begin
    o_launch_ready = i_rst_n;
    for (int u = 0; u < USERS; u++) begin
      job_valid[u] = job_rd_r[u] != job_wr_r;
      if (job_wr_r - job_rd_r[u] == JPTR_W'(JOBS)) begin
        o_launch_ready = 1'b0;
      end
    end
  end

  assign launch_fire = i_launch_valid && o_launch_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_wr_r <= '0;
      job_rd_r <= '0;
    end else begin
      if (launch_fire) begin
        job_wr_r <= job_wr_r + 1'b1;
      end
      for (int u = 0; u < USERS; u++) begin
        if (job_pop[u]) begin
          job_rd_r[u] <= job_rd_r[u] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch_fire) begin
      jobs_r[job_wr_r[JPTR_W-2:0]] <= i_launch;
    end
  end

  // JOB HEADS
  // Each part reads its job from a head register of its own, not through the
  // table's select on its pointer, which fanned out to every field. A pop
  // loads the next entry, and a launch into the entry that becomes the head
  // is loaded directly. The head equals the entry at the pointer whenever
  // that entry is valid.
  jsd_launch_t             job_head_r  [USERS];
  logic        [USERS-1:0] head_launch;

  always_comb begin
    for (int u = 0; u < USERS; u++) begin
      head_launch[u] = launch_fire && job_wr_r == (job_pop[u] ? job_rd_r[u] + 1'b1 : job_rd_r[u]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < USERS; u++) begin
      if (head_launch[u]) begin
        job_head_r[u] <= i_launch;
      end else if (job_pop[u]) begin
        job_head_r[u] <= jobs_r[(JPTR_W-1)'(job_rd_r[u]+1'b1)];
      end
    end
  end

  // ERRORS
  // A job hit by an error response is dropped here at once, before the
  // killed bit comes back from the registers.
  logic [RING_DEPTH-1:0] dead_r;
  logic [RING_DEPTH-1:0] dead_nxt;
  logic [RING_DEPTH-1:0] dead;
  logic [RING_DEPTH-1:0] dead_ahead;  // dead as it will be in the next cycle
  logic [RING_DEPTH-1:0] err_pend_r;
  logic [RING_DEPTH-1:0] err_new;
  logic [RING_DEPTH-1:0] err_sent;
  logic [RING_DEPTH-1:0] retire_mask;
  logic                  rd_err_valid;
  logic [     JOB_W-1:0] rd_err_job;
  logic                  wr_err_valid;
  logic [     JOB_W-1:0] wr_err_job;
  logic                  bus_err_valid_r;
  logic [     JOB_W-1:0] bus_err_job_r;
  logic                  err_any;
  logic [     JOB_W-1:0] err_first;

  // The killed bits are registered here, which keeps the kill decode off the
  // paths to the outputs. A kill is seen one cycle later than it is set.
  logic [RING_DEPTH-1:0] killed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_r <= '0;
    end else begin
      killed_r <= i_killed;
    end
  end

  assign dead       = killed_r | dead_r;
  assign dead_nxt   = (dead_r | err_new) & ~retire_mask;
  assign dead_ahead = i_killed | dead_nxt;

  always_comb begin
    err_any   = 1'b0;
    err_first = '0;
    for (int e = RING_DEPTH - 1; e >= 0; e--) begin
      if (err_pend_r[e]) begin
        err_any   = 1'b1;
        err_first = JOB_W'(e);
      end
    end
    for (int e = 0; e < RING_DEPTH; e++) begin
      err_new[e]     = (rd_err_valid && rd_err_job == JOB_W'(e))
          || (wr_err_valid && wr_err_job == JOB_W'(e));
      err_sent[e] = err_any && err_first == JOB_W'(e);
      retire_mask[e] = o_retire_valid && o_retire_job == JOB_W'(e);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r          <= '0;
      err_pend_r      <= '0;
      bus_err_valid_r <= 1'b0;
    end else begin
      dead_r          <= dead_nxt;
      err_pend_r      <= (err_pend_r | (err_new & ~dead_r)) & ~err_sent & ~retire_mask;
      bus_err_valid_r <= err_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      bus_err_job_r <= err_first;
    end
  end

  assign o_bus_err_valid = bus_err_valid_r && i_rst_n;
  assign o_bus_err_job   = bus_err_job_r;

  // RETIREMENT
  // Hold a retirement while a bus error of the same job waits to go out.
  // An error on the job's last burst arrives together with its retirement,
  // and jsd_csr sets the status flags as the job retires.
  logic                  wr_retire_valid;
  logic [     JOB_W-1:0] wr_retire_job;
  logic [RING_DEPTH-1:0] retire_pend_r;  // retired by the write engine, not yet passed on
  logic [RING_DEPTH-1:0] retire_new;
  logic [     JOB_W-1:0] retire_next_r;
  logic                  retire_go;
  logic                  retire_valid_r;
  logic [     JOB_W-1:0] retire_job_r;

  always_comb begin
    for (int e = 0; e < RING_DEPTH; e++) begin
      retire_new[e] = wr_retire_valid && wr_retire_job == JOB_W'(e);
    end
  end

  assign retire_go = retire_pend_r[retire_next_r] && !err_pend_r[retire_next_r]
      && !err_new[retire_next_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_pend_r  <= '0;
      retire_next_r  <= '0;
      retire_valid_r <= 1'b0;
    end else begin
      retire_pend_r  <= (retire_pend_r | retire_new) & ~(RING_DEPTH'(retire_go) << retire_next_r);
      retire_next_r  <= retire_next_r + JOB_W'(retire_go);
      retire_valid_r <= retire_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire_go) begin
      retire_job_r <= retire_next_r;
    end
  end

  assign o_retire_valid = retire_valid_r && i_rst_n;
  assign o_retire_job   = retire_job_r;

  // H FETCH
  logic          [1:0]              req_valid;
  logic          [1:0]              req_ready;
  logic          [1:0][ ADDR_W-1:0] req_addr;
  logic          [1:0][BEATS_W-1:0] req_beats;
  logic          [1:0][  JOB_W-1:0] req_job;
  logic                             h_idle;
  logic          [1:0]              room;
  logic          [1:0]              fetch_idle;
  logic                             h_slot_wait;
  logic          [1:0]              land_idle;
  logic                             hcmd_valid;
  logic                             hcmd_ready;
  jsd_dma_cmd_t                     hcmd;
  logic                             hslot_valid;
  logic                             hslot_ready;
  jsd_dma_slot_t                    hslot;

  jsd_dma_hfetch u_hfetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dead       (dead),
      .i_job_valid  (job_valid[U_HFETCH]),
      .i_job        (job_head_r[U_HFETCH]),
      .o_job_pop    (job_pop[U_HFETCH]),
      .o_alloc_valid(o_alloc_valid),
      .i_alloc_ready(i_alloc_ready),
      .o_alloc      (o_alloc),
      .i_alloc_slot (i_alloc_slot),
      .o_req_valid  (req_valid[0]),
      .i_req_ready  (req_ready[0]),
      .o_req_addr   (req_addr[0]),
      .o_req_beats  (req_beats[0]),
      .o_req_job    (req_job[0]),
      .i_idle       (h_idle),
      .o_idle       (fetch_idle[0]),
      .o_slot_wait  (h_slot_wait),
      .o_cmd_valid  (hcmd_valid),
      .i_cmd_ready  (hcmd_ready),
      .o_cmd        (hcmd),
      .o_slot_valid (hslot_valid),
      .i_slot_ready (hslot_ready),
      .o_slot       (hslot)
  );

  // Y FETCH
  logic         ycmd_valid;
  logic         ycmd_ready;
  jsd_dma_cmd_t ycmd;

  jsd_dma_yfetch u_yfetch (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dead     (dead),
      .i_job_valid(job_valid[U_YFETCH]),
      .i_job      (job_head_r[U_YFETCH]),
      .o_job_pop  (job_pop[U_YFETCH]),
      .o_req_valid(req_valid[1]),
      .i_req_ready(req_ready[1]),
      .o_req_addr (req_addr[1]),
      .o_req_beats(req_beats[1]),
      .o_req_job  (req_job[1]),
      .o_idle     (fetch_idle[1]),
      .o_cmd_valid(ycmd_valid),
      .i_cmd_ready(ycmd_ready),
      .o_cmd      (ycmd)
  );

  // READ CHANNELS
  logic                  beat_valid;
  logic                  beat_stream;
  logic                  beat_last;
  logic [AXI_DATA_W-1:0] beat_data;

  jsd_dma_rd u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req_addr   (req_addr),
      .i_req_beats  (req_beats),
      .i_req_job    (req_job),
      .o_h_idle     (h_idle),
      .i_room       (room),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_beat_valid (beat_valid),
      .o_beat_stream(beat_stream),
      .o_beat_last  (beat_last),
      .o_beat_data  (beat_data),
      .o_err_valid  (rd_err_valid),
      .o_err_job    (rd_err_job)
  );

  // LANDING BUFFER
  // H that waits for a slot with all its granted H issued counts as idle, so y
  // can use the shared blocks. H can still restart into its own reserve.
  logic [1:0]                 data_valid;
  logic [1:0]                 data_ready;
  logic [1:0][AXI_DATA_W-1:0] data;

  assign land_idle[0] = fetch_idle[0] || h_slot_wait;
  assign land_idle[1] = fetch_idle[1];

  jsd_dma_rbuf u_rbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_idle       (land_idle),
      .o_room       (room),
      .i_alloc      (req_ready),
      .i_alloc_beats(req_beats),
      .i_wr_valid   (beat_valid),
      .i_wr_stream  (beat_stream),
      .i_wr_last    (beat_last),
      .i_wr_data    (beat_data),
      .o_pop_valid  (data_valid),
      .i_pop_ready  (data_ready),
      .o_pop_data   (data)
  );

  // H RECORDS
  logic          yslot_valid;
  logic          yslot_ready;
  jsd_dma_slot_t yslot;

  jsd_dma_hpack u_hpack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dead_ahead (dead_ahead),
      .i_job_valid  (job_valid[U_HPACK]),
      .i_job        (job_head_r[U_HPACK]),
      .o_job_pop    (job_pop[U_HPACK]),
      .i_cmd_valid  (hcmd_valid),
      .o_cmd_ready  (hcmd_ready),
      .i_cmd        (hcmd),
      .i_slot_valid (hslot_valid),
      .o_slot_ready (hslot_ready),
      .i_slot       (hslot),
      .i_data_valid (data_valid[0]),
      .o_data_ready (data_ready[0]),
      .i_data       (data[0]),
      .o_hbeat_valid(o_hbeat_valid),
      .i_hbeat_ready(i_hbeat_ready),
      .o_hbeat      (o_hbeat),
      .o_yslot_valid(yslot_valid),
      .i_yslot_ready(yslot_ready),
      .o_yslot      (yslot)
  );

  // Y RECORDS
  jsd_dma_ypack u_ypack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dead_ahead(dead_ahead),
      .i_job_valid (job_valid[U_YPACK]),
      .i_job       (job_head_r[U_YPACK]),
      .o_job_pop   (job_pop[U_YPACK]),
      .i_cmd_valid (ycmd_valid),
      .o_cmd_ready (ycmd_ready),
      .i_cmd       (ycmd),
      .i_slot_valid(yslot_valid),
      .o_slot_ready(yslot_ready),
      .i_slot      (yslot),
      .i_data_valid(data_valid[1]),
      .o_data_ready(data_ready[1]),
      .i_data      (data[1]),
      .o_yrec_valid(o_yrec_valid),
      .i_yrec_ready(i_yrec_ready),
      .o_yrec      (o_yrec)
  );

  // WRITE ENGINE
  jsd_dma_wr u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dead        (dead),
      .i_job_valid   (job_valid[U_WRITE]),
      .i_job         (job_head_r[U_WRITE]),
      .o_job_pop     (job_pop[U_WRITE]),
      .i_chunk_valid (i_chunk_valid),
      .o_chunk_ready (o_chunk_ready),
      .i_chunk       (i_chunk),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .o_retire_valid(wr_retire_valid),
      .o_retire_job  (wr_retire_job),
      .o_err_valid   (wr_err_valid),
      .o_err_job     (wr_err_job)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_launch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid && !o_launch_ready |=> i_launch_valid && $stable(
      i_launch
  ));

  a_pop_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (job_pop & ~job_valid) == '0);

  logic [USERS-1:0] head_ok;

  always_comb begin
    for (int u = 0; u < USERS; u++) begin
      head_ok[u] = !job_valid[u] || job_head_r[u] == jobs_r[job_rd_r[u][JPTR_W-2:0]];
    end
  end

  a_head_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_ok == '1);

  // The packers register their dead bit from dead_ahead
  logic [RING_DEPTH-1:0] dead_ahead_r;
  logic                  dead_ahead_seen_r;

  always_ff @(posedge i_clk) begin
    dead_ahead_r      <= dead_ahead;
    dead_ahead_seen_r <= i_rst_n;
  end

  a_dead_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dead_ahead_seen_r |-> dead == dead_ahead_r);

  logic [JOB_W-1:0] retire_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_count_r <= '0;
    end else if (o_retire_valid) begin
      retire_count_r <= retire_count_r + 1'b1;
    end
  end

  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> o_retire_job == retire_count_r);

  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_retire_valid |-> !retire_pend_r[wr_retire_job]);

  a_retire_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> !err_pend_r[o_retire_job]
      && !(bus_err_valid_r && bus_err_job_r == o_retire_job));

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_launch_ready && !o_alloc_valid && !o_hbeat_valid && !o_yrec_valid && !o_chunk_ready
      && !o_retire_valid && !o_bus_err_valid);
`endif

endmodule
