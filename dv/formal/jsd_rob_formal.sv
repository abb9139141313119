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
  logic                   rel_end_valid;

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
    .o_rel_sc      (),
    .o_rel_end_valid (rel_end_valid)
  );

`ifndef JSD_ROB_ROWS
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
    .o_rel_tag     (rel_tag),
    .o_rel_end_valid (rel_end_valid)
  );
`else
  // ROW CHECKER
  // Driven after flattening from inside the unit, as the bind file does in
  // simulation. The three RAMs are black boxes, and the checker takes the
  // parameters it reads back as assumptions.
  logic                               alloc_fire_rob;
  logic [ROB_W-1:0]                   tail;
  logic [ROB_W-1:0]                   head;
  logic [$clog2(ROB_DEPTH+1)-1:0]     count;
  logic                               prep_valid;
  logic                               prep_s1_valid;
  logic                               prep_s2_valid;
  logic                               prep_s3_valid;
  logic [ROB_W-1:0]                   prep_s1_tag;
  logic [ROB_W-1:0]                   prep_s2_tag;
  logic [ROB_W-1:0]                   prep_s3_tag;
  logic [ROB_W-1:0]                   prep_tag;
  jsd_rob_pkg::jsd_rob_scale_meta_t   prep_scale;
  jsd_rob_pkg::jsd_rob_out_meta_t     prep_out;
  logic                               scale_rd_en;
  logic [ROB_W-1:0]                   scale_rd_tag;
  jsd_rob_pkg::jsd_rob_scale_meta_t   scale_meta;
  logic                               wr_valid;
  logic [jsd_rob_pkg::ROW_ADDR_W-1:0] wr_addr;
  logic                               s2_valid;
  logic                               s3_valid;
  logic                               s4_valid;
  logic                               s5_valid;
  logic                               s6_valid;
  jsd_res_t                           s2_res;
  jsd_res_t                           s3_res;
  jsd_rob_pkg::jsd_rob_scale_meta_t   s3_meta;
  logic [ROB_W-1:0]                   s4_tag;
  logic [ROB_W-1:0]                   s5_tag;
  logic [ROB_W-1:0]                   s6_tag;
  logic                               s4_hard;
  logic [2:0]                         s4_beat;
  logic [2:0]                         s5_beat;
  logic [2:0]                         s6_beat;
  logic                               s5_hard;
  logic                               s6_hard;
  logic                               done_valid;
  logic [ROB_W-1:0]                   done_tag;
  logic                               out_rd_en;
  logic [ROB_W-1:0]                   out_rd_tag;
  jsd_rob_pkg::jsd_rob_out_meta_t     out_meta;
  logic                               free_valid;
  logic [ROB_W-1:0]                   free_tag;
  logic [ROB_W-1:0]                   read_ptr;
  logic                               reading;
  logic [3:0][ROB_W-1:0]              slot_tag;
  logic [30:0]                        slot_info_0;  // kind, tag, job, sc, bad
  logic [30:0]                        slot_info_1;
  logic [30:0]                        slot_info_2;
  logic [30:0]                        slot_info_3;
  logic [1:0]                         slot_head;
  logic [3:0]                         slot_ready;
  logic [1:0]                         read_slot;
  logic                               return_valid;
  logic                               return_first;
  jsd_rob_pkg::jsd_rob_out_meta_t     slot_meta_0;
  jsd_rob_pkg::jsd_rob_out_meta_t     slot_meta_1;
  jsd_rob_pkg::jsd_rob_out_meta_t     slot_meta_2;
  jsd_rob_pkg::jsd_rob_out_meta_t     slot_meta_3;
  jsd_rob_pkg::jsd_rob_out_meta_t     head_meta;
  logic [1:0]                         return_slot;
  logic [1:0]                         slot_tail;
  logic [2:0]                         slot_count;
  logic                               out_valid;
  logic                               out_frees;
  logic [ROB_W-1:0]                   out_tag;
  logic [ROB_DEPTH-1:0]               entry_valid;
  logic [ROB_DEPTH-1:0]               entry_done;
  logic [ROB_DEPTH-1:0]               entry_dead;
  logic [ROB_DEPTH-1:0]               entry_eoj;
  logic [ROB_DEPTH-1:0]               entry_meta;

  assign slot_tag = {slot_info_3[28:23], slot_info_2[28:23], slot_info_1[28:23], slot_info_0[28:23]};

  jsd_rob_rows u_rows (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .alloc_fire        (alloc_fire_rob),
    .tail_r            (tail),
    .head_r            (head),
    .count_r           (count),
    .prep_stage_valid  ({prep_s3_valid, prep_s2_valid, prep_s1_valid}),
    .prep_stage_tag    ({prep_s3_tag, prep_s2_tag, prep_s1_tag}),
    .prep_valid        (prep_valid),
    .prep_tag          (prep_tag),
    .prep_scale        (prep_scale),
    .prep_out          (prep_out),
    .scale_meta_rd_en  (scale_rd_en),
    .scale_meta_rd_tag (scale_rd_tag),
    .scale_meta        (scale_meta),
    .wr_valid          (wr_valid),
    .scale_valid       ({s6_valid, s5_valid, s4_valid, s3_valid, s2_valid}),
    .scale_tag         ({s6_tag, s5_tag, s4_tag, s3_res.tag, s2_res.tag}),
    .scale_beat        ({s6_beat, s5_beat, s4_beat, s3_res.beat, s2_res.beat}),
    .scale_hard        ({s6_hard, s5_hard, s4_hard, s3_meta.out_hard}),
    .scale_nt          (s3_meta.nt),
    .wr_addr           (wr_addr),
    .done_valid        (done_valid),
    .done_tag          (done_tag),
    .out_meta_rd_en    (out_rd_en),
    .out_meta_rd_tag   (out_rd_tag),
    .out_meta          (out_meta),
    .free_valid        (free_valid),
    .free_tag          (free_tag),
    .read_ptr_r        (read_ptr),
    .reading_r         (reading),
    .slot_tag          (slot_tag),
    .slot_head_r       (slot_head),
    .slot_ready_r      (slot_ready),
    .read_slot_r       (read_slot),
    .return_valid_r    (return_valid),
    .return_first_r    (return_first),
    .slot_vector       ({slot_info_3[30:29] == 2'd0, slot_info_2[30:29] == 2'd0,
                         slot_info_1[30:29] == 2'd0, slot_info_0[30:29] == 2'd0}),
    .slot_hard         ({slot_meta_3.out_hard, slot_meta_2.out_hard, slot_meta_1.out_hard,
                         slot_meta_0.out_hard}),
    .slot_nt           ({slot_meta_3.nt, slot_meta_2.nt, slot_meta_1.nt, slot_meta_0.nt}),
    .head_hard         (head_meta.out_hard),
    .head_nt           (head_meta.nt),
    .return_slot_r     (return_slot),
    .slot_tail_r       (slot_tail),
    .slot_count_r      (slot_count),
    .out_valid_r       (out_valid),
    .out_frees_r       (out_frees),
    .out_tag_r         (out_tag),
    .entry_valid_r     (entry_valid),
    .entry_done_r      (entry_done),
    .entry_dead_r      (entry_dead),
    .entry_eoj_r       (entry_eoj),
    .entry_meta_r      (entry_meta)
  );

  // ENVIRONMENT INVARIANTS
  // The harness state that admits a result agrees with the entries.
  for (genvar t = 0; t < ROB_DEPTH; t++) begin : g_env
    a_rob_env_awaiting :
    assert property (@(posedge i_clk) !i_rst_n || !awaiting_r[t]
                     || (entry_valid[t] && !entry_done[t]));

    a_rob_env_loaded :
    assert property (@(posedge i_clk) !i_rst_n || !loaded_r[t] || (awaiting_r[t] && entry_meta[t]));
  end

  // A result taken by the unit no longer waits.
  a_rob_env_taken :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((!scale_rd_en || !awaiting_r[scale_rd_tag])
                       && (!u_rows.scale_read_r || !awaiting_r[u_rows.read_tag_r])));

  // One beat per result, so the results in flight are of different entries.
  logic [6:0]            flight_valid;
  logic [6:0][ROB_W-1:0] flight_tag;

  assign flight_valid = {u_rows.stage_r[4].valid, u_rows.stage_r[3].valid, u_rows.stage_r[2].valid,
                         u_rows.stage_r[1].valid, u_rows.stage_r[0].valid, u_rows.scale_read_r,
                         scale_rd_en};
  assign flight_tag   = {u_rows.stage_r[4].tag, u_rows.stage_r[3].tag, u_rows.stage_r[2].tag,
                         u_rows.stage_r[1].tag, u_rows.stage_r[0].tag, u_rows.read_tag_r,
                         scale_rd_tag};

  a_rob_env_beat :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((!s2_valid || s2_res.beat == '0) && (!s3_valid || s3_res.beat == '0)
                       && (!s4_valid || s4_beat == '0) && (!s5_valid || s5_beat == '0)
                       && (!s6_valid || s6_beat == '0)));

  for (genvar i = 0; i < 7; i++) begin : g_flight
    for (genvar j = i + 1; j < 7; j++) begin : g_other
      a_rob_env_single :
      assert property (@(posedge i_clk) !i_rst_n || !flight_valid[i] || !flight_valid[j]
                       || flight_tag[i] != flight_tag[j]);
    end
  end

  for (genvar s = 0; s < 5; s++) begin : g_stage
    a_rob_env_stage :
    assert property (@(posedge i_clk) !i_rst_n || !u_rows.stage_r[s].valid
                     || !awaiting_r[u_rows.stage_r[s].tag]);
  end

  for (genvar k = 0; k < RESULT_DELAY; k++) begin : g_age
    a_rob_env_age :
    assert property (@(posedge i_clk) !i_rst_n || !age_valid_r[k]
                     || (awaiting_r[age_tag_r[k]] && !loaded_r[age_tag_r[k]]));
  end

  for (genvar i = 0; i < RESULT_DELAY; i++) begin : g_age_pair
    for (genvar j = i + 1; j < RESULT_DELAY; j++) begin : g_other
      a_rob_env_age_distinct :
      assert property (@(posedge i_clk) !i_rst_n || !age_valid_r[i] || !age_valid_r[j]
                       || age_tag_r[i] != age_tag_r[j]);
    end
  end

  // The parameters of an allocation are written when it is 4 cycles old.
  for (genvar k = 0; k < 4; k++) begin : g_age_prep
    a_rob_env_age_prep :
    assert property (@(posedge i_clk) !i_rst_n || !age_valid_r[k]
                     || (u_rows.g_prep[k].valid && u_rows.g_prep[k].tag == age_tag_r[k]));
  end

  for (genvar k = 4; k < RESULT_DELAY; k++) begin : g_age_meta
    a_rob_env_age_meta :
    assert property (@(posedge i_clk) !i_rst_n || !age_valid_r[k] || entry_meta[age_tag_r[k]]);
  end
`endif

endmodule
