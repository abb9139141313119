// Landing buffer for read data, shared by the H and y streams in blocks of one burst.
module jsd_dma_rbuf
  import jsd_pkg::*;
  import jsd_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // BLOCK ALLOCATION
    input  logic [1:0]              i_idle,        // the stream's fetcher has nothing to read
    output logic [1:0]              o_room,        // the stream may take a block
    input  logic [1:0]              i_alloc,       // a burst of the stream is granted
    input  logic [1:0][BEATS_W-1:0] i_alloc_beats,

    // WRITE
    input logic                  i_wr_valid,
    input logic                  i_wr_stream,  // 0 H, 1 y
    input logic                  i_wr_last,
    input logic [AXI_DATA_W-1:0] i_wr_data,

    // READ, ONE PORT PER STREAM
    output logic [1:0]                 o_pop_valid,
    input  logic [1:0]                 i_pop_ready,
    output logic [1:0][AXI_DATA_W-1:0] o_pop_data
);

  localparam int unsigned HELD_W = $clog2(LAND_BLOCKS + 1);
  localparam int unsigned STORED_W = $clog2(LAND_HELD_MAX * BURST_MAX + 1);
  localparam int unsigned RAM_DEPTH = LAND_BLOCKS * BURST_MAX;
  localparam int unsigned QUEUE_COUNT_W = $clog2(LAND_HELD_MAX + 1);

  // BLOCK POOL
  logic [LAND_BLOCKS-1:0] free_r;
  logic [1:0][HELD_W-1:0] held_r;
  logic [1:0][STORED_W-1:0] stored_r;  // landed and not yet read
  logic [1:0][HELD_W-1:0] other_floor;
  logic [1:0] parked;  // the consumer is at least a block behind
  logic [1:0] shared_ok;
  logic [BLOCK_W-1:0] alloc_block;
  logic alloc_fire;
  logic [LAND_BLOCKS-1:0] alloc_mask;
  logic [LAND_BLOCKS-1:0] release_mask;
  jsd_dma_block_t block_in;

  assign alloc_fire = |i_alloc;

  always_comb begin
    alloc_block = '0;
    for (int b = LAND_BLOCKS - 1; b >= 0; b--) begin
      if (free_r[b]) begin
        alloc_block = BLOCK_W'(b);
      end
    end
    alloc_mask = '0;
    if (alloc_fire) begin
      alloc_mask[alloc_block] = 1'b1;
    end
  end

  // A stream under its reserve can always take a block. A shared block
  // leaves the other stream's unused reserve free, and goes to a stream
  // whose own consumer keeps up. While both streams are busy and keep up,
  // the one holding fewer blocks gets it. A stream that runs ahead of its
  // consumer would otherwise fill the shared blocks with data that waits.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      parked[s] = stored_r[s] >= STORED_W'(LAND_PARK);
    end
    for (int s = 0; s < 2; s++) begin
      other_floor[s] = held_r[1-s] > HELD_W'(LAND_RESERVE) ? held_r[1-s] : HELD_W'(LAND_RESERVE);
      shared_ok[s] = (HELD_W + 1)'(held_r[s]) + (HELD_W + 1)'(other_floor[s])
          < (HELD_W + 1)'(LAND_BLOCKS) && !parked[s]
          && (i_idle[1-s] || parked[1-s] || held_r[s] <= held_r[1-s]);
      o_room[s] = held_r[s] < HELD_W'(LAND_RESERVE) || shared_ok[s];
    end
  end

  always_comb begin
    block_in       = '0;
    block_in.block = alloc_block;
    block_in.beats = i_alloc_beats[i_alloc[1]];
  end

  // BLOCKS IN ISSUE ORDER
  // Each stream keeps two queues of its blocks. The landing queue is
  // popped by the burst's last beat, the read queue by its last read.
  logic           [1:0]                    land_valid;
  jsd_dma_block_t [1:0]                    land_head;
  logic           [1:0]                    read_valid;
  jsd_dma_block_t [1:0]                    read_head;
  logic           [1:0]                    write;
  logic           [1:0]                    grant;
  logic           [1:0]                    read_last;
  logic           [1:0]                    land_room;
  logic           [1:0]                    read_room;
  logic           [1:0][QUEUE_COUNT_W-1:0] read_count;

  for (genvar s = 0; s < 2; s++) begin : g_queue
    logic [QUEUE_COUNT_W-1:0] land_count;

    jsd_fifo #(
        .WIDTH($bits(jsd_dma_block_t)),
        .DEPTH(LAND_HELD_MAX)
    ) u_land_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_alloc[s]),
        .o_push_ready(land_room[s]),
        .i_push_data (block_in),
        .o_pop_valid (land_valid[s]),
        .i_pop_ready (write[s] && i_wr_last),
        .o_pop_data  (land_head[s]),
        .o_count     (land_count)
    );

    jsd_fifo #(
        .WIDTH($bits(jsd_dma_block_t)),
        .DEPTH(LAND_HELD_MAX)
    ) u_read_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_alloc[s]),
        .o_push_ready(read_room[s]),
        .i_push_data (block_in),
        .o_pop_valid (read_valid[s]),
        .i_pop_ready (grant[s] && read_last[s]),
        .o_pop_data  (read_head[s]),
        .o_count     (read_count[s])
    );

    // UNUSED
    logic unused;

    assign unused = ^{land_count, read_count[s]};
  end

  // POINTERS
  logic [1:0][BLOCK_BEAT_W-1:0]                 wr_beat_r;
  logic [1:0][BLOCK_BEAT_W-1:0]                 rd_beat_r;
  logic [1:0]                                   pending_r;  // read issued last cycle
  logic [1:0][             1:0]                 out_count_r;
  logic [1:0]                                   out_head_r;
  logic [1:0][             1:0][AXI_DATA_W-1:0] out_data_r;
  logic [1:0]                                   pop_fire;
  logic [1:0]                                   want;
  logic                                         prio_r;  // stream that wins a tie

  assign pop_fire = o_pop_valid & i_pop_ready;
  assign write[0] = i_wr_valid && !i_wr_stream;
  assign write[1] = i_wr_valid && i_wr_stream;

  // Each stream keeps at most two beats outside the RAM, counting a read in flight.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      want[s] = stored_r[s] != '0 && (out_count_r[s] + 2'(pending_r[s]) - 2'(pop_fire[s])) <= 2'd1;
      read_last[s] = rd_beat_r[s] == BLOCK_BEAT_W'(read_head[s].beats - 1'b1);
    end
    grant = '0;
    if (want[0] && (!want[1] || !prio_r)) begin
      grant[0] = 1'b1;
    end else if (want[1]) begin
      grant[1] = 1'b1;
    end
    release_mask = '0;
    for (int s = 0; s < 2; s++) begin
      if (grant[s] && read_last[s]) begin
        release_mask[read_head[s].block] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r      <= '1;
      held_r      <= '0;
      wr_beat_r   <= '0;
      rd_beat_r   <= '0;
      stored_r    <= '0;
      pending_r   <= '0;
      out_count_r <= '0;
      out_head_r  <= '0;
      prio_r      <= 1'b0;
    end else begin
      free_r <= (free_r & ~alloc_mask) | release_mask;
      for (int s = 0; s < 2; s++) begin
        held_r[s] <= held_r[s] + HELD_W'(i_alloc[s]) - HELD_W'(grant[s] && read_last[s]);
        if (write[s]) begin
          wr_beat_r[s] <= i_wr_last ? '0 : wr_beat_r[s] + 1'b1;
        end
        if (grant[s]) begin
          rd_beat_r[s] <= read_last[s] ? '0 : rd_beat_r[s] + 1'b1;
        end
        stored_r[s]    <= stored_r[s] + STORED_W'(write[s]) - STORED_W'(grant[s]);
        out_count_r[s] <= out_count_r[s] + 2'(pending_r[s]) - 2'(pop_fire[s]);
        out_head_r[s]  <= out_head_r[s] ^ pop_fire[s];
      end
      pending_r <= grant;
      if (|grant) begin
        prio_r <= grant[0];
      end
    end
  end

  // RAM
  logic [$clog2(RAM_DEPTH)-1:0] ram_wr_addr;
  logic [$clog2(RAM_DEPTH)-1:0] ram_rd_addr;
  logic [       AXI_DATA_W-1:0] ram_rd_data;

  assign ram_wr_addr = {land_head[i_wr_stream].block, wr_beat_r[i_wr_stream]};
  assign ram_rd_addr = {read_head[grant[1]].block, rd_beat_r[grant[1]]};

  jsd_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rst_n && |grant),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (i_rst_n && i_wr_valid),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(i_wr_data)
  );

  // OUTPUT BUFFERS
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (pending_r[s]) begin
        out_data_r[s][out_head_r[s]^out_count_r[s][0]] <= ram_rd_data;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      o_pop_valid[s] = out_count_r[s] != '0;
      o_pop_data[s]  = out_data_r[s][out_head_r[s]];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_alloc));

  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc & ~o_room) == '0);

  a_alloc_has_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_fire |-> free_r != '0);

  a_alloc_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_fire |-> block_in.beats != '0 && block_in.beats <= BEATS_W'(BURST_MAX));

  a_pool_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_r
  ) + 32'(held_r[0]) + 32'(held_r[1]) == LAND_BLOCKS);

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r[0] <= HELD_W'(LAND_HELD_MAX) && held_r[1] <= HELD_W'(LAND_HELD_MAX));

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  for (genvar s = 0; s < 2; s++) begin : g_check
    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc[s] |-> land_room[s] && read_room[s]);

    a_read_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(read_count[s]) == 32'(held_r[s]));

    a_write_has_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write[s] |-> land_valid[s]);

    a_write_in_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write[s] |-> i_wr_last == (wr_beat_r[s] == BLOCK_BEAT_W'(land_head[s].beats - 1'b1)));

    a_read_has_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[s] |-> read_valid[s]);

    a_out_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r[s] <= 2'd2);

    // The stall and the beat are registered here, because Verilator 5.052
    // shares the state of a multi-cycle property among the copies of a
    // generate loop.
    logic                  pop_stall_r;
    logic [AXI_DATA_W-1:0] pop_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pop_stall_r <= 1'b0;
      end else begin
        pop_stall_r <= o_pop_valid[s] && !i_pop_ready[s];
      end
      pop_data_r <= o_pop_data[s];
    end

    a_pop_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pop_stall_r |-> o_pop_valid[s] && o_pop_data[s] === pop_data_r);
  end
`endif

endmodule
