// Stream egress that packs output chunks into 8-byte beats, one packet per job.
module jsd_sif_out
  import jsd_pkg::*;
  import jsd_sif_pkg::*;
#(
    parameter int unsigned CHUNK_DEPTH = 16
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_dead,

    // JOB
    input  logic         i_job_valid,
    input  jsd_sif_job_t i_job,
    output logic         o_job_pop,

    // OUTPUT CHUNKS
    input  logic       i_chunk_valid,
    output logic       o_chunk_ready,
    input  jsd_chunk_t i_chunk,

    // STREAM OUT
    output logic                   o_m_axis_tvalid,
    input  logic                   i_m_axis_tready,
    output logic [AXIS_DATA_W-1:0] o_m_axis_tdata,
    output logic [ BEAT_BYTES-1:0] o_m_axis_tkeep,
    output logic [      JOB_W-1:0] o_m_axis_tuser,
    output logic                   o_m_axis_tlast,

    // RETIREMENT
    output logic             o_retire_valid,
    output logic [JOB_W-1:0] o_retire_job
);

  localparam int unsigned BUF_BYTES = BEAT_BYTES + CHUNK_BYTES;
  localparam int unsigned COUNT_W = $clog2(BUF_BYTES + 1);

  // JOB STATE
  logic [BUF_BYTES-1:0][7:0] buf_r;
  logic [  COUNT_W-1:0]      count_r;
  logic                      final_r;  // the job's last record is in the buffer
  logic                      started_r;  // a beat of the job has gone out
  logic                      closed_r;  // the job's tlast beat has gone out
  logic [    NSC_W-1:0]      rec_r;  // records taken
  logic                      dead;

  assign dead = i_job_valid && i_dead[i_job.job];

  // BEAT OUT
  // Beats pass a two-entry register slice, which keeps the port's ready off
  // the chunk path. A job's retirement follows its last beat through the
  // slice as an item of its own, so the next job's chunks need not wait for
  // the port.
  logic           obeat_ready;
  logic           obeat_push;
  jsd_sif_obeat_t obeat;
  logic           emit;
  logic           emit_last;
  logic           end_push;
  logic           null_push;

  assign emit = i_job_valid && !dead && obeat_ready
      && (count_r >= COUNT_W'(BEAT_BYTES) || (final_r && count_r != '0));
  assign emit_last = final_r && count_r <= COUNT_W'(BEAT_BYTES);
  assign obeat_push = emit || end_push;

  always_comb begin
    obeat        = '0;
    obeat.job    = i_job.job;
    obeat.last   = null_push || (emit && emit_last);
    obeat.beat   = emit || null_push;
    obeat.retire = end_push;
    if (emit) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (COUNT_W'(b) < count_r) begin
          obeat.data[8*b+:8] = buf_r[b];
          obeat.keep[b]      = 1'b1;
        end
      end
    end
  end

  // OUTPUT SLICE
  // The tail entry is presented and the stage entry waits behind it. A
  // staged data beat whose job is dead when it moves up is presented as the
  // null beat instead, since it was never presented before the kill. Such a
  // beat always belongs to the current job, because the job's end cannot be
  // taken while the stage is full.
  jsd_sif_obeat_t tail_r;
  logic           tail_valid_r;
  jsd_sif_obeat_t stage_r;
  logic           stage_valid_r;
  jsd_sif_obeat_t tail_nxt;
  logic           tail_free;
  logic           tail_load;
  logic           tail_pop;
  logic           stage_dead;
  logic           stage_nulled;

  assign obeat_ready  = !stage_valid_r;
  assign tail_pop     = tail_valid_r && (i_m_axis_tready || !tail_r.beat);
  assign tail_free    = !tail_valid_r || tail_pop;
  assign tail_load    = tail_free && (stage_valid_r || obeat_push);
  assign stage_dead   = stage_r.beat && !stage_r.retire && dead;
  assign stage_nulled = tail_free && stage_valid_r && stage_dead;

  always_comb begin
    tail_nxt = stage_valid_r ? stage_r : obeat;
    if (stage_valid_r && stage_dead) begin
      tail_nxt.data = '0;
      tail_nxt.keep = '0;
      tail_nxt.last = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r  <= 1'b0;
      stage_valid_r <= 1'b0;
    end else if (tail_free) begin
      tail_valid_r  <= tail_load;
      stage_valid_r <= 1'b0;
    end else if (obeat_push) begin
      stage_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_load) begin
      tail_r <= tail_nxt;
    end
    if (!tail_free && obeat_push) begin
      stage_r <= obeat;
    end
  end

  assign o_m_axis_tvalid = tail_valid_r && tail_r.beat && i_rst_n;
  assign o_m_axis_tdata  = tail_r.data;
  assign o_m_axis_tkeep  = tail_r.keep;
  assign o_m_axis_tuser  = tail_r.job;
  assign o_m_axis_tlast  = tail_r.last;

  // CHUNKS
  // A queue takes chunks at one per cycle, as the reorder buffer's release
  // model assumes, while a 16-byte chunk needs two beats at the port.
  logic                                   chunk_valid;
  logic                                   chunk_pop;
  jsd_chunk_t                             chunk;
  logic                                   chunk_room;
  logic       [$clog2(CHUNK_DEPTH+1)-1:0] chunk_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_chunk_t)),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunk_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_chunk_valid && i_rst_n),
      .o_push_ready(chunk_room),
      .i_push_data (i_chunk),
      .o_pop_valid (chunk_valid),
      .i_pop_ready (chunk_pop),
      .o_pop_data  (chunk),
      .o_count     (chunk_count)
  );

  assign o_chunk_ready = chunk_room && i_rst_n;

  logic [COUNT_W-1:0] base;  // buffer fill after this cycle's beat
  logic               data_take;
  logic               data_drop;
  logic               eoj_take;
  logic               job_final;
  logic               chunk_ok;

  always_comb begin
    base = count_r;
    if (emit) begin
      base = count_r > COUNT_W'(BEAT_BYTES) ? count_r - COUNT_W'(BEAT_BYTES) : '0;
    end
  end

  assign chunk_ok = i_rst_n && i_job_valid;
  assign data_drop = chunk_ok && chunk_valid && !chunk.eoj && dead;
  assign data_take = chunk_ok && chunk_valid && !chunk.eoj && !dead && !final_r
      && base <= COUNT_W'(BEAT_BYTES);
  assign job_final = chunk.vec_last && rec_r == i_job.params.nsc - 1'b1;

  // A started packet that has not seen its tlast beat is closed by a beat
  // with no byte kept. Dropped records leave the buffer empty here.
  assign eoj_take = chunk_ok && chunk_valid && chunk.eoj && count_r == '0 && obeat_ready;
  assign end_push = eoj_take;
  assign null_push = eoj_take && started_r && !closed_r;

  assign chunk_pop = data_take || data_drop || eoj_take;
  assign o_job_pop = eoj_take;

  // BYTE BUFFER
  // The buffer shifts and fills without the dead test, which comes through
  // the job table's select. A dead job's count is cleared in the same cycle,
  // so the bytes written then are never sent.
  logic [BUF_BYTES-1:0][7:0] buf_nxt;
  logic                      buf_emit;
  logic                      buf_take;
  logic [  COUNT_W-1:0]      buf_base;

  assign buf_emit = i_job_valid && obeat_ready
      && (count_r >= COUNT_W'(BEAT_BYTES) || (final_r && count_r != '0));
  assign buf_take = chunk_ok && chunk_valid && !chunk.eoj && !final_r
      && buf_base <= COUNT_W'(BEAT_BYTES);

  always_comb begin
    buf_base = count_r;
    if (buf_emit) begin
      buf_base = count_r > COUNT_W'(BEAT_BYTES) ? count_r - COUNT_W'(BEAT_BYTES) : '0;
    end
  end

  always_comb begin
    for (int p = 0; p < BUF_BYTES; p++) begin
      if (!buf_emit) begin
        buf_nxt[p] = buf_r[p];
      end else if (p + BEAT_BYTES < BUF_BYTES) begin
        buf_nxt[p] = buf_r[p+BEAT_BYTES];
      end else begin
        buf_nxt[p] = '0;
      end
      for (int k = 0; k < CHUNK_BYTES; k++) begin
        if (buf_take && 32'(buf_base) + k == p) begin
          buf_nxt[p] = chunk.data[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    buf_r <= buf_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      final_r   <= 1'b0;
      started_r <= 1'b0;
      closed_r  <= 1'b0;
      rec_r     <= '0;
    end else begin
      if (dead) begin
        count_r <= '0;
        final_r <= 1'b0;
      end else begin
        count_r <= base + (data_take ? chunk.nbytes : '0);
        if (data_take && job_final) begin
          final_r <= 1'b1;
        end else if (emit && emit_last) begin
          final_r <= 1'b0;
        end
      end
      if (eoj_take) begin
        started_r <= 1'b0;
        closed_r  <= 1'b0;
        rec_r     <= '0;
      end else begin
        if (emit) begin
          started_r <= 1'b1;
        end
        if ((emit && emit_last) || stage_nulled) begin
          closed_r <= 1'b1;
        end
        if (data_take && chunk.vec_last) begin
          rec_r <= rec_r + 1'b1;
        end
      end
    end
  end

  // RETIREMENT
  logic             retire_valid_r;
  logic [JOB_W-1:0] retire_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
    end else begin
      retire_valid_r <= tail_pop && tail_r.retire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_pop) begin
      retire_job_r <= tail_r.job;
    end
  end

  assign o_retire_valid = retire_valid_r && i_rst_n;
  assign o_retire_job   = retire_job_r;

  // UNUSED
  logic unused;

  assign unused = ^{i_job, chunk.job, chunk.killed, chunk.bad, chunk_count};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid && $stable(
      {o_m_axis_tdata, o_m_axis_tkeep, o_m_axis_tuser, o_m_axis_tlast}
  ));

  a_keep_low_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axis_tvalid |-> (o_m_axis_tkeep & (o_m_axis_tkeep + 1'b1)) == '0);

  a_partial_only_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axis_tvalid && o_m_axis_tkeep != '1 |-> o_m_axis_tlast);

  a_no_output_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_m_axis_tvalid && !o_chunk_ready && !o_retire_valid);

  a_chunk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_chunk_valid && !o_chunk_ready |=> i_chunk_valid && $stable(
      i_chunk
  ));

  a_chunk_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chunk_pop |-> chunk.job == i_job.job);

  a_chunk_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_take |-> chunk.nbytes != '0 && chunk.nbytes <= 5'(CHUNK_BYTES));

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(BUF_BYTES));

  a_live_end_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eoj_take && !dead && !chunk.killed && !chunk.bad |-> closed_r);

  a_one_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) obeat_push && obeat.last |-> !closed_r);

  a_buffer_without_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dead |-> buf_emit == emit && buf_take == data_take);

  a_retire_item_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(emit && end_push));

  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) obeat_push |-> obeat_ready);

  a_stage_behind_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> tail_valid_r);

  a_staged_beat_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r && stage_r.beat && !stage_r.retire |-> i_job_valid && stage_r.job == i_job.job);

  // A beat that moves up after its job is seen dead goes out as the null beat
  a_dead_beat_null :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_load && tail_nxt.beat && i_dead[tail_nxt.job]
      |=> o_m_axis_tvalid && o_m_axis_tkeep == '0 && o_m_axis_tdata == '0 && o_m_axis_tlast);
`endif

endmodule
