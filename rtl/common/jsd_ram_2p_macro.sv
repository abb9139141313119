// One ASAP7 1R1W register-file macro, picked by its depth and width.
module jsd_ram_2p_macro #(
    parameter  int DEPTH      = 32,
    parameter  int WIDTH      = 46,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data
);

  if (DEPTH == 32 && WIDTH == 46) begin : g_fakeregfile_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in ('1)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_fakeregfile_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in ('1)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_fakeregfile_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in ('1)
    );
  end else begin : g_no_macro
    $error("jsd_ram_2p_macro: no register-file macro is %0d x %0d", DEPTH, WIDTH);
  end

  // ASSERTIONS
  // The wrapper has no reset, so the enables themselves are checked in
  // jsd_ram_2p. Every macro depth is a power of two, so the address ports
  // cannot leave the array.
  default clocking @(posedge i_clk);
  endclocking

  a_rd_addr_known :
  assert property (i_rd_en |-> !$isunknown(i_rd_addr));

  a_wr_addr_known :
  assert property (i_wr_en |-> !$isunknown(i_wr_addr));

endmodule
