`timescale 1ns / 1ps
// Reset of the stream netlist from an unknown start, with every control output checked.
module jsd_netlist_stream_reset_tb #(
  parameter int unsigned ENGINES      = 1,
  parameter int unsigned RESET_CYCLES = 8,
  parameter int unsigned IDLE_CYCLES  = 32
);

  localparam int unsigned DATA_W    = 64;
  localparam int unsigned IN_USER_W = 18;

  // CLOCK
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #1.389 i_clk = ~i_clk;

  // REQUESTER SIDE
  // Only the valids and the APB select are held low, as the protocols ask in
  // reset. The output stream's ready and every data input stay x, so no
  // control output can lean on them.
  logic                 apb_psel = 1'b0;
  logic                 apb_penable = 1'b0;
  logic                 s_axis_tvalid = 1'b0;
  logic                 apb_pwrite;
  logic [11:0]          apb_paddr;
  logic [31:0]          apb_pwdata;
  logic [3:0]           apb_pstrb;
  logic [2:0]           apb_pprot;
  logic [DATA_W-1:0]    s_axis_tdata;
  logic [IN_USER_W-1:0] s_axis_tuser;
  logic                 s_axis_tlast;
  logic                 m_axis_tready;

  // CONTROL OUTPUTS
  logic                 apb_pready;
  logic                 apb_pslverr;
  logic                 irq;
  logic                 s_axis_tready;
  logic                 m_axis_tvalid;
  logic                 trc_disp_valid;
  logic                 trc_rel_valid;

  // DATA OUTPUTS
  logic [31:0]          apb_prdata;
  logic [DATA_W-1:0]    m_axis_tdata;
  logic [DATA_W/8-1:0]  m_axis_tkeep;
  logic [5:0]           m_axis_tuser;
  logic                 m_axis_tlast;
  logic [5:0]           trc_disp_job;
  logic [15:0]          trc_disp_sc;
  logic [5:0]           trc_rel_job;
  logic [15:0]          trc_rel_sc;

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

  // CHECKS
  localparam int unsigned CONTROLS = 7;

  typedef string names_t[CONTROLS];

  localparam names_t CONTROL_NAMES = '{
    "o_apb_pready", "o_apb_pslverr", "o_irq", "o_s_axis_tready", "o_m_axis_tvalid",
    "o_trc_disp_valid", "o_trc_rel_valid"
  };

  int unsigned errors = 0;

  function automatic logic [CONTROLS-1:0] controls();
    return {trc_rel_valid, trc_disp_valid, m_axis_tvalid, s_axis_tready, irq, apb_pslverr,
            apb_pready};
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
