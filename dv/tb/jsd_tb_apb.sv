`timescale 1ns / 1ps
// APB4 requester driven by tasks, with reset control and a first-cycle access.
module jsd_tb_apb
  import jsd_tb_pkg::*;
#(
  parameter int unsigned WAIT_LIMIT = 1000
) (
  input  logic        i_clk,
  output logic        o_rst_n,
  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [11:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [3:0]  o_pstrb,
  output logic [2:0]  o_pprot,
  input  logic        i_pready,
  input  logic [31:0] i_prdata,
  input  logic        i_pslverr
);

  localparam realtime SAMPLE_DELAY = 0.9ns;  // after the falling edge

  int unsigned accesses;
  int unsigned errors;
  int unsigned wait_states;
  int unsigned max_waits;  // most wait states of one access
  int unsigned low_edges;  // rising edges that sampled the reset low, since it fell
  bit          busy;

  always @(posedge i_clk) low_edges <= (o_rst_n === 1'b0) ? low_edges + 1 : 0;

  initial begin
    o_rst_n   = 1'b0;
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // Signals are driven on the falling edge and sampled just before the rising
  // edge. Nonblocking drives from tasks were reordered by one simulator when
  // an access followed another in the same time step.
  always @(negedge i_clk) begin
    if (!busy) begin
      o_psel    = 1'b0;
      o_penable = 1'b0;
    end
  end

  task automatic access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, input bit on_edge, output logic [31:0] rdata,
                        output logic slverr);
    int unsigned waits;
    busy = 1'b1;
    if (!on_edge) @(negedge i_clk);

    // SETUP
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : 32'h0;
    o_pstrb   = write ? strb : 4'h0;
    o_pprot   = 3'b000;
    @(negedge i_clk);

    // ACCESS
    o_penable = 1'b1;
    waits = 0;
    forever begin
      #(SAMPLE_DELAY);
      if (i_pready === 1'b1) break;
      if (i_pready !== 1'b0) begin
        errors++;
        $error("apb: PREADY unknown at 0x%03h", addr);
      end
      waits++;
      wait_states++;
      if (waits > WAIT_LIMIT) begin
        errors++;
        $error("apb: no PREADY within %0d cycles at 0x%03h", WAIT_LIMIT, addr);
        break;
      end
      @(negedge i_clk);
    end
    if (waits > max_waits) max_waits = waits;
    rdata  = i_prdata;
    slverr = i_pslverr;
    if ($isunknown(i_pslverr) || (!write && $isunknown(i_prdata))) begin
      errors++;
      $error("apb: unknown read data or PSLVERR at 0x%03h", addr);
    end
    @(posedge i_clk);
    busy = 1'b0;
    accesses++;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic slverr);
    logic [31:0] unused;
    access(1'b1, addr, data, strb, 1'b0, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    access(1'b0, addr, 32'h0, 4'h0, 1'b0, data, slverr);
  endtask

  // Reset for a number of cycles, then read ID with its setup phase sampled at
  // the first rising edge that sees the reset high.
  task automatic reset(input int unsigned cycles, output logic [31:0] id,
                       output logic slverr);
    busy = 1'b1;
    @(negedge i_clk);
    o_rst_n   = 1'b0;
    o_psel    = 1'b0;
    o_penable = 1'b0;
    repeat (cycles) @(negedge i_clk);
    o_rst_n = 1'b1;
    access(1'b0, REG_ID, 32'h0, 4'h0, 1'b1, id, slverr);
  endtask

  // Reset held until exactly edges rising edges have sampled it low, counting
  // those since it fell, so that a reset from time zero can last one cycle.
  task automatic reset_edges(input int unsigned edges, output logic [31:0] id,
                             output logic slverr);
    busy = 1'b1;
    if (o_rst_n !== 1'b0) begin
      @(negedge i_clk);
      o_rst_n   = 1'b0;
      o_psel    = 1'b0;
      o_penable = 1'b0;
    end
    while (low_edges < ((edges == 0) ? 1 : edges)) @(negedge i_clk);
    o_rst_n = 1'b1;
    access(1'b0, REG_ID, 32'h0, 4'h0, 1'b1, id, slverr);
  endtask

  // An access to addr whose setup phase starts lead cycles before the cycle in
  // which the reset falls (cycle 0). The requester keeps the access up to
  // cycle hold-1 and abandons it from cycle hold on, unless PREADY ended it
  // first. done_edge is the rising edge that completed it, counted so that
  // edge 1 is the first to sample the reset low, and up has bit c set when the
  // access was up in cycle c (0 or 1). waits counts its wait states before
  // cycle 0. The reset lasts edges rising edges, and ID is then read in the
  // first cycle after it.
  task automatic reset_in_access(input logic write, input logic [11:0] addr,
                                 input logic [31:0] wdata, input int unsigned lead,
                                 input int unsigned hold, input int unsigned edges,
                                 output bit done, output int done_edge, output logic [1:0] up,
                                 output int unsigned waits, output realtime fall_time,
                                 output logic [31:0] rdata, output logic slverr,
                                 output logic [31:0] id, output logic id_slverr);
    bit active;
    busy      = 1'b1;
    done      = 1'b0;
    done_edge = 0;
    up        = 2'b00;
    waits     = 0;
    rdata     = '0;
    slverr    = 1'b0;
    active    = 1'b1;
    @(negedge i_clk);
    for (int step = -int'(lead); ; step++) begin
      if (step == 0) begin
        o_rst_n   = 1'b0;
        fall_time = $realtime;
      end
      if (step >= int'(hold)) active = 1'b0;
      o_psel    = active;
      o_penable = active && step > -int'(lead);
      o_pwrite  = write;
      o_paddr   = addr;
      o_pwdata  = write ? wdata : 32'h0;
      o_pstrb   = write ? 4'hF : 4'h0;
      o_pprot   = 3'b000;
      if (active && step inside {0, 1}) up[step] = 1'b1;
      #(SAMPLE_DELAY);
      if (o_penable && i_pready === 1'b1) begin
        done      = 1'b1;
        done_edge = step + 1;
        rdata     = i_prdata;
        slverr    = i_pslverr;
        active    = 1'b0;
      end else if (o_penable && step < 0) begin
        waits++;
      end
      if (step >= 1 && !active) break;
      @(negedge i_clk);
    end

    @(negedge i_clk);
    o_psel    = 1'b0;
    o_penable = 1'b0;
    while (low_edges < edges) @(negedge i_clk);
    o_rst_n = 1'b1;
    access(1'b0, REG_ID, 32'h0, 4'h0, 1'b1, id, id_slverr);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

endmodule
