// Stream ingress that checks each job's records and feeds the H and y paths.
module jsd_sif_in
  import jsd_pkg::*;
  import jsd_sif_pkg::*;
#(
    parameter int unsigned SKIP_MAX = 127,  // killed jobs whose input is still to come
    parameter int unsigned Y_DEPTH  = 64    // y records queued towards the y path
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_dead,

    // STREAM IN
    input  logic                   i_s_axis_tvalid,
    output logic                   o_s_axis_tready,
    input  logic [AXIS_DATA_W-1:0] i_s_axis_tdata,
    input  logic [    TUSER_W-1:0] i_s_axis_tuser,
    input  logic                   i_s_axis_tlast,

    // JOB
    input  logic         i_job_valid,
    input  jsd_sif_job_t i_job,
    output logic         o_job_pop,

    // GRANTED SLOTS
    input  logic          i_slot_valid,
    output logic          o_slot_ready,
    input  jsd_sif_slot_t i_slot,

    // H BEATS AND Y RECORDS
    output logic       o_hbeat_valid,
    input  logic       i_hbeat_ready,
    output jsd_hbeat_t o_hbeat,
    output logic       o_yrec_valid,
    input  logic       i_yrec_ready,
    output jsd_yrec_t  o_yrec,

    // MALFORMED RECORD
    output logic             o_err_valid,
    output logic [JOB_W-1:0] o_err_job
);

  localparam int unsigned SKIP_W = $clog2(SKIP_MAX + 1);
  localparam int unsigned HBEAT_IDX_W = $clog2(NT_MAX * NR_MAX / WORDS_PER_BEAT);
  localparam int unsigned YBEAT_IDX_W = $clog2(NR_MAX / WORDS_PER_BEAT);

  typedef enum logic [2:0] {
    S_START,  // job taken from the table
    S_H,      // H record of a group
    S_Y,      // y record of a subcarrier
    S_SIGMA,  // 1/sigma^2 record of a subcarrier
    S_HEND,   // end marker to the H path
    S_YEND    // end marker to the y path, then the job leaves
  } state_e;

  // INPUT REGISTER
  jsd_sif_ibeat_t beat_in;
  jsd_sif_ibeat_t beat;
  logic           beat_valid;
  logic           beat_pop;
  logic           skid_ready;

  assign beat_in.data = i_s_axis_tdata;
  assign beat_in.kind = jsd_kind_e'(i_s_axis_tuser[NSC_W+:2]);
  assign beat_in.sc   = i_s_axis_tuser[NSC_W-1:0];
  assign beat_in.last = i_s_axis_tlast;

  jsd_skid #(
      .WIDTH($bits(jsd_sif_ibeat_t))
  ) u_in_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_s_axis_tvalid && i_rst_n),
      .o_push_ready(skid_ready),
      .i_push_data (beat_in),
      .o_pop_valid (beat_valid),
      .i_pop_ready (beat_pop),
      .o_pop_data  (beat)
  );

  assign o_s_axis_tready = skid_ready && i_rst_n;

  // JOB STATE
  logic active_r;
  state_e state_r;
  state_e state_nxt;
  logic [HBEAT_IDX_W-1:0] h_last_beat_r;
  logic h_odd_r;  // word 1 of the last H beat is unused
  logic [YBEAT_IDX_W-1:0] y_last_beat_r;
  logic [NSC_W-1:0] last_sc_r;
  logic [REUSE_W-1:0] last_pos_r;
  logic [NR_MAX-1:0] y_mask_r;
  logic [HBEAT_IDX_W-1:0] h_beat_r;
  logic [YBEAT_IDX_W-1:0] y_beat_r;
  logic [NSC_W-1:0] sc_r;
  logic [REUSE_W-1:0] pos_r;  // subcarrier within its group
  logic [SLOT_W-1:0] slot_r;  // slot of the group, for its y records
  logic slot_end_r;  // the job's last slot entry has been taken
  logic [2*WORD_W-1:0] half_r;  // first beat of an H pair
  logic [SKIP_W-1:0] skip_r;
  logic [6:0] mat_words;
  logic [JOB_W-1:0] job_r;  // ring entry of the job, held for the kill lookup
  logic sigma_r;
  logic dead;
  logic parsing;

  logic [WORD_W-1:0] ybuf_r[NR_MAX];  // y words of the record

  assign mat_words = 7'(i_job.params.nr * i_job.params.nt);
  assign dead      = i_dead[job_r];
  assign parsing   = active_r && (state_r == S_H || state_r == S_Y || state_r == S_SIGMA);

  // EXPECTED BEAT
  jsd_kind_e kind_exp;
  logic      rec_last;
  logic      job_last_sc;
  logic      group_last;
  logic      last_exp;

  always_comb begin
    kind_exp = KIND_H;
    rec_last = h_beat_r == h_last_beat_r;
    if (state_r == S_Y) begin
      kind_exp = KIND_Y;
      rec_last = y_beat_r == y_last_beat_r;
    end else if (state_r == S_SIGMA) begin
      kind_exp = KIND_SIGMA;
      rec_last = 1'b1;
    end
  end

  assign job_last_sc = sc_r == last_sc_r;
  assign group_last = job_last_sc || pos_r == last_pos_r;
  assign last_exp = rec_last && job_last_sc && (state_r == S_SIGMA || (state_r == S_Y && !sigma_r));

  // BEAT DECISION
  logic skip_room;
  logic discard;
  logic live_beat;
  logic beat_ok;
  logic malformed;
  logic drop_bad;
  logic hout_valid_r;
  logic hout_free;
  logic yout_free;
  logic h_push_needed;
  logic y_push_needed;
  logic room;
  logic take;
  logic kill_now;

  assign skip_room = skip_r != SKIP_W'(SKIP_MAX);
  assign discard = beat_valid && skip_r != '0;
  assign live_beat = parsing && !dead && skip_r == '0 && beat_valid;
  assign beat_ok = beat.kind == kind_exp && beat.sc == sc_r && beat.last == last_exp;
  assign malformed = live_beat && !beat_ok;
  assign drop_bad = malformed && (beat.last || skip_room);
  assign kill_now = parsing && dead && skip_room;

  // A y record is queued only once the H register is empty or emptying, so
  // no y record overtakes the H of its group on the way to the channel store.
  assign hout_free = !hout_valid_r || i_hbeat_ready;
  assign h_push_needed = state_r == S_H && (h_beat_r[0] || rec_last);
  assign y_push_needed = (state_r == S_Y && rec_last && !sigma_r) || state_r == S_SIGMA;
  assign room = (state_r != S_H || (i_slot_valid && !i_slot.marker))
      && (!h_push_needed || hout_free) && (!y_push_needed || (yout_free && hout_free));
  assign take = live_beat && beat_ok && room;

  assign beat_pop = discard || take || drop_bad;

  assign o_err_valid = drop_bad;
  assign o_err_job = i_job.job;

  // SKIP COUNT
  logic skip_inc;
  logic skip_dec;

  assign skip_inc = (active_r && state_r == S_START && !i_job.bad && dead && skip_room) || kill_now
      || (drop_bad && !beat.last);
  assign skip_dec = discard && beat.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= '0;
    end else begin
      skip_r <= skip_r + SKIP_W'(skip_inc) - SKIP_W'(skip_dec);
    end
  end

  // BEAT WORDS
  logic [WORD_W-1:0] word0;
  logic [WORD_W-1:0] word1;

  assign word0 = beat.data[WORD_W-1:0];
  assign word1 = state_r == S_H && rec_last && h_odd_r ? '0 : beat.data[2*WORD_W-1:WORD_W];

  // H REGISTER
  jsd_hbeat_t hout_r;
  jsd_hbeat_t hout_nxt;
  logic       h_push;
  logic       h_eoj_push;

  assign h_push = take && h_push_needed;
  assign h_eoj_push = active_r && state_r == S_HEND && hout_free;

  always_comb begin
    hout_nxt      = '0;
    hout_nxt.job  = i_job.job;
    hout_nxt.slot = h_eoj_push ? '0 : i_slot.slot;
    hout_nxt.eoj  = h_eoj_push;
    hout_nxt.last = h_push && rec_last;
    if (h_push) begin
      if (h_beat_r[0]) begin
        hout_nxt.data = {word1, word0, half_r};
      end else begin
        hout_nxt.data = {{2 * WORD_W{1'b0}}, word1, word0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hout_valid_r <= 1'b0;
    end else if (h_push || h_eoj_push) begin
      hout_valid_r <= 1'b1;
    end else if (i_hbeat_ready) begin
      hout_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (h_push || h_eoj_push) begin
      hout_r <= hout_nxt;
    end
  end

  assign o_hbeat_valid = hout_valid_r && i_rst_n;
  assign o_hbeat       = hout_r;

  // Y QUEUE
  // The H of a group enters the channel store, and the QR, only after the y
  // records of the group before it. The queue lets the input run ahead of
  // the y path by that many records while the QR works. At 4x4 and reuse 4
  // about 80 records arrive within the QR's latency of 313 cycles, of which
  // the y path itself holds 40, and 32 entries here stalled the input.
  logic      [WORD_W-1:0] y_words      [NR_MAX];  // the record with its last beat merged
  jsd_yrec_t              yout_nxt;
  logic                   y_push;
  logic                   y_eoj_push;
  logic                   slot_end_now;

  always_comb begin
    for (int a = 0; a < NR_MAX; a++) begin
      y_words[a] = ybuf_r[a];
      if (state_r == S_Y && a / WORDS_PER_BEAT == 32'(y_beat_r)) begin
        y_words[a] = a % WORDS_PER_BEAT == 0 ? word0 : word1;
      end
    end
  end

  assign y_push = take && y_push_needed;
  assign y_eoj_push = active_r && state_r == S_YEND && yout_free && hout_free
      && (slot_end_r || slot_end_now);

  always_comb begin
    yout_nxt              = '0;
    yout_nxt.job          = i_job.job;
    yout_nxt.sc           = sc_r;
    yout_nxt.slot         = y_eoj_push ? '0 : slot_r;
    yout_nxt.eoj          = y_eoj_push;
    yout_nxt.bad          = y_eoj_push && i_job.bad;
    yout_nxt.group_last   = y_push && group_last;
    yout_nxt.vp.nt        = i_job.params.nt;
    yout_nxt.vp.qam       = i_job.params.qam;
    yout_nxt.vp.out_hard  = i_job.params.out_hard;
    yout_nxt.vp.clip      = i_job.params.clip;
    yout_nxt.vp.llr_shift = i_job.params.llr_shift;
    yout_nxt.vp.unbounded = i_job.params.unbounded;
    yout_nxt.vp.budget    = i_job.params.budget;
    yout_nxt.vp.lookahead = i_job.params.lookahead;
    yout_nxt.nr           = i_job.params.nr;
    yout_nxt.sigma2inv    = i_job.params.sigma2inv;
    if (y_push) begin
      for (int a = 0; a < NR_MAX; a++) begin
        yout_nxt.y[a] = y_mask_r[a] ? jsd_sample_t'(y_words[a]) : '0;
      end
      if (state_r == S_SIGMA) begin
        yout_nxt.sigma2inv = word0[SIGMA_W-1:0];
      end
    end
  end

  logic                         y_valid;
  logic [$clog2(Y_DEPTH+1)-1:0] y_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_yrec_t)),
      .DEPTH(Y_DEPTH)
  ) u_y_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(y_push || y_eoj_push),
      .o_push_ready(yout_free),
      .i_push_data (yout_nxt),
      .o_pop_valid (y_valid),
      .i_pop_ready (i_yrec_ready),
      .o_pop_data  (o_yrec),
      .o_count     (y_count)
  );

  assign o_yrec_valid = y_valid && i_rst_n;

  // SLOTS
  logic h_end;
  logic drain_slot;

  assign h_end = take && state_r == S_H && rec_last;
  assign drain_slot = active_r && (state_r == S_HEND || state_r == S_YEND) && !slot_end_r
      && i_slot_valid;
  assign slot_end_now = drain_slot && (i_slot.last_group || i_slot.marker);
  assign o_slot_ready = h_end || drain_slot;

  // STATE
  logic y_rec_end;

  assign y_rec_end = y_push;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_START: begin
        if (i_job.bad || (dead && skip_room)) begin
          state_nxt = S_HEND;
        end else if (!dead) begin
          state_nxt = S_H;
        end
      end
      S_H, S_Y, S_SIGMA: begin
        if (kill_now || drop_bad) begin
          state_nxt = S_HEND;
        end else if (h_end) begin
          state_nxt = S_Y;
        end else if (take && state_r == S_Y && rec_last && sigma_r) begin
          state_nxt = S_SIGMA;
        end else if (y_rec_end) begin
          if (job_last_sc) begin
            state_nxt = S_HEND;
          end else if (group_last) begin
            state_nxt = S_H;
          end else begin
            state_nxt = S_Y;
          end
        end
      end
      S_HEND:  if (h_eoj_push) state_nxt = S_YEND;
      S_YEND:  if (y_eoj_push) state_nxt = S_START;
      default: state_nxt = S_START;
    endcase
  end

  assign o_job_pop = y_eoj_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      state_r  <= S_START;
    end else begin
      if (!active_r) begin
        active_r <= i_job_valid;
      end else if (o_job_pop) begin
        active_r <= 1'b0;
      end
      state_r <= active_r ? state_nxt : S_START;
    end
  end

  // JOB COUNTERS
  // The job's entry and noise mode are taken while the ingress waits for it,
  // which keeps the job table's read mux off the beat decision.
  always_ff @(posedge i_clk) begin
    if (!active_r) begin
      job_r   <= i_job.job;
      sigma_r <= i_job.params.sigma_per_sc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!active_r || state_r == S_START) begin
      h_last_beat_r <= HBEAT_IDX_W'((mat_words - 7'd1) >> 1);
      h_odd_r       <= mat_words[0];
      y_last_beat_r <= YBEAT_IDX_W'((i_job.params.nr - 4'd1) >> 1);
      last_sc_r     <= i_job.params.nsc - 1'b1;
      last_pos_r    <= i_job.params.reuse - 1'b1;
      for (int a = 0; a < NR_MAX; a++) begin
        y_mask_r[a] <= a < 32'(i_job.params.nr);
      end
      h_beat_r   <= '0;
      y_beat_r   <= '0;
      sc_r       <= '0;
      pos_r      <= '0;
      slot_end_r <= 1'b0;
    end else begin
      if (take && state_r == S_H) begin
        h_beat_r <= rec_last ? '0 : h_beat_r + 1'b1;
        if (!h_beat_r[0]) begin
          half_r <= {word1, word0};
        end
      end
      if (take && state_r == S_Y) begin
        y_beat_r <= rec_last ? '0 : y_beat_r + 1'b1;
      end
      if (y_rec_end) begin
        sc_r  <= sc_r + 1'b1;
        pos_r <= group_last ? '0 : pos_r + 1'b1;
      end
      if (h_end) begin
        slot_r <= i_slot.slot;
      end
      if ((h_end && i_slot.last_group) || slot_end_now) begin
        slot_end_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && state_r == S_Y) begin
      for (int a = 0; a < NR_MAX; a++) begin
        if (a / WORDS_PER_BEAT == 32'(y_beat_r)) begin
          ybuf_r[a] <= a % WORDS_PER_BEAT == 0 ? word0 : word1;
        end
      end
    end
  end

  // UNUSED
  logic unused;

  assign unused = ^y_count;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The top gates the input valid with its reset input, one edge before the
  // reset copy of this unit falls, so a waiting beat may vanish at the first
  // edge in reset. The hold is therefore judged one edge late, and only when
  // the copy shows that the edge was not in reset. A disable iff on the
  // copy cannot excuse that edge in both simulators, because Verilator 5.052
  // reads the copy from before the edge where the standard reads its value
  // after it.
  logic                         in_wait_r;  // a beat waited at the edge before last
  logic                         in_check_r;
  logic                         in_held_r;  // it was offered unchanged at the last edge
  logic [AXIS_DATA_W+TUSER_W:0] in_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_wait_r  <= 1'b0;
      in_check_r <= 1'b0;
    end else begin
      in_wait_r  <= i_s_axis_tvalid && !o_s_axis_tready;
      in_check_r <= in_wait_r;
    end
    in_held_r <= i_s_axis_tvalid && {i_s_axis_tdata, i_s_axis_tuser, i_s_axis_tlast} === in_beat_r;
    in_beat_r <= {i_s_axis_tdata, i_s_axis_tuser, i_s_axis_tlast};
  end

  a_input_held :
  assert property (@(posedge i_clk) i_rst_n && in_check_r |-> in_held_r);

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s_axis_tvalid |-> !$isunknown(
      {i_s_axis_tuser, i_s_axis_tlast}
  ));

  a_no_input_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_axis_tready);

  a_hbeat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hbeat_valid && !i_hbeat_ready |=> o_hbeat_valid && $stable(
      o_hbeat
  ));

  a_yrec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_yrec_valid && !i_yrec_ready |=> o_yrec_valid && $stable(
      o_yrec
  ));

  a_hout_free_on_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h_push || h_eoj_push |-> hout_free);

  a_yout_free_on_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y_push || y_eoj_push |-> yout_free && hout_free);

  a_slot_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_ready |-> i_slot_valid && i_slot.job == i_job.job);

  a_h_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      h_push |-> i_slot_valid && !i_slot.marker);

  a_one_beat_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({discard, take, drop_bad}));

  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> job_r == i_job.job && sigma_r == i_job.params.sigma_per_sc);

  a_parse_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> i_job_valid);

  a_no_bad_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && i_job.bad |-> !parsing);

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_hbeat_valid && !o_yrec_valid && !o_s_axis_tready);
`endif

endmodule
