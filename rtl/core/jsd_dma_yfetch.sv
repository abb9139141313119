// y read bursts over the whole y region of each job.
module jsd_dma_yfetch
  import jsd_pkg::*;
  import jsd_dma_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = 32
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_dead,

    // JOB
    input  logic        i_job_valid,
    input  jsd_launch_t i_job,
    output logic        o_job_pop,

    // BURST REQUEST
    output logic               o_req_valid,
    input  logic               i_req_ready,
    output logic [ ADDR_W-1:0] o_req_addr,
    output logic [BEATS_W-1:0] o_req_beats,
    output logic [  JOB_W-1:0] o_req_job,
    output logic               o_idle,       // no y left to read in the job

    // TO THE Y PACKER
    output logic         o_cmd_valid,
    input  logic         i_cmd_ready,
    output jsd_dma_cmd_t o_cmd
);

  localparam int unsigned WORDS_W = 22;  // 65535 records of up to 9 words
  localparam int unsigned YBEATS_W = WORDS_W - 2;

  // JOB STATE
  logic                active_r;
  logic                done_r;
  logic [YBEATS_W-1:0] left_r;
  logic [  ADDR_W-1:0] addr_r;
  logic [         4:0] rec_words;
  logic [ WORDS_W-1:0] words;
  logic                stop;

  assign stop      = i_dead[i_job.job] || i_job.bad;
  assign rec_words = {1'b0, i_job.params.nr} + 5'(i_job.params.sigma_per_sc);
  assign words     = WORDS_W'(i_job.params.nsc) * WORDS_W'(rec_words);

  // BURST SIZE
  // A burst never crosses its page, so it is added to the beat bits of the
  // page alone, and a carry out of them takes the next page number, which is
  // kept one ahead.
  localparam int unsigned PAGE_BEAT_W = PAGE_W - BEAT_OFFSET_W;

  logic [ PAGE_COUNT_W-1:0] to_page;
  logic [      BEATS_W-1:0] beats;
  logic [    PAGE_BEAT_W:0] page_beat_sum;  // with the carry out of the page
  logic [ADDR_W-PAGE_W-1:0] page_next_r;  // page of addr_r plus one
  logic                     cmd_room;
  logic                     req_fire;
  logic                     issue_end;

  assign to_page = beats_to_page(addr_r[PAGE_W-1:BEAT_OFFSET_W]);
  assign beats = read_burst_beats(to_page, 32'(left_r));
  assign page_beat_sum = {1'b0, addr_r[PAGE_W-1:BEAT_OFFSET_W]} + (PAGE_BEAT_W + 1)'(beats);

  assign o_req_valid = active_r && !done_r && !stop && left_r != '0 && cmd_room;
  assign o_req_addr = addr_r;
  assign o_req_beats = beats;
  assign o_req_job = i_job.job;
  assign req_fire = o_req_valid && i_req_ready;
  assign issue_end = active_r && !done_r && !req_fire && cmd_room && (stop || left_r == '0);
  assign o_job_pop = active_r && done_r;
  assign o_idle    = !active_r || done_r;

  // COMMANDS
  jsd_dma_cmd_t cmd_in;

  always_comb begin
    cmd_in        = '0;
    cmd_in.job    = i_job.job;
    cmd_in.marker = !req_fire;
    cmd_in.beats  = beats;
  end

  logic [$clog2(CMD_DEPTH + 1)-1:0] cmd_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_dma_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(req_fire || issue_end),
      .o_push_ready(cmd_room),
      .i_push_data (cmd_in),
      .o_pop_valid (o_cmd_valid),
      .i_pop_ready (i_cmd_ready),
      .o_pop_data  (o_cmd),
      .o_count     (cmd_count)
  );

  // STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      if (!active_r) begin
        active_r <= i_job_valid;
        done_r   <= 1'b0;
      end else if (o_job_pop) begin
        active_r <= 1'b0;
      end else if (issue_end) begin
        done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!active_r) begin
      left_r      <= YBEATS_W'((words + WORDS_W'(3)) >> 2);
      addr_r      <= i_job.y_addr;
      page_next_r <= i_job.y_addr[ADDR_W-1:PAGE_W] + 1'b1;
    end else if (req_fire) begin
      left_r                         <= left_r - YBEATS_W'(beats);
      addr_r[PAGE_W-1:BEAT_OFFSET_W] <= page_beat_sum[PAGE_BEAT_W-1:0];
      if (page_beat_sum[PAGE_BEAT_W]) begin
        addr_r[ADDR_W-1:PAGE_W] <= page_next_r;
        page_next_r             <= page_next_r + 1'b1;
      end
    end
  end

  // UNUSED
  logic unused;

  assign unused = ^{cmd_count, i_job};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> (PAGE_W + 1)'(o_req_addr[PAGE_W-1:0])
          + (PAGE_W + 1)'({o_req_beats, BEAT_OFFSET_W'(0)}) <= (PAGE_W + 1)'(PAGE_BYTES));

  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> o_req_beats != '0 && o_req_beats <= BEATS_W'(BURST_MAX));

  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> o_req_addr[3:0] == '0);

  a_page_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> page_next_r == addr_r[ADDR_W-1:PAGE_W] + 1'b1);
`endif

endmodule
