// One-port RAM with registered read data, in flops or tiled SRAM macros.
module jsd_ram_1p #(
    parameter  int DEPTH       = 64,
    parameter  int WIDTH       = 32,
    parameter  int MACRO_DEPTH = 0,                             // 0 picks the macro from DEPTH
    parameter  int MACRO_WIDTH = 0,
    localparam int ADDR_WIDTH  = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  localparam int MAX_FLOP_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > MAX_FLOP_BITS;

  // MACRO CHOICE
  function automatic int auto_macro_depth(int depth);
    if (depth <= 32) return 32;
    if (depth <= 64) return 64;
    if (depth <= 128) return 128;
    if (depth <= 1024) return 256;
    return 2048;
  endfunction

  function automatic int auto_macro_width(int macro_depth);
    case (macro_depth)
      32: return 46;
      64: return 256;
      128: return 64;
      256: return 128;
      default: return 39;
    endcase
  endfunction

  localparam int TILE_DEPTH = MACRO_DEPTH != 0 ? MACRO_DEPTH : auto_macro_depth(DEPTH);
  localparam int TILE_WIDTH = MACRO_WIDTH != 0 ? MACRO_WIDTH : auto_macro_width(TILE_DEPTH);

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic [WIDTH-1:0] read_word;

    // A depth that is not a power of two is read through an AND-OR mux, so
    // synthesis sees no read past the array.
    if (DEPTH == 2 ** ADDR_WIDTH) begin : g_full_range
      assign read_word = mem_r[i_addr];
    end else begin : g_partial_range
      always_comb begin
        read_word = '0;
        for (int i = 0; i < DEPTH; i++) begin
          read_word |= mem_r[i] & {WIDTH{i_addr == ADDR_WIDTH'(i)}};
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= read_word;
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_WIDTH = TILE_ADDR_WIDTH + (ROWS > 1 ? ROW_WIDTH : 0);
    localparam int PAD_WIDTH = COLS * TILE_WIDTH;
    localparam int ROW_CODES = 2 ** ROW_WIDTH;

    logic [FULL_ADDR_WIDTH-1:0] full_addr;
    logic [TILE_ADDR_WIDTH-1:0] tile_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] rdata_row[ROW_CODES];
    logic [PAD_WIDTH-1:0] rdata_pad;

    assign tile_addr = full_addr[TILE_ADDR_WIDTH-1:0];

    if (ROWS > 1) begin : g_rows
      assign row = full_addr[FULL_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : g_one_row
      assign row = '0;
    end

    always_comb begin
      full_addr = '0;
      full_addr[ADDR_WIDTH-1:0] = i_addr;
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
    end

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        jsd_ram_1p_macro #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_en   (i_en && row == ROW_WIDTH'(r)),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .o_rdata(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Rows past the last tile read as zero, so the row select never
    // indexes past the array.
    for (genvar r = ROWS; r < ROW_CODES; r++) begin : g_spare_row
      assign rdata_row[r] = '0;
    end

    // READ ROW SELECT
    // One row takes its read data straight from the tiles. A row register
    // there would select nothing but still sit on the read path.
    if (ROWS > 1) begin : g_row_select
      logic [ROW_WIDTH-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          row_r <= '0;
        end else if (i_en && !i_we) begin
          row_r <= row;
        end
      end

      assign rdata_pad = rdata_row[row_r];
    end else begin : g_single_row
      assign rdata_pad = rdata_row[0];
    end

    assign o_rdata = rdata_pad[WIDTH-1:0];

    if (PAD_WIDTH > WIDTH) begin : g_pad
      logic rdata_unused;
      assign rdata_unused = ^rdata_pad[PAD_WIDTH-1:WIDTH];
    end
  end

  // ASSERTIONS
  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_enable_known :
  assert property (!$isunknown(i_en));

  a_request_known :
  assert property (i_en |-> !$isunknown({i_we, i_addr}));

  if (DEPTH != 2 ** ADDR_WIDTH) begin : g_range_check
    a_addr_in_range :
    assert property (i_en |-> i_addr <= ADDR_WIDTH'(DEPTH - 1));
  end

endmodule
