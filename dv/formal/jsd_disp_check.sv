// Dispatch checker: allocation in record order, grants in allocation order to idle requesting contexts.
module jsd_disp_check
  import jsd_pkg::*;
#(
  parameter int unsigned ENGINES = NUM_ENGINES,
  parameter int unsigned RECORDS = 8,  // records taken and not yet allocated, at most
  parameter int unsigned VECTORS = 4  // live entries allocated and not yet granted, at most
) (
  input logic                         i_clk,
  input logic                         i_rst_n,
  input logic                         i_vrec_valid,
  input logic                         o_vrec_ready,
  input jsd_vrec_t                    i_vrec,
  input logic                         o_alloc_valid,
  input logic                         i_alloc_ready,
  input jsd_robmeta_t                 o_alloc,
  input logic [ROB_W-1:0]             i_alloc_tag,
  input logic [ENGINES*NUM_CTX-1:0]   i_ctx_req,
  input logic                         o_load_valid,
  input jsd_load_t                    o_load
);

  localparam int unsigned CONTEXTS = ENGINES * NUM_CTX;
  localparam int unsigned REC_W = $clog2(RECORDS);
  localparam int unsigned VEC_W = $clog2(VECTORS);

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [NSC_W-1:0] sc;
    logic             eoj;
  } record_t;

  // RECORDS IN ARRIVAL ORDER
  record_t [RECORDS-1:0] record_r;
  logic [REC_W-1:0]      record_head_r;
  logic [REC_W:0]        record_count_r;
  record_t               record_head;
  logic                  vrec_fire;
  logic                  alloc_fire;
  logic                  alloc_live;

  assign vrec_fire   = i_vrec_valid && o_vrec_ready;
  assign alloc_fire  = o_alloc_valid && i_alloc_ready;
  assign alloc_live  = alloc_fire && !o_alloc.eoj && !o_alloc.killed;
  assign record_head = record_r[record_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_head_r  <= '0;
      record_count_r <= '0;
    end else begin
      record_head_r  <= record_head_r + REC_W'(alloc_fire);
      record_count_r <= record_count_r + (REC_W + 1)'(vrec_fire) - (REC_W + 1)'(alloc_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (vrec_fire) begin
      record_r[REC_W'(record_head_r + REC_W'(record_count_r))] <= '{job: i_vrec.job, sc: i_vrec.sc,
                                                                    eoj: i_vrec.eoj};
    end
  end

  // LIVE ENTRIES IN ALLOCATION ORDER
  logic [VECTORS-1:0][ROB_W-1:0] vector_r;
  logic [VEC_W-1:0]              vector_head_r;
  logic [VEC_W:0]                vector_count_r;
  logic                          grant;

  assign grant = o_load_valid && o_load.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vector_head_r  <= '0;
      vector_count_r <= '0;
    end else begin
      vector_head_r  <= vector_head_r + VEC_W'(grant);
      vector_count_r <= vector_count_r + (VEC_W + 1)'(alloc_live) - (VEC_W + 1)'(grant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_live) begin
      vector_r[VEC_W'(vector_head_r + VEC_W'(vector_count_r))] <= i_alloc_tag;
    end
  end

  // LOAD IN PROGRESS
  logic                loading_r;
  logic [ENG_W-1:0]    load_engine_r;
  logic [CTX_W-1:0]    load_ctx_r;
  logic [ROB_W-1:0]    load_tag_r;
  logic [1:0]          load_pair_r;
  logic [1:0]          load_last_pair;
  logic                beat_continues;

  assign load_last_pair = 2'((o_load.hdr.nt + 1'b1) >> 1) - 2'd1;
  assign beat_continues = loading_r && o_load.engine == load_engine_r && o_load.ctx == load_ctx_r
                        && o_load.hdr.tag == load_tag_r && o_load.pair == load_pair_r + 2'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b0;
    end else if (o_load_valid) begin
      loading_r <= !o_load.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_load_valid) begin
      load_engine_r <= o_load.engine;
      load_ctx_r    <= o_load.ctx;
      load_tag_r    <= o_load.hdr.tag;
      load_pair_r   <= o_load.pair;
    end
  end

  // CONTEXTS HOLDING A VECTOR
  // A context holds its vector from the first beat until its request has
  // gone low and come back.
  logic [CONTEXTS-1:0] busy_r;
  logic [CONTEXTS-1:0] dropped_r;
  int unsigned         load_context;

  assign load_context = int'(o_load.engine) * NUM_CTX + int'(o_load.ctx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      dropped_r <= '0;
    end else begin
      for (int c = 0; c < int'(CONTEXTS); c++) begin
        if (busy_r[c] && !i_ctx_req[c]) begin
          dropped_r[c] <= 1'b1;
        end
        if (busy_r[c] && dropped_r[c] && i_ctx_req[c]) begin
          busy_r[c]    <= 1'b0;
          dropped_r[c] <= 1'b0;
        end
      end
      if (grant && load_context < CONTEXTS) begin
        busy_r[load_context]    <= 1'b1;
        dropped_r[load_context] <= 1'b0;
      end
    end
  end

  // ASSERTIONS

  // Entries are allocated in record order.
  a_disp_alloc_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !alloc_fire
                   || (record_count_r != '0 && record_head.job == o_alloc.job
                       && record_head.sc == o_alloc.sc && record_head.eoj == o_alloc.eoj));

  // Vectors are granted in allocation order.
  a_disp_grant_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !grant
                   || (vector_count_r != '0 && o_load.hdr.tag == vector_r[vector_head_r]));

  // Only an idle context that requests is granted.
  a_disp_grant_requested :
  assert property (@(posedge i_clk) !i_rst_n || !grant
                   || (load_context < CONTEXTS && i_ctx_req[load_context] && !busy_r[load_context]));

  // A granted vector is loaded once, in consecutive beats to one context.
  a_disp_load_once :
  assert property (@(posedge i_clk) !i_rst_n || !o_load_valid
                   || (o_load.first ? !loading_r && o_load.pair == '0 : beat_continues));

  a_disp_load_length :
  assert property (@(posedge i_clk) !i_rst_n || !o_load_valid
                   || o_load.last == (o_load.pair == load_last_pair));

  a_disp_shadow_room :
  assert property (@(posedge i_clk) !i_rst_n
                   || (record_count_r <= (REC_W + 1)'(RECORDS) && vector_count_r <= (VEC_W + 1)'(VECTORS)));

endmodule
