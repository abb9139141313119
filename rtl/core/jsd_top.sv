// Detector top level with one instance of every unit and NUM_ENGINES search engines.
module jsd_top
  import jsd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,
    output logic                    o_irq,

`ifdef JSD_STREAM
    // STREAM IN
    input  logic                   i_s_axis_tvalid,
    output logic                   o_s_axis_tready,
    input  logic [AXIS_DATA_W-1:0] i_s_axis_tdata,
    input  logic [      NSC_W+1:0] i_s_axis_tuser,
    input  logic                   i_s_axis_tlast,

    // STREAM OUT
    output logic                     o_m_axis_tvalid,
    input  logic                     i_m_axis_tready,
    output logic [  AXIS_DATA_W-1:0] o_m_axis_tdata,
    output logic [AXIS_DATA_W/8-1:0] o_m_axis_tkeep,
    output logic [        JOB_W-1:0] o_m_axis_tuser,
    output logic                     o_m_axis_tlast,
`else
    // AXI READ
    output logic                     o_axi_arvalid,
    input  logic                     i_axi_arready,
    output logic [     AXI_ID_W-1:0] o_axi_arid,
    output logic [       ADDR_W-1:0] o_axi_araddr,
    output logic [              7:0] o_axi_arlen,
    output logic [              2:0] o_axi_arsize,
    output logic [              1:0] o_axi_arburst,
    output logic [              3:0] o_axi_arcache,
    output logic [              2:0] o_axi_arprot,
    input  logic                     i_axi_rvalid,
    output logic                     o_axi_rready,
    input  logic [     AXI_ID_W-1:0] i_axi_rid,
    input  logic [   AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [              1:0] i_axi_rresp,
    input  logic                     i_axi_rlast,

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
`endif

    // TRACE
    output logic             o_trc_disp_valid,
    output logic [JOB_W-1:0] o_trc_disp_job,
    output logic [NSC_W-1:0] o_trc_disp_sc,
    output logic             o_trc_rel_valid,
    output logic [JOB_W-1:0] o_trc_rel_job,
    output logic [NSC_W-1:0] o_trc_rel_sc
);

  // Output beat of the data mover, which the admission bound assumes
`ifdef JSD_STREAM
  localparam int unsigned OUT_BEAT_BYTES = AXIS_DATA_W / 8;
`else
  localparam int unsigned OUT_BEAT_BYTES = AXI_DATA_W / 8;
`endif

  // JOB CONTROL
  logic                               launch_valid;
  logic                               launch_ready;
  jsd_launch_t                        launch;
  logic         [     RING_DEPTH-1:0] killed;
  logic                               retire_valid;
  logic         [          JOB_W-1:0] retire_job;
  logic                               bus_err_valid;
  logic         [          JOB_W-1:0] bus_err_job;
  logic                               singular_valid;
  logic         [          JOB_W-1:0] singular_job;

  // MOVER TO FRONT END
  logic                               alloc_valid;
  logic                               alloc_ready;
  jsd_alloc_t                         alloc;
  logic         [         SLOT_W-1:0] alloc_slot;
  logic                               hbeat_valid;
  logic                               hbeat_ready;
  jsd_hbeat_t                         hbeat;
  logic                               yrec_valid;
  logic                               yrec_ready;
  jsd_yrec_t                          yrec;

  // QR
  logic                               qin_valid;
  logic                               qin_ready;
  jsd_qin_t                           qin;
  logic                               qout_valid;
  logic                               qout_ready;
  jsd_qout_t                          qout;

  // Q^H AND R READS
  logic                               qhreq_valid;
  logic                               qhreq_ready;
  logic         [         SLOT_W-1:0] qhreq_slot;
  logic                               qhrsp_valid;
  logic                               qhrsp_ready;
  jsd_qslot_t                         qhrsp;
  logic                               rreq_valid;
  logic                               rreq_ready;
  jsd_rreq_t                          rreq;
  logic                               rrsp_valid;
  logic                               rrsp_ready;
  jsd_rslot_t                         rrsp;
  logic                               jobend_valid;
  logic                               jobend_ready;
  logic         [          JOB_W-1:0] jobend_job;
  logic                               jobend_done_valid;
  logic         [          JOB_W-1:0] jobend_done_job;

  // VECTORS
  logic                               vrec_valid;
  logic                               vrec_ready;
  jsd_vrec_t                          vrec;

  // ENGINES
  logic         [ENGINES*NUM_CTX-1:0] ctx_req;
  logic                               load_valid;
  jsd_load_t                          load;
  logic         [        ENGINES-1:0] res_valid;
  logic         [        ENGINES-1:0] res_ready;
  jsd_res_t     [        ENGINES-1:0] res;
  logic         [        ENGINES-1:0] perf_busy;
  logic         [        ENGINES-1:0] perf_visit;

  // REORDER BUFFER
  logic                               roballoc_valid;
  logic                               roballoc_ready;
  jsd_robmeta_t                       roballoc;
  logic         [          ROB_W-1:0] roballoc_tag;
  logic                               rel_valid;
  logic         [          ROB_W-1:0] rel_tag;
  logic         [          JOB_W-1:0] rel_job;
  logic         [          NSC_W-1:0] rel_sc;
  logic                               rel_end_valid;
  logic                               chunk_valid;
  logic                               chunk_ready;
  jsd_chunk_t                         chunk;

  // RESET TREE
  // Each unit and each engine takes its own registered copy of the reset, so
  // the reset input loads only these flops and no reset path crosses the
  // block in one cycle. The copies must not be merged, hence the keep.
  (* keep *)logic                               rst_n_r;  // top level and port gating
  (* keep *)logic                               csr_rst_n_r;
  (* keep *)logic                               mover_rst_n_r;
  (* keep *)logic                               hbuf_rst_n_r;
  (* keep *)logic                               qrd_rst_n_r;
  (* keep *)logic                               qhy_rst_n_r;
  (* keep *)logic                               disp_rst_n_r;
  (* keep *)logic                               rob_rst_n_r;
  (* keep *)logic         [        ENGINES-1:0] eng_rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r       <= i_rst_n;
    csr_rst_n_r   <= i_rst_n;
    mover_rst_n_r <= i_rst_n;
    hbuf_rst_n_r  <= i_rst_n;
    qrd_rst_n_r   <= i_rst_n;
    qhy_rst_n_r   <= i_rst_n;
    disp_rst_n_r  <= i_rst_n;
    rob_rst_n_r   <= i_rst_n;
    eng_rst_n_r   <= {ENGINES{i_rst_n}};
  end

  // PORT GATING
  // The units follow the reset input one cycle late. In the first cycle of a
  // reset the handshakes at the ports are held off by the input itself, and
  // inputs and outputs take the same term, so the units see the transfers
  // that the bus sees. The trace valids come from registers and also wait
  // for the copy, as do the checks at the end.
  logic out_of_reset;  // the reset input and the top's copy are both high

  assign out_of_reset = i_rst_n && rst_n_r;

  logic port_apb_psel;
  logic port_apb_pready;
  logic port_irq;
  logic port_trc_disp_valid;

  assign port_apb_psel = i_apb_psel && i_rst_n;
  assign o_apb_pready = port_apb_pready && i_rst_n;
  assign o_irq = port_irq && i_rst_n;
  assign o_trc_disp_valid = port_trc_disp_valid && out_of_reset;
  assign o_trc_rel_valid = rel_valid && out_of_reset;

`ifdef JSD_STREAM
  logic port_s_axis_tvalid;
  logic port_m_axis_tready;
  logic port_s_axis_tready;
  logic port_m_axis_tvalid;

  assign port_s_axis_tvalid = i_s_axis_tvalid && i_rst_n;
  assign port_m_axis_tready = i_m_axis_tready && i_rst_n;
  assign o_s_axis_tready = port_s_axis_tready && i_rst_n;
  assign o_m_axis_tvalid = port_m_axis_tvalid && i_rst_n;
`else
  logic port_axi_arready;
  logic port_axi_rvalid;
  logic port_axi_awready;
  logic port_axi_wready;
  logic port_axi_bvalid;
  logic port_axi_arvalid;
  logic port_axi_rready;
  logic port_axi_awvalid;
  logic port_axi_wvalid;
  logic port_axi_bready;

  assign port_axi_arready = i_axi_arready && i_rst_n;
  assign port_axi_rvalid = i_axi_rvalid && i_rst_n;
  assign port_axi_awready = i_axi_awready && i_rst_n;
  assign port_axi_wready = i_axi_wready && i_rst_n;
  assign port_axi_bvalid = i_axi_bvalid && i_rst_n;
  assign o_axi_arvalid = port_axi_arvalid && i_rst_n;
  assign o_axi_rready = port_axi_rready && i_rst_n;
  assign o_axi_awvalid = port_axi_awvalid && i_rst_n;
  assign o_axi_wvalid = port_axi_wvalid && i_rst_n;
  assign o_axi_bready = port_axi_bready && i_rst_n;
`endif

  // PERFORMANCE SUMS
  // The engine flags are registered here and summed in the next stage, so
  // the counters lag the engines by two cycles.
  logic [ENGINES-1:0] perf_busy_r;
  logic [ENGINES-1:0] perf_visit_r;
  logic [  ENG_W-1:0] perf_busy_count_nxt;
  logic [  ENG_W-1:0] perf_visit_count_nxt;
  logic [  ENG_W-1:0] perf_busy_count_r;
  logic [  ENG_W-1:0] perf_visit_count_r;

  always_comb begin
    perf_busy_count_nxt  = '0;
    perf_visit_count_nxt = '0;
    for (int e = 0; e < ENGINES; e++) begin
      perf_busy_count_nxt  = perf_busy_count_nxt + ENG_W'(perf_busy_r[e]);
      perf_visit_count_nxt = perf_visit_count_nxt + ENG_W'(perf_visit_r[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      perf_busy_r        <= '0;
      perf_visit_r       <= '0;
      perf_busy_count_r  <= '0;
      perf_visit_count_r <= '0;
    end else begin
      perf_busy_r        <= perf_busy;
      perf_visit_r       <= perf_visit;
      perf_busy_count_r  <= perf_busy_count_nxt;
      perf_visit_count_r <= perf_visit_count_nxt;
    end
  end

  // CONTROL AND STATUS
  jsd_csr #(
      .ENGINES(ENGINES)
  ) u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (csr_rst_n_r),
      .i_apb_psel      (port_apb_psel),
      .i_apb_penable   (i_apb_penable),
      .i_apb_pwrite    (i_apb_pwrite),
      .i_apb_paddr     (i_apb_paddr),
      .i_apb_pwdata    (i_apb_pwdata),
      .i_apb_pstrb     (i_apb_pstrb),
      .o_apb_pready    (port_apb_pready),
      .o_apb_prdata    (o_apb_prdata),
      .o_apb_pslverr   (o_apb_pslverr),
      .o_irq           (port_irq),
      .o_launch_valid  (launch_valid),
      .i_launch_ready  (launch_ready),
      .o_launch        (launch),
      .o_killed        (killed),
      .i_retire_valid  (retire_valid),
      .i_retire_job    (retire_job),
      .i_bus_err_valid (bus_err_valid),
      .i_bus_err_job   (bus_err_job),
      .i_singular_valid(singular_valid),
      .i_singular_job  (singular_job),
      .i_perf_busy     (perf_busy_count_r),
      .i_perf_visit    (perf_visit_count_r),
      .i_perf_vector   (rel_valid)
  );

  // DATA MOVER
`ifdef JSD_STREAM
  jsd_sif u_sif (
      .i_clk          (i_clk),
      .i_rst_n        (mover_rst_n_r),
      .i_killed       (killed),
      .i_launch_valid (launch_valid),
      .o_launch_ready (launch_ready),
      .i_launch       (launch),
      .i_s_axis_tvalid(port_s_axis_tvalid),
      .o_s_axis_tready(port_s_axis_tready),
      .i_s_axis_tdata (i_s_axis_tdata),
      .i_s_axis_tuser (i_s_axis_tuser),
      .i_s_axis_tlast (i_s_axis_tlast),
      .o_m_axis_tvalid(port_m_axis_tvalid),
      .i_m_axis_tready(port_m_axis_tready),
      .o_m_axis_tdata (o_m_axis_tdata),
      .o_m_axis_tkeep (o_m_axis_tkeep),
      .o_m_axis_tuser (o_m_axis_tuser),
      .o_m_axis_tlast (o_m_axis_tlast),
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
`else
  jsd_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (mover_rst_n_r),
      .i_killed       (killed),
      .i_launch_valid (launch_valid),
      .o_launch_ready (launch_ready),
      .i_launch       (launch),
      .o_axi_arvalid  (port_axi_arvalid),
      .i_axi_arready  (port_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .i_axi_rvalid   (port_axi_rvalid),
      .o_axi_rready   (port_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .o_axi_awvalid  (port_axi_awvalid),
      .i_axi_awready  (port_axi_awready),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_wvalid   (port_axi_wvalid),
      .i_axi_wready   (port_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (port_axi_bvalid),
      .o_axi_bready   (port_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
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
`endif

  // CHANNEL STORE
  jsd_hbuf u_hbuf (
      .i_clk              (i_clk),
      .i_rst_n            (hbuf_rst_n_r),
      .i_killed           (killed),
      .i_alloc_valid      (alloc_valid),
      .o_alloc_ready      (alloc_ready),
      .i_alloc            (alloc),
      .o_alloc_slot       (alloc_slot),
      .i_hbeat_valid      (hbeat_valid),
      .o_hbeat_ready      (hbeat_ready),
      .i_hbeat            (hbeat),
      .o_qin_valid        (qin_valid),
      .i_qin_ready        (qin_ready),
      .o_qin              (qin),
      .i_qout_valid       (qout_valid),
      .o_qout_ready       (qout_ready),
      .i_qout             (qout),
      .i_qhreq_valid      (qhreq_valid),
      .o_qhreq_ready      (qhreq_ready),
      .i_qhreq_slot       (qhreq_slot),
      .o_qhrsp_valid      (qhrsp_valid),
      .i_qhrsp_ready      (qhrsp_ready),
      .o_qhrsp            (qhrsp),
      .i_rreq_valid       (rreq_valid),
      .o_rreq_ready       (rreq_ready),
      .i_rreq             (rreq),
      .o_rrsp_valid       (rrsp_valid),
      .i_rrsp_ready       (rrsp_ready),
      .o_rrsp             (rrsp),
      .i_jobend_valid     (jobend_valid),
      .o_jobend_ready     (jobend_ready),
      .i_jobend_job       (jobend_job),
      .o_jobend_done_valid(jobend_done_valid),
      .o_jobend_done_job  (jobend_done_job),
      .o_singular_valid   (singular_valid),
      .o_singular_job     (singular_job)
  );

  // SORTED QR
  jsd_qrd u_qrd (
      .i_clk       (i_clk),
      .i_rst_n     (qrd_rst_n_r),
      .i_qin_valid (qin_valid),
      .o_qin_ready (qin_ready),
      .i_qin       (qin),
      .o_qout_valid(qout_valid),
      .i_qout_ready(qout_ready),
      .o_qout      (qout)
  );

  // Q^H Y
  jsd_qhy u_qhy (
      .i_clk        (i_clk),
      .i_rst_n      (qhy_rst_n_r),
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

  // DISPATCH
  jsd_disp #(
      .ENGINES  (ENGINES),
      .OUT_BYTES(OUT_BEAT_BYTES)
  ) u_disp (
      .i_clk              (i_clk),
      .i_rst_n            (disp_rst_n_r),
      .i_killed           (killed),
      .i_vrec_valid       (vrec_valid),
      .o_vrec_ready       (vrec_ready),
      .i_vrec             (vrec),
      .o_rreq_valid       (rreq_valid),
      .i_rreq_ready       (rreq_ready),
      .o_rreq             (rreq),
      .i_rrsp_valid       (rrsp_valid),
      .o_rrsp_ready       (rrsp_ready),
      .i_rrsp             (rrsp),
      .o_jobend_valid     (jobend_valid),
      .i_jobend_ready     (jobend_ready),
      .o_jobend_job       (jobend_job),
      .i_jobend_done_valid(jobend_done_valid),
      .i_jobend_done_job  (jobend_done_job),
      .i_ctx_req          (ctx_req),
      .o_load_valid       (load_valid),
      .o_load             (load),
      .o_alloc_valid      (roballoc_valid),
      .i_alloc_ready      (roballoc_ready),
      .o_alloc            (roballoc),
      .i_alloc_tag        (roballoc_tag),
      .i_rel_valid        (rel_valid),
      .i_rel_tag          (rel_tag),
      .i_rel_end_valid    (rel_end_valid),
      .o_trc_disp_valid   (port_trc_disp_valid),
      .o_trc_disp_job     (o_trc_disp_job),
      .o_trc_disp_sc      (o_trc_disp_sc)
  );

  // SEARCH ENGINES
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    jsd_eng #(
        .ENGINE_ID(e)
    ) u_eng (
        .i_clk       (i_clk),
        .i_rst_n     (eng_rst_n_r[e]),
        .i_killed    (killed),
        .o_ctx_req   (ctx_req[e*NUM_CTX+:NUM_CTX]),
        .i_load_valid(load_valid),
        .i_load      (load),
        .o_res_valid (res_valid[e]),
        .i_res_ready (res_ready[e]),
        .o_res       (res[e]),
        .o_perf_busy (perf_busy[e]),
        .o_perf_visit(perf_visit[e])
    );
  end

  // REORDER BUFFER
  jsd_rob #(
      .ENGINES(ENGINES)
  ) u_rob (
      .i_clk          (i_clk),
      .i_rst_n        (rob_rst_n_r),
      .i_killed       (killed),
      .i_alloc_valid  (roballoc_valid),
      .o_alloc_ready  (roballoc_ready),
      .i_alloc        (roballoc),
      .o_alloc_tag    (roballoc_tag),
      .i_res_valid    (res_valid),
      .o_res_ready    (res_ready),
      .i_res          (res),
      .o_chunk_valid  (chunk_valid),
      .i_chunk_ready  (chunk_ready),
      .o_chunk        (chunk),
      .o_rel_valid    (rel_valid),
      .o_rel_tag      (rel_tag),
      .o_rel_job      (rel_job),
      .o_rel_sc       (rel_sc),
      .o_rel_end_valid(rel_end_valid)
  );

  assign o_trc_rel_job = rel_job;
  assign o_trc_rel_sc  = rel_sc;

  // i_apb_pprot carries no meaning for this block
  logic unused_pprot;
  assign unused_pprot = ^i_apb_pprot;

  // ASSERTIONS
  // Vector entries allocated and not yet released, end markers excluded.
  logic [ROB_W:0] unreleased_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      unreleased_r <= '0;
    end else begin
      unreleased_r <= unreleased_r + (ROB_W + 1)'(roballoc_valid && roballoc_ready && !roballoc.eoj)
                      - (ROB_W + 1)'(rel_valid);
    end
  end

  a_release_allocated :
  assert property (@(posedge i_clk) disable iff (!out_of_reset) rel_valid |-> unreleased_r != '0)
  else $error("a vector was released that was not allocated");

  a_unreleased_bound :
  assert property (@(posedge i_clk) disable iff (!out_of_reset) unreleased_r <= (ROB_W + 1)'(ROB_DEPTH));

  a_perf_bound :
  assert property (@(posedge i_clk) disable iff (!out_of_reset)
    perf_busy_count_r <= ENG_W'(ENGINES) && perf_visit_count_r <= ENG_W'(ENGINES));

  // The first edge in reset clears the valids, so they are checked from the next edge on.
  a_trace_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_trc_disp_valid && !o_trc_rel_valid);

endmodule
