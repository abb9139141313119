// Cuts the y read stream into per-subcarrier records behind their group's H.
module jsd_dma_ypack
  import jsd_pkg::*;
  import jsd_dma_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_dead_ahead, // dead bits of the next cycle

    // JOB
    input  logic        i_job_valid,
    input  jsd_launch_t i_job,
    output logic        o_job_pop,

    // FROM THE FETCHER AND THE H PACKER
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

    // Y RECORDS
    output logic      o_yrec_valid,
    input  logic      i_yrec_ready,
    output jsd_yrec_t o_yrec
);

  localparam int unsigned BUF_WORDS = 12;
  localparam int unsigned COUNT_W = $clog2(BUF_WORDS + 1);
  localparam int unsigned PTR_W = $clog2(BUF_WORDS);

  // Word n places after ptr in the ring buffer
  function automatic logic [PTR_W-1:0] ring_add(logic [PTR_W-1:0] ptr, int unsigned n);
    int unsigned place;
    place = int'(ptr) + n;
    return PTR_W'(place >= BUF_WORDS ? place - BUF_WORDS : place);
  endfunction

  typedef enum logic [1:0] {
    S_RUN,
    S_DRAIN,  // discard the job's remaining reads and groups
    S_EOJ
  } state_e;

  // JOB STATE
  logic                 active_r;
  state_e               state_r;
  state_e               state_nxt;
  logic   [ WORD_W-1:0] buf_r                       [BUF_WORDS];
  logic   [COUNT_W-1:0] count_r;
  logic   [  PTR_W-1:0] rd_ptr_r;  // oldest word
  logic   [  PTR_W-1:0] wr_ptr_r;  // next free word
  logic   [  NSC_W-1:0] sc_r;
  logic   [REUSE_W-1:0] group_pos_r;
  logic   [BEATS_W-1:0] burst_beat_r;
  logic                 slot_end_r;
  logic                 cmd_end_r;
  logic                 job_dead_r;
  logic   [        3:0] rec_words;
  logic                 stop;
  logic                 job_last;
  logic                 group_last;

  // The job's dead bit is registered from the bits of the next cycle, so it
  // is the bit of this cycle. The job does not change while the packer is
  // active, and it is already the head in the cycle before.
  always_ff @(posedge i_clk) begin
    job_dead_r <= i_dead_ahead[i_job.job];
  end

  assign rec_words  = i_job.params.nr + 4'(i_job.params.sigma_per_sc);
  assign stop       = job_dead_r || i_job.bad;
  assign job_last   = sc_r == i_job.params.nsc - 1'b1;
  assign group_last = job_last || group_pos_r == i_job.params.reuse - 1'b1;

  // OUTPUT SLICE
  // Records leave through a register slice whose ready is registered, so the
  // output ready does not reach the word buffer.
  jsd_yrec_t out_nxt;
  logic      push_ok;
  logic      emit_rec;
  logic      emit_eoj;
  logic      out_valid;
  assign emit_rec = active_r && state_r == S_RUN && !stop && push_ok && i_slot_valid
      && !i_slot.marker && count_r >= rec_words;
  assign emit_eoj = active_r && state_r == S_EOJ && push_ok;

  // Words 0 to NR_MAX after the read pointer. Each is an AND-OR select over
  // the ring's own words, so that no read can index past the ring.
  logic [WORD_W-1:0] ring_word[NR_MAX+1];

  always_comb begin
    for (int a = 0; a <= NR_MAX; a++) begin
      ring_word[a] = '0;
      for (int w = 0; w < BUF_WORDS; w++) begin
        ring_word[a] |= buf_r[w] & {WORD_W{ring_add(rd_ptr_r, a) == PTR_W'(w)}};
      end
    end
  end

  always_comb begin
    out_nxt              = '0;
    out_nxt.job          = i_job.job;
    out_nxt.sc           = sc_r;
    out_nxt.slot         = emit_eoj ? '0 : i_slot.slot;
    out_nxt.eoj          = emit_eoj;
    out_nxt.bad          = emit_eoj && i_job.bad;
    out_nxt.group_last   = emit_rec && group_last;
    out_nxt.vp.nt        = i_job.params.nt;
    out_nxt.vp.qam       = i_job.params.qam;
    out_nxt.vp.out_hard  = i_job.params.out_hard;
    out_nxt.vp.clip      = i_job.params.clip;
    out_nxt.vp.llr_shift = i_job.params.llr_shift;
    out_nxt.vp.unbounded = i_job.params.unbounded;
    out_nxt.vp.budget    = i_job.params.budget;
    out_nxt.vp.lookahead = i_job.params.lookahead;
    out_nxt.nr           = i_job.params.nr;
    out_nxt.sigma2inv    = i_job.params.sigma2inv;
    if (emit_rec) begin
      for (int a = 0; a < NR_MAX; a++) begin
        if (a < 32'(i_job.params.nr)) begin
          out_nxt.y[a] = jsd_sample_t'(ring_word[a]);
        end
      end
      for (int a = 1; a <= NR_MAX; a++) begin
        if (i_job.params.sigma_per_sc && a == 32'(i_job.params.nr)) begin
          out_nxt.sigma2inv = ring_word[a][SIGMA_W-1:0];
        end
      end
    end
  end

  jsd_skid #(
      .WIDTH($bits(jsd_yrec_t))
  ) u_out_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(emit_rec || emit_eoj),
      .o_push_ready(push_ok),
      .i_push_data (out_nxt),
      .o_pop_valid (out_valid),
      .i_pop_ready (i_yrec_ready),
      .o_pop_data  (o_yrec)
  );

  assign o_yrec_valid = out_valid && i_rst_n;

  // READ DATA
  logic               cmd_data;
  logic               take;
  logic               discard;
  logic               data_fire;
  logic               burst_end;
  logic [COUNT_W-1:0] count_after;

  assign cmd_data = i_cmd_valid && !i_cmd.marker;
  assign count_after = count_r - (emit_rec ? rec_words : '0);
  assign take        = active_r && state_r == S_RUN && !stop && cmd_data && i_data_valid
      && count_r <= COUNT_W'(BUF_WORDS - WORDS_PER_BEAT);
  assign discard = active_r && state_r == S_DRAIN && !cmd_end_r && cmd_data && i_data_valid;
  assign data_fire = take || discard;
  assign burst_end = data_fire && burst_beat_r + 1'b1 == i_cmd.beats;

  assign o_data_ready = data_fire;

  // WORD BUFFER
  // A ring, written at the write pointer and read at the read pointer, so
  // that a record leaving does not move the words and only a take reaches
  // the buffer flops.
  logic [COUNT_W-1:0] count_nxt;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [  PTR_W-1:0] wr_ptr_nxt;

  always_comb begin
    count_nxt  = count_after + (take ? COUNT_W'(WORDS_PER_BEAT) : '0);
    rd_ptr_nxt = rd_ptr_r;
    if (emit_rec) rd_ptr_nxt = ring_add(rd_ptr_r, int'(rec_words));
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

  // GROUPS AND COMMANDS
  logic drain_slot;
  logic drain_cmd;
  logic drain_done;

  assign drain_slot = active_r && state_r == S_DRAIN && !slot_end_r && i_slot_valid;
  assign drain_cmd = active_r && state_r == S_DRAIN && !cmd_end_r && i_cmd_valid && i_cmd.marker;
  assign drain_done = (slot_end_r || (drain_slot && i_slot.marker)) && (cmd_end_r || drain_cmd);

  assign o_slot_ready = (emit_rec && group_last) || drain_slot;
  assign o_cmd_ready = burst_end || drain_cmd;

  // STATE
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_RUN:   if ((emit_rec && job_last) || stop) state_nxt = S_DRAIN;
      S_DRAIN: if (drain_done) state_nxt = S_EOJ;
      S_EOJ:   if (emit_eoj) state_nxt = S_RUN;
      default: state_nxt = S_RUN;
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
      sc_r         <= '0;
      group_pos_r  <= '0;
      burst_beat_r <= '0;
      slot_end_r   <= 1'b0;
      cmd_end_r    <= 1'b0;
    end else begin
      if (emit_rec) begin
        sc_r        <= sc_r + 1'b1;
        group_pos_r <= group_last ? '0 : group_pos_r + 1'b1;
      end
      if (data_fire) begin
        burst_beat_r <= burst_end ? '0 : burst_beat_r + 1'b1;
      end
      if (drain_slot && i_slot.marker) begin
        slot_end_r <= 1'b1;
      end
      if (drain_cmd) begin
        cmd_end_r <= 1'b1;
      end
    end
  end

  // UNUSED
  logic unused;

  assign unused = ^{i_job, i_cmd.job, i_slot.job, i_slot.last_group};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_yrec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_yrec_valid && !i_yrec_ready |=> o_yrec_valid && $stable(
      o_yrec
  ));

  a_slot_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_ready |-> i_slot.job == i_job.job);

  a_cmd_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_ready |-> i_cmd.job == i_job.job);

  a_group_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_rec && group_last |-> i_slot.last_group == job_last);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(BUF_WORDS));

  a_no_data_past_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && state_r == S_EOJ |-> count_r == '0);

  a_ring_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r == ring_add(
      rd_ptr_r, int'(count_r) % BUF_WORDS
  ));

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
