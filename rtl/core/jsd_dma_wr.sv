// Output write engine of the mm build.
module jsd_dma_wr
  import jsd_pkg::*;
  import jsd_dma_pkg::*;
#(
    parameter int unsigned WDATA_DEPTH = 32,
    parameter int unsigned AW_DEPTH = 4,
    parameter int unsigned WLEN_DEPTH = 8,
    parameter int unsigned RESP_DEPTH = 32
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_dead,

    // JOB
    input  logic        i_job_valid,
    input  jsd_launch_t i_job,
    output logic        o_job_pop,

    // OUTPUT CHUNKS
    input  logic       i_chunk_valid,
    output logic       o_chunk_ready,
    input  jsd_chunk_t i_chunk,

    // AXI WRITE
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,

    // JOB EVENTS
    output logic             o_retire_valid,
    output logic [JOB_W-1:0] o_retire_job,
    output logic             o_err_valid,
    output logic [JOB_W-1:0] o_err_job
);

  localparam int unsigned OUT_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned PAGE_BEAT_W = PAGE_W - BEAT_OFFSET_W;
  localparam logic [PAGE_BEAT_W-1:0] PAGE_LAST_BEAT = PAGE_BEAT_W'(PAGE_BEATS - 1);

  // CHUNK SLICE
  // Chunks pass a register slice first, so the placement and burst cut
  // below start from a register and not from the input port.
  logic       chunk_valid;
  logic       chunk_ready;
  logic       slice_ready;
  jsd_chunk_t chunk;

  jsd_skid #(
      .WIDTH($bits(jsd_chunk_t))
  ) u_chunk_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_chunk_valid),
      .o_push_ready(slice_ready),
      .i_push_data (i_chunk),
      .o_pop_valid (chunk_valid),
      .i_pop_ready (chunk_ready),
      .o_pop_data  (chunk)
  );

  assign o_chunk_ready = i_rst_n && slice_ready;

  // CHUNK PLACEMENT
  logic                        fresh_r;  // next chunk starts the job's region
  logic [     ADDR_W-1:0]      wptr_r;
  logic [ AXI_STRB_W-1:0][7:0] cur_data_r;
  logic [ AXI_STRB_W-1:0]      cur_strb_r;
  logic [    BEATS_W-1:0]      bcount_r;  // beats of the burst being formed
  logic [BEAT_ADDR_W-1:0]      baddr_r;

  logic [     ADDR_W-1:0]      base;
  logic [            3:0]      offset;
  logic [            3:0]      fill_offset;
  logic [            4:0]      nbytes;
  logic [            5:0]      fill_end;
  logic [ AXI_STRB_W-1:0][7:0] rot;
  logic [ AXI_STRB_W-1:0][7:0] merged_data;
  logic [ AXI_STRB_W-1:0]      merged_strb;
  logic [ AXI_STRB_W-1:0][7:0] next_data;
  logic [ AXI_STRB_W-1:0]      next_strb;
  logic [ AXI_STRB_W-1:0][7:0] old_data;
  logic [ AXI_STRB_W-1:0]      old_strb;
  logic [BEAT_ADDR_W-1:0]      next_beat_addr;

  // The fill end decides the beat push and the burst cut, so it is worked
  // out from a copy of the fresh flag of its own, apart from the rotation's
  // loads.
  (* keep *)logic                        fresh_fill_r;

  assign base           = fresh_r ? i_job.o_addr : wptr_r;
  assign offset         = base[3:0];
  assign fill_offset    = fresh_fill_r ? i_job.o_addr[3:0] : wptr_r[3:0];
  assign nbytes         = chunk.eoj ? 5'd0 : chunk.nbytes;
  assign fill_end       = 6'(fill_offset) + 6'(nbytes);
  assign old_data       = fresh_r ? '0 : cur_data_r;
  assign old_strb       = fresh_r ? '0 : cur_strb_r;

  // The beat address is incremented ahead and picked by the carry out of
  // the byte offset, which keeps the chunk's byte count off the long add.
  assign next_beat_addr = base[ADDR_W-1:4] + 1'b1;

  always_comb begin
    for (int p = 0; p < AXI_STRB_W; p++) begin
      rot[p]         = chunk.data[4'(p)-offset];
      merged_data[p] = old_data[p];
      merged_strb[p] = old_strb[p];
      next_data[p]   = '0;
      next_strb[p]   = 1'b0;
      if (6'(p) >= 6'(offset) && 6'(p) < fill_end) begin
        merged_data[p] = rot[p];
        merged_strb[p] = 1'b1;
      end
      if (6'(p) + 6'd16 < fill_end) begin
        next_data[p] = rot[p];
        next_strb[p] = 1'b1;
      end
    end
  end

  // BEAT AND BURST CUT
  logic                             chunk_fire;
  logic                             wdata_room;
  logic                             aw_room;
  logic                             beat_push;
  jsd_dma_wbeat_t                   beat_in;
  logic           [BEAT_ADDR_W-1:0] beat_addr;
  logic                             cut;
  jsd_dma_aw_t                      aw_in;
  logic           [    BEATS_W-1:0] burst_beats;

  assign chunk_ready = i_job_valid && wdata_room && aw_room;
  assign chunk_fire  = chunk_valid && chunk_ready;
  assign beat_addr   = base[ADDR_W-1:4];

  always_comb begin
    beat_push = 1'b0;
    beat_in   = '0;
    if (chunk_fire) begin
      if (chunk.eoj) begin
        beat_push    = |old_strb;
        beat_in.data = old_data;
        beat_in.strb = old_strb;
      end else begin
        beat_push    = fill_end >= 6'd16;
        beat_in.data = merged_data;
        beat_in.strb = merged_strb;
      end
    end
  end

  assign burst_beats = bcount_r + BEATS_W'(beat_push);
  assign cut = chunk_fire && (chunk.eoj || (beat_push
      && (burst_beats == BEATS_W'(BURST_MAX) || beat_addr[PAGE_BEAT_W-1:0] == PAGE_LAST_BEAT)));

  always_comb begin
    aw_in       = '0;
    aw_in.job   = i_job.job;
    aw_in.addr  = bcount_r == '0 ? beat_addr : baddr_r;
    aw_in.beats = burst_beats;
    aw_in.burst = burst_beats != '0;
    aw_in.eoj   = chunk.eoj;
  end

  assign o_job_pop = chunk_fire && chunk.eoj;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r      <= 1'b1;
      fresh_fill_r <= 1'b1;
      bcount_r     <= '0;
    end else if (chunk_fire) begin
      fresh_r      <= chunk.eoj;
      fresh_fill_r <= chunk.eoj;
      bcount_r     <= cut ? '0 : burst_beats;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chunk_fire) begin
      wptr_r <= {fill_end[4] ? next_beat_addr : base[ADDR_W-1:4], fill_end[3:0]};
      if (bcount_r == '0) begin
        baddr_r <= beat_addr;
      end
      if (beat_push) begin
        cur_data_r <= next_data;
        cur_strb_r <= next_strb;
      end else begin
        cur_data_r <= merged_data;
        cur_strb_r <= merged_strb;
      end
    end
  end

  // QUEUES
  logic                                         wdata_valid;
  logic                                         wdata_pop;
  jsd_dma_wbeat_t                               wdata_head;
  logic                                         aw_valid;
  logic                                         aw_pop;
  jsd_dma_aw_t                                  aw_head;

  logic           [$clog2(WDATA_DEPTH + 1)-1:0] wdata_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_dma_wbeat_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(beat_push),
      .o_push_ready(wdata_room),
      .i_push_data (beat_in),
      .o_pop_valid (wdata_valid),
      .i_pop_ready (wdata_pop),
      .o_pop_data  (wdata_head),
      .o_count     (wdata_count)
  );

  logic [$clog2(AW_DEPTH + 1)-1:0] aw_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_dma_aw_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(cut),
      .o_push_ready(aw_room),
      .i_push_data (aw_in),
      .o_pop_valid (aw_valid),
      .i_pop_ready (aw_pop),
      .o_pop_data  (aw_head),
      .o_count     (aw_count)
  );

  // ADDRESS ISSUE
  logic                      awvalid_r;
  jsd_dma_aw_t               awcur_r;
  logic                      aw_fire;
  logic                      aw_dead;
  logic                      aw_send;
  logic                      aw_skip;
  logic          [OUT_W-1:0] outstanding_r;
  logic                      wlen_room;
  logic                      resp_room;
  logic                      wlen_push;
  jsd_dma_wlen_t             wlen_in;
  logic                      resp_push;
  jsd_dma_resp_t             resp_in;
  logic                      b_fire;

  // An entry is taken only while no address waits, which keeps the W and
  // response queues in address order.
  assign aw_dead = i_dead[aw_head.job];
  assign aw_send = aw_valid && !awvalid_r && wlen_room && resp_room && aw_head.burst && !aw_dead
      && outstanding_r < OUT_W'(OUTSTANDING_MAX);
  assign aw_skip = aw_valid && !awvalid_r && wlen_room && resp_room && !(aw_head.burst && !aw_dead);
  assign aw_pop = aw_send || aw_skip;
  assign aw_fire = o_axi_awvalid && i_axi_awready;

  always_comb begin
    wlen_push = 1'b0;
    wlen_in   = '0;
    resp_push = 1'b0;
    resp_in   = '0;
    if (aw_fire) begin
      wlen_push     = 1'b1;
      wlen_in.job   = awcur_r.job;
      wlen_in.beats = awcur_r.beats;
      resp_push     = 1'b1;
      resp_in.job   = awcur_r.job;
      resp_in.burst = 1'b1;
      resp_in.eoj   = awcur_r.eoj;
    end else if (aw_skip) begin
      wlen_push     = aw_head.burst;
      wlen_in.job   = aw_head.job;
      wlen_in.beats = aw_head.beats;
      wlen_in.drop  = 1'b1;
      resp_push     = aw_head.eoj;
      resp_in.job   = aw_head.job;
      resp_in.eoj   = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r     <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (aw_send) begin
        awvalid_r <= 1'b1;
      end else if (i_axi_awready) begin
        awvalid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUT_W'(aw_fire) - OUT_W'(b_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_send) begin
      awcur_r <= aw_head;
    end
  end

  assign o_axi_awvalid = awvalid_r && i_rst_n;
  assign o_axi_awid    = AXI_ID_WR;
  assign o_axi_awaddr  = {awcur_r.addr, 4'd0};
  assign o_axi_awlen   = 8'(awcur_r.beats - 1'b1);
  assign o_axi_awsize  = 3'd4;
  assign o_axi_awburst = 2'd1;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = 3'b000;

  // WRITE DATA
  logic                                       wlen_valid;
  logic                                       wlen_pop;
  jsd_dma_wlen_t                              wlen_head;
  logic          [               BEATS_W-1:0] wbeat_r;
  logic                                       wvalid_r;
  logic          [            AXI_DATA_W-1:0] wdata_r;
  logic          [            AXI_STRB_W-1:0] wstrb_r;
  logic                                       wlast_r;
  logic                                       w_load;
  logic                                       w_last_beat;

  logic          [$clog2(WLEN_DEPTH + 1)-1:0] wlen_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_dma_wlen_t)),
      .DEPTH(WLEN_DEPTH)
  ) u_wlen_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(wlen_push),
      .o_push_ready(wlen_room),
      .i_push_data (wlen_in),
      .o_pop_valid (wlen_valid),
      .i_pop_ready (wlen_pop),
      .o_pop_data  (wlen_head),
      .o_count     (wlen_count)
  );

  assign w_last_beat = wbeat_r + 1'b1 == wlen_head.beats;
  assign w_load      = wlen_valid && wdata_valid && !wlen_head.drop && (!wvalid_r || i_axi_wready);
  assign wdata_pop   = w_load || (wlen_valid && wdata_valid && wlen_head.drop);
  assign wlen_pop    = wdata_pop && w_last_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r <= 1'b0;
      wbeat_r  <= '0;
    end else begin
      if (w_load) begin
        wvalid_r <= 1'b1;
      end else if (i_axi_wready) begin
        wvalid_r <= 1'b0;
      end
      if (wdata_pop) begin
        wbeat_r <= w_last_beat ? '0 : wbeat_r + 1'b1;
      end
    end
  end

  // Beats of an addressed burst still go out after a kill, with no byte enabled.
  always_ff @(posedge i_clk) begin
    if (w_load) begin
      wdata_r <= wdata_head.data;
      wstrb_r <= i_dead[wlen_head.job] ? '0 : wdata_head.strb;
      wlast_r <= w_last_beat;
    end
  end

  assign o_axi_wvalid = wvalid_r && i_rst_n;
  assign o_axi_wdata  = wdata_r;
  assign o_axi_wstrb  = wstrb_r;
  assign o_axi_wlast  = wlast_r;

  // RESPONSES AND RETIREMENT
  logic                                       resp_valid;
  logic                                       resp_pop;
  jsd_dma_resp_t                              resp_head;
  logic                                       retire;
  logic                                       retire_valid_r;
  logic          [                 JOB_W-1:0] retire_job_r;
  logic                                       err_valid_r;
  logic          [                 JOB_W-1:0] err_job_r;

  logic          [$clog2(RESP_DEPTH + 1)-1:0] resp_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_dma_resp_t)),
      .DEPTH(RESP_DEPTH)
  ) u_resp_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(resp_push),
      .o_push_ready(resp_room),
      .i_push_data (resp_in),
      .o_pop_valid (resp_valid),
      .i_pop_ready (resp_pop),
      .o_pop_data  (resp_head),
      .o_count     (resp_count)
  );

  assign o_axi_bready = resp_valid && resp_head.burst && i_rst_n;
  assign b_fire       = i_axi_bvalid && o_axi_bready;
  assign resp_pop     = b_fire || (resp_valid && !resp_head.burst);
  assign retire       = resp_pop && resp_head.eoj;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
      err_valid_r    <= 1'b0;
    end else begin
      retire_valid_r <= retire;
      err_valid_r    <= b_fire && i_axi_bresp[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (resp_pop) begin
      retire_job_r <= resp_head.job;
      err_job_r    <= resp_head.job;
    end
  end

  assign o_retire_valid = retire_valid_r && i_rst_n;
  assign o_retire_job   = retire_job_r;
  assign o_err_valid    = err_valid_r;
  assign o_err_job      = err_job_r;

  // UNUSED
  logic unused;

  assign unused = ^{wdata_count, aw_count, wlen_count, resp_count, i_job, chunk.killed, chunk.bad,
                    chunk.vec_last, chunk.job, i_axi_bresp[0], i_axi_bid, awcur_r.burst};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awaddr, o_axi_awlen}
  ));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready
      |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ));

  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> (PAGE_W + 1)'(o_axi_awaddr[PAGE_W-1:0])
          + (PAGE_W + 1)'({o_axi_awlen[3:0], BEAT_OFFSET_W'(0)}) < (PAGE_W + 1)'(PAGE_BYTES));

  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> o_axi_awlen < 8'(BURST_MAX));

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(OUTSTANDING_MAX));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> outstanding_r != '0);

  a_chunk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid && !o_chunk_ready |=> i_chunk_valid && $stable(
      i_chunk
  ));

  a_chunk_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chunk_fire |-> chunk.job == i_job.job);

  a_chunk_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chunk_fire && !chunk.eoj |-> chunk.nbytes != '0 && chunk.nbytes <= 5'(CHUNK_BYTES));

  a_write_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> i_axi_bid == AXI_ID_WR);

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready);

  a_fresh_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh_fill_r == fresh_r);
`endif

endmodule
