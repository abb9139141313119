`timescale 1ns / 1ps
// Reset of the netlist from an unknown start, with every control output checked.
module jsd_netlist_reset_tb #(
  parameter int unsigned ENGINES      = 1,
  parameter int unsigned RESET_CYCLES = 8,
  parameter int unsigned IDLE_CYCLES  = 32
);

  // The stream build is selected by JSD_NETLIST_STREAM, since its bus ports
  // differ from the mm build's.
`ifdef JSD_NETLIST_STREAM
  localparam int unsigned DATA_W    = 64;
  localparam int unsigned IN_USER_W = 18;
`else
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned ID_W   = 4;
  localparam int unsigned DATA_W = 128;
`endif

  // CLOCK
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #1.389 i_clk = ~i_clk;

  // REQUESTER SIDE
  // Only the valids and selects of the requesters are held low, as the bus
  // protocols ask in reset. Every other input stays x, so no control output
  // can lean on a data, address or ready input of an idle bus.
  logic                 apb_psel = 1'b0;
  logic                 apb_penable = 1'b0;
  logic                 apb_pwrite;
  logic [11:0]          apb_paddr;
  logic [31:0]          apb_pwdata;
  logic [3:0]           apb_pstrb;
  logic [2:0]           apb_pprot;
`ifdef JSD_NETLIST_STREAM
  logic                 s_axis_tvalid = 1'b0;
  logic [DATA_W-1:0]    s_axis_tdata;
  logic [IN_USER_W-1:0] s_axis_tuser;
  logic                 s_axis_tlast;
  logic                 m_axis_tready;
`else
  logic                 axi_rvalid = 1'b0;
  logic                 axi_bvalid = 1'b0;
  logic                 axi_arready;
  logic                 axi_awready;
  logic                 axi_wready;
  logic [ID_W-1:0]      axi_rid;
  logic [DATA_W-1:0]    axi_rdata;
  logic [1:0]           axi_rresp;
  logic                 axi_rlast;
  logic [ID_W-1:0]      axi_bid;
  logic [1:0]           axi_bresp;
`endif

  // CONTROL OUTPUTS
  logic                 apb_pready;
  logic                 apb_pslverr;
  logic                 irq;
  logic                 trc_disp_valid;
  logic                 trc_rel_valid;
`ifdef JSD_NETLIST_STREAM
  logic                 s_axis_tready;
  logic                 m_axis_tvalid;
`else
  logic                 axi_arvalid;
  logic                 axi_rready;
  logic                 axi_awvalid;
  logic                 axi_wvalid;
  logic                 axi_bready;
`endif

  // DATA OUTPUTS
  logic [31:0]          apb_prdata;
  logic [5:0]           trc_disp_job;
  logic [15:0]          trc_disp_sc;
  logic [5:0]           trc_rel_job;
  logic [15:0]          trc_rel_sc;
`ifdef JSD_NETLIST_STREAM
  logic [DATA_W-1:0]    m_axis_tdata;
  logic [DATA_W/8-1:0]  m_axis_tkeep;
  logic [5:0]           m_axis_tuser;
  logic                 m_axis_tlast;
`else
  logic [ID_W-1:0]      axi_arid;
  logic [ADDR_W-1:0]    axi_araddr;
  logic [7:0]           axi_arlen;
  logic [2:0]           axi_arsize;
  logic [1:0]           axi_arburst;
  logic [3:0]           axi_arcache;
  logic [2:0]           axi_arprot;
  logic [ID_W-1:0]      axi_awid;
  logic [ADDR_W-1:0]    axi_awaddr;
  logic [7:0]           axi_awlen;
  logic [2:0]           axi_awsize;
  logic [1:0]           axi_awburst;
  logic [3:0]           axi_awcache;
  logic [2:0]           axi_awprot;
  logic [DATA_W-1:0]    axi_wdata;
  logic [DATA_W/8-1:0]  axi_wstrb;
  logic                 axi_wlast;
`endif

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
`ifdef JSD_NETLIST_STREAM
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
`else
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
`endif
    .o_trc_disp_valid (trc_disp_valid),
    .o_trc_disp_job   (trc_disp_job),
    .o_trc_disp_sc    (trc_disp_sc),
    .o_trc_rel_valid  (trc_rel_valid),
    .o_trc_rel_job    (trc_rel_job),
    .o_trc_rel_sc     (trc_rel_sc)
  );

  // CHECKS
`ifdef JSD_NETLIST_STREAM
  localparam int unsigned CONTROLS = 7;
`else
  localparam int unsigned CONTROLS = 10;
`endif

  typedef string names_t[CONTROLS];

  localparam names_t CONTROL_NAMES = '{
`ifdef JSD_NETLIST_STREAM
    "o_s_axis_tready", "o_m_axis_tvalid",
`else
    "o_axi_arvalid", "o_axi_rready", "o_axi_awvalid", "o_axi_wvalid", "o_axi_bready",
`endif
    "o_apb_pready", "o_apb_pslverr", "o_irq", "o_trc_disp_valid", "o_trc_rel_valid"
  };

  int unsigned errors = 0;

  // Bit i is the output named by CONTROL_NAMES[i].
  function automatic logic [CONTROLS-1:0] controls();
    return {trc_rel_valid, trc_disp_valid, irq, apb_pslverr, apb_pready,
`ifdef JSD_NETLIST_STREAM
            m_axis_tvalid, s_axis_tready};
`else
            axi_bready, axi_wvalid, axi_awvalid, axi_rready, axi_arvalid};
`endif
  endfunction

  // Every control output is sampled just before the rising edge. In reset the
  // specification has all of them low but PSLVERR, which only has to be known.
  task automatic check(input string phase, input bit low);
    logic [CONTROLS-1:0] value;
    value = controls();
    for (int unsigned i = 0; i < CONTROLS; i++) begin
      if ($isunknown(value[i])) begin
        $error("tb: %s is %b %s", CONTROL_NAMES[i], value[i], phase);
        errors++;
      end else if (low && value[i] && CONTROL_NAMES[i] != "o_apb_pslverr") begin
        $error("tb: %s is high %s", CONTROL_NAMES[i], phase);
        errors++;
      end
    end
  endtask

  // SEQUENCE
  initial begin
    $display("tb: start from x, reset for %0d cycles, %0d idle cycles, %0d engines",
             RESET_CYCLES, IDLE_CYCLES, ENGINES);
    i_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge i_clk);
    #2.0 check("in the last cycle of reset", 1'b1);
    @(negedge i_clk);
    i_rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(posedge i_clk);
      #2.0 check($sformatf("%0d cycles after reset", cycle + 1), 1'b0);
    end

    if (errors != 0) $fatal(1, "tb: %0d unknown or wrong control outputs", errors);
    $display("tb: all %0d control outputs known after reset", CONTROLS);
    $display("TEST PASSED");
    $finish;
  end

endmodule
