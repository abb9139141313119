// APB registers, descriptor ring, job launch and retirement, interrupts and counters.
module jsd_csr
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
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,
    output logic                    o_irq,

    // LAUNCH
    output logic                         o_launch_valid,
    input  logic                         i_launch_ready,
    output jsd_launch_t                  o_launch,
    output logic        [RING_DEPTH-1:0] o_killed,

    // JOB EVENTS
    input logic             i_retire_valid,
    input logic [JOB_W-1:0] i_retire_job,
    input logic             i_bus_err_valid,
    input logic [JOB_W-1:0] i_bus_err_job,
    input logic             i_singular_valid,
    input logic [JOB_W-1:0] i_singular_job,

    // COUNTERS
    input logic [ENG_W-1:0] i_perf_busy,
    input logic [ENG_W-1:0] i_perf_visit,
    input logic             i_perf_vector
);

  localparam int unsigned COUNT_W = 64;
  localparam logic [IDX_W-1:0] RING_SPAN = IDX_W'(RING_DEPTH);
  localparam logic [3:0] ENGINES_LOG2 = 4'($clog2(ENGINES));

  // ADDRESS MAP AND FIELDS
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned DESC_LSB = $clog2(DESC_W / 8);  // first entry bit in the ring window
  localparam int unsigned RING_LSB = DESC_LSB + JOB_W;
  localparam int unsigned STAT_LSB = WORD_LSB + JOB_W;  // one status word per entry
  localparam int unsigned IRQ_W = IRQ_SINGULAR + 1;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_FULL = 1;
  localparam int unsigned ABORT_GO = 0;
  localparam int unsigned PERF_EN = 0;
  localparam int unsigned PERF_CLEAR = 1;
`ifdef JSD_STREAM
  localparam logic BUILD_STREAM = 1'b1;
`else
  localparam logic BUILD_STREAM = 1'b0;
