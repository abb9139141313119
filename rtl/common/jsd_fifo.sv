// Synchronous FIFO with valid/ready on both sides.
module jsd_fifo #(
    parameter  int WIDTH       = 8,
    parameter  int DEPTH       = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  logic [      WIDTH-1:0] i_push_data,
    output logic                   o_pop_valid,
    input  logic                   i_pop_ready,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int MAX_FLOP_BITS = 4096;
  localparam bit USE_RAM = DEPTH * WIDTH > MAX_FLOP_BITS;
  localparam int PTR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PTR_WIDTH-1:0] LAST_PTR = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  if (DEPTH < 2) begin : g_depth_check
    $error("jsd_fifo: DEPTH must be at least 2");
  end

  // HANDSHAKE
  logic                   push_fire;
  logic                   pop_fire;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;

  assign push_fire = i_push_valid && o_push_ready;
  assign pop_fire = o_pop_valid && i_pop_ready;
  assign o_push_ready = count_r != FULL_COUNT;
  assign o_count = count_r;

  assign count_nxt = count_r + COUNT_WIDTH'(push_fire) - COUNT_WIDTH'(pop_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // WRITE POINTER
  logic [PTR_WIDTH-1:0] wr_ptr_r;
  logic [PTR_WIDTH-1:0] wr_ptr_nxt;

  assign wr_ptr_nxt = wr_ptr_r == LAST_PTR ? '0 : wr_ptr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
    end else if (push_fire) begin
      wr_ptr_r <= wr_ptr_nxt;
    end
  end

  // STORAGE
  if (!USE_RAM) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [PTR_WIDTH-1:0] rd_ptr_r;
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge i_clk) begin
      if (push_fire) begin
        mem_r[wr_ptr_r] <= i_push_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r <= '0;
      end else if (pop_fire) begin
        rd_ptr_r <= rd_ptr_r == LAST_PTR ? '0 : rd_ptr_r + 1'b1;
      end
    end

    // A depth that is not a power of two is read through an AND-OR mux, so
    // synthesis sees no read past the array.
    if (DEPTH == 2 ** PTR_WIDTH) begin : g_full_range
      assign read_word = mem_r[rd_ptr_r];
    end else begin : g_partial_range
      always_comb begin
        read_word = '0;
        for (int i = 0; i < DEPTH; i++) begin
          read_word |= mem_r[i] & {WIDTH{rd_ptr_r == PTR_WIDTH'(i)}};
        end
      end
    end

    assign o_pop_valid = count_r != '0;
    assign o_pop_data  = read_word;

  end else begin : g_ram
    // The RAM read takes a cycle, so entries are prefetched into a
    // two-entry output buffer. Reads are issued only when the buffer is
    // sure to have room when the data arrives.
    logic [PTR_WIDTH-1:0] rd_ptr_r;
    logic [COUNT_WIDTH-1:0] stored_r;  // written, not yet read
    logic read_issue;
    logic [1:0] out_claimed;  // buffer entries held or on the way
    logic read_pending_r;
    logic [WIDTH-1:0] ram_rdata;
    logic [WIDTH-1:0] out_data_r[2];
    logic out_head_r;
    logic [1:0] out_count_r;
    logic [1:0] out_count_nxt;
    logic out_tail;

    assign out_claimed = out_count_r + 2'(read_pending_r) - 2'(pop_fire);
    assign read_issue  = stored_r != '0 && out_claimed <= 2'd1;

    jsd_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (read_issue),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(ram_rdata),
        .i_wr_en  (push_fire),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_push_data)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r       <= '0;
        stored_r       <= '0;
        read_pending_r <= 1'b0;
      end else begin
        if (read_issue) begin
          rd_ptr_r <= rd_ptr_r == LAST_PTR ? '0 : rd_ptr_r + 1'b1;
        end
        stored_r       <= stored_r + COUNT_WIDTH'(push_fire) - COUNT_WIDTH'(read_issue);
        read_pending_r <= read_issue;
      end
    end

    // OUTPUT BUFFER
    assign out_tail = out_head_r ^ out_count_r[0];
    assign out_count_nxt = out_count_r + 2'(read_pending_r) - 2'(pop_fire);

    always_ff @(posedge i_clk) begin
      if (read_pending_r) begin
        out_data_r[out_tail] <= ram_rdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_head_r  <= 1'b0;
        out_count_r <= '0;
      end else begin
        out_head_r  <= out_head_r ^ pop_fire;
        out_count_r <= out_count_nxt;
      end
    end

    assign o_pop_valid = out_count_r != '0;
    assign o_pop_data  = out_data_r[out_head_r];
  end

  // ASSERTIONS
  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_controls_known :
  assert property (!$isunknown({i_push_valid, i_pop_ready}));

  a_count_bound :
  assert property (count_r <= FULL_COUNT);

  a_no_push_when_full :
  assert property (count_r == FULL_COUNT |-> !o_push_ready);

  a_no_pop_when_empty :
  assert property (count_r == '0 |-> !o_pop_valid);

  a_pop_held :
  assert property (o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(o_pop_data));

`ifndef SYNTHESIS
  if (!USE_RAM) begin : g_flop_checks
    int ptr_distance;

    assign ptr_distance = int'(wr_ptr_r) - int'(g_flops.rd_ptr_r)
        + (wr_ptr_r >= g_flops.rd_ptr_r ? 0 : DEPTH);

    a_pointers_match_count :
    assert property (ptr_distance == (count_r == FULL_COUNT ? 0 : int'(count_r)));
  end else begin : g_ram_checks
    a_out_count_bound :
    assert property (g_ram.out_count_r <= 2'd2);

    a_arrival_has_room :
    assert property (g_ram.read_pending_r |-> g_ram.out_count_r <= 2'd1);

    a_stored_bound :
    assert property (g_ram.stored_r <= count_r);
  end
`endif

endmodule
