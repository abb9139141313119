// Column buffer of a QR step with its header queue and room counters.
module jsd_qrd_buf
  import jsd_pkg::*;
  import jsd_qrd_pkg::*;
#(
    parameter int ROWS = 8
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_col_valid,
    input  logic                            i_col_first,
    input  jsd_qrd_cval_t [       ROWS-1:0] i_col_data,
    input  logic          [     NORM_W-1:0] i_col_norm,
    input  logic          [   STREAM_W-1:0] i_col_stream,
    input  logic                            i_hdr_valid,
    input  jsd_qrd_hdr_t                    i_hdr,
    input  logic                            i_reserve,
    input  logic          [      LABEL_W:0] i_reserve_cols,
    output logic          [    COUNT_W-1:0] o_free_cols,
    output logic          [HDR_COUNT_W-1:0] o_free_hdrs,
    output logic                            o_head_valid,
    output jsd_qrd_hdr_t                    o_head,
    input  logic                            i_head_pop,
    input  logic                            i_rd_en,
    input  logic          [ COL_ADDR_W-1:0] i_rd_addr,
    output jsd_qrd_cval_t [       ROWS-1:0] o_rd_data,
    output logic          [     NORM_W-1:0] o_rd_norm,
    output logic          [   STREAM_W-1:0] o_rd_stream,
    input  logic                            i_release,
    input  logic          [      LABEL_W:0] i_release_cols
);

  localparam int HDR_W = $bits(jsd_qrd_hdr_t);

  typedef struct packed {
    logic [STREAM_W-1:0]      stream;
    logic [NORM_W-1:0]        norm;
    jsd_qrd_cval_t [ROWS-1:0] data;
  } word_t;

  // WRITE
  logic  [COL_ADDR_W-1:0] wr_ptr_r;
  logic  [COL_ADDR_W-1:0] base_r;
  logic  [COL_ADDR_W-1:0] base;
  word_t                  wr_word;
  word_t                  rd_word;

  assign base = i_col_first ? wr_ptr_r : base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      base_r   <= '0;
    end else if (i_col_valid) begin
      wr_ptr_r <= wr_ptr_r + 1'b1;
      base_r   <= base;
    end
  end

  assign wr_word.stream = i_col_stream;
  assign wr_word.norm   = i_col_norm;
  assign wr_word.data   = i_col_data;

  // READ REQUEST
  // The read address is registered here, one copy per buffer, because its
  // net reaches every macro tile of the buffer. Synthesis would join the
  // equal copies of the two buffers of a step, hence the keep.
  logic                  rd_en_r;
  (* keep *)logic [COL_ADDR_W-1:0] rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
    end else begin
      rd_en_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r <= i_rd_addr;
  end

  jsd_ram_2p #(
      .DEPTH(COL_DEPTH),
      .WIDTH($bits(word_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en_r),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(rd_word),
      .i_wr_en  (i_col_valid),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_word)
  );

  assign o_rd_data   = rd_word.data;
  assign o_rd_norm   = rd_word.norm;
  assign o_rd_stream = rd_word.stream;

  // HEADER QUEUE
  jsd_qrd_hdr_t                   hdr_push;
  logic                           hdr_push_ready;
  logic         [HDR_COUNT_W-1:0] hdr_count;

  always_comb begin
    hdr_push      = i_hdr;
    hdr_push.base = base;
  end

  jsd_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_hdr_valid),
      .o_push_ready(hdr_push_ready),
      .i_push_data (hdr_push),
      .o_pop_valid (o_head_valid),
      .i_pop_ready (i_head_pop),
      .o_pop_data  (o_head),
      .o_count     (hdr_count)
  );

  // ROOM
  // Reservations come from a register of the writer and returns are
  // registered here, so both count one cycle late, which keeps the choice of
  // the next matrix off this path. The single writer of a buffer never
  // reserves in two cycles running, so it always sees its own last one.
  logic                   release_r;
  logic [      LABEL_W:0] release_cols_r;
  logic                   pop_r;
  logic [    COUNT_W-1:0] free_cols_r;
  logic [HDR_COUNT_W-1:0] free_hdrs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r   <= 1'b0;
      pop_r       <= 1'b0;
      free_cols_r <= COUNT_W'(COL_DEPTH);
      free_hdrs_r <= HDR_COUNT_W'(HDR_DEPTH);
    end else begin
      release_r <= i_release;
      pop_r <= i_head_pop;
      free_cols_r <= free_cols_r - (i_reserve ? COUNT_W'(i_reserve_cols) : '0)
          + (release_r ? COUNT_W'(release_cols_r) : '0);
      free_hdrs_r <= free_hdrs_r - HDR_COUNT_W'(i_reserve) + HDR_COUNT_W'(pop_r);
    end
  end

  always_ff @(posedge i_clk) begin
    release_cols_r <= i_release_cols;
  end

  assign o_free_cols = free_cols_r;
  assign o_free_hdrs = free_hdrs_r;

  // ASSERTIONS
  a_header_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid |-> hdr_push_ready);

  a_header_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(hdr_count) + int'(free_hdrs_r) - int'(i_reserve) + int'(pop_r) <= HDR_DEPTH);

  a_reserve_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |=> !i_reserve);

  a_room_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_cols_r) <= COL_DEPTH && int'(free_hdrs_r) <= HDR_DEPTH);

  a_reserve_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reserve |-> int'(i_reserve_cols) <= int'(free_cols_r) && free_hdrs_r != '0);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);

endmodule
