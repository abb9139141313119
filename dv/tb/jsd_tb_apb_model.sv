`timescale 1ns / 1ps
// Behavioral APB4 completer used to check the APB driver on its own.
module jsd_tb_apb_model
  import jsd_tb_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_psel,
  input  logic        i_penable,
  input  logic        i_pwrite,
  input  logic [11:0] i_paddr,
  input  logic [31:0] i_pwdata,
  input  logic [3:0]  i_pstrb,
  output logic        o_pready,
  output logic [31:0] o_prdata,
  output logic        o_pslverr,
  input  logic [2:0]  i_irq_set
);

  logic [31:0] ctrl_r;
  logic [2:0]  irq_status_r;
  logic        in_access_r;
  logic [1:0]  wait_left_r;
  logic [31:0] rnd_r;
  logic        rst_prev_n;
  int unsigned errors;
  int unsigned first_setup_cycle;  // cycles after reset at the first setup phase
  int unsigned cycles_since_reset;
  bit          setup_seen;

  function automatic logic [31:0] read_value(logic [11:0] addr, output logic err);
    err = 1'b0;
    case (addr)
      REG_ID:         return ID_VALUE;
      REG_CTRL:       return ctrl_r;
      REG_IRQ_STATUS: return {29'd0, irq_status_r};
      default: begin
        err = 1'b1;
        return 32'd0;
      end
    endcase
  endfunction

  always @(posedge i_clk) begin
    logic err;
    logic [31:0] value;
    if (!i_rst_n) begin
      ctrl_r       <= '0;
      irq_status_r <= '0;
      in_access_r  <= 1'b0;
      wait_left_r  <= '0;
      o_pready     <= 1'b0;
      o_prdata     <= '0;
      o_pslverr    <= 1'b0;
      rnd_r        <= 32'h0BAD_5EED;
      cycles_since_reset = 0;
      setup_seen = 1'b0;
    end else begin
      irq_status_r <= irq_status_r | i_irq_set;
      o_pready <= 1'b0;

      // SETUP
      if (i_psel && !i_penable) begin
        if (!setup_seen) first_setup_cycle = cycles_since_reset;
        setup_seen = 1'b1;
        if (in_access_r) begin
          errors++;
          $error("apb model: setup phase inside an access");
        end
        in_access_r <= 1'b1;
        rnd_r       <= xorshift(rnd_r);
        wait_left_r <= rnd_r[1:0];
        if (rnd_r[1:0] == 0) begin
          value = read_value(i_paddr, err);
          o_pready  <= 1'b1;
          o_prdata  <= i_pwrite ? 32'd0 : value;
          o_pslverr <= err;
        end
      end

      // ACCESS
      if (i_psel && i_penable) begin
        if (!in_access_r) begin
          errors++;
          $error("apb model: access phase without setup");
        end
        if (o_pready) begin
          in_access_r <= 1'b0;
          if (i_pwrite) begin
            void'(read_value(i_paddr, err));
            if (!err && i_pstrb == 4'hF) begin
              if (i_paddr == REG_CTRL) ctrl_r <= {31'd0, i_pwdata[0]};
              if (i_paddr == REG_IRQ_STATUS) irq_status_r <= (irq_status_r & ~i_pwdata[2:0]) | i_irq_set;
            end
          end
        end else begin
          wait_left_r <= wait_left_r - 1;
          if (wait_left_r == 1) begin
            value = read_value(i_paddr, err);
            o_pready  <= 1'b1;
            o_prdata  <= i_pwrite ? 32'd0 : value;
            o_pslverr <= err;
          end
        end
      end
      cycles_since_reset++;
    end
    rst_prev_n <= i_rst_n;
  end

endmodule
