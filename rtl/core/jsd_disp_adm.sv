// Admission check of the head vector against its release deadline.
module jsd_disp_adm
  import jsd_pkg::*;
#(
    parameter int unsigned COST_W      = 7,    // release time of one entry, in thirds of a cycle
    parameter int unsigned CHARGE_W    = 7,    // the same with the end markers just ahead of it
    parameter int unsigned TIME3_W     = 16,   // three times a cycle count
    parameter bit          END_CHARGED = 1'b0  // end markers take output time
) (
    input logic i_clk,
    input logic i_rst_n,

    // REORDER BUFFER ALLOCATION, ANY ENTRY
    input logic                i_alloc_valid,
    input logic [   ROB_W-1:0] i_alloc_tag,
    input logic [CHARGE_W-1:0] i_alloc_cost3,  // with the end markers just ahead of it
    input logic [  COST_W-1:0] i_alloc_out3,   // its own
    input logic                i_alloc_live,   // a vector to be searched, added at its grant
    input logic                i_end_valid,    // an end marker, cost i_alloc_out3, no release

    // GRANT OF THE HEAD
    input logic             i_grant_valid,
    input logic [ROB_W-1:0] i_grant_tag,

    // RELEASE
    input logic             i_rel_valid,
    input logic [ROB_W-1:0] i_rel_tag,

    // HEAD AND THE ENTRIES BEHIND IT
    input  logic                i_head_valid,
    input  logic                i_head_unbounded,
    input  logic [  COST_W-1:0] i_head_cost3,
    input  logic [ TIME3_W-1:0] i_head_deadline3,  // 3 (4 budget + 64)
    input  logic [ TIME3_W-1:0] i_head_search3,    // 3 (4 budget + load and drain overhead)
    input  logic                i_behind_valid,    // a younger entry is allocated and held
    input  logic [CHARGE_W-1:0] i_behind_cost3,
    output logic                o_admit
);

  localparam int unsigned COUNT_W = ROB_W + 1;
  localparam int unsigned BACKLOG_W = COUNT_W + CHARGE_W;
  localparam logic [TIME3_W-1:0] TIME3_MAX = '1;

  // ENTRY TABLE
  logic [ROB_DEPTH-1:0][CHARGE_W-1:0] cost3_r;
  logic [ROB_DEPTH-1:0]               unbounded_r;
  logic [ CHARGE_W-1:0]               rel_cost3;
  logic                               rel_unbounded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unbounded_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        unbounded_r[i_alloc_tag] <= 1'b0;
      end
      if (i_grant_valid) begin
        unbounded_r[i_grant_tag] <= i_head_unbounded;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      cost3_r[i_alloc_tag] <= i_alloc_cost3;
    end
  end

  assign rel_cost3     = cost3_r[i_rel_tag];
  assign rel_unbounded = unbounded_r[i_rel_tag];

  // OCCUPANCY
  // Entries allocated and not released, their output time, and the granted
  // unbounded vectors among them.
  logic [  COUNT_W-1:0] entries_r;
  logic [BACKLOG_W-1:0] backlog_r;
  logic [  COUNT_W-1:0] unbounded_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r         <= '0;
      backlog_r         <= '0;
      unbounded_count_r <= '0;
    end else begin
      entries_r <= entries_r + COUNT_W'(i_alloc_valid) - COUNT_W'(i_rel_valid);
      backlog_r <= backlog_r + (i_alloc_valid ? BACKLOG_W'(i_alloc_cost3) : '0)
          - (i_rel_valid ? BACKLOG_W'(rel_cost3) : '0);
      unbounded_count_r <= unbounded_count_r
          + COUNT_W'(i_grant_valid && i_head_unbounded)
          - COUNT_W'(i_rel_valid && rel_unbounded);
    end
  end

  // ENTRIES AHEAD OF THE HEAD
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] ahead;
  logic               ahead_none;

  assign held       = COUNT_W'(i_head_valid) + COUNT_W'(i_behind_valid);
  assign ahead      = entries_r - held;
  assign ahead_none = ahead == '0;

  // END MARKERS AHEAD
  // The reorder buffer reports no release for an end marker, so the run of
  // end markers in front of the head, or behind the youngest entry, may
  // still be waiting when no entry is ahead. The bound then runs on instead
  // of restarting. The head and the entry behind it are always the two
  // youngest entries, because no other entry is allocated while one waits.
  logic run_open_r;  // end markers allocated since the last entry
  logic carry_last_r;  // the youngest entry was allocated right behind end markers
  logic carry_prev_r;  // the same for the entry before it
  logic ends_ahead;
  logic restart;
  logic backlog_waived;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_open_r   <= 1'b0;
      carry_last_r <= 1'b0;
      carry_prev_r <= 1'b0;
    end else if (i_alloc_valid) begin
      run_open_r   <= 1'b0;
      carry_last_r <= run_open_r;
      carry_prev_r <= carry_last_r;
    end else if (i_end_valid) begin
      run_open_r <= END_CHARGED;
    end
  end

  assign ends_ahead = run_open_r || ((i_head_valid || i_behind_valid) && carry_last_r)
      || (i_head_valid && i_behind_valid && carry_prev_r);
  assign restart = ahead_none && !ends_ahead;

  // With no entry ahead the backlog up to the head can no longer fall, so
  // its test is dropped there to avoid a hang behind a long run of end
  // markers. The running bound, which charges every marker, then decides.
  assign backlog_waived = END_CHARGED && ahead_none;

  // RELEASE BOUND
  // bound3_r is three times the number of cycles from now until every entry
  // ahead of the head has left, if each searched vector ends by its bound
  // and the output moves three chunks in four cycles. Each new entry k makes
  // it max(bound, search end of k) plus its output time, 4/3 of a cycle per
  // chunk and one cycle for a killed entry, which has no chunk but still
  // takes a release cycle. An end marker adds one chunk when it is
  // allocated, although it is not counted as an entry. Scaling by three keeps
  // the 4/3 exact. With nothing ahead, end markers included, the bound is
  // zero.
  logic [TIME3_W-1:0] bound3_r;
  logic [TIME3_W-1:0] head_out3;
  logic [TIME3_W-1:0] alloc_out3;

  assign head_out3  = TIME3_W'(i_head_cost3);
  assign alloc_out3 = TIME3_W'(i_alloc_out3);

  // One cycle of the bound from a given base. The grant adds the head, and
  // a killed entry or an end marker adds its release time.
  function automatic logic [TIME3_W-1:0] bound_step(
      logic [TIME3_W-1:0] base, logic [TIME3_W-1:0] peak_in, logic [TIME3_W-1:0] add);
    logic [TIME3_W-1:0] peak;
    logic [  TIME3_W:0] sum;
    logic [TIME3_W-1:0] now;
    peak = peak_in > base ? peak_in : base;
    sum  = {1'b0, peak} + {1'b0, add};
    now  = sum[TIME3_W] ? TIME3_MAX : sum[TIME3_W-1:0];
    return now > TIME3_W'(3) ? now - TIME3_W'(3) : '0;
  endfunction

  // Every case is worked out at once, and the grant, the allocation of an
  // entry with no search and the test for entries ahead only pick one at the
  // end, since all three come late.
  logic [TIME3_W-1:0] head_search3;  // zero for an unbounded head
  logic [TIME3_W-1:0] bound_idle;
  logic [TIME3_W-1:0] bound_idle_empty;
  logic [TIME3_W-1:0] bound_killed;
  logic [TIME3_W-1:0] bound_killed_empty;
  logic [TIME3_W-1:0] bound_grant;
  logic [TIME3_W-1:0] bound_grant_empty;
  logic               unsearched_alloc;  // a killed entry or an end marker

  assign head_search3       = i_head_unbounded ? '0 : i_head_search3;
  assign bound_idle         = bound_step(bound3_r, '0, '0);
  assign bound_idle_empty   = bound_step('0, '0, '0);
  assign bound_killed       = bound_step(bound3_r, '0, alloc_out3);
  assign bound_killed_empty = bound_step('0, '0, alloc_out3);
  assign bound_grant        = bound_step(bound3_r, head_search3, head_out3);
  assign bound_grant_empty  = bound_step('0, head_search3, head_out3);
  assign unsearched_alloc   = (i_alloc_valid && !i_alloc_live) || i_end_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound3_r <= '0;
    end else if (i_grant_valid) begin
      bound3_r <= restart ? bound_grant_empty : bound_grant;
    end else if (unsearched_alloc) begin
      bound3_r <= restart ? bound_killed_empty : bound_killed;
    end else begin
      bound3_r <= restart ? bound_idle_empty : bound_idle;
    end
  end

  // CHECK
  // The head leaves by max(bound, own search end) plus its own output time,
  // and never before the whole backlog up to it has moved. Its own search
  // end always fits, because the overhead plus the largest record is under
  // 64 cycles. Both tests are made for either value of the late selects.
  logic [    TIME3_W:0] head_leave3;
  logic [BACKLOG_W-1:0] backlog_to_head;
  logic                 leave_fits;
  logic                 leave_fits_empty;
  logic                 backlog_fits;
  logic                 backlog_fits_alone;
  logic                 fits;

  assign head_leave3 = {1'b0, bound3_r} + {1'b0, head_out3};
  assign leave_fits = head_leave3 <= {1'b0, i_head_deadline3};
  assign leave_fits_empty = {1'b0, head_out3} <= {1'b0, i_head_deadline3};
  assign backlog_to_head = backlog_r - BACKLOG_W'(i_behind_cost3);
  assign backlog_fits = 32'(backlog_to_head) <= 32'(i_head_deadline3);
  assign backlog_fits_alone = 32'(backlog_r) <= 32'(i_head_deadline3);
  assign fits = (restart ? leave_fits_empty : leave_fits)
      && (backlog_waived || (i_behind_valid ? backlog_fits : backlog_fits_alone));

  assign o_admit = i_head_valid && (i_head_unbounded || (unbounded_count_r == '0 && fits));

  // ASSERTIONS
  a_entries_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_r <= COUNT_W'(ROB_DEPTH));

  a_held_within_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= entries_r);

  a_release_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_valid |-> entries_r != '0);

  a_backlog_covers_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid |-> backlog_r >= BACKLOG_W'(rel_cost3));

  a_unbounded_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unbounded_count_r <= entries_r);

  a_grant_and_alloc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grant_valid && unsearched_alloc));

  a_end_not_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_end_valid && i_alloc_valid));

  // The end markers just ahead of an entry only add to its backlog cost.
  a_alloc_cost_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> int'(i_alloc_cost3) >= int'(i_alloc_out3));

`ifndef SYNTHESIS
  // The head and the entry behind it are the two youngest entries.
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
`endif

endmodule
