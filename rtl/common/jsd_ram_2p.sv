// 1R1W RAM with registered read data, in flops or tiled register-file macros.
module jsd_ram_2p #(
    parameter  int DEPTH       = 32,
    parameter  int WIDTH       = 32,
    parameter  int MACRO_DEPTH = 0,                             // 0 picks the macro from DEPTH
    parameter  int MACRO_WIDTH = 0,
    localparam int ADDR_WIDTH  = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data
);

  localparam int MAX_FLOP_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > MAX_FLOP_BITS;

  // MACRO CHOICE
  function automatic int auto_macro_depth(int depth);
    if (depth <= 32) return 32;
    if (depth <= 64) return 64;
    return 128;
  endfunction

  function automatic int auto_macro_width(int macro_depth);
    return macro_depth == 32 ? 46 : 64;
  endfunction

  localparam int TILE_DEPTH = MACRO_DEPTH != 0 ? MACRO_DEPTH : auto_macro_depth(DEPTH);
  localparam int TILE_WIDTH = MACRO_WIDTH != 0 ? MACRO_WIDTH : auto_macro_width(TILE_DEPTH);

  // A read and a write of one address in the same cycle return the old
  // data. The flops give it by the nonblocking update, and the macros are
  // relied on to do the same.
  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;
    logic [WIDTH-1:0] read_word;

    // A depth that is not a power of two is read through an AND-OR mux, so
    // synthesis sees no read past the array.
    if (DEPTH == 2 ** ADDR_WIDTH) begin : g_full_range
      assign read_word = mem_r[i_rd_addr];
    end else begin : g_partial_range
      always_comb begin
        read_word = '0;
        for (int i = 0; i < DEPTH; i++) begin
          read_word |= mem_r[i] & {WIDTH{i_rd_addr == ADDR_WIDTH'(i)}};
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= read_word;
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_WIDTH = TILE_ADDR_WIDTH + (ROWS > 1 ? ROW_WIDTH : 0);
    localparam int PAD_WIDTH = COLS * TILE_WIDTH;
    localparam int ROW_CODES = 2 ** ROW_WIDTH;

    logic [FULL_ADDR_WIDTH-1:0] rd_full_addr;
    logic [FULL_ADDR_WIDTH-1:0] wr_full_addr;
    logic [ROW_WIDTH-1:0] rd_row;
    logic [ROW_WIDTH-1:0] wr_row;
    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] rd_data_row[ROW_CODES];
    logic [PAD_WIDTH-1:0] rd_data_pad;

    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_full_addr[FULL_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign wr_row = wr_full_addr[FULL_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_comb begin
      rd_full_addr = '0;
      rd_full_addr[ADDR_WIDTH-1:0] = i_rd_addr;
      wr_full_addr = '0;
      wr_full_addr[ADDR_WIDTH-1:0] = i_wr_addr;
      wr_data_pad = '0;
      wr_data_pad[WIDTH-1:0] = i_wr_data;
    end

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        jsd_ram_2p_macro #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk    (i_clk),
            .i_rd_en  (i_rd_en && rd_row == ROW_WIDTH'(r)),
            .i_rd_addr(rd_full_addr[TILE_ADDR_WIDTH-1:0]),
            .o_rd_data(rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .i_wr_en  (i_wr_en && wr_row == ROW_WIDTH'(r)),
            .i_wr_addr(wr_full_addr[TILE_ADDR_WIDTH-1:0]),
            .i_wr_data(wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Rows past the last tile read as zero, so the row select never
    // indexes past the array.
    for (genvar r = ROWS; r < ROW_CODES; r++) begin : g_spare_row
      assign rd_data_row[r] = '0;
    end

    // READ ROW SELECT
    // One row takes its read data straight from the tiles. A row register
    // there would select nothing but still sit on the read path.
    if (ROWS > 1) begin : g_row_select
      logic [ROW_WIDTH-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rd_row_r <= '0;
        end else if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign rd_data_pad = rd_data_row[rd_row_r];
    end else begin : g_single_row
      assign rd_data_pad = rd_data_row[0];
    end

    assign o_rd_data = rd_data_pad[WIDTH-1:0];

    if (PAD_WIDTH > WIDTH) begin : g_pad
      logic rd_data_unused;
      assign rd_data_unused = ^rd_data_pad[PAD_WIDTH-1:WIDTH];
    end
  end

  // ASSERTIONS
  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_enables_known :
  assert property (!$isunknown({i_rd_en, i_wr_en}));

  a_addr_known :
  assert property ((i_rd_en -> !$isunknown(i_rd_addr)) && (i_wr_en -> !$isunknown(i_wr_addr)));

  if (DEPTH != 2 ** ADDR_WIDTH) begin : g_range_check
    a_rd_addr_in_range :
    assert property (i_rd_en |-> i_rd_addr <= ADDR_WIDTH'(DEPTH - 1));

    a_wr_addr_in_range :
    assert property (i_wr_en |-> i_wr_addr <= ADDR_WIDTH'(DEPTH - 1));
  end

endmodule
