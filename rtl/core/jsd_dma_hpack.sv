// Cuts the H read stream into matrices of four-word beats for the channel store.
module jsd_dma_hpack
  import jsd_pkg::*;
  import jsd_dma_pkg::*;
#(
    parameter int unsigned YSLOT_DEPTH = 64
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_dead_ahead, // dead bits of the next cycle

    // JOB
    input  logic        i_job_valid,
    input  jsd_launch_t i_job,
    output logic        o_job_pop,

    // FROM THE FETCHER
    input  logic          i_cmd_valid,
    output logic          o_cmd_ready,
    input  jsd_dma_cmd_t  i_cmd,
    input  logic          i_slot_valid,
    output logic          o_slot_ready,
    input  jsd_dma_slot_t i_slot,

    // READ DATA
    input  logic                  i_data_valid,
    output logic                  o_data_ready,
    input  logic [AXI_DATA_W-1:0] i_data,

    // H BEATS
    output logic       o_hbeat_valid,
    input  logic       i_hbeat_ready,
    output jsd_hbeat_t o_hbeat,

    // SENT GROUPS, FOR THE Y PACKER
    output logic          o_yslot_valid,
    input  logic          i_yslot_ready,
    output jsd_dma_slot_t o_yslot
);

  localparam int unsigned BUF_WORDS = 2 * WORDS_PER_BEAT;
  localparam int unsigned COUNT_W = $clog2(BUF_WORDS + 1);
  localparam int unsigned PTR_W = $clog2(BUF_WORDS);

  // Word n places after ptr in the ring buffer
  function automatic logic [PTR_W-1:0] ring_add(logic [PTR_W-1:0] ptr, int unsigned n);
    int unsigned place;
    place = int'(ptr) + n;
    return PTR_W'(place >= BUF_WORDS ? place - BUF_WORDS : place);
  endfunction

  typedef enum logic [1:0] {
    S_RUN,    // matrices from read data
    S_FILL,   // killed inside a matrix, the rest goes out as zeros
    S_DRAIN,  // discard the job's remaining reads and slots
    S_EOJ
  } state_e;

  // JOB STATE
  logic                 active_r;
  state_e               state_r;
  state_e               state_nxt;
  logic   [ WORD_W-1:0] buf_r                               [BUF_WORDS];
  logic   [COUNT_W-1:0] count_r;
  logic   [  PTR_W-1:0] rd_ptr_r;  // oldest word
  logic   [  PTR_W-1:0] wr_ptr_r;  // next free word
  logic   [        6:0] left_r;  // words left in the matrix
  logic   [BEATS_W-1:0] burst_beat_r;
  logic                 slot_end_r;
  logic                 cmd_end_r;
  logic                 job_dead_r;
  logic   [        6:0] mat_words;
  logic                 stop;

  // The job's dead bit is registered from the bits of the next cycle, so it
  // is the bit of this cycle. The job does not change while the packer is
  // active, and it is already the head in the cycle before.
  always_ff @(posedge i_clk) begin
    job_dead_r <= i_dead_ahead[i_job.job];
  end

  assign mat_words = 7'(i_job.params.nr * i_job.params.nt);
  assign stop      = job_dead_r || i_job.bad;

  // OUTPUT SLICE
  // Beats leave through a register slice whose ready is registered, so the
  // output ready does not reach the word buffer. A group is passed to the
  // y packer only once its last H beat has left the slice, so a y record can
  // never overtake the H of its group. Room in the group queue is reserved
  // for every matrix end or end marker in the slice and for the beat being
  // made.
  typedef struct packed {
    logic       group_last;
    jsd_hbeat_t beat;
  } out_t;

  out_t                               out_nxt;
  out_t                               out_head;
  logic                               out_valid;
  logic                               slice_ready;
  logic                               push_ok;
  logic                               yslot_room;
  logic [$clog2(YSLOT_DEPTH + 1)-1:0] yslot_count;
  logic [                        1:0] ends_r;  // matrix ends and end markers in the slice
  logic                               out_push;
  logic                               push_counts;
  logic                               hbeat_fire;
  logic                               pop_counts;

  assign hbeat_fire = out_valid && i_hbeat_ready;
  assign pop_counts = hbeat_fire && (out_head.beat.last || out_head.beat.eoj);
  assign push_ok    = slice_ready && 32'(yslot_count) + 32'(ends_r) < YSLOT_DEPTH;

  // MATRIX BEATS
  logic [2:0] take_words;  // words in the next beat
  logic       group_ready;
  logic       emit_data;
  logic       emit_fill;
  logic       emit_eoj;
  logic       matrix_end;
  logic       drain_done;

  assign take_words = left_r > 7'd4 ? 3'd4 : 3'(left_r);
  assign group_ready = i_slot_valid && !i_slot.marker;
  assign emit_data   = active_r && state_r == S_RUN && !stop && group_ready && push_ok
      && count_r >= COUNT_W'(take_words);
  assign emit_fill = active_r && state_r == S_FILL && push_ok;
  assign emit_eoj = active_r && state_r == S_EOJ && push_ok;
  assign matrix_end = (emit_data || emit_fill) && left_r <= 7'd4;

  always_comb begin
    out_nxt            = '0;
    out_nxt.group_last = matrix_end && i_slot.last_group;
    out_nxt.beat.job   = i_job.job;
    out_nxt.beat.slot  = emit_eoj ? '0 : i_slot.slot;
    out_nxt.beat.eoj   = emit_eoj;
    out_nxt.beat.last  = matrix_end;
    if (emit_data) begin
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        if (w < 32'(take_words)) begin
          out_nxt.beat.data[w] = buf_r[ring_add(rd_ptr_r, w)];
        end
      end
    end
  end

  assign out_push    = emit_data || emit_fill || emit_eoj;
  assign push_counts = out_push && (matrix_end || emit_eoj);

  jsd_skid #(
      .WIDTH($bits(out_t))
  ) u_out_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(slice_ready),
      .i_push_data (out_nxt),
      .o_pop_valid (out_valid),
      .i_pop_ready (i_hbeat_ready),
      .o_pop_data  (out_head)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_r <= '0;
    end else begin
      ends_r <= ends_r + 2'(push_counts) - 2'(pop_counts);
    end
  end

  assign o_hbeat_valid = out_valid && i_rst_n;
  assign o_hbeat       = out_head.beat;

  // READ DATA
  logic               cmd_data;
  logic               take;
  logic               discard;
  logic               data_fire;
  logic               burst_end;
  logic [COUNT_W-1:0] count_after;

  assign cmd_data = i_cmd_valid && !i_cmd.marker;
  assign count_after = count_r - (emit_data ? COUNT_W'(take_words) : '0);
  assign take        = active_r && state_r == S_RUN && !stop && cmd_data && i_data_valid
      && count_r <= COUNT_W'(BUF_WORDS - WORDS_PER_BEAT);
  assign discard = active_r && state_r == S_DRAIN && !cmd_end_r && cmd_data && i_data_valid;
  assign data_fire = take || discard;
  assign burst_end = data_fire && burst_beat_r + 1'b1 == i_cmd.beats;

  assign o_data_ready = data_fire;

  // WORD BUFFER
  // A ring, written at the write pointer and read at the read pointer, so
  // that a beat leaving does not move the words and only a take reaches
  // the buffer flops.
  logic [COUNT_W-1:0] count_nxt;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [  PTR_W-1:0] wr_ptr_nxt;

  always_comb begin
    count_nxt  = count_after + (take ? COUNT_W'(WORDS_PER_BEAT) : '0);
    rd_ptr_nxt = emit_data ? ring_add(rd_ptr_r, int'(take_words)) : rd_ptr_r;
    wr_ptr_nxt = take ? ring_add(wr_ptr_r, WORDS_PER_BEAT) : wr_ptr_r;
    if (state_r != S_RUN) begin
      count_nxt  = '0;
      rd_ptr_nxt = '0;
      wr_ptr_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      if (take) begin
        buf_r[ring_add(wr_ptr_r, w)] <= i_data[WORD_W*w+:WORD_W];
      end
    end
  end

  // FETCHER QUEUES
  logic slot_pop;
  logic drain_slot;
  logic drain_cmd;

  assign drain_slot = active_r && state_r == S_DRAIN && !slot_end_r && i_slot_valid;
  assign drain_cmd = active_r && state_r == S_DRAIN && !cmd_end_r && i_cmd_valid && i_cmd.marker;
  assign slot_pop = matrix_end || drain_slot;
  assign drain_done = state_r == S_DRAIN && (slot_end_r || drain_slot && (i_slot.last_group
      || i_slot.marker)) && (cmd_end_r || drain_cmd);

  assign o_slot_ready = slot_pop;
  assign o_cmd_ready = burst_end || drain_cmd;

  // SENT GROUPS
  jsd_dma_slot_t yslot_in;

  always_comb begin
    yslot_in            = '0;
    yslot_in.job        = out_head.beat.job;
    yslot_in.slot       = out_head.beat.slot;
    yslot_in.last_group = out_head.group_last;
    yslot_in.marker     = out_head.beat.eoj;
  end

  jsd_fifo #(
      .WIDTH($bits(jsd_dma_slot_t)),
      .DEPTH(YSLOT_DEPTH)
  ) u_yslot_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(pop_counts),
      .o_push_ready(yslot_room),
      .i_push_data (yslot_in),
      .o_pop_valid (o_yslot_valid),
      .i_pop_ready (i_yslot_ready),
      .o_pop_data  (o_yslot),
      .o_count     (yslot_count)
  );

  // STATE
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_RUN: begin
        if (matrix_end && i_slot.last_group) begin
          state_nxt = S_DRAIN;
        end else if (stop) begin
          state_nxt = left_r != mat_words ? S_FILL : S_DRAIN;
        end
      end
      S_FILL:  if (matrix_end) state_nxt = S_DRAIN;
      S_DRAIN: if (drain_done) state_nxt = S_EOJ;
      S_EOJ:   if (emit_eoj) state_nxt = S_RUN;
    endcase
  end

  assign o_job_pop = emit_eoj;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      state_r  <= S_RUN;
      count_r  <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
    end else begin
      if (!active_r) begin
        active_r <= i_job_valid;
      end else if (emit_eoj) begin
        active_r <= 1'b0;
      end
      state_r  <= active_r ? state_nxt : S_RUN;
      count_r  <= active_r ? count_nxt : '0;
      rd_ptr_r <= active_r ? rd_ptr_nxt : '0;
      wr_ptr_r <= active_r ? wr_ptr_nxt : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!active_r) begin
      left_r       <= mat_words;
      burst_beat_r <= '0;
      slot_end_r   <= 1'b0;
      cmd_end_r    <= 1'b0;
    end else begin
      if (emit_data || emit_fill) begin
        left_r <= matrix_end ? mat_words : left_r - 7'(take_words);
      end
      if (data_fire) begin
        burst_beat_r <= burst_end ? '0 : burst_beat_r + 1'b1;
      end
      if ((matrix_end && i_slot.last_group) || (drain_slot && (i_slot.last_group || i_slot.marker))) begin
        slot_end_r <= 1'b1;
      end
      if (drain_cmd) begin
        cmd_end_r <= 1'b1;
      end
    end
  end

  // UNUSED
  logic unused;

  assign unused = ^{i_job, i_cmd.job, i_slot.job};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hbeat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hbeat_valid && !i_hbeat_ready |=> o_hbeat_valid && $stable(
      o_hbeat
  ));

  a_yslot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_counts |-> yslot_room);

  a_ends_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ends_r <= 2'd2);

  a_slot_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_pop |-> i_slot.job == i_job.job);

  a_cmd_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_ready |-> i_cmd.job == i_job.job);

  a_fill_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && state_r == S_FILL |-> group_ready);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(BUF_WORDS));

  a_ring_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r == ring_add(
      rd_ptr_r, int'(count_r) % BUF_WORDS
  ));

  a_matrix_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && !i_job.bad |-> left_r != '0 && left_r <= mat_words);

  a_no_data_past_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && state_r == S_EOJ |-> count_r == '0);

  // The dead bits of one cycle are those of i_dead_ahead a cycle before
  logic [RING_DEPTH-1:0] dead_seen_r;

  always_ff @(posedge i_clk) begin
    dead_seen_r <= i_dead_ahead;
  end

  a_job_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> job_dead_r == dead_seen_r[i_job.job]);
`endif

endmodule
