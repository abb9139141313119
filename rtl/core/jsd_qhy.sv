// Y buffer, Q^H y and the metric-domain clip of every vector.
module jsd_qhy
  import jsd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [RING_DEPTH-1:0] i_killed,
    input  logic                        i_yrec_valid,
    output logic                        o_yrec_ready,
    input  jsd_yrec_t                   i_yrec,
    output logic                        o_qhreq_valid,
    input  logic                        i_qhreq_ready,
    output logic       [    SLOT_W-1:0] o_qhreq_slot,
    input  logic                        i_qhrsp_valid,
    output logic                        o_qhrsp_ready,
    input  jsd_qslot_t                  i_qhrsp,
    output logic                        o_vrec_valid,
    input  logic                        i_vrec_ready,
    output jsd_vrec_t                   o_vrec
);

  localparam int unsigned Y_DEPTH = 32;
  localparam int unsigned AHEAD_DEPTH = 8;  // request point to multipliers
  localparam int unsigned JOIN_DEPTH = 8;
  localparam int unsigned TAG_W = $clog2(JOIN_DEPTH);
  localparam int unsigned JOIN_COUNT_W = $clog2(JOIN_DEPTH + 1);
  localparam int unsigned LANES = NR_MAX;
  localparam int unsigned ANTENNA_LOG = $clog2(NR_MAX);
  localparam int unsigned COPIES = 2;  // Q^H copies: one issued from, one landed behind it
  localparam int unsigned CLAIM_W = $clog2(COPIES + 1);
  localparam int unsigned FLIGHT_MAX = 2 * COPIES;  // claimed requests and one killed job's drops
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_MAX + 1);

  typedef struct packed {
    jsd_yrec_t rec;
    logic      owns_request;  // issued the group's Q^H request
  } ahead_t;

  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [NSC_W-1:0]   sc;
    logic [SLOT_W-1:0]  slot;
    logic               eoj;
    logic               bad;
    logic               live;
    jsd_vparams_t       vp;
    logic [SIGMA_W-1:0] sigma2inv;
    logic [EXP_W-1:0]   exponent;
  } join_meta_t;

  typedef enum logic [1:0] {
    COPY_FREE  = 2'd0,
    COPY_FRESH = 2'd1,  // next group's Q^H, unused yet
    COPY_INUSE = 2'd2
  } copy_state_e;

  logic run_r;  // low in reset and in the first cycle after it

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Kill bits are taken a cycle late to keep them off the issue path. A
  // record that slips through live is dropped downstream.
  logic [RING_DEPTH-1:0] killed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_r <= '0;
    end else begin
      killed_r <= i_killed;
    end
  end

  // Y BUFFER
  logic                              ybuf_push_ready;
  logic                              ybuf_valid;
  logic                              ybuf_pop;
  jsd_yrec_t                         ybuf_head;
  logic      [$clog2(Y_DEPTH+1)-1:0] ybuf_count;

  jsd_fifo #(
      .WIDTH($bits(jsd_yrec_t)),
      .DEPTH(Y_DEPTH)
  ) u_ybuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_yrec_valid && run_r),
      .o_push_ready(ybuf_push_ready),
      .i_push_data (i_yrec),
      .o_pop_valid (ybuf_valid),
      .i_pop_ready (ybuf_pop),
      .o_pop_data  (ybuf_head),
      .o_count     (ybuf_count)
  );

  assign o_yrec_ready = ybuf_push_ready && run_r;

  // Q^H REQUEST AT THE BUFFER HEAD
  // A group's request leaves when its first record does, as long as a copy
  // is free to take the response. Several requests can be in flight, and
  // their responses come back in request order.
  logic                group_start_r;  // next record opens group
  logic                head_new_group;
  logic                head_live;
  logic                head_needs_request;
  logic                ahead_push_ready;
  logic                request_valid_r;
  logic [  SLOT_W-1:0] request_slot_r;
  logic                request_room;
  logic                request_new;
  logic [ CLAIM_W-1:0] claims_r;  // requested groups still holding or owed a copy
  logic [FLIGHT_W-1:0] flight_r;  // requests whose response has not come
  logic [FLIGHT_W-1:0] drops_r;  // responses of killed groups still to come
  logic                claim_end;
  logic                response_fire;
  logic                response_drop;
  logic                response_keep;

  assign head_new_group = group_start_r && !ybuf_head.eoj;
  assign head_live = !ybuf_head.eoj && !killed_r[ybuf_head.job];
  assign head_needs_request = head_new_group && head_live;
  assign request_room = claims_r != CLAIM_W'(COPIES) && flight_r != FLIGHT_W'(FLIGHT_MAX)
      && (!request_valid_r || i_qhreq_ready);
  assign ybuf_pop = ybuf_valid && ahead_push_ready && (!head_needs_request || request_room);
  assign request_new = ybuf_pop && head_needs_request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_start_r <= 1'b1;
    end else if (ybuf_pop) begin
      group_start_r <= ybuf_head.eoj || ybuf_head.group_last;
    end
  end

  // RECORDS AHEAD OF THE MULTIPLIERS
  ahead_t ahead_push;
  ahead_t ahead_head;
  logic ahead_valid;
  logic ahead_pop;
  logic [$clog2(AHEAD_DEPTH+1)-1:0] ahead_count;

  assign ahead_push.rec          = ybuf_head;
  assign ahead_push.owns_request = head_needs_request;

  jsd_fifo #(
      .WIDTH($bits(ahead_t)),
      .DEPTH(AHEAD_DEPTH)
  ) u_ahead (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ybuf_pop),
      .o_push_ready(ahead_push_ready),
      .i_push_data (ahead_push),
      .o_pop_valid (ahead_valid),
      .i_pop_ready (ahead_pop),
      .o_pop_data  (ahead_head),
      .o_count     (ahead_count)
  );

  // ISSUE
  logic        [     LEVEL_W-1:0] cycle_r;  // cycle within record
  logic        [     LEVEL_W-1:0] cycle_last;
  logic        [             1:0] rows_log;
  logic        [        NT_W-1:0] rows_per_cycle;
  logic                           issue_first;
  logic                           issue_bypass;
  logic                           issue_go;
  logic                           issue_last;
  logic                           issue_live;
  logic                           start_ready;
  logic                           adopt;
  logic                           owner_kill;
  logic                           group_end;
  logic        [JOIN_COUNT_W-1:0] join_count_r;
  logic        [       TAG_W-1:0] join_tail_r;
  logic        [       TAG_W-1:0] join_head_r;
  logic        [       TAG_W-1:0] hold_tag_r;
  logic        [       TAG_W-1:0] issue_tag;
  logic                           join_alloc;
  logic                           join_pop;
  copy_state_e                    copy_state_r;
  copy_state_e                    copy_after_adopt;
  copy_state_e                    copy_after_end;
  copy_state_e                    copy_state_nxt;
  jsd_qslot_t                     copy_r;

  always_comb begin
    if (ahead_head.rec.nr <= NT_W'(NR_MAX / 4)) begin
      rows_log = 2'd2;
    end else if (ahead_head.rec.nr <= NT_W'(NR_MAX / 2)) begin
      rows_log = 2'd1;
    end else begin
      rows_log = 2'd0;
    end
  end

  assign rows_per_cycle = NT_W'(1) << rows_log;
  assign cycle_last = LEVEL_W'((ahead_head.rec.vp.nt + rows_per_cycle - NT_W'(1)) >> rows_log) - LEVEL_W'(1);
  assign issue_first = cycle_r == '0;
  assign issue_bypass = issue_first && (ahead_head.rec.eoj || killed_r[ahead_head.rec.job]);

  // An eoj record waits for the responses marked for dropping. The channel
  // store frees the job's slots once the eoj is through, and a request left
  // behind would then wait for a slot that never becomes ready.
  always_comb begin
    start_ready = join_count_r != JOIN_COUNT_W'(JOIN_DEPTH);
    if (!issue_bypass) begin
      if (ahead_head.owns_request) begin
        start_ready = start_ready && copy_state_r == COPY_FRESH;
      end else begin
        start_ready = start_ready && copy_state_r == COPY_INUSE;
      end
    end
    if (ahead_head.rec.eoj) begin
      start_ready = start_ready && drops_r == '0;
    end
  end

  assign issue_go   = ahead_valid && (!issue_first || start_ready);
  assign issue_last = issue_bypass || cycle_r == cycle_last;
  assign issue_live = issue_go && !issue_bypass;
  assign ahead_pop  = issue_go && issue_last;
  assign join_alloc = issue_go && issue_first;
  assign issue_tag  = issue_first ? join_tail_r : hold_tag_r;
  assign adopt      = join_alloc && !issue_bypass && ahead_head.owns_request;
  assign owner_kill = join_alloc && issue_bypass && ahead_head.owns_request;
  assign group_end  = ahead_pop && (ahead_head.rec.group_last || ahead_head.rec.eoj);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else if (issue_go) begin
      cycle_r <= issue_last ? '0 : cycle_r + LEVEL_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (join_alloc) begin
      hold_tag_r <= join_tail_r;
    end
  end

  // Q^H COPIES
  // The multipliers read copy_r. A response that finds it taken lands in
  // next_copy_r and moves up in the cycle the current group issues its last
  // row, so back-to-back groups need no bubble. A claim is taken with the
  // request and returned when the group ends or its owner turns out killed,
  // so a kept response always finds room.
  jsd_qslot_t next_copy_r;
  logic       next_valid_r;
  logic       owner_unlanded;
  logic       copy_free;

  always_comb begin
    copy_after_adopt = adopt ? COPY_INUSE : copy_state_r;
    copy_after_end   = group_end && copy_after_adopt == COPY_INUSE ? COPY_FREE : copy_after_adopt;
    if (owner_kill && copy_state_r == COPY_FRESH) begin
      copy_after_end = COPY_FREE;
    end
  end

  assign claim_end = (group_end && copy_after_adopt == COPY_INUSE) || owner_kill;
  assign copy_free = copy_after_end == COPY_FREE;

  // A killed owner whose copy has not landed gives up the first response
  // not already marked for dropping. Responses return in request order and
  // every older group has taken or marked its own, so that one is the
  // owner's.
  assign owner_unlanded = owner_kill && copy_state_r != COPY_FRESH;
  assign o_qhrsp_ready = flight_r != '0;
  assign response_fire = i_qhrsp_valid && o_qhrsp_ready;
  assign response_drop = response_fire && (drops_r != '0 || owner_unlanded);
  assign response_keep = response_fire && !response_drop;

  always_comb begin
    copy_state_nxt = copy_after_end;
    if (copy_free && (next_valid_r || response_keep)) begin
      copy_state_nxt = COPY_FRESH;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_state_r <= COPY_FREE;
      next_valid_r <= 1'b0;
    end else begin
      copy_state_r <= copy_state_nxt;
      if (copy_free) begin
        next_valid_r <= next_valid_r && response_keep;
      end else if (response_keep) begin
        next_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_free && next_valid_r) begin
      copy_r <= next_copy_r;
    end else if (copy_free && response_keep) begin
      copy_r <= i_qhrsp;
    end
    if (response_keep && (!copy_free || next_valid_r)) begin
      next_copy_r <= i_qhrsp;
    end
  end

  // REQUEST PORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
      claims_r        <= '0;
      flight_r        <= '0;
      drops_r         <= '0;
    end else begin
      if (request_new) begin
        request_valid_r <= 1'b1;
      end else if (i_qhreq_ready) begin
        request_valid_r <= 1'b0;
      end
      claims_r <= claims_r + CLAIM_W'(request_new) - CLAIM_W'(claim_end);
      flight_r <= flight_r + FLIGHT_W'(request_new) - FLIGHT_W'(response_fire);
      drops_r  <= drops_r + FLIGHT_W'(owner_unlanded && !(response_fire && drops_r == '0))
          - FLIGHT_W'(response_fire && drops_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_new) begin
      request_slot_r <= ybuf_head.slot;
    end
  end

  assign o_qhreq_valid = request_valid_r;
  assign o_qhreq_slot  = request_slot_r;

  // MULTIPLIER OPERANDS
  jsd_qval_t   [  LANES-1:0] lane_qh;
  jsd_sample_t [  LANES-1:0] lane_y;
  logic        [LEVEL_W-1:0] issue_base;

  assign issue_base = cycle_r << rows_log;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [LEVEL_W-1:0] row;
      logic [LEVEL_W-1:0] antenna;
      row        = issue_base + LEVEL_W'(l >> (ANTENNA_LOG - 32'(rows_log)));
      antenna    = LEVEL_W'(l) & (LEVEL_W'(NR_MAX >> rows_log) - LEVEL_W'(1));
      lane_qh[l] = copy_r.qh[row][antenna];
      lane_y[l]  = NT_W'(antenna) < ahead_head.rec.nr ? ahead_head.rec.y[antenna] : '0;
    end
  end

  logic                    mac_valid;
  logic      [  TAG_W-1:0] mac_tag;
  logic      [LEVEL_W-1:0] mac_base;
  logic      [        1:0] mac_rows_log;
  logic                    mac_last;
  jsd_yval_t [        3:0] mac_ybar;

  jsd_qhy_mac #(
      .TAG_W(TAG_W)
  ) u_mac (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (issue_live),
      .i_tag     (issue_tag),
      .i_base    (issue_base),
      .i_rows_log(rows_log),
      .i_last    (issue_last),
      .i_exponent(copy_r.exponent),
      .i_qh      (lane_qh),
      .i_y       (lane_y),
      .o_valid   (mac_valid),
      .o_tag     (mac_tag),
      .o_base    (mac_base),
      .o_rows_log(mac_rows_log),
      .o_last    (mac_last),
      .o_ybar    (mac_ybar)
  );

  // CLIP CONVERSION
  logic                clip_valid;
  logic [   TAG_W-1:0] clip_tag;
  logic [METRIC_W-1:0] clip_metric;

  jsd_qhy_clip #(
      .TAG_W(TAG_W)
  ) u_clip (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (join_alloc && !issue_bypass),
      .i_tag        (join_tail_r),
      .i_sigma      (ahead_head.rec.sigma2inv),
      .i_clip       (ahead_head.rec.vp.clip),
      .i_llr_shift  (ahead_head.rec.vp.llr_shift),
      .i_exponent   (copy_r.exponent),
      .o_valid      (clip_valid),
      .o_tag        (clip_tag),
      .o_clip_metric(clip_metric)
  );

  // JOIN BUFFER
  // Entries are taken in issue order. The clip and the ybar rows land
  // later, each at its own time, and the head leaves once both are in.
  join_meta_t                  join_meta_r [JOIN_DEPTH];
  logic       [  METRIC_W-1:0] join_clip_r [JOIN_DEPTH];
  jsd_yval_t  [    NT_MAX-1:0] join_ybar_r [JOIN_DEPTH];
  logic       [JOIN_DEPTH-1:0] clip_done_r;
  logic       [JOIN_DEPTH-1:0] ybar_done_r;
  join_meta_t                  alloc_meta;

  assign alloc_meta.job       = ahead_head.rec.job;
  assign alloc_meta.sc        = ahead_head.rec.sc;
  assign alloc_meta.slot      = ahead_head.rec.slot;
  assign alloc_meta.eoj       = ahead_head.rec.eoj;
  assign alloc_meta.bad       = ahead_head.rec.bad;
  assign alloc_meta.live      = !issue_bypass;
  assign alloc_meta.vp        = ahead_head.rec.vp;
  assign alloc_meta.sigma2inv = ahead_head.rec.sigma2inv;
  assign alloc_meta.exponent  = copy_r.exponent;

  always_ff @(posedge i_clk) begin
    if (join_alloc) begin
      join_meta_r[join_tail_r] <= alloc_meta;
    end
    if (clip_valid) begin
      join_clip_r[clip_tag] <= clip_metric;
    end
    if (mac_valid) begin
      for (int r = 0; r < 4; r++) begin
        if (r < (1 << mac_rows_log)) begin
          join_ybar_r[mac_tag][mac_base+LEVEL_W'(r)] <= mac_ybar[r];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_done_r <= '0;
      ybar_done_r <= '0;
    end else begin
      if (join_alloc) begin
        clip_done_r[join_tail_r] <= issue_bypass;
        ybar_done_r[join_tail_r] <= issue_bypass;
      end
      if (clip_valid) begin
        clip_done_r[clip_tag] <= 1'b1;
      end
      if (mac_valid && mac_last) begin
        ybar_done_r[mac_tag] <= 1'b1;
      end
    end
  end

  assign join_pop = o_vrec_valid && i_vrec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_count_r <= '0;
      join_tail_r  <= '0;
      join_head_r  <= '0;
    end else begin
      join_count_r <= join_count_r + JOIN_COUNT_W'(join_alloc) - JOIN_COUNT_W'(join_pop);
      if (join_alloc) begin
        join_tail_r <= join_tail_r + TAG_W'(1);
      end
      if (join_pop) begin
        join_head_r <= join_head_r + TAG_W'(1);
      end
    end
  end

  // OUTPUT
  // The head may leave in the cycle its clip arrives, which the clip's
  // longer pipeline would otherwise cost every entry.
  join_meta_t                head_meta;
  logic                      head_clip_now;
  logic       [METRIC_W-1:0] head_clip;

  assign head_meta = join_meta_r[join_head_r];
  assign head_clip_now = clip_valid && clip_tag == join_head_r;
  assign head_clip = clip_done_r[join_head_r] ? join_clip_r[join_head_r] : clip_metric;
  assign o_vrec_valid  = join_count_r != '0 && (clip_done_r[join_head_r] || head_clip_now)
      && ybar_done_r[join_head_r];

  always_comb begin
    o_vrec.job         = head_meta.job;
    o_vrec.sc          = head_meta.sc;
    o_vrec.slot        = head_meta.slot;
    o_vrec.eoj         = head_meta.eoj;
    o_vrec.bad         = head_meta.bad;
    o_vrec.vp          = head_meta.vp;
    o_vrec.sigma2inv   = head_meta.sigma2inv;
    o_vrec.exponent    = head_meta.exponent;
    o_vrec.clip_metric = head_meta.live ? head_clip : '0;
    for (int i = 0; i < NT_MAX; i++) begin
      o_vrec.ybar[i] = head_meta.live && NT_W'(i) < head_meta.vp.nt ? join_ybar_r[join_head_r][i] : '0;
    end
  end

  // UNUSED
  logic unused_counts;

  assign unused_counts = ^{ybuf_count, ahead_count};

  // ASSERTIONS
  a_yrec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_yrec_valid && !o_yrec_ready && run_r |=> i_yrec_valid && $stable(
      i_yrec
  ));

  a_no_yrec_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_yrec_ready);

  a_qhreq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qhreq_valid && !i_qhreq_ready |=> o_qhreq_valid && $stable(
      o_qhreq_slot
  ));

  a_vrec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vrec_valid && !i_vrec_ready |=> o_vrec_valid && $stable(
      o_vrec
  ));

  a_response_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_qhrsp_valid |-> flight_r != '0);

  a_request_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_valid_r |-> flight_r != '0);

  a_claims_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claims_r <= CLAIM_W'(COPIES));

  a_drops_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drops_r <= flight_r);

  a_flight_claimed_or_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= claims_r + drops_r);

  a_drops_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drops_r <= FLIGHT_W'(COPIES));

  a_eoj_after_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_alloc && ahead_head.rec.eoj |-> drops_r == '0 && !owner_unlanded);

  a_one_claim_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(owner_kill && group_end && copy_after_adopt == COPY_INUSE));

  a_kept_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      response_keep |-> copy_free || !next_valid_r);

  a_landed_behind_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_valid_r |-> copy_state_r != COPY_FREE);

  a_copies_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CLAIM_W'(copy_state_r != COPY_FREE) + CLAIM_W'(next_valid_r) <= claims_r);

  a_join_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_count_r <= JOIN_COUNT_W'(JOIN_DEPTH));

  a_group_member_has_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_valid && issue_first && !issue_bypass && !ahead_head.owns_request
      |-> copy_state_r == COPY_INUSE);

  a_live_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_valid && issue_first && !issue_bypass
      |-> ahead_head.rec.vp.nt != '0 && ahead_head.rec.nr <= NT_W'(NR_MAX)
          && ahead_head.rec.vp.nt <= ahead_head.rec.nr);

  a_clip_before_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clip_valid |-> !clip_done_r[clip_tag]);

  a_rows_before_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mac_valid |-> !ybar_done_r[mac_tag]);

endmodule
