// Reorder buffer with LLR scaling, permutation undo and output packing.
module jsd_rob
  import jsd_pkg::*;
  import jsd_rob_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_killed,

    // ALLOCATION
    input  logic                     i_alloc_valid,
    output logic                     o_alloc_ready,
    input  jsd_robmeta_t             i_alloc,
    output logic         [ROB_W-1:0] o_alloc_tag,

    // RESULT BUS
    input  logic [ENGINES-1:0]    i_res_valid,
    output logic [ENGINES-1:0]    o_res_ready,
    input  jsd_res_t [ENGINES-1:0] i_res,

    // OUTPUT
    output logic       o_chunk_valid,
    input  logic       i_chunk_ready,
    output jsd_chunk_t o_chunk,

    // RELEASE
    output logic             o_rel_valid,
    output logic [ROB_W-1:0] o_rel_tag,
    output logic [JOB_W-1:0] o_rel_job,
    output logic [NSC_W-1:0] o_rel_sc,
    output logic             o_rel_end_valid
);

  localparam int unsigned COUNT_W = $clog2(ROB_DEPTH + 1);

  logic run_r;  // low in reset and in the first cycle after it

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Kill bits are taken a cycle late to keep them off the release path.
  logic [RING_DEPTH-1:0] killed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_r <= '0;
    end else begin
      killed_r <= i_killed;
    end
  end

  // ALLOCATION
  logic               alloc_fire;
  logic               free_valid;
  logic [  ROB_W-1:0] free_tag;
  logic [  ROB_W-1:0] tail_r;
  logic [  ROB_W-1:0] head_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               alloc_ready_r;

  assign alloc_fire = i_alloc_valid && alloc_ready_r;
  assign count_nxt  = count_r + COUNT_W'(alloc_fire) - COUNT_W'(free_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r        <= '0;
      head_r        <= '0;
      count_r       <= '0;
      alloc_ready_r <= 1'b0;
    end else begin
      count_r       <= count_nxt;
      alloc_ready_r <= run_r && count_nxt != COUNT_W'(ROB_DEPTH);
      if (alloc_fire) begin
        tail_r <= tail_r + ROB_W'(1);
      end
      if (free_valid) begin
        head_r <= head_r + ROB_W'(1);
      end
    end
  end

  assign o_alloc_ready = alloc_ready_r;
  assign o_alloc_tag   = tail_r;

  // ENTRY STATE
  logic [ROB_DEPTH-1:0] entry_valid_r;
  logic [ROB_DEPTH-1:0] entry_done_r;
  logic [ROB_DEPTH-1:0] entry_dead_r;
  logic [ROB_DEPTH-1:0] entry_eoj_r;
  logic [ROB_DEPTH-1:0] entry_bad_r;
  logic [ROB_DEPTH-1:0] entry_meta_r;  // parameters written, results may arrive
  logic [JOB_W-1:0] entry_job_r[ROB_DEPTH];
  logic [NSC_W-1:0] entry_sc_r[ROB_DEPTH];
  logic [BEAT_W-1:0] entry_nbeats_r[ROB_DEPTH];
  logic done_valid;
  logic [ROB_W-1:0] done_tag;
  logic done_killed;
  logic prep_valid;
  logic [ROB_W-1:0] prep_tag;
  jsd_rob_scale_meta_t prep_scale;
  jsd_rob_out_meta_t prep_out;
  logic [BEAT_W-1:0] prep_nbeats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
      entry_done_r  <= '0;
      entry_dead_r  <= '0;
      entry_meta_r  <= '0;
    end else begin
      if (done_valid) begin
        entry_done_r[done_tag] <= 1'b1;
        if (done_killed) begin
          entry_dead_r[done_tag] <= 1'b1;
        end
      end
      if (prep_valid) begin
        entry_meta_r[prep_tag] <= 1'b1;
      end
      if (free_valid) begin
        entry_valid_r[free_tag] <= 1'b0;
      end
      if (alloc_fire) begin
        entry_valid_r[tail_r] <= 1'b1;
        entry_done_r[tail_r]  <= i_alloc.killed || i_alloc.eoj;
        entry_dead_r[tail_r]  <= i_alloc.killed;
        entry_meta_r[tail_r]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_fire) begin
      entry_eoj_r[tail_r] <= i_alloc.eoj;
      entry_bad_r[tail_r] <= i_alloc.bad;
      entry_job_r[tail_r] <= i_alloc.job;
      entry_sc_r[tail_r]  <= i_alloc.sc;
    end
    if (prep_valid) begin
      entry_nbeats_r[prep_tag] <= prep_nbeats;
    end
  end

  // PARAMETERS
  jsd_rob_prep u_prep (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (alloc_fire && !i_alloc.eoj && !i_alloc.killed),
      .i_tag   (tail_r),
      .i_meta  (i_alloc),
      .o_valid (prep_valid),
      .o_tag   (prep_tag),
      .o_scale (prep_scale),
      .o_out   (prep_out),
      .o_nbeats(prep_nbeats)
  );

  logic                            scale_meta_rd_en;
  logic                [ROB_W-1:0] scale_meta_rd_tag;
  jsd_rob_scale_meta_t             scale_meta;
  logic                            out_meta_rd_en;
  logic                [ROB_W-1:0] out_meta_rd_tag;
  jsd_rob_out_meta_t               out_meta;

  jsd_ram_2p #(
      .DEPTH(ROB_DEPTH),
      .WIDTH($bits(jsd_rob_scale_meta_t))
  ) u_scale_meta (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (scale_meta_rd_en),
      .i_rd_addr(scale_meta_rd_tag),
      .o_rd_data(scale_meta),
      .i_wr_en  (prep_valid),
      .i_wr_addr(prep_tag),
      .i_wr_data(prep_scale)
  );

  jsd_ram_2p #(
      .DEPTH(ROB_DEPTH),
      .WIDTH($bits(jsd_rob_out_meta_t))
  ) u_out_meta (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (out_meta_rd_en),
      .i_rd_addr(out_meta_rd_tag),
      .o_rd_data(out_meta),
      .i_wr_en  (prep_valid),
      .i_wr_addr(prep_tag),
      .i_wr_data(prep_out)
  );

  // RESULTS
  logic                  wr_valid;
  logic [ROW_ADDR_W-1:0] wr_addr;
  logic [     ROW_W-1:0] wr_data;

  jsd_rob_scale #(
      .ENGINES(ENGINES)
  ) u_scale (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (run_r),
      .i_res_valid  (i_res_valid),
      .o_res_ready  (o_res_ready),
      .i_res        (i_res),
      .o_meta_rd_en (scale_meta_rd_en),
      .o_meta_rd_tag(scale_meta_rd_tag),
      .i_meta       (scale_meta),
      .o_wr_valid   (wr_valid),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .o_done_valid (done_valid),
      .o_done_tag   (done_tag),
      .o_done_killed(done_killed)
  );

  // ENTRY ROWS
  // One row per result beat. Writes and reads use separate ports so that
  // release keeps up with the output rate that admission assumes.
  logic                  rd_en;
  logic [ROW_ADDR_W-1:0] rd_addr;
  logic [     ROW_W-1:0] rd_data;

  jsd_ram_2p #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_rows (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_valid),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  // RELEASE
  jsd_rob_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_killed       (killed_r),
      .i_entry_valid  (entry_valid_r),
      .i_entry_done   (entry_done_r),
      .i_entry_dead   (entry_dead_r),
      .i_entry_eoj    (entry_eoj_r),
      .i_entry_bad    (entry_bad_r),
      .i_entry_job    (entry_job_r),
      .i_entry_sc     (entry_sc_r),
      .i_entry_nbeats (entry_nbeats_r),
      .o_rd_en        (rd_en),
      .o_rd_addr      (rd_addr),
      .i_rd_data      (rd_data),
      .o_meta_rd_en   (out_meta_rd_en),
      .o_meta_rd_tag  (out_meta_rd_tag),
      .i_meta         (out_meta),
      .o_chunk_valid  (o_chunk_valid),
      .i_chunk_ready  (i_chunk_ready),
      .o_chunk        (o_chunk),
      .o_free_valid   (free_valid),
      .o_free_tag     (free_tag),
      .o_rel_valid    (o_rel_valid),
      .o_rel_tag      (o_rel_tag),
      .o_rel_job      (o_rel_job),
      .o_rel_sc       (o_rel_sc),
      .o_rel_end_valid(o_rel_end_valid)
  );

  // ASSERTIONS
  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && !o_alloc_ready && run_r |=> i_alloc_valid && $stable(
      i_alloc
  ));

  a_no_alloc_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_alloc_ready);

  a_no_result_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_res_ready == '0);

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(ROB_DEPTH));

  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_fire |-> !entry_valid_r[tail_r]);

  a_result_for_open_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scale_meta_rd_en |-> entry_valid_r[scale_meta_rd_tag] && !entry_done_r[scale_meta_rd_tag]
          && entry_meta_r[scale_meta_rd_tag]);

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid |-> entry_valid_r[done_tag] && !entry_done_r[done_tag]);

  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid |-> free_tag == head_r && entry_valid_r[free_tag] && entry_done_r[free_tag]);

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == COUNT_W'($countones(
      entry_valid_r
  )));

endmodule
