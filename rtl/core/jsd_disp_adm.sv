// Admission check of the head vector against its release deadline.
module jsd_disp_adm
  import jsd_pkg::*;
#(
    parameter int unsigned COST_W       = 7,  // release time of one item, in thirds of a cycle
    parameter int unsigned COST_END     = 4,  // release time of an end marker
    parameter int unsigned COST_END_RUN = 3,  // the same in the release bound
    parameter int unsigned TIME3_W      = 16  // three times a cycle count
) (
    input logic i_clk,
    input logic i_rst_n,

    // REORDER BUFFER ALLOCATION, ANY ITEM
    input logic              i_alloc_valid,
    input logic [ ROB_W-1:0] i_alloc_tag,
    input logic [COST_W-1:0] i_alloc_cost3,
    input logic              i_alloc_live,   // a vector to be searched, added at its grant
    input logic              i_alloc_end,    // an end marker

    // GRANT OF THE HEAD
    input logic             i_grant_valid,
    input logic [ROB_W-1:0] i_grant_tag,

    // RELEASE
    input logic             i_rel_valid,
    input logic [ROB_W-1:0] i_rel_tag,
    input logic             i_rel_end_valid,

    // HEAD AND THE ENTRIES BEHIND IT
    input  logic               i_head_valid,
    input  logic               i_head_unbounded,   // for the check
    input  logic               i_grant_unbounded,  // the same flag, for the table and count
    input  logic [ COST_W-1:0] i_head_step3,       // output time less one cycle
    input  logic [TIME3_W-1:0] i_head_alone3,      // search end plus output time less one cycle
    input  logic [TIME3_W-1:0] i_head_room3,       // deadline less output time
    input  logic [TIME3_W-1:0] i_head_deadline3,   // 3 (4 budget + 64)
    input  logic [TIME3_W-1:0] i_head_search3,     // 3 (4 budget + load and drain), 0 if unbounded
    input  logic               i_behind_valid,     // a younger entry is allocated and held
    input  logic [ COST_W-1:0] i_behind_cost3,
    output logic               o_admit
);

  localparam int unsigned COUNT_W = ROB_W + 1;
  localparam int unsigned BACKLOG_W = COUNT_W + COST_W;
  localparam logic [TIME3_W-1:0] TIME3_MAX = '1;

  // REGISTERED REPORT AND ALLOCATION
  // A release is applied in the cycle after its report, so that the table is
  // read from a register. The table write of an allocation waits a cycle as
  // well, because the reorder buffer can hand out the tag of a released
  // entry again in the cycle of its report, and the read must still find the
  // old charge.
  logic              rel_valid_r;
  logic              rel_end_valid_r;
  logic [ ROB_W-1:0] rel_tag_r;
  logic              alloc_write_r;
  logic [ ROB_W-1:0] alloc_tag_r;
  logic [COST_W-1:0] alloc_charge3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r     <= 1'b0;
      rel_end_valid_r <= 1'b0;
      alloc_write_r   <= 1'b0;
    end else begin
      rel_valid_r     <= i_rel_valid;
      rel_end_valid_r <= i_rel_end_valid;
      alloc_write_r   <= i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_tag_r       <= i_rel_tag;
    alloc_tag_r     <= i_alloc_tag;
    alloc_charge3_r <= i_alloc_cost3;
  end

  // ENTRY TABLE
  // A vector can be granted in the cycle of its delayed clear, so the grant's
  // write of the unbounded flag is placed last and wins.
  logic [ROB_DEPTH-1:0][COST_W-1:0] cost3_r;
  logic [ROB_DEPTH-1:0]             unbounded_r;
  logic [   COST_W-1:0]             rel_cost3;
  logic                             rel_unbounded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unbounded_r <= '0;
    end else begin
      if (alloc_write_r) begin
        unbounded_r[alloc_tag_r] <= 1'b0;
      end
      if (i_grant_valid) begin
        unbounded_r[i_grant_tag] <= i_grant_unbounded;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_write_r) begin
      cost3_r[alloc_tag_r] <= alloc_charge3_r;
    end
  end

  assign rel_cost3     = cost3_r[rel_tag_r];
  assign rel_unbounded = unbounded_r[rel_tag_r];

  // OCCUPANCY
  // Items allocated and not released, end markers included, their output
  // time, and the granted unbounded vectors among them.
  logic [  COUNT_W-1:0] entries_r;
  logic [BACKLOG_W-1:0] backlog_r;
  logic [  COUNT_W-1:0] unbounded_count_r;
  logic                 rel_any;
  logic [   COST_W-1:0] rel_charge3;

  assign rel_any     = rel_valid_r || rel_end_valid_r;
  assign rel_charge3 = rel_valid_r ? rel_cost3 : (rel_end_valid_r ? COST_W'(COST_END) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r         <= '0;
      backlog_r         <= '0;
      unbounded_count_r <= '0;
    end else begin
      entries_r <= entries_r + COUNT_W'(i_alloc_valid) - COUNT_W'(rel_any);
      backlog_r <= backlog_r + (i_alloc_valid ? BACKLOG_W'(i_alloc_cost3) : '0)
          - BACKLOG_W'(rel_charge3);
      unbounded_count_r <= unbounded_count_r
          + COUNT_W'(i_grant_valid && i_grant_unbounded)
          - COUNT_W'(rel_valid_r && rel_unbounded);
    end
  end

  // ENTRIES AHEAD OF THE HEAD
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] ahead;
  logic               restart;

  assign held    = COUNT_W'(i_head_valid) + COUNT_W'(i_behind_valid);
  assign ahead   = entries_r - held;
  assign restart = ahead == '0;

  // RELEASE BOUND
  // bound3_r is three times the number of cycles from now until every item
  // ahead of the head has left, if each searched vector ends by its bound
  // and the output moves three chunks in four cycles. Each new item k makes
  // it max(bound, search end of k) plus its output time, 4/3 of a cycle per
  // chunk and one cycle for a killed entry, which has no chunk but still
  // takes a release cycle. Scaling by three keeps the 4/3 exact. With
  // nothing ahead the bound is zero.
  localparam int unsigned BLOCK_W = 4;
  localparam int unsigned BLOCKS = TIME3_W / BLOCK_W;

  if (BLOCKS * BLOCK_W != TIME3_W) begin : g_block_check
    $error("jsd_disp_adm: TIME3_W must be a whole number of sum blocks");
  end

  // Carry-select sum, each block above the lowest formed for both carries
  // in and chosen by the carry out of the block below. It is written out
  // because synthesis shared a plain add among the cases of the bound and
  // placed the late grant in front of it.
  function automatic logic [TIME3_W:0] select_sum(logic [TIME3_W-1:0] a, logic [TIME3_W-1:0] b);
    logic [TIME3_W-1:0]              sum;
    logic                            carry;
    logic [        1:0]              chain;  // [1] for a carry in
    logic [        1:0][BLOCK_W-1:0] bits;
    carry = 1'b0;
    for (int unsigned k = 0; k < BLOCKS; k++) begin
      chain = 2'b10;
      for (int unsigned i = 0; i < BLOCK_W; i++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          bits[c][i] = a[k*BLOCK_W+i] ^ b[k*BLOCK_W+i] ^ chain[c];
          chain[c] = (a[k*BLOCK_W+i] & b[k*BLOCK_W+i])
                   | ((a[k*BLOCK_W+i] | b[k*BLOCK_W+i]) & chain[c]);
        end
      end
      sum[k*BLOCK_W+:BLOCK_W] = carry ? bits[1] : bits[0];
      carry = carry ? chain[1] : chain[0];
    end
    return {carry, sum};
  endfunction

  logic [TIME3_W-1:0] bound3_r;
  logic [ COST_W-1:0] alloc_step3;  // the allocated item's charge in the bound, less one cycle
  logic [  TIME3_W:0] grant_sum;
  logic [  TIME3_W:0] alloc_sum;

  assign alloc_step3 = i_alloc_end ? COST_W'(COST_END_RUN - 3) : i_alloc_cost3 - COST_W'(3);
  assign grant_sum   = select_sum(bound3_r, TIME3_W'(i_head_step3));
  assign alloc_sum   = select_sum(bound3_r, TIME3_W'(alloc_step3));

  // Every case is worked out from flops, and the grant, the allocation of an
  // item with no search and the test for items ahead only pick one at the
  // end, since all three come late. Every charge is at least one cycle, so
  // only the idle step can reach zero, and a sum that carries out saturates.
  logic [TIME3_W-1:0] bound_idle;
  logic [TIME3_W-1:0] bound_killed;
  logic [TIME3_W-1:0] bound_killed_empty;
  logic [TIME3_W-1:0] bound_grant;
  logic               search_late;  // the head's search ends after the bound
  logic               unsearched_alloc;  // a killed entry or an end marker

  assign search_late = i_head_search3 > bound3_r;
  assign bound_idle = bound3_r > TIME3_W'(3) ? bound3_r - TIME3_W'(3) : '0;
  assign bound_killed = alloc_sum[TIME3_W] ? TIME3_MAX : alloc_sum[TIME3_W-1:0];
  assign bound_killed_empty = TIME3_W'(alloc_step3);
  assign bound_grant        = search_late ? i_head_alone3
      : (grant_sum[TIME3_W] ? TIME3_MAX : grant_sum[TIME3_W-1:0]);
  assign unsearched_alloc = i_alloc_valid && !i_alloc_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound3_r <= '0;
    end else if (i_grant_valid) begin
      bound3_r <= restart ? i_head_alone3 : bound_grant;
    end else if (unsearched_alloc) begin
      bound3_r <= restart ? bound_killed_empty : bound_killed;
    end else begin
      bound3_r <= restart ? '0 : bound_idle;
    end
  end

  // CHECK
  // The head leaves by max(bound, own search end) plus its own output time,
  // and never before the whole backlog up to it has moved. Its own search
  // end always fits, because the overhead plus the largest record is under
  // 64 cycles, and its output time alone fits any deadline, which is at
  // least 192 thirds. Both tests are made for either value of the late
  // selects.
  logic [BACKLOG_W-1:0] backlog_to_head;
  logic                 leave_fits;
  logic                 backlog_fits;
  logic                 backlog_fits_alone;
  logic                 fits;

  assign leave_fits = bound3_r <= i_head_room3;
  assign backlog_to_head = backlog_r - BACKLOG_W'(i_behind_cost3);
  assign backlog_fits = 32'(backlog_to_head) <= 32'(i_head_deadline3);
  assign backlog_fits_alone = 32'(backlog_r) <= 32'(i_head_deadline3);
  assign fits = (restart || leave_fits) && (i_behind_valid ? backlog_fits : backlog_fits_alone);

  assign o_admit = i_head_valid && (i_head_unbounded || (unbounded_count_r == '0 && fits));

  // ASSERTIONS
  // An allocation can reuse the tag of an item whose release is not yet
  // applied, so the count can read one above the reorder buffer's depth.
  a_entries_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_r <= COUNT_W'(ROB_DEPTH + 1));

  a_held_within_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= entries_r);

  a_release_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_any |-> entries_r != '0);

  a_backlog_covers_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_any |-> backlog_r >= BACKLOG_W'(rel_charge3));

  a_unbounded_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unbounded_count_r <= entries_r);

  a_release_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rel_valid && i_rel_end_valid));

  a_grant_and_alloc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grant_valid && unsearched_alloc));

  a_end_cost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && i_alloc_end |-> !i_alloc_live && i_alloc_cost3 == COST_W'(COST_END));

  a_unbounded_no_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid && i_head_unbounded |-> i_head_search3 == '0);

  a_unbounded_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid |-> i_head_unbounded == i_grant_unbounded);

  a_unsearched_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unsearched_alloc |-> i_alloc_end || i_alloc_cost3 >= COST_W'(3));

  a_head_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid |-> 32'(i_head_alone3) == 32'(i_head_search3) + 32'(i_head_step3)
      && i_head_room3 <= i_head_deadline3);

  a_bound_no_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_grant_valid && !restart && !search_late && grant_sum[TIME3_W])
      && !(unsearched_alloc && !restart && alloc_sum[TIME3_W]));

