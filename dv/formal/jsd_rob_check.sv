// Reorder buffer checker: entries leave in allocation order, once each, and only when complete.
module jsd_rob_check
  import jsd_pkg::*;
#(
  parameter int unsigned ENGINES = NUM_ENGINES
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_alloc_valid,
  input logic                    o_alloc_ready,
  input jsd_robmeta_t            i_alloc,
  input logic [ROB_W-1:0]        o_alloc_tag,
  input logic [ENGINES-1:0]      i_res_valid,
  input logic [ENGINES-1:0]      o_res_ready,
  input jsd_res_t [ENGINES-1:0]  i_res,
  input logic                    o_chunk_valid,
  input logic                    i_chunk_ready,
  input jsd_chunk_t              o_chunk,
  input logic                    o_rel_valid,
  input logic [ROB_W-1:0]        o_rel_tag,
  input logic                    o_rel_end_valid
);

  localparam int unsigned COUNT_W = $clog2(ROB_DEPTH + 1);

  typedef struct packed {
    logic [ROB_W-1:0] tag;
    logic             eoj;
    logic             done;
  } shadow_t;

  // SHADOW QUEUE OF ALLOCATIONS
  shadow_t [ROB_DEPTH-1:0] queue_r;
  shadow_t [ROB_DEPTH-1:0] queue_nxt;
  logic [ROB_W-1:0]        head_r;
  logic [COUNT_W-1:0]      count_r;
  logic [ROB_W-1:0]        tail;

  assign tail = head_r + ROB_W'(count_r);

  // End markers are reported a cycle late to line up with the vector
  // release report, which follows the freeing of its entry by one cycle.
  logic eoj_release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eoj_release_r <= 1'b0;
    end else begin
      eoj_release_r <= o_chunk_valid && i_chunk_ready && o_chunk.eoj;
    end
  end

  logic    alloc_fire;
  logic    release_event;
  shadow_t head;
  logic    tag_outstanding;
  logic    result_unknown;
  logic    result_early;

  assign alloc_fire    = i_alloc_valid && o_alloc_ready;
  assign release_event = o_rel_valid || eoj_release_r;
  assign head          = queue_r[head_r];

  // The release report comes a cycle after the entry was freed, so the
  // entry reported in this cycle may already be allocated again.
  always_comb begin
    tag_outstanding = 1'b0;
    for (int n = 0; n < int'(ROB_DEPTH); n++) begin
      if (COUNT_W'(n) < count_r && !(n == 0 && release_event)
          && queue_r[ROB_W'(head_r + ROB_W'(n))].tag == o_alloc_tag) begin
        tag_outstanding = 1'b1;
      end
    end
  end

  // Completion of every result accepted this cycle
  always_comb begin
    queue_nxt      = queue_r;
    result_unknown = 1'b0;
    result_early   = 1'b0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      if (i_res_valid[e] && o_res_ready[e]) begin
        logic found;
        found = 1'b0;
        for (int n = 0; n < int'(ROB_DEPTH); n++) begin
          if (COUNT_W'(n) < count_r && queue_r[ROB_W'(head_r + ROB_W'(n))].tag == i_res[e].tag
              && !queue_r[ROB_W'(head_r + ROB_W'(n))].eoj) begin
            found = 1'b1;
            if (queue_r[ROB_W'(head_r + ROB_W'(n))].done) begin
              result_early = 1'b1;
            end
            if (i_res[e].last || i_res[e].killed) begin
              queue_nxt[ROB_W'(head_r + ROB_W'(n))].done = 1'b1;
            end
          end
        end
        result_unknown |= !found;
      end
    end
    if (alloc_fire) begin
      queue_nxt[tail].tag  = o_alloc_tag;
      queue_nxt[tail].eoj  = i_alloc.eoj;
      queue_nxt[tail].done = i_alloc.eoj || i_alloc.killed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + ROB_W'(release_event);
      count_r <= count_r + COUNT_W'(alloc_fire) - COUNT_W'(release_event);
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // ASSERTIONS

  // A new entry never reuses a tag that is still held.
  a_rob_alloc_fresh :
  assert property (@(posedge i_clk) !i_rst_n || !alloc_fire || !tag_outstanding);

  // Results are only taken for entries that wait for them.
  a_rob_result_open :
  assert property (@(posedge i_clk) !i_rst_n || (!result_unknown && !result_early));

  a_rob_one_release :
  assert property (@(posedge i_clk) !i_rst_n || !(o_rel_valid && eoj_release_r));

  // The report of an end marker comes exactly in the cycle after its end
  // chunk is taken.
  a_rob_end_report :
  assert property (@(posedge i_clk) !i_rst_n || o_rel_end_valid == eoj_release_r);

  // Every release is the oldest held entry, of its kind, and complete.
  a_rob_release_order :
  assert property (@(posedge i_clk) !i_rst_n || !release_event
                   || (count_r != '0 && head.eoj == eoj_release_r
                       && (eoj_release_r || o_rel_tag == head.tag)));

  a_rob_release_complete :
  assert property (@(posedge i_clk) !i_rst_n || !release_event || head.done);

endmodule