`endif
  localparam logic [31:0] VERSION_WORD = {
    8'(ENGINES), ENGINES_LOG2, 3'd0, BUILD_STREAM, VERSION_VALUE
  };

  // APB DECODE
  logic                  apb_access;
  logic                  win_sel;
  logic                  stat_sel;
  logic                  reg_sel;
  logic [     JOB_W-1:0] stat_entry;
  logic                  win_done;
  logic [APB_DATA_W-1:0] win_rdata;
  logic                  apb_done;
  logic                  wr_done;
  logic                  rd_done;
  logic                  wr_whole;
  logic [APB_ADDR_W-1:0] word_addr;

  // The address, strobes and doorbell value are captured in the setup phase,
  // so that read data and PSLVERR come from registers in the access phase.
  // The capture has no reset, because the setup phase of an access in the
  // first cycle after reset falls in the reset.
  logic [APB_ADDR_W-1:0] addr_r;
  logic                  write_r;
  logic                  whole_r;
  logic [     IDX_W-1:0] prod_new_r;

  always_ff @(posedge i_clk) begin
    if (i_apb_psel && !i_apb_penable) begin
      addr_r     <= {i_apb_paddr[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
      write_r    <= i_apb_pwrite;
      whole_r    <= &i_apb_pstrb;
      prod_new_r <= i_apb_pwdata[IDX_W-1:0];
    end
  end

  // An access phase is taken only after its own setup phase was seen. An
  // access that was up when the reset input fell, or whose setup phase fell
  // in the reset, never completes. The setup wins over the reset because
  // jsd_top opens PSEL one edge before this unit leaves its reset.
  logic setup_seen_r;

  always_ff @(posedge i_clk) begin
    if (i_apb_psel && !i_apb_penable) begin
      setup_seen_r <= 1'b1;
    end else if (!i_rst_n || apb_done) begin
      setup_seen_r <= 1'b0;
    end
  end

  assign apb_access = i_rst_n && i_apb_psel && i_apb_penable && setup_seen_r;
  assign word_addr  = addr_r;
  assign win_sel    = addr_r[APB_ADDR_W-1:RING_LSB] == REG_RING[APB_ADDR_W-1:RING_LSB];
  assign stat_sel   = addr_r[APB_ADDR_W-1:STAT_LSB] == REG_JOB_STAT[APB_ADDR_W-1:STAT_LSB];
  assign reg_sel    = !win_sel && !stat_sel;
  assign stat_entry = addr_r[STAT_LSB-1:WORD_LSB];
  assign apb_done   = apb_access && (!win_sel || win_done);
  assign wr_done    = apb_done && write_r;
  assign rd_done    = apb_done && !write_r;
  assign wr_whole   = whole_r;

  // RING INDICES
  logic [IDX_W-1:0] prod_r;
  logic [IDX_W-1:0] cons_r;
  logic [IDX_W-1:0] launch_idx;
  logic [IDX_W-1:0] rung_count;
  logic [IDX_W-1:0] prod_new;
  logic [IDX_W-1:0] rung_count_new;
  logic             prod_write;
  logic             prod_ok;
  logic             prod_move;
  logic             enable_r;
  logic             retire_fire;

  assign rung_count     = prod_r - cons_r;
  assign prod_new       = prod_new_r;
  assign rung_count_new = prod_new - cons_r;
  assign prod_write     = wr_done && reg_sel && word_addr == REG_PROD_IDX && wr_whole;
  assign prod_ok        = rung_count_new <= RING_SPAN && rung_count_new >= rung_count;
  assign prod_move      = prod_write && prod_ok && prod_new != prod_r;
  assign retire_fire    = i_retire_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_r <= '0;
      cons_r <= '0;
    end else begin
      if (prod_move) begin
        prod_r <= prod_new;
      end
      if (retire_fire) begin
        cons_r <= cons_r + 1'b1;
      end
    end
  end

  // RING AND LAUNCHER
  jsd_csr_ring u_ring (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_win_req     (apb_access && win_sel),
      .i_win_write   (write_r),
      .i_win_entry   (addr_r[RING_LSB-1:DESC_LSB]),
      .i_win_word    (addr_r[DESC_LSB-1:WORD_LSB]),
      .i_win_wdata   (i_apb_pwdata),
      .i_win_strb    (i_apb_pstrb),
      .o_win_done    (win_done),
      .o_win_rdata   (win_rdata),
      .i_enable      (enable_r),
      .i_prod_idx    (prod_r),
      .o_launch_idx  (launch_idx),
      .o_launch_valid(o_launch_valid),
      .i_launch_ready(i_launch_ready),
      .o_launch      (o_launch)
  );

  // ENTRY MASKS
  logic [RING_DEPTH-1:0] rung_mask;
  logic [RING_DEPTH-1:0] ring_new_mask;  // entries rung by this PROD_IDX write
  logic [RING_DEPTH-1:0] retire_mask;
  logic                  abort_write;
  logic                  launch_fire;

  assign abort_write = wr_done && reg_sel && word_addr == REG_ABORT && wr_whole
      && i_apb_pwdata[ABORT_GO];
  assign launch_fire = o_launch_valid && i_launch_ready;

  // Ring distances are taken modulo the ring size before they are widened,
  // so an entry past the wrap compares by its distance.
  logic [RING_DEPTH-1:0][JOB_W-1:0] from_cons;
  logic [RING_DEPTH-1:0][JOB_W-1:0] from_prod;

  always_comb begin
    for (int e = 0; e < RING_DEPTH; e++) begin
      from_cons[e] = JOB_W'(e) - cons_r[JOB_W-1:0];
      from_prod[e] = JOB_W'(e) - prod_r[JOB_W-1:0];
      rung_mask[e] = IDX_W'(from_cons[e]) < rung_count;
      ring_new_mask[e] = prod_move && IDX_W'(from_prod[e]) < rung_count_new - rung_count;
      retire_mask[e] = retire_fire && JOB_W'(e) == cons_r[JOB_W-1:0];
    end
  end

  // PER-JOB STATE
  jsd_kill_e                  cause_r    [RING_DEPTH];
  logic      [RING_DEPTH-1:0] desc_bad_r;
  logic      [RING_DEPTH-1:0] irq_req_r;
  logic      [RING_DEPTH-1:0] singular_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < RING_DEPTH; e++) begin
        cause_r[e] <= KILL_NONE;
      end
      desc_bad_r <= '0;
      irq_req_r  <= '0;
      singular_r <= '0;
    end else begin
      for (int e = 0; e < RING_DEPTH; e++) begin
        if (retire_mask[e]) begin
          cause_r[e]    <= KILL_NONE;
          desc_bad_r[e] <= 1'b0;
          irq_req_r[e]  <= 1'b0;
          singular_r[e] <= 1'b0;
        end else if (rung_mask[e]) begin
          // First cause wins. An abort in the launch cycle wins over a bad descriptor.
          if (cause_r[e] == KILL_NONE && !desc_bad_r[e]) begin
            if (abort_write) begin
              cause_r[e] <= KILL_ABORT;
            end else if (i_bus_err_valid && i_bus_err_job == JOB_W'(e)) begin
              cause_r[e] <= KILL_BUS;
            end else if (launch_fire && o_launch.job == JOB_W'(e)) begin
              desc_bad_r[e] <= o_launch.bad;
            end
          end
          if (launch_fire && o_launch.job == JOB_W'(e)) begin
            irq_req_r[e] <= o_launch.params.irq;
          end
          if (i_singular_valid && i_singular_job == JOB_W'(e)) begin
            singular_r[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < RING_DEPTH; e++) begin
      o_killed[e] = cause_r[e] != KILL_NONE;
    end
  end

  // RETIREMENT
  localparam int unsigned FLAGS_W = STAT_BUS_ERR - STAT_DONE + 1;

  logic [  JOB_W-1:0] retire_entry;
  logic [       31:0] retire_word;
  logic [FLAGS_W-1:0] job_flags_r   [RING_DEPTH];  // status word bits DONE to BUS_ERR
  logic [       31:0] last_stat_r;
  logic               retire_killed;

  assign retire_entry = cons_r[JOB_W-1:0];

  always_comb begin
    retire_word = '0;
    retire_word[JOB_W-1:0] = retire_entry;
    retire_word[STAT_DONE] = 1'b1;
    retire_word[STAT_ABORTED] = cause_r[retire_entry] == KILL_ABORT;
    retire_word[STAT_BAD_DESC] = desc_bad_r[retire_entry];
    retire_word[STAT_SINGULAR] = singular_r[retire_entry] && cause_r[retire_entry] == KILL_NONE
        && !desc_bad_r[retire_entry];
    retire_word[STAT_BUS_ERR] = cause_r[retire_entry] == KILL_BUS;
  end

  assign retire_killed = retire_word[STAT_ABORTED] || retire_word[STAT_BAD_DESC]
      || retire_word[STAT_BUS_ERR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < RING_DEPTH; e++) begin
        job_flags_r[e] <= '0;
      end
      last_stat_r <= '0;
    end else begin
      for (int e = 0; e < RING_DEPTH; e++) begin
        if (retire_mask[e]) begin
          job_flags_r[e] <= retire_word[STAT_BUS_ERR:STAT_DONE];
        end else if (ring_new_mask[e]) begin
          job_flags_r[e] <= '0;
        end
      end
      if (retire_fire) begin
        last_stat_r <= retire_word;
      end
    end
  end

  // INTERRUPTS
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic             irq_r;

  assign irq_set[IRQ_DONE] = retire_fire && irq_req_r[retire_entry];
  assign irq_set[IRQ_ERROR] = retire_fire && retire_killed;
  assign irq_set[IRQ_SINGULAR] = retire_fire && retire_word[STAT_SINGULAR];
  assign irq_clear = wr_done && reg_sel && word_addr == REG_IRQ_STATUS && wr_whole
      ? i_apb_pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (wr_done && reg_sel && word_addr == REG_IRQ_ENABLE && wr_whole) begin
        irq_enable_r <= i_apb_pwdata[IRQ_W-1:0];
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r && i_rst_n;

  // CONTROL
  logic perf_en_r;
  logic perf_clear;

  assign perf_clear = wr_done && reg_sel && word_addr == REG_PERF_CTRL && wr_whole
      && i_apb_pwdata[PERF_CLEAR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      perf_en_r <= 1'b0;
    end else begin
      if (wr_done && reg_sel && word_addr == REG_CTRL && wr_whole) begin
        enable_r <= i_apb_pwdata[CTRL_ENABLE];
      end
      if (wr_done && reg_sel && word_addr == REG_PERF_CTRL && wr_whole) begin
        perf_en_r <= i_apb_pwdata[PERF_EN];
      end
    end
  end

  // PERFORMANCE COUNTERS
  // Each 64-bit counter adds into its low half and carries into the high
  // half one cycle later, to keep the add from the port short. A high half
  // captured by a LO read takes in the carry still on its way.
  localparam int unsigned HALF_W = COUNT_W / 2;

  typedef struct packed {
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] low;
    logic              carry;  // owed to the high half
  } count_t;

  localparam int unsigned COUNT_CYCLES = 0;
  localparam int unsigned COUNT_BUSY = 1;
  localparam int unsigned COUNT_PAIRS = 2;
  localparam int unsigned NUM_COUNTS = 3;

  count_t [NUM_COUNTS-1:0]             count_r;
  logic   [NUM_COUNTS-1:0][HALF_W-1:0] count_step;
  logic   [NUM_COUNTS-1:0][HALF_W-1:0] count_high;  // high half with the carry owed
  logic   [          31:0]             vectors_r;
  logic   [NUM_COUNTS-1:0][HALF_W-1:0] count_hi_r;  // HI halves captured by a LO read

  assign count_step[COUNT_CYCLES] = HALF_W'(1'b1);
  assign count_step[COUNT_BUSY]   = HALF_W'(i_perf_busy);
  assign count_step[COUNT_PAIRS]  = HALF_W'(i_perf_visit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || perf_clear) begin
      count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTS; c++) begin
        count_r[c].high <= count_high[c];
        if (perf_en_r) begin
          {count_r[c].carry, count_r[c].low} <= {1'b0, count_r[c].low} + {1'b0, count_step[c]};
        end else begin
          count_r[c].carry <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || perf_clear) begin
      vectors_r <= '0;
    end else if (perf_en_r) begin
      vectors_r <= vectors_r + 32'(i_perf_vector);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_COUNTS; c++) begin
      count_high[c] = count_r[c].high + HALF_W'(count_r[c].carry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || perf_clear) begin
      count_hi_r <= '0;
    end else if (rd_done && reg_sel) begin
      if (word_addr == REG_CYCLES_LO) count_hi_r[COUNT_CYCLES] <= count_high[COUNT_CYCLES];
      if (word_addr == REG_BUSY_LO) count_hi_r[COUNT_BUSY] <= count_high[COUNT_BUSY];
      if (word_addr == REG_PAIRS_LO) count_hi_r[COUNT_PAIRS] <= count_high[COUNT_PAIRS];
    end
  end

  // READ DATA
  logic [APB_DATA_W-1:0] reg_rdata;
  logic                  reg_mapped;
  logic [   FLAGS_W-1:0] stat_flags;
  logic [          31:0] stat_word;

  assign stat_flags = job_flags_r[stat_entry];

  always_comb begin
    stat_word = '0;
    stat_word[STAT_BUS_ERR:STAT_DONE] = stat_flags;
    if (stat_word[STAT_DONE]) begin
      stat_word[JOB_W-1:0] = stat_entry;
    end else begin
      stat_word = '0;
    end
  end

  always_comb begin
    reg_rdata  = '0;
    reg_mapped = 1'b1;
    case (word_addr)
      REG_ID:         reg_rdata = ID_VALUE;
      REG_VERSION:    reg_rdata = VERSION_WORD;
      REG_CTRL:       reg_rdata[CTRL_ENABLE] = enable_r;
      REG_STATUS: begin
        reg_rdata[STATUS_BUSY] = rung_count != '0;
        reg_rdata[STATUS_FULL] = rung_count == RING_SPAN;
      end
      REG_PROD_IDX:   reg_rdata = 32'(prod_r);
      REG_CONS_IDX:   reg_rdata = 32'(cons_r);
      REG_ABORT:      reg_rdata = '0;
      REG_LAST_STAT:  reg_rdata = last_stat_r;
      REG_IRQ_STATUS: reg_rdata = 32'(irq_status_r);
      REG_IRQ_ENABLE: reg_rdata = 32'(irq_enable_r);
      REG_PERF_CTRL:  reg_rdata[PERF_EN] = perf_en_r;
      REG_CYCLES_LO:  reg_rdata = count_r[COUNT_CYCLES].low;
      REG_CYCLES_HI:  reg_rdata = count_hi_r[COUNT_CYCLES];
      REG_BUSY_LO:    reg_rdata = count_r[COUNT_BUSY].low;
      REG_BUSY_HI:    reg_rdata = count_hi_r[COUNT_BUSY];
      REG_PAIRS_LO:   reg_rdata = count_r[COUNT_PAIRS].low;
      REG_PAIRS_HI:   reg_rdata = count_hi_r[COUNT_PAIRS];
      REG_VECTORS:    reg_rdata = vectors_r;
      default:        reg_mapped = 1'b0;
    endcase
  end

  // Read data depends on registers only and is valid with PREADY.
  always_comb begin
    o_apb_prdata  = '0;
    o_apb_pslverr = 1'b0;
    if (win_sel) begin
      o_apb_prdata = write_r ? '0 : win_rdata;
    end else if (stat_sel) begin
      o_apb_prdata = write_r ? '0 : stat_word;
    end else begin
      o_apb_prdata = write_r || !reg_mapped ? '0 : reg_rdata;
      o_apb_pslverr = apb_done
          && (!reg_mapped || (write_r && word_addr == REG_PROD_IDX && wr_whole && !prod_ok));
    end
  end

  assign o_apb_pready = apb_done;

  // UNUSED
  logic unused;

  assign unused = ^{i_apb_paddr[1:0], i_retire_job, launch_idx};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rung_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rung_count <= RING_SPAN);

  a_launch_within_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_idx - cons_r <= rung_count);

  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> i_retire_job == cons_r[JOB_W-1:0]);

  a_retire_launched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> launch_idx != cons_r);

  a_events_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_retire_valid, i_bus_err_valid, i_singular_valid, i_launch_ready}
  ));

  a_launch_rung :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_launch_valid |-> rung_mask[o_launch.job]);

  a_setup_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable && $past(
      i_apb_psel && !i_apb_penable
  ) |-> setup_seen_r);

  a_unseen_access_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && !setup_seen_r |-> !o_apb_pready);

  // A waiting access may be left only when the reset input falls. The input
  // drops PSEL at once and reaches this unit through a register in jsd_top,
  // so the unit's own reset follows one edge later.
  localparam int unsigned SETUP_W = APB_ADDR_W + 1 + APB_DATA_W + APB_DATA_W / 8;

  logic               apb_wait_r;  // access phase without PREADY
  logic               apb_left_r;  // that access left the bus without PREADY
  logic [SETUP_W-1:0] apb_setup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_wait_r <= 1'b0;
      apb_left_r <= 1'b0;
    end else begin
      apb_wait_r <= i_apb_psel && i_apb_penable && !o_apb_pready;
      apb_left_r <= apb_wait_r && !i_apb_psel;
    end
    apb_setup_r <= {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb};
  end

  a_apb_setup_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_wait_r && i_apb_psel
      |-> {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb} === apb_setup_r);

  a_apb_left_for_reset :
  assert property (@(posedge i_clk) apb_left_r |-> !i_rst_n);

  a_killed_is_rung :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_killed & ~rung_mask) == '0);

  // The two halves of each counter step exactly as one 64-bit counter, from
  // any value.
  logic [NUM_COUNTS-1:0][COUNT_W-1:0] count_value;

  always_comb begin
    for (int c = 0; c < NUM_COUNTS; c++) begin
      count_value[c] = {count_high[c], count_r[c].low};
    end
  end

  // The expected value is registered here, because Verilator 5.052 shares
  // the state of a multi-cycle property among the copies of a generate loop.
  for (genvar c = 0; c < NUM_COUNTS; c++) begin : g_count_checks
    logic               step_check_r;  // the last edge was out of reset and did not clear
    logic [COUNT_W-1:0] count_next_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        step_check_r <= 1'b0;
      end else begin
        step_check_r <= !perf_clear;
      end
      count_next_r <= count_value[c] + (perf_en_r ? COUNT_W'(count_step[c]) : '0);
    end

    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        step_check_r |-> count_value[c] == count_next_r);
  end

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready && !o_irq && !o_launch_valid);
`endif

endmodule
