// Proof harness of the reorder buffer with two engines and one-beat results.
module jsd_rob_formal
  import jsd_pkg::*;
#(
  parameter int unsigned ENGINES = 2,
  parameter int unsigned RESULT_DELAY = 8  // cycles from allocation to the earliest result
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic [RING_DEPTH-1:0]   i_killed,
  input logic                    i_alloc_valid,
  input jsd_robmeta_t            i_alloc,
  input logic [ENGINES-1:0]      i_res_valid,
  input jsd_res_t [ENGINES-1:0]  i_res,
  input logic                    i_chunk_ready
);

  logic                   alloc_ready;
  logic [ROB_W-1:0]       alloc_tag;
  logic [ENGINES-1:0]     res_ready;
  logic                   chunk_valid;
  jsd_chunk_t             chunk;
  logic                   rel_valid;
  logic [ROB_W-1:0]       rel_tag;

  // ENVIRONMENT STATE
  logic first_r = 1'b1;
  logic                           alloc_wait_r;
  jsd_robmeta_t                   alloc_held_r;
  logic [ENGINES-1:0]             res_wait_r;
  jsd_res_t [ENGINES-1:0]         res_held_r;
  logic [ROB_DEPTH-1:0]           awaiting_r;  // live vectors without their result
  logic [ROB_DEPTH-1:0]           loaded_r;  // old enough for a result
  logic [RESULT_DELAY-1:0]        age_valid_r;
  logic [RESULT_DELAY-1:0][ROB_W-1:0] age_tag_r;
  logic                           alloc_fire;
  logic                           alloc_live;

  assign alloc_fire = i_alloc_valid && alloc_ready;
  assign alloc_live = alloc_fire && !i_alloc.eoj && !i_alloc.killed;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_wait_r <= 1'b0;
      res_wait_r   <= '0;
      awaiting_r   <= '0;
      loaded_r     <= '0;
      age_valid_r  <= '0;
    end else begin
      alloc_wait_r <= i_alloc_valid && !alloc_ready;
      res_wait_r   <= i_res_valid & ~res_ready;
      age_valid_r  <= {age_valid_r[RESULT_DELAY-2:0], alloc_live};
      if (age_valid_r[RESULT_DELAY-1]) begin
        loaded_r[age_tag_r[RESULT_DELAY-1]] <= 1'b1;
      end
      for (int e = 0; e < int'(ENGINES); e++) begin
        if (i_res_valid[e] && res_ready[e]) begin
          awaiting_r[i_res[e].tag] <= 1'b0;
          loaded_r[i_res[e].tag]   <= 1'b0;
        end
      end
      if (alloc_live) begin
        awaiting_r[alloc_tag] <= 1'b1;
        loaded_r[alloc_tag]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_held_r <= i_alloc;
    res_held_r   <= i_res;
    age_tag_r    <= {age_tag_r[RESULT_DELAY-2:0], alloc_tag};
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end

    // Allocation held until taken, at most two streams of 4- or 16-QAM
    if (i_rst_n && alloc_wait_r) begin
      assume (i_alloc_valid && i_alloc == alloc_held_r);
    end
    assume (i_alloc.nt == NT_W'(1) || i_alloc.nt == NT_W'(2));
    assume (i_alloc.qam[0] == QAM_W'(1) || i_alloc.qam[0] == QAM_W'(2));
    assume (i_alloc.qam[1] == QAM_W'(1) || i_alloc.qam[1] == QAM_W'(2));

    // One beat per result, for a loaded vector, held until taken
    for (int e = 0; e < int'(ENGINES); e++) begin
      if (i_rst_n && res_wait_r[e]) begin
        assume (i_res_valid[e] && i_res[e] == res_held_r[e]);
      end
      if (i_res_valid[e]) begin
        assume (awaiting_r[i_res[e].tag] && loaded_r[i_res[e].tag]);
        assume (i_res[e].first && i_res[e].last && i_res[e].beat == '0);
      end
      for (int f = e + 1; f < int'(ENGINES); f++) begin
        assume (!(i_res_valid[e] && i_res_valid[f] && i_res[e].tag == i_res[f].tag));
      end
    end
  end

  // The unit is read on its own with ENGINES = 2, so it takes no override.
  jsd_rob u_rob (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_killed      (i_killed),
    .i_alloc_valid (i_alloc_valid),
    .o_alloc_ready (alloc_ready),
    .i_alloc       (i_alloc),
    .o_alloc_tag   (alloc_tag),
    .i_res_valid   (i_res_valid),
    .o_res_ready   (res_ready),
    .i_res         (i_res),
    .o_chunk_valid (chunk_valid),
    .i_chunk_ready (i_chunk_ready),
    .o_chunk       (chunk),
    .o_rel_valid   (rel_valid),
    .o_rel_tag     (rel_tag),
    .o_rel_job     (),
    .o_rel_sc      ()
  );

  jsd_rob_check #(
    .ENGINES (ENGINES)
  ) u_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc_valid (i_alloc_valid),
    .o_alloc_ready (alloc_ready),
    .i_alloc       (i_alloc),
    .o_alloc_tag   (alloc_tag),
    .i_res_valid   (i_res_valid),
    .o_res_ready   (res_ready),
    .i_res         (i_res),
    .o_chunk_valid (chunk_valid),
    .i_chunk_ready (i_chunk_ready),
    .o_chunk       (chunk),
    .o_rel_valid   (rel_valid),
    .o_rel_tag     (rel_tag)
  );

endmodule
