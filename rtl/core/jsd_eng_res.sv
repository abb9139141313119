// Result buffer of one engine, drained as result-bus beats.
module jsd_eng_res
  import jsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CAPTURE
    output logic                                                  o_free,
    input  logic                                                  i_cap_valid,
    input  logic                                                  i_cap_killed,
    input  logic                                                  i_cap_hard,
    input  logic [   ROB_W-1:0]                                   i_cap_tag,
    input  logic [   JOB_W-1:0]                                   i_cap_job,
    input  logic [    NT_W-1:0]                                   i_cap_nt,
    input  logic [  NT_MAX-1:0][         QAM_W-1:0]               i_cap_code,    // per level
    input  logic [METRIC_W-1:0]                                   i_cap_metric,
    input  logic [  NT_MAX-1:0][               1:0][   PAM_W-1:0] i_cap_xml,
    input  logic [  NT_MAX-1:0][LEVEL_BITS_MAX-1:0][METRIC_W-1:0] i_cap_lbar,

    // RESULT BUS
    output logic     o_res_valid,
    input  logic     i_res_ready,
    output jsd_res_t o_res
);

  localparam int unsigned POS_W = $clog2(BITS_MAX) + 1;
  localparam int unsigned BEAT_W = 3;

  logic full_r;
  logic killed_r;
  logic hard_r;
  logic [ROB_W-1:0] tag_r;
  logic [JOB_W-1:0] job_r;
  logic [METRIC_W-1:0] metric_r;
  logic [NT_MAX-1:0][1:0][PAM_W-1:0] xml_r;
  logic [NT_MAX-1:0][LEVEL_BITS_MAX-1:0][METRIC_W-1:0] lbar_r;
  logic [BEAT_W-1:0] beat_r;

  // BIT LIST LAYOUT

  // The positions are summed over the levels when the result is captured,
  // so that the lane muxes start from flops.
  logic [NT_MAX-1:0][POS_W-1:0] offset_r;  // first list position of each level
  logic [NT_MAX-1:0][POS_W-1:0] end_r;  // past the level's last position, the offset past nt
  logic [POS_W-1:0] total_bits_r;
  logic [BEAT_W-1:0] last_beat_r;
  logic [NT_MAX-1:0][POS_W-1:0] cap_offset;
  logic [POS_W-1:0] cap_total_bits;

  always_comb begin
    cap_total_bits = '0;
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      cap_offset[k] = cap_total_bits;
      if (NT_W'(k) < i_cap_nt) begin
        cap_total_bits = cap_total_bits + POS_W'({i_cap_code[k], 1'b0});
      end
    end
  end

  // LANES OF THE CURRENT BEAT
  // The difference with the metric is formed in blocks, each block above
  // the lowest for both carries in and chosen by the carry out of the block
  // below. As one sum it became a ripple chain of 24 full adders behind the
  // lane muxes, which missed the clock.
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned BLOCKS = METRIC_W / BLOCK_W;

  function automatic logic [METRIC_W-1:0] select_sub(logic [METRIC_W-1:0] a,
                                                     logic [METRIC_W-1:0] b);
    logic [METRIC_W-1:0]            out;
    logic                           carry;
    logic [         1:0][BLOCK_W:0] sums;  // [1] for a carry in
    carry = 1'b1;
    for (int unsigned k = 0; k < BLOCKS; k++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        sums[c] = {1'b0, a[k*BLOCK_W+:BLOCK_W]} + {1'b0, ~b[k*BLOCK_W+:BLOCK_W]}
            + (BLOCK_W + 1)'(c);
      end
      out[k*BLOCK_W+:BLOCK_W] = carry ? sums[1][BLOCK_W-1:0] : sums[0][BLOCK_W-1:0];
      carry = carry ? sums[1][BLOCK_W] : sums[0][BLOCK_W];
    end
    return out;
  endfunction

  jsd_lane_t [LLR_LANES-1:0] lanes;

  // A list position lies in exactly one level, so the levels' values are
  // merged by OR rather than by a priority chain.
  always_comb begin
    logic [   POS_W-1:0]               pos;
    logic [METRIC_W-1:0]               value;
    logic [         3:0]               bit_index;
    logic [        15:0][METRIC_W-1:0] padded;  // a power-of-two index range
    lanes = '0;
    for (int unsigned j = 0; j < LLR_LANES; j++) begin
      pos   = POS_W'({beat_r, 4'(j)});
      value = '0;
      for (int unsigned k = 0; k < NT_MAX; k++) begin
        bit_index = 4'(end_r[k] - 1'b1 - pos);
        padded    = {{(16 - LEVEL_BITS_MAX) * METRIC_W{1'b0}}, lbar_r[k]};
        if (pos >= offset_r[k] && pos < end_r[k]) begin
          value = value | padded[bit_index];
        end
      end
      if (!killed_r && !hard_r && pos < total_bits_r) begin
        lanes[j].no_counter = (value == METRIC_MAX);
        lanes[j].delta      = select_sub(value, metric_r);
      end
    end
  end

  jsd_res_t beat;

  always_comb begin
    beat        = '0;
    beat.tag    = tag_r;
    beat.job    = job_r;
    beat.killed = killed_r;
    beat.first  = (beat_r == '0);
    beat.last   = (beat_r == last_beat_r);
    beat.beat   = beat_r;
    if (!killed_r) begin
      beat.metric = metric_r;
      beat.xml    = xml_r;
    end
    beat.lanes = lanes;
  end

  // OUTPUT REGISTER
  logic     out_valid_r;
  jsd_res_t out_r;
  logic     out_load;

  assign out_load    = full_r && (!out_valid_r || i_res_ready);
  assign o_res_valid = out_valid_r && i_rst_n;  // low from the first cycle of reset
  assign o_res       = out_r;
  assign o_free      = !full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (i_res_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_r <= beat;
    end
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
      beat_r <= '0;
    end else if (i_cap_valid) begin
      full_r <= 1'b1;
      beat_r <= '0;
    end else if (out_load) begin
      if (beat_r == last_beat_r) begin
        full_r <= 1'b0;
        beat_r <= '0;
      end else begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  // CONTENTS
  always_ff @(posedge i_clk) begin
    if (i_cap_valid) begin
      killed_r <= i_cap_killed;
      hard_r   <= i_cap_hard;
      tag_r    <= i_cap_tag;
      job_r    <= i_cap_job;
      metric_r <= i_cap_metric;
      xml_r    <= i_cap_xml;
      lbar_r   <= i_cap_lbar;
      offset_r <= cap_offset;
      for (int unsigned k = 0; k < NT_MAX; k++) begin
        end_r[k] <= NT_W'(k) < i_cap_nt ? cap_offset[k] + POS_W'({i_cap_code[k], 1'b0}) : cap_offset[k];
      end
      total_bits_r <= cap_total_bits;
      last_beat_r  <= (i_cap_killed || i_cap_hard) ? '0 : BEAT_W'((cap_total_bits - 1'b1) >> 4);
    end
  end

  // ASSERTIONS
  a_capture_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_valid |-> !full_r);

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_res_valid && !i_res_ready) |=> (o_res_valid && $stable(
      o_res
  )));

  a_beats_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r |-> beat_r <= last_beat_r);

  a_short_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_load && (killed_r || hard_r)) |-> beat.first && beat.last);

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_res_valid && i_res_ready && !o_res.last) |=> o_res_valid && o_res.beat == $past(
      o_res.beat
  ) + 1'b1);

endmodule
