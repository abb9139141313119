// One ASAP7 SRAM macro, picked by its depth and width.
module jsd_ram_1p_macro #(
    parameter  int DEPTH      = 64,
    parameter  int WIDTH      = 256,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  if (DEPTH == 64 && WIDTH == 21) begin : g_fakeram7_64x21
    fakeram7_64x21 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 25) begin : g_fakeram7_64x25
    fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 28) begin : g_fakeram7_64x28
    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_fakeram7_64x256
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_fakeram7_128x64
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_fakeram7_256x32
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 34) begin : g_fakeram7_256x34
    fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : g_fakeram7_256x256
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 2048 && WIDTH == 39) begin : g_fakeram7_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_fakeram_32x46
    fakeram_32x46 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 20) begin : g_fakeram_64x20
    fakeram_64x20 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 22) begin : g_fakeram_64x22
    fakeram_64x22 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_fakeram_256x64
    fakeram_256x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 128) begin : g_fakeram_256x128
    fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 512 && WIDTH == 8) begin : g_fakeram_512x8
    fakeram_512x8 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_no_macro
    $error("jsd_ram_1p_macro: no SRAM macro is %0d x %0d", DEPTH, WIDTH);
  end

  // ASSERTIONS
  // The wrapper has no reset, so the enable itself is checked in jsd_ram_1p.
  // Every macro depth is a power of two, so the address port cannot leave
  // the array.
  default clocking @(posedge i_clk);
  endclocking

  a_request_known :
  assert property (i_en |-> !$isunknown({i_we, i_addr}));

endmodule
