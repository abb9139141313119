// Decision of S4, the turn registers it writes, and the level, pair and digits of the next S1.
module jsd_eng_turn
  import jsd_pkg::*;
#(
    localparam int unsigned DIGITS = 3,  // signed base-4 digits of a level value
    localparam int unsigned COST_W = 22,
    localparam int unsigned RADIUS_PARTS = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // S1
    input logic [CTX_W-1:0] i_s1_ctx,
    input logic i_s1_root,
    input logic [NT_MAX-1:0] i_s1_left,  // levels with pairs left
    input logic [NT_MAX-1:0][QAM_W-1:0] i_s1_code,
    input logic [1:0][PAM_W-1:0] i_slice_p0,  // [1] in-phase
    input logic [1:0] i_slice_up,
    input logic [1:0][2*DIGITS-1:0] i_slice_digits,
    input logic [1:0][3:0][PAM_W-1:0] i_slice_gray,
    input logic [1:0][3:0] i_slice_pick,
    output logic o_turn_valid,  // written by a visit or a root turn
    output logic [CTX_W-1:0] o_turn_ctx,
    output logic o_turn_left,  // the search has a pair left
    output logic o_turn_slice,  // first visit of the level
    output logic [1:0][PAM_W-1:0] o_turn_rank,
    output logic [LEVEL_W-1:0] o_s1_level,
    output logic [LEVEL_W-1:0] o_s1_child,
    output logic o_s1_top,  // level nt reads ybar
    output logic [1:0][PAM_W-1:0] o_s1_pair,
    output logic [1:0] o_s1_up,  // directions of a first visit
    output logic [1:0][2*DIGITS-1:0] o_s1_digits,
    output logic [1:0][3:0][PAM_W-1:0] o_s1_gray,  // Gray codes of the candidates
    output logic [1:0][3:0] o_s1_pick,  // the pair among them, one-hot
    input logic [1:0][PAM_W-1:0] i_s1_probe_pam,  // levels of the probe pair
    output logic [1:0][2*DIGITS-1:0] o_s1_probe_digits,
    output logic [LEVEL_W-1:0] o_s1_up_level,  // lowest level above with pairs left
    output logic o_s1_up_found,
    output logic [CTX_W-1:0] o_ram_ctx,  // copies for the RAM read addresses
    output logic [LEVEL_W-1:0] o_ram_level,

    // S4
    input logic i_s4_visit,
    input logic i_s4_root,
    input logic [CTX_W-1:0] i_s4_ctx,
    input logic [LEVEL_W-1:0] i_s4_level,
    input logic [LEVEL_W-1:0] i_s4_child,
    input logic [NT_W-1:0] i_s4_nt,
    input logic [3:0] i_s4_next_found,  // by {probe over, visited pair removed}
    input logic [3:0][PAM_W-1:0] i_s4_next_rank_i,
    input logic [3:0][PAM_W-1:0] i_s4_next_rank_q,
    input logic [3:0][PAM_W-1:0] i_s4_next_pam_i,
    input logic [3:0][PAM_W-1:0] i_s4_next_pam_q,
    input logic [METRIC_W-1:0] i_s4_parent,
    input logic [1:0][COST_W-1:0] i_s4_cost,
    input logic i_s4_probe,  // the visit carries a probe
    input logic [METRIC_W-1:0] i_s4_probe_parent,  // copy of the parent metric
    input logic [1:0][COST_W-1:0] i_s4_probe_cost,
    input logic [RADIUS_PARTS-1:0][METRIC_W-1:0] i_s4_level_parts,  // radius is their maximum
    input logic [RADIUS_PARTS-1:0][METRIC_W-1:0] i_s4_cand_parts,
    output logic [METRIC_W-1:0] o_s4_metric,  // Tc
    output logic o_s4_over_level,
    output logic o_s4_over_cand,
    output logic o_s4_probe_over,  // a probe is made and is over the level radius
    output logic o_s4_descend,
    output logic o_s4_leaf,
    output logic o_s4_enter,  // descent or root turn

    // PAIR ABOVE THE VISITED LEVEL
    input logic                          i_s2_up_found,    // a level above has pairs left
    input logic [LEVEL_W-1:0]            i_s2_up_level,
    input logic                          i_s2_sel_found,   // the enumerator's selection there
    input logic [        1:0][PAM_W-1:0] i_s2_sel_rank,
    input logic [  PAM_W-1:0]            i_s3_sel_rank_q,
    input logic [        1:0][PAM_W-1:0] i_s3_sel_pam
);

  // Base-4 digits of B = p + 32 - L/2, where x = 2B - 63 for the level value
  // x = 2p - (L-1). Digit j is 2 b_j - 3, negative for b_j below 2 and of
  // magnitude 3 for b_j of 0 or 3.
  function automatic logic [2*DIGITS-1:0] level_digits(logic [PAM_W-1:0] p, logic [QAM_W-1:0] code);
    logic [ PAM_W-1:0] base;
    logic [DIGITS-1:0] neg;
    logic [DIGITS-1:0] three;
    base = p + PAM_W'(32 - (1 << (code - 1)));
    for (int unsigned j = 0; j < DIGITS; j++) begin
      neg[j]   = !base[2*j+1];
      three[j] = base[2*j+1] == base[2*j];
    end
    return {neg, three};
  endfunction

  // TURN REGISTERS
  // S4 of a context is followed by S1 of the same context, so one set of
  // registers carries the next visit from S4 to S1.
  logic turn_valid_r;
  logic [CTX_W-1:0] turn_ctx_r;
  logic turn_left_r;
  logic [LEVEL_W-1:0] turn_level_r;
  (* keep *) logic [CTX_W-1:0] ram_ctx_r;
  (* keep *) logic [LEVEL_W-1:0] ram_level_r;
  logic [LEVEL_W-1:0] turn_child_r;
  logic turn_top_r;  // the level is nt, which reads ybar
  logic turn_slice_r;
  logic [1:0][PAM_W-1:0] turn_pair_r;  // [1] in-phase
  logic [1:0][PAM_W-1:0] turn_rank_r;

  assign o_turn_valid = turn_valid_r;
  assign o_turn_ctx   = turn_ctx_r;
  assign o_turn_left  = turn_left_r;
  assign o_turn_slice = turn_slice_r;
  assign o_turn_rank  = turn_rank_r;
  assign o_ram_ctx    = ram_ctx_r;
  assign o_ram_level  = ram_level_r;

  // S1: LEVEL, PAIR AND DIGITS
  logic [NT_MAX-1:0] s1_above;  // levels above the visited one with pairs left

  always_comb begin
    o_s1_level = turn_level_r;
    o_s1_child = turn_child_r;
    o_s1_top   = turn_top_r;

    // Lowest level above the visited one with pairs left. Only S4 of the
    // same context changes the flags, so they are final here.
    for (int unsigned k = 0; k < NT_MAX; k++) begin
      s1_above[k] = i_s1_left[k] && LEVEL_W'(k) > turn_level_r;
    end
    o_s1_up_level = '0;
    for (int k = NT_MAX - 1; k >= 0; k--) begin
      if (s1_above[k]) begin
        o_s1_up_level = LEVEL_W'(k);
      end
    end
    o_s1_up_found = s1_above != '0;

    o_s1_pair = turn_slice_r ? i_slice_p0 : turn_pair_r;
    o_s1_up = i_slice_up;
    for (int unsigned d = 0; d < 2; d++) begin
      o_s1_gray[d] = i_slice_gray[d];
      o_s1_pick[d] = i_slice_pick[d];
      if (!turn_slice_r) begin
        o_s1_gray[d][0] = turn_pair_r[d] ^ (turn_pair_r[d] >> 1);
        o_s1_pick[d]    = 4'b0001;
      end
      if (i_s1_root) begin
        o_s1_digits[d] = '0;
      end else if (turn_slice_r) begin
        o_s1_digits[d] = i_slice_digits[d];
      end else begin
        o_s1_digits[d] = level_digits(turn_pair_r[d], i_s1_code[turn_level_r]);
      end
      o_s1_probe_digits[d] = level_digits(i_s1_probe_pam[d], i_s1_code[turn_level_r]);
    end
  end

  // PAIR ABOVE
  logic                          s3_up_found_r;
  logic [LEVEL_W-1:0]            s3_up_level_r;
  logic                          s3_up_sel_found_r;
  logic [        1:0][PAM_W-1:0] s3_up_rank_r;
  logic                          s4_up_found_r;
  logic [LEVEL_W-1:0]            s4_up_level_r;
  logic                          s4_up_sel_found_r;
  logic [        1:0][PAM_W-1:0] s4_up_rank_r;
  logic [  PAM_W-1:0]            s4_up_check_r;  // the rank of S2, for the check
  logic [        1:0][PAM_W-1:0] s4_up_pam_r;

  always_ff @(posedge i_clk) begin
    s3_up_found_r     <= i_s2_up_found;
    s3_up_level_r     <= i_s2_up_level;
    s3_up_sel_found_r <= i_s2_sel_found;
    s3_up_rank_r      <= i_s2_sel_rank;
    s4_up_found_r     <= s3_up_found_r;
    s4_up_level_r     <= s3_up_level_r;
    s4_up_sel_found_r <= s3_up_sel_found_r;
    s4_up_rank_r      <= {s3_up_rank_r[1], i_s3_sel_rank_q};
    s4_up_check_r     <= s3_up_rank_r[0];
    s4_up_pam_r       <= i_s3_sel_pam;
  end

  // S4: DECISION
  // Each compare ends in one bit per part, and the turn registers take the
  // AND of the bits from copies of their own, one per group of bits.
  // Synthesis joins equal nets that carry keep, so the copies carry
  // dont_touch, which gives each its own gates back to the kept bits. A net
  // under dont_touch gets no buffers either, so the enumerator and the
  // descent, which drive many loads, read a plain net.
  localparam int unsigned COPY_LEVEL = 0;  // level, child and flags of the next turn
  localparam int unsigned COPY_PAIR = 1;  // pair, [1] quadrature and [2] in-phase
  localparam int unsigned COPY_RANK = 3;  // ranks, [3] quadrature and [4] in-phase
  localparam int unsigned TURN_COPIES = 5;

  logic [    METRIC_W+1:0] s4_sum;
  (* keep *)logic [RADIUS_PARTS-1:0] s4_level_above;  // the sum over each part
  (* keep *)logic [RADIUS_PARTS-1:0] s4_cand_above;
  (* keep *)logic [RADIUS_PARTS-1:0] s4_probe_above;
  logic                    s4_over_level;
  logic                    s4_over_cand;
  logic                    s4_probe_over;  // a probe is made and is over
  (* dont_touch *)logic [ TURN_COPIES-1:0] turn_over_level;
  (* dont_touch *)logic [ TURN_COPIES-1:0] turn_over_cand;
  (* dont_touch *)logic [ TURN_COPIES-1:0] turn_probe_over;
  logic                    s4_enter;

  always_comb begin
    s4_sum = (METRIC_W + 2)'(i_s4_parent) + (METRIC_W + 2)'(i_s4_cost[1])
           + (METRIC_W + 2)'(i_s4_cost[0]);
    o_s4_metric = s4_sum > (METRIC_W + 2)'(METRIC_MAX) ? METRIC_MAX : s4_sum[METRIC_W-1:0];

    // Tc is over a radius when it is over every part. The sum is compared
    // before saturation, one tree per part, and a part of MAX is never
    // below Tc.
    for (int unsigned n = 0; n < RADIUS_PARTS; n++) begin
      s4_level_above[n] = (METRIC_W + 2)'(i_s4_parent) + (METRIC_W + 2)'(i_s4_cost[1])
                        + (METRIC_W + 2)'(i_s4_cost[0]) > (METRIC_W + 2)'(i_s4_level_parts[n])
                        && i_s4_level_parts[n] != METRIC_MAX;
      s4_cand_above[n] = (METRIC_W + 2)'(i_s4_parent) + (METRIC_W + 2)'(i_s4_cost[1])
                       + (METRIC_W + 2)'(i_s4_cost[0]) > (METRIC_W + 2)'(i_s4_cand_parts[n])
                       && i_s4_cand_parts[n] != METRIC_MAX;
    end

    // The probe's Tc against the same parts of the level radius
    for (int unsigned n = 0; n < RADIUS_PARTS; n++) begin
      s4_probe_above[n] = (METRIC_W + 2)'(i_s4_probe_parent) + (METRIC_W + 2)'(i_s4_probe_cost[1])
                        + (METRIC_W + 2)'(i_s4_probe_cost[0]) > (METRIC_W + 2)'(i_s4_level_parts[n])
                        && i_s4_level_parts[n] != METRIC_MAX;
    end

    s4_over_level = &s4_level_above;
    s4_over_cand  = &s4_cand_above;
    s4_probe_over = i_s4_probe && &s4_probe_above;
    for (int unsigned c = 0; c < TURN_COPIES; c++) begin
      turn_over_level[c] = &s4_level_above;
      turn_over_cand[c]  = &s4_cand_above;
      turn_probe_over[c] = i_s4_probe && &s4_probe_above;
    end

    o_s4_descend = i_s4_visit && !s4_over_level && !s4_over_cand && i_s4_level != '0;
    o_s4_leaf = i_s4_visit && !s4_over_level && !s4_over_cand && i_s4_level == '0;
    s4_enter = o_s4_descend || i_s4_root;
  end

  assign o_s4_over_level = s4_over_level;
  assign o_s4_over_cand  = s4_over_cand;
  assign o_s4_probe_over = s4_probe_over;
  assign o_s4_enter      = s4_enter;

  // NEXT TURN
  typedef struct packed {
    logic                  left;   // the search has a pair left
    logic                  slice;  // first visit of the level
    logic [LEVEL_W-1:0]    level;
    logic [LEVEL_W-1:0]    child;
    logic                  top;    // the level is nt, which reads ybar
    logic [1:0][PAM_W-1:0] pair;   // [1] in-phase
    logic [1:0][PAM_W-1:0] rank;
  } turn_t;

  // Outcomes of a visit, by the compares of the visited pair
  localparam int unsigned REMOVED = 0;  // over the level radius
  localparam int unsigned KEPT = 1;  // over the candidate radius only, or a leaf
  localparam int unsigned UNDER = 2;  // under both radii
  localparam int unsigned OUTCOMES = 3;

  // The last selects: the pair's compares, then the probe's
  function automatic turn_t pick_turn(turn_t [1:0][OUTCOMES-1:0] turns, logic probe_over,
                                      logic over_level, logic over_cand);
    turn_t [1:0] by_probe;
    for (int unsigned p = 0; p < 2; p++) begin
      if (over_level) begin
        by_probe[p] = turns[p][REMOVED];
      end else if (over_cand) begin
        by_probe[p] = turns[p][KEPT];
      end else begin
        by_probe[p] = turns[p][UNDER];
      end
    end
    return probe_over ? by_probe[1] : by_probe[0];
  endfunction

  // The turn of every outcome is formed from registers while the compares
  // run. A slot without a visit prepares a root turn, whose level and child
  // are both nt, and the root turn reads at level nt, which keeps the R
  // data defined.
  logic  [    LEVEL_W-1:0]               next_top_level;
  turn_t                                 idle_turn;  // slot without a visit
  turn_t                                 enter_turn;  // descent or root turn
  turn_t [            3:0]               variant_turn;  // by {probe over, visited pair removed}
  turn_t [            1:0][OUTCOMES-1:0] outcome_turn;  // [1] probe over
  /* verilator lint_off UNUSEDSIGNAL */
  turn_t [TURN_COPIES-1:0]               picked_turn;  // by each copy of the compares
  /* verilator lint_on UNUSEDSIGNAL */
  turn_t                                 next_turn;

  always_comb begin
    next_top_level = LEVEL_W'(i_s4_nt - 1'b1);

    idle_turn = '{
        left: 1'b1,
        slice: 1'b0,
        level: next_top_level,
        child: next_top_level,
        top: 1'b1,
        pair: '0,
        rank: '0
    };
    // The pair of an entry is the slice, chosen in S1.
    enter_turn = '{
        left: 1'b1,
        slice: 1'b1,
        level: i_s4_child,
        child: i_s4_child - 1'b1,
        top: i_s4_child == next_top_level,
        pair: '0,
        rank: '0
    };

    // The visited level's next pair, or the pair above when it has none
    for (int unsigned v = 0; v < 4; v++) begin
      if (i_s4_next_found[v]) begin
        variant_turn[v] = '{
            left: 1'b1,
            slice: 1'b0,
            level: i_s4_level,
            child: i_s4_level - 1'b1,
            top: i_s4_level == next_top_level,
            pair: {i_s4_next_pam_i[v], i_s4_next_pam_q[v]},
            rank: {i_s4_next_rank_i[v], i_s4_next_rank_q[v]}
        };
      end else begin
        variant_turn[v] = '{
            left: s4_up_found_r,
            slice: 1'b0,
            level: s4_up_level_r,
            child: s4_up_level_r - 1'b1,
            top: s4_up_level_r == next_top_level,
            pair: s4_up_pam_r,
            rank: s4_up_rank_r
        };
      end
    end

    // A leaf under both radii moves on in its own level.
    for (int unsigned p = 0; p < 2; p++) begin
      if (i_s4_root) begin
        outcome_turn[p] = {OUTCOMES{enter_turn}};
      end else if (!i_s4_visit) begin
        outcome_turn[p] = {OUTCOMES{idle_turn}};
      end else begin
        outcome_turn[p][REMOVED] = variant_turn[2*p+1];
        outcome_turn[p][KEPT]    = variant_turn[2*p];
        outcome_turn[p][UNDER]   = i_s4_level == '0 ? variant_turn[2*p] : enter_turn;
      end
    end

    for (int unsigned c = 0; c < TURN_COPIES; c++) begin
      picked_turn[c] =
          pick_turn(outcome_turn, turn_probe_over[c], turn_over_level[c], turn_over_cand[c]);
    end

    // Each group of turn bits takes its own copy.
    next_turn      = picked_turn[COPY_LEVEL];
    next_turn.pair = {picked_turn[COPY_PAIR+1].pair[1], picked_turn[COPY_PAIR].pair[0]};
    next_turn.rank = {picked_turn[COPY_RANK+1].rank[1], picked_turn[COPY_RANK].rank[0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_valid_r <= 1'b0;
      turn_ctx_r   <= '0;
      turn_left_r  <= 1'b0;
      turn_level_r <= '0;
      turn_child_r <= '0;
      turn_top_r   <= 1'b0;
      turn_slice_r <= 1'b0;
    end else begin
      turn_valid_r <= i_s4_visit || i_s4_root;
      turn_ctx_r   <= i_s4_ctx;
      turn_left_r  <= next_turn.left;
      turn_level_r <= next_turn.level;
      turn_child_r <= next_turn.child;
      turn_top_r   <= next_turn.top;
      turn_slice_r <= next_turn.slice;
    end
  end

  always_ff @(posedge i_clk) begin
    turn_pair_r <= next_turn.pair;
    turn_rank_r <= next_turn.rank;
  end

  // The read addresses of the R RAM and the stack have copies of the issue
  // counter and the level of their own, because the macro pins would else
  // load the registers that S1 reads. The copies must not be joined again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_ctx_r   <= '0;
      ram_level_r <= '0;
    end else begin
      ram_ctx_r   <= ram_ctx_r + 1'b1;
      ram_level_r <= next_turn.level;
    end
  end

  // ASSERTIONS

  // The rank of the pair above is formed in S3, and must equal the rank
  // that the enumerator's own checks see in S2.
  a_up_rank_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_s4_visit && s4_up_found_r) |-> s4_up_rank_r[0] == s4_up_check_r);

  a_up_level_has_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_s4_visit && s4_up_found_r) |-> s4_up_sel_found_r);

  a_probe_parent_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s4_probe |-> i_s4_probe_parent == i_s4_parent);

  a_probe_on_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s4_probe |-> i_s4_visit);

  // A cut only removes pairs, so a cut variant with a pair has an uncut
  // twin with one, and without a probe the variants agree.
  a_cut_variant_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s4_visit |-> (i_s4_next_found[3:2] & ~i_s4_next_found[1:0]) == '0);

  a_variants_without_probe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_s4_visit && !i_s4_probe) |-> i_s4_next_found[3:2] == i_s4_next_found[1:0]
      && (!i_s4_next_found[2] || {i_s4_next_rank_i[2], i_s4_next_rank_q[2]}
      == {i_s4_next_rank_i[0], i_s4_next_rank_q[0]})
      && (!i_s4_next_found[3] || {i_s4_next_rank_i[3], i_s4_next_rank_q[3]}
      == {i_s4_next_rank_i[1], i_s4_next_rank_q[1]}));

  // Before the first load the level is unknown in simulation, in both.
  a_ram_address_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_ctx_r === i_s1_ctx && ram_level_r === turn_level_r);

endmodule
