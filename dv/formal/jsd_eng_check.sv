// Engine result ownership: every result beat belongs to a loaded vector that has not left.
module jsd_eng_check
  import jsd_pkg::*;
#(
  parameter int unsigned ENGINE_ID = 0
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_load_valid,
  input jsd_load_t           i_load,
  input logic                o_res_valid,
  input logic                i_res_ready,
  input jsd_res_t            o_res
);

  localparam int unsigned ENTRIES = NUM_CTX + 2;  // vectors in flight, at most

  logic load_hit;
  logic res_fire;

  assign load_hit  = i_load_valid && i_load.engine == ENG_W'(ENGINE_ID);
  assign res_fire  = o_res_valid && i_res_ready;

  // VECTORS IN FLIGHT
  // A context frees as soon as its result is in the result buffer, so a
  // vector is tracked by its tag from its first load beat to its last
  // result beat.
  logic [ENTRIES-1:0]              held_r;
  logic [ENTRIES-1:0]              open_r;  // more load beats to come
  logic [ENTRIES-1:0][CTX_W-1:0]   ctx_r;
  logic [ENTRIES-1:0][ROB_W-1:0]   tag_r;
  logic [ENTRIES-1:0]              beat_here;
  logic [ENTRIES-1:0]              result_here;
  logic                            grant;
  logic                            room;
  int unsigned                     free_entry;
  logic                            result_owned;
  logic                            tags_clash;

  assign grant = load_hit && i_load.first;

  always_comb begin
    room         = 1'b0;
    free_entry   = 0;
    result_owned = 1'b0;
    tags_clash   = 1'b0;
    for (int n = int'(ENTRIES) - 1; n >= 0; n--) begin
      if (!held_r[n]) begin
        room       = 1'b1;
        free_entry = n;
      end
    end
    for (int n = 0; n < int'(ENTRIES); n++) begin
      beat_here[n]   = held_r[n] && open_r[n] && load_hit && !i_load.first && i_load.ctx == ctx_r[n];
      result_here[n] = held_r[n] && !open_r[n] && o_res.tag == tag_r[n];
      result_owned |= result_here[n];
      tags_clash   |= grant && held_r[n] && tag_r[n] == i_load.hdr.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      open_r <= '0;
    end else begin
      for (int n = 0; n < int'(ENTRIES); n++) begin
        if (beat_here[n] && i_load.last) begin
          open_r[n] <= 1'b0;
        end
        if (res_fire && o_res.last && result_here[n]) begin
          held_r[n] <= 1'b0;
        end
      end
      if (grant && room) begin
        held_r[free_entry] <= 1'b1;
        open_r[free_entry] <= !i_load.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant && room) begin
      ctx_r[free_entry] <= i_load.ctx;
      tag_r[free_entry] <= i_load.hdr.tag;
    end
  end

  // ASSERTIONS

  // The engine holds at most two vectors more than its contexts, the ones
  // leaving through its result buffer.
  a_eng_in_flight :
  assert property (@(posedge i_clk) !i_rst_n || !grant || room);

  // A result beat belongs to a loaded vector that has not left yet.
  a_eng_result_owned :
  assert property (@(posedge i_clk) !i_rst_n || !o_res_valid || result_owned);

  // Vectors in flight hold different tags (environment check in simulation).
  a_eng_tags_distinct :
  assert property (@(posedge i_clk) !i_rst_n || !tags_clash);

endmodule