`ifndef SYNTHESIS
  // The head and the entry behind it are the two youngest items.
  logic [ROB_W-1:0] last_tag_r;
  logic [ROB_W-1:0] prev_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      last_tag_r <= i_alloc_tag;
      prev_tag_r <= last_tag_r;
    end
  end

  a_head_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid |-> i_grant_tag == (i_behind_valid ? prev_tag_r : last_tag_r));

  // SHADOW OF THE ITEMS
  // The reorder buffer releases in allocation order, so a queue of the
  // charges gives the exact counts. The registers of the admission must
  // match it one cycle behind the reports.
  localparam int unsigned SHADOW_DEPTH = 2 * ROB_DEPTH;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);

  typedef struct packed {
    logic [ROB_W-1:0]  tag;
    logic [COST_W-1:0] cost3;
    logic              end_marker;
    logic              unbounded;
  } shadow_t;

  shadow_t [SHADOW_DEPTH-1:0] shadow_r;
  logic    [    SHADOW_W-1:0] shadow_head_r;
  logic    [    SHADOW_W-1:0] shadow_tail_r;
  logic    [     COUNT_W-1:0] shadow_entries_r;
  logic    [   BACKLOG_W-1:0] shadow_backlog_r;
  logic    [     COUNT_W-1:0] shadow_unbounded_r;
  logic                       pending_valid_r;  // a report taken off the shadow, not yet applied
  logic    [      COST_W-1:0] pending_cost3_r;
  logic                       pending_unbounded_r;
  shadow_t                    shadow_oldest;
  logic                       report;
  logic    [    SHADOW_W-1:0] grant_slot;

  assign shadow_oldest = shadow_r[shadow_head_r];
  assign report        = i_rel_valid || i_rel_end_valid;
  assign grant_slot    = shadow_tail_r - (i_behind_valid ? SHADOW_W'(2) : SHADOW_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_head_r       <= '0;
      shadow_tail_r       <= '0;
      shadow_entries_r    <= '0;
      shadow_backlog_r    <= '0;
      shadow_unbounded_r  <= '0;
      pending_valid_r     <= 1'b0;
      pending_cost3_r     <= '0;
      pending_unbounded_r <= 1'b0;
    end else begin
      if (i_grant_valid) begin
        shadow_r[grant_slot].unbounded <= i_grant_unbounded;
      end
      if (i_alloc_valid) begin
        shadow_r[shadow_tail_r] <= '{
            tag: i_alloc_tag,
            cost3: i_alloc_cost3,
            end_marker: i_alloc_end,
            unbounded: 1'b0
        };
        shadow_tail_r <= shadow_tail_r + SHADOW_W'(1);
      end
      if (report) begin
        shadow_head_r <= shadow_head_r + SHADOW_W'(1);
      end
      shadow_entries_r <= shadow_entries_r + COUNT_W'(i_alloc_valid) - COUNT_W'(report);
      shadow_backlog_r <= shadow_backlog_r + (i_alloc_valid ? BACKLOG_W'(i_alloc_cost3) : '0)
          - (report ? BACKLOG_W'(shadow_oldest.cost3) : '0);
      shadow_unbounded_r <= shadow_unbounded_r
          + COUNT_W'(i_grant_valid && i_grant_unbounded)
          - COUNT_W'(report && shadow_oldest.unbounded);
      pending_valid_r <= report;
      pending_cost3_r <= report ? shadow_oldest.cost3 : '0;
      pending_unbounded_r <= report && shadow_oldest.unbounded;
    end
  end

  a_release_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report |-> shadow_entries_r != '0 && shadow_oldest.end_marker == i_rel_end_valid
      && (i_rel_end_valid || shadow_oldest.tag == i_rel_tag));

  a_grant_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid |-> shadow_r[grant_slot].tag == i_grant_tag && !shadow_r[grant_slot].end_marker);

  a_shadow_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      backlog_r == shadow_backlog_r + BACKLOG_W'(pending_cost3_r)
      && entries_r == shadow_entries_r + COUNT_W'(pending_valid_r)
      && unbounded_count_r == shadow_unbounded_r + COUNT_W'(pending_unbounded_r));
`endif

endmodule
