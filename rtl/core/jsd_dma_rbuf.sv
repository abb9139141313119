// Read data buffer split into an H share and a y share, each read in order.
module jsd_dma_rbuf
  import jsd_pkg::*;
#(
    parameter int unsigned SHARE = 128  // beats per stream
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITE
    input logic                  i_wr_valid,
    input logic                  i_wr_stream,  // 0 H, 1 y
    input logic [AXI_DATA_W-1:0] i_wr_data,

    // READ, ONE PORT PER STREAM
    output logic [1:0]                 o_pop_valid,
    input  logic [1:0]                 i_pop_ready,
    output logic [1:0][AXI_DATA_W-1:0] o_pop_data,
    output logic [1:0]                 o_freed       // an entry of the stream was read from the RAM
);

  localparam int unsigned PTR_W = $clog2(SHARE);
  localparam int unsigned CNT_W = $clog2(SHARE + 1);

  // POINTERS
  logic [1:0][PTR_W-1:0]                 wr_ptr_r;
  logic [1:0][PTR_W-1:0]                 rd_ptr_r;
  logic [1:0][CNT_W-1:0]                 stored_r;  // written and not yet read
  logic [1:0]                            pending_r;  // read issued last cycle
  logic [1:0][      1:0]                 out_count_r;
  logic [1:0]                            out_head_r;
  logic [1:0][      1:0][AXI_DATA_W-1:0] out_data_r;
  logic [1:0]                            pop_fire;
  logic [1:0]                            want;
  logic [1:0]                            grant;
  logic                                  prio_r;  // stream that wins a tie
  logic [1:0]                            write;

  assign pop_fire = o_pop_valid & i_pop_ready;
  assign write[0] = i_wr_valid && !i_wr_stream;
  assign write[1] = i_wr_valid && i_wr_stream;

  // Each stream keeps at most two beats outside the RAM, counting a read in flight.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      want[s] = stored_r[s] != '0 && (out_count_r[s] + 2'(pending_r[s]) - 2'(pop_fire[s])) <= 2'd1;
    end
    grant = '0;
    if (want[0] && (!want[1] || !prio_r)) begin
      grant[0] = 1'b1;
    end else if (want[1]) begin
      grant[1] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      stored_r    <= '0;
      pending_r   <= '0;
      out_count_r <= '0;
      out_head_r  <= '0;
      prio_r      <= 1'b0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (write[s]) begin
          wr_ptr_r[s] <= wr_ptr_r[s] + 1'b1;
        end
        if (grant[s]) begin
          rd_ptr_r[s] <= rd_ptr_r[s] + 1'b1;
        end
        stored_r[s]    <= stored_r[s] + CNT_W'(write[s]) - CNT_W'(grant[s]);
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
  logic [       PTR_W:0] ram_wr_addr;
  logic [       PTR_W:0] ram_rd_addr;
  logic [AXI_DATA_W-1:0] ram_rd_data;

  assign ram_wr_addr = {i_wr_stream, wr_ptr_r[i_wr_stream]};
  assign ram_rd_addr = {grant[1], rd_ptr_r[grant[1]]};

  jsd_ram_2p #(
      .DEPTH(2 * SHARE),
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

  assign o_freed = grant;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < 2; s++) begin : g_check
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write[s] && !grant[s] |-> stored_r[s] < CNT_W'(SHARE));

    a_out_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r[s] <= 2'd2);

    a_pop_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_pop_valid[s] && !i_pop_ready[s] |=> o_pop_valid[s] && $stable(
        o_pop_data[s]
    ));
  end

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
`endif

endmodule
