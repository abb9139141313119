// Matrix staging, exponent and first column norms of the sorted QR.
module jsd_qrd_load
  import jsd_pkg::*;
  import jsd_qrd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_qin_valid,
    output logic                            o_qin_ready,
    input  jsd_qin_t                        i_qin,
    input  logic                            i_tag_avail,
    input  logic          [      TAG_W-1:0] i_tag,
    output logic                            o_alloc,         // a first beat or a marker took i_tag
    output logic                            o_exp_valid,
    output logic          [      TAG_W-1:0] o_exp_tag,
    output logic          [      EXP_W-1:0] o_exponent,
    output logic                            o_col_valid,
    output logic                            o_col_first,
    output jsd_qrd_cval_t [     NR_MAX-1:0] o_col_data,
    output logic          [     NORM_W-1:0] o_col_norm,
    output logic          [   STREAM_W-1:0] o_col_stream,
    output logic                            o_hdr_valid,
    output jsd_qrd_hdr_t                    o_hdr,
    output logic                            o_reserve,
    output logic          [      LABEL_W:0] o_reserve_cols,
    input  logic          [    COUNT_W-1:0] i_free_cols,
    input  logic          [HDR_COUNT_W-1:0] i_free_hdrs
);

  localparam int BANKS = 2;
  localparam int WORDS = 4;  // per beat
  localparam int MAG_W = SAMPLE_W - 1;
  localparam int TRUNC_W = WORK_W - NORM_SHIFT;
  localparam int SQUARE_W = 2 * TRUNC_W;
  localparam int SUM4_W = SQUARE_W + 2;
  localparam logic signed [WORK_W-1:0] IDENTITY = WORK_W'(1) <<< IDENT_FRAC;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [NT_W-1:0]  nt;
    logic [NT_W-1:0]  nr;
    logic [EXP_W-1:0] exponent;
  } meta_t;

  // STAGING
  jsd_sample_t [NT_MAX-1:0][NR_MAX-1:0] stage_r[BANKS];  // [column][row]
  meta_t meta_r[BANKS];
  logic [BANKS-1:0] full_r;
  logic load_bank_r;
  logic loading_r;
  logic [MAG_W-1:0] mag_r;  // OR of |v| - 1 over the matrix

  logic beat_fire;
  logic beat_marker;
  logic beat_first;
  logic beat_last;

  assign beat_marker = i_qin.eoj;
  assign beat_first = !i_qin.eoj && !loading_r;
  assign beat_last = !i_qin.eoj && i_qin.last;

  // A marker waits for a free bank like a first beat, so that the ready
  // depends on no field of the beat.
  assign o_qin_ready = i_rst_n && (loading_r || (i_tag_avail && !full_r[load_bank_r]));

  assign beat_fire = i_qin_valid && o_qin_ready;
  assign o_alloc = beat_fire && (beat_marker || beat_first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r   <= 1'b0;
      load_bank_r <= 1'b0;
    end else if (beat_fire && !beat_marker) begin
      loading_r <= !beat_last;
      if (beat_last) begin
        load_bank_r <= !load_bank_r;
      end
    end
  end

  // BEAT REGISTER
  // Words are placed one cycle after their beat is accepted, which keeps
  // the placement off the path from the port. Each word lane keeps its own
  // position, and the words that a beat uses are known when it is accepted,
  // so neither the stage writes nor the exponent wait for the positions of
  // the other words.
  typedef struct packed {
    logic [LEVEL_W:0]   col;
    logic [LEVEL_W-1:0] row;
  } position_t;

  function automatic position_t next_word(position_t position, logic [NT_W-1:0] nr);
    position_t result;
    if ({1'b0, position.row} + 1'b1 == nr) begin
      result.col = position.col + 1'b1;
      result.row = '0;
    end else begin
      result.col = position.col;
      result.row = position.row + 1'b1;
    end
    return result;
  endfunction

  function automatic position_t next_beat(position_t position, logic [NT_W-1:0] nr);
    position_t result;
    result = position;
    for (int w = 0; w < WORDS; w++) begin
      result = next_word(result, nr);
    end
    return result;
  endfunction

  logic                              place_valid_r;
  logic                              place_first_r;
  logic                              place_last_r;
  logic                              place_bank_r;
  logic      [ NT_W-1:0]             place_nt_r;
  logic      [ NT_W-1:0]             place_nr_r;
  logic      [WORDS-1:0][WORD_W-1:0] place_data_r;
  logic      [WORDS-1:0]             place_used_r;
  position_t [WORDS-1:0]             place_pos_r;
  position_t [WORDS-1:0]             first_pos;
  position_t [WORDS-1:0]             next_pos;
  position_t [WORDS-1:0]             pos_r;  // lanes of the next beat of the matrix
  logic      [ NT_W-1:0]             beat_nt;
  logic      [ NT_W-1:0]             beat_nr;
  logic      [      1:0]             beat_last_word;  // last word of the matrix in its beat

  assign beat_nt = beat_first ? i_qin.nt : meta_r[load_bank_r].nt;
  assign beat_nr = beat_first ? i_qin.nr : meta_r[load_bank_r].nr;
  assign beat_last_word = 2'(beat_nt * beat_nr - 1'b1);

  always_comb begin
    position_t position;
    position = '0;
    for (int w = 0; w < WORDS; w++) begin
      first_pos[w] = position;
      position = next_word(position, i_qin.nr);
    end
  end

  for (genvar w = 0; w < WORDS; w++) begin : g_next_pos
    assign next_pos[w] = place_valid_r ? next_beat(place_pos_r[w], place_nr_r) : pos_r[w];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= 1'b0;
    end else begin
      place_valid_r <= beat_fire && !beat_marker;
    end
  end

  always_ff @(posedge i_clk) begin
    pos_r <= next_pos;
    if (beat_fire && !beat_marker) begin
      place_first_r <= beat_first;
      place_last_r  <= beat_last;
      place_bank_r  <= load_bank_r;
      place_nt_r    <= beat_nt;
      place_nr_r    <= beat_nr;
      place_data_r  <= i_qin.data;
      place_pos_r   <= beat_first ? first_pos : next_pos;
      for (int w = 0; w < WORDS; w++) begin
        place_used_r[w] <= !beat_last || 2'(w) <= beat_last_word;
      end
    end
  end

  // WORD PLACEMENT
  logic [MAG_W-1:0] beat_mag;
  logic [MAG_W-1:0] mag_nxt;

  function automatic logic [MAG_W-1:0] mag_minus_one(logic signed [SAMPLE_W-1:0] value);
    if (value > 0) begin
      return MAG_W'(value - 1'b1);
    end
    if (value < 0) begin
      return MAG_W'(~value);
    end
    return '0;
  endfunction

  always_comb begin
    jsd_sample_t sample;
    beat_mag = '0;
    for (int w = 0; w < WORDS; w++) begin
      sample = place_data_r[w];
      if (place_used_r[w]) begin
        beat_mag = beat_mag | mag_minus_one(sample.re) | mag_minus_one(sample.im);
      end
    end
  end

  assign mag_nxt = (place_first_r ? '0 : mag_r) | beat_mag;

  // E = 15 - bit length of (m - 1), where m is the largest magnitude.
  logic [EXP_W-1:0] exponent;

  always_comb begin
    exponent = EXP_W'(15);
    for (int b = 0; b < MAG_W; b++) begin
      if (mag_nxt[b]) begin
        exponent = EXP_W'(15 - (b + 1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_fire && beat_first) begin
      meta_r[load_bank_r].tag <= i_tag;
      meta_r[load_bank_r].nt  <= i_qin.nt;
      meta_r[load_bank_r].nr  <= i_qin.nr;
    end
    if (place_valid_r) begin
      mag_r <= mag_nxt;
      if (place_last_r) begin
        meta_r[place_bank_r].exponent <= exponent;
      end
      for (int w = 0; w < WORDS; w++) begin
        if (place_used_r[w]) begin
          stage_r[place_bank_r][place_pos_r[w].col[LEVEL_W-1:0]][place_pos_r[w].row] <=
              place_data_r[w];
        end
      end
    end
  end

  // The exponent goes to the tag store one cycle after the last beat is
  // placed, from registers, since its write reaches every tag. It is read
  // only when the matrix leaves, long after.
  logic             exp_valid_r;
  logic [TAG_W-1:0] exp_tag_r;
  logic [EXP_W-1:0] exp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_valid_r <= 1'b0;
    end else begin
      exp_valid_r <= place_valid_r && place_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    exp_tag_r <= meta_r[place_bank_r].tag;
    exp_r     <= exponent;
  end

  assign o_exp_valid = exp_valid_r;
  assign o_exp_tag   = exp_tag_r;
  assign o_exponent  = exp_r;

  // EMISSION
  logic                emit_bank_r;  // next bank to emit
  logic                emit_src_bank_r;  // bank being emitted
  logic                emitting_r;
  logic  [LABEL_W-1:0] emit_col_r;
  logic  [LABEL_W-1:0] emit_last_r;
  logic  [  LABEL_W:0] bank_cols;
  logic                emit_last;
  logic                emit_start;
  meta_t               bank_meta;
  meta_t               emit_meta_r;

  assign bank_meta = meta_r[emit_bank_r];
  assign bank_cols = (LABEL_W + 1)'(bank_meta.nt) + (LABEL_W + 1)'(bank_meta.nr);
  assign emit_last = emitting_r && emit_col_r == emit_last_r;
  assign emit_start = full_r[emit_bank_r] && (!emitting_r || emit_last)
      && int'(i_free_cols) >= int'(bank_cols) && i_free_hdrs != '0;

  // The reservation leaves from a register, and the buffer counts it in the
  // cycle that it arrives.
  logic             reserve_r;
  logic [LABEL_W:0] reserve_cols_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_r <= 1'b0;
    end else begin
      reserve_r <= emit_start;
    end
  end

  always_ff @(posedge i_clk) begin
    reserve_cols_r <= bank_cols;
  end

  assign o_reserve      = reserve_r;
  assign o_reserve_cols = reserve_cols_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r      <= '0;
      emitting_r  <= 1'b0;
      emit_bank_r <= 1'b0;
    end else begin
      if (place_valid_r && place_last_r) begin
        full_r[place_bank_r] <= 1'b1;
      end
      if (emit_start) begin
        emitting_r <= 1'b1;
      end else if (emit_last) begin
        emitting_r <= 1'b0;
      end
      if (emit_last) begin
        full_r[emit_src_bank_r] <= 1'b0;
      end
      if (emit_start) begin
        emit_bank_r <= !emit_bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_start) begin
      emit_src_bank_r <= emit_bank_r;
      emit_meta_r     <= bank_meta;
      emit_col_r      <= '0;
      emit_last_r     <= LABEL_W'(bank_cols - 1'b1);
    end else if (emitting_r) begin
      emit_col_r <= emit_col_r + 1'b1;
    end
  end

  // WORKING ARRAY COLUMN
  jsd_qrd_cval_t [NR_MAX-1:0] column;
  logic                       column_left;

  assign column_left = emit_col_r < emit_meta_r.nt;

  always_comb begin
    jsd_sample_t sample;
    sample = '0;
    for (int i = 0; i < NR_MAX; i++) begin
      column[i] = '0;
      if (column_left) begin
        sample = stage_r[emit_src_bank_r][emit_col_r[LEVEL_W-1:0]][i];
        if (i < int'(emit_meta_r.nr)) begin
          column[i].re = WORK_W'(sample.re) <<< (int'(emit_meta_r.exponent) + LEFT_FRAC);
          column[i].im = WORK_W'(sample.im) <<< (int'(emit_meta_r.exponent) + LEFT_FRAC);
        end
      end else if (LABEL_W'(i) == emit_col_r - emit_meta_r.nt) begin
        column[i].re = IDENTITY;
      end
    end
  end

  // NORM PIPELINE
  typedef struct packed {
    logic                       first;
    logic                       left;
    logic                       last_left;
    logic [LABEL_W-1:0]         label;
    meta_t                      meta;
    jsd_qrd_cval_t [NR_MAX-1:0] data;
  } emit_t;

  localparam int NORM_STAGES = 3;

  emit_t                               emit;
  logic  [NORM_STAGES:0]               pipe_valid_r;
  emit_t                               pipe_r       [NORM_STAGES+1];
  logic  [ 2*NR_MAX-1:0][SQUARE_W-1:0] square_r;
  logic  [          3:0][  SUM4_W-1:0] partial_r;
  logic  [   NORM_W-1:0]               norm_r;

  always_comb begin
    emit.first     = emit_col_r == '0;
    emit.left      = column_left;
    emit.last_left = emit_col_r == emit_meta_r.nt - 1'b1;
    emit.label     = emit_col_r;
    emit.meta      = emit_meta_r;
    emit.data      = column;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[NORM_STAGES-1:0], emitting_r};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_r[0] <= emit;
    for (int s = 1; s <= NORM_STAGES; s++) begin
      pipe_r[s] <= pipe_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [TRUNC_W-1:0] trunc;
    for (int i = 0; i < NR_MAX; i++) begin
      trunc = TRUNC_W'(pipe_r[0].data[i].re >>> NORM_SHIFT);
      square_r[2*i] <= SQUARE_W'(trunc) * SQUARE_W'(trunc);
      trunc = TRUNC_W'(pipe_r[0].data[i].im >>> NORM_SHIFT);
      square_r[2*i+1] <= SQUARE_W'(trunc) * SQUARE_W'(trunc);
    end
  end

  // SUMS OF FOUR
  // Each sum of four terms is written out as two levels of full adders and
  // a carry-select add of 8-bit blocks. Written as operators, synthesis
  // built it with a ripple carry over the whole width, which missed the
  // clock in the full build.
  localparam int GROUPS = 4;  // partial sums, and squares in each
  localparam int SUMS = GROUPS + 1;  // the partial sums and the norm
  localparam int BLOCK_W = 8;

  typedef logic [SUM4_W-1:0] sum4_t;
  typedef sum4_t [1:0] pair_t;  // sum and carry

  function automatic pair_t full_add(sum4_t x, sum4_t y, sum4_t z);
    pair_t out;
    out[0] = x ^ y ^ z;
    out[1] = ((x & y) | (x & z) | (y & z)) << 1;
    return out;
  endfunction

  function automatic pair_t reduce4(sum4_t [GROUPS-1:0] terms);
    pair_t first;
    first = full_add(terms[0], terms[1], terms[2]);
    return full_add(first[0], first[1], terms[3]);
  endfunction

  pair_t [  SUMS-1:0] operands;
  sum4_t [GROUPS-1:0] partial_sum;
  logic  [NORM_W-1:0] norm_sum;
  logic               unused_norm_top;

  always_comb begin
    sum4_t [GROUPS-1:0] terms;
    for (int g = 0; g < GROUPS; g++) begin
      for (int m = 0; m < GROUPS; m++) begin
        terms[m] = SUM4_W'(square_r[GROUPS*g+m]);
      end
      operands[g] = reduce4(terms);
    end
    operands[GROUPS] = reduce4(partial_r);
  end

  assign unused_norm_top = ^{operands[GROUPS][1][SUM4_W-1:NORM_W],
                             operands[GROUPS][0][SUM4_W-1:NORM_W]};

  // Every block above the lowest is formed for both carries in and chosen
  // by the carry out of the block below. Both results and both carries of
  // a block are kept, because synthesis otherwise folds the choice back
  // into one carry chain wherever its own estimate leaves time.
  for (genvar s = 0; s < SUMS; s++) begin : g_sum
    localparam int SUM_W = s < GROUPS ? SUM4_W : NORM_W;
    localparam int BLOCKS = (SUM_W + BLOCK_W - 1) / BLOCK_W;

    logic [BLOCKS-1:0] carry;  // into each block
    logic [ SUM_W-1:0] sum;

    assign carry[0] = 1'b0;

    for (genvar k = 0; k < BLOCKS; k++) begin : g_block
      localparam int LOW = k * BLOCK_W;
      localparam int WIDTH = SUM_W - LOW < BLOCK_W ? SUM_W - LOW : BLOCK_W;
      localparam int CARRIES = k == 0 ? 1 : 2;  // the lowest block has one carry in

      (* keep *)logic [CARRIES-1:0][WIDTH-1:0] part;  // by carry in
      logic [CARRIES-1:0][WIDTH-1:0] chain;  // carry into each bit

      always_comb begin
        logic [WIDTH-1:0] x;
        logic [WIDTH-1:0] y;
        x = operands[s][0][LOW+:WIDTH];
        y = operands[s][1][LOW+:WIDTH];
        for (int c = 0; c < CARRIES; c++) begin
          chain[c][0] = k == 0 ? carry[0] : c != 0;
          for (int i = 0; i < WIDTH; i++) begin
            part[c][i] = x[i] ^ y[i] ^ chain[c][i];
            if (i < WIDTH - 1) begin
              chain[c][i+1] = (x[i] & y[i]) | ((x[i] | y[i]) & chain[c][i]);
            end
          end
        end
      end

      if (k == 0) begin : g_low
        assign sum[LOW+:WIDTH] = part[0];
      end else begin : g_upper
        assign sum[LOW+:WIDTH] = carry[k] ? part[1] : part[0];
      end

      if (k < BLOCKS - 1) begin : g_carry
        (* keep *) logic [CARRIES-1:0] carry_out;  // by carry in

        always_comb begin
          logic x;
          logic y;
          x = operands[s][0][LOW+WIDTH-1];
          y = operands[s][1][LOW+WIDTH-1];
          for (int c = 0; c < CARRIES; c++) begin
            carry_out[c] = (x & y) | ((x | y) & chain[c][WIDTH-1]);
          end
        end

        if (k == 0) begin : g_low_carry
          assign carry[k+1] = carry_out[0];
        end else begin : g_upper_carry
          assign carry[k+1] = carry[k] ? carry_out[1] : carry_out[0];
        end
      end
    end

    if (s < GROUPS) begin : g_partial
      assign partial_sum[s] = sum;
    end else begin : g_norm
      assign norm_sum = sum;
    end
  end

  always_ff @(posedge i_clk) begin
    partial_r <= partial_sum;
    norm_r    <= norm_sum;
  end

  // PIVOT OF STEP 0
  emit_t                tail;
  logic                 tail_valid;
  logic                 cand_wins;
  logic  [  NORM_W-1:0] min_norm_r;
  logic  [STREAM_W-1:0] min_stream_r;
  logic  [ LABEL_W-1:0] min_label_r;

  assign tail = pipe_r[NORM_STAGES];
  assign tail_valid = pipe_valid_r[NORM_STAGES];
  assign cand_wins  = tail.first || norm_r < min_norm_r
      || (norm_r == min_norm_r && STREAM_W'(tail.label) < min_stream_r);

  always_ff @(posedge i_clk) begin
    if (tail_valid && tail.left && cand_wins) begin
      min_norm_r   <= norm_r;
      min_stream_r <= STREAM_W'(tail.label);
      min_label_r  <= tail.label;
    end
  end

  assign o_col_valid  = tail_valid;
  assign o_col_first  = tail.first;
  assign o_col_data   = tail.data;
  assign o_col_norm   = norm_r;
  assign o_col_stream = STREAM_W'(tail.label);
  assign o_hdr_valid  = tail_valid && tail.last_left;

  always_comb begin
    o_hdr       = '0;
    o_hdr.tag   = tail.meta.tag;
    o_hdr.nt    = tail.meta.nt;
    o_hdr.nr    = tail.meta.nr;
    o_hdr.big   = is_large(tail.meta.nt, tail.meta.nr);
    o_hdr.pivot = cand_wins ? tail.label : min_label_r;
  end

  // ASSERTIONS
  a_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qin_valid && !i_qin.eoj |-> i_qin.first == !loading_r);

  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_qin_valid && i_qin.eoj |-> !loading_r);

  a_shape_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qin_valid && beat_first |-> i_qin.nt != '0 && i_qin.nt <= i_qin.nr
      && i_qin.nr <= NT_W'(NR_MAX));

  for (genvar w = 0; w < WORDS; w++) begin : g_word_checks
    a_used_in_matrix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        place_valid_r |-> place_used_r[w] == (place_pos_r[w].col < place_nt_r));
  end

  a_last_on_matrix_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r |-> place_last_r == (next_pos[0].col >= place_nt_r));

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_qin_valid && !o_qin_ready |=> i_qin_valid && $stable(
      i_qin
  ));

endmodule
