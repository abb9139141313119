// Engine progress: the time left to each vector's last result beat, per context and in the result buffer.
module jsd_eng_flow
  import jsd_pkg::*;
#(
  parameter int unsigned ENGINE_ID = 0,
  parameter int unsigned SLACK     = 32  // cycles past 4 x budget from first load beat to last result beat
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic [RING_DEPTH-1:0]               i_killed,
  input logic                                i_load_valid,
  input jsd_load_t                           i_load,
  input logic                                o_res_valid,
  input logic                                i_res_ready,
  input jsd_res_t                            o_res,

  // ENGINE STATE
  input logic [NUM_CTX-1:0][2:0]             state_r,
  input logic [NUM_CTX-1:0][BUDGET_W-1:0]    visits_r,
  input logic [CTX_W-1:0]                    issue_ctx_r,
  input jsd_load_hdr_t [NUM_CTX-1:0]         hdr_r,
  input logic [NUM_CTX-1:0][NT_MAX-1:0][QAM_W-1:0] code_r,
  input logic                                s1_root,
  input logic                                s1_visit,
  input logic                                s1_end,
  input logic                                load_hit_r,
  input logic [CTX_W-1:0]                    load_ctx_r,
  input logic                                load_first_r,
  input logic                                load_last_r,
  input logic [NUM_CTX-1:0][CTX_W-1:0]       queue_r,
  input logic [CTX_W:0]                      queue_count_r,
  input logic                                cap_take,
  input logic [CTX_W-1:0]                    cap_pick,
  input logic                                cap_valid_r,
  input logic                                cap_killed_r,
  input logic [ROB_W-1:0]                    cap_tag_r,
  input logic                                res_empty,
  input logic [2:0]                          res_beat_r,
  input logic [2:0]                          res_last_beat_r,
  input logic [ROB_W-1:0]                    res_tag_r
);

  localparam int unsigned TIME_W = 14;
  localparam int unsigned BEATS_W = 4;
  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] LOAD = 3'd1;
  localparam logic [2:0] ROOT = 3'd2;
  localparam logic [2:0] SEARCH = 3'd3;
  localparam logic [2:0] DONE = 3'd4;

  typedef logic [TIME_W-1:0] time_t;

  logic load_take;
  logic res_stall;
  logic res_fire;
  logic out_load;
  logic [RING_DEPTH-1:0] killed_r;

  assign load_take = i_load_valid && i_load.engine == ENG_W'(ENGINE_ID);
  assign res_stall = o_res_valid && !i_res_ready;
  assign res_fire  = o_res_valid && i_res_ready;
  assign out_load  = !res_empty && (!o_res_valid || i_res_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_r <= '0;
    end else begin
      killed_r <= i_killed;
    end
  end

  // VECTORS IN THE CONTEXTS
  // A vector is followed from its first load beat to its capture into the
  // result buffer. Its age counts the cycles since the first load beat,
  // leaving out cycles in which the result bus refuses a beat or the
  // dispatcher leaves a gap between the load beats of the vector.
  logic  [NUM_CTX-1:0]               act_r;
  logic  [NUM_CTX-1:0]               bounded_r;
  logic  [NUM_CTX-1:0]               root_r;  // root turn issued
  logic  [NUM_CTX-1:0][BUDGET_W-1:0] budget_r;
  logic  [NUM_CTX-1:0][JOB_W-1:0]    job_r;
  logic  [NUM_CTX-1:0][ROB_W-1:0]    tag_r;
  logic  [NUM_CTX-1:0]               hard_r;
  logic  [NUM_CTX-1:0][NT_W-1:0]     nt_r;
  logic  [NUM_CTX-1:0][2:0]          beats_r;  // load beats of the vector
  logic  [NUM_CTX-1:0][2:0]          seen_r;   // load beats taken
  time_t [NUM_CTX-1:0]               age_r;
  logic  [NUM_CTX-1:0]               beat_here;
  logic  [NUM_CTX-1:0]               counted;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      beat_here[c] = load_take && i_load.ctx == CTX_W'(c);
      counted[c]   = !res_stall && !(act_r[c] && seen_r[c] < beats_r[c] && !beat_here[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r  <= '0;
      root_r <= '0;
      age_r  <= '0;
      seen_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (act_r[c] && counted[c] && age_r[c] != '1) begin
          age_r[c] <= age_r[c] + 1'b1;
        end
        if (act_r[c] && beat_here[c]) begin
          seen_r[c] <= seen_r[c] + 1'b1;
        end
        if (s1_root && issue_ctx_r == CTX_W'(c)) begin
          root_r[c] <= 1'b1;
        end
        if (cap_take && cap_pick == CTX_W'(c)) begin
          act_r[c] <= 1'b0;
        end
        if (beat_here[c] && i_load.first) begin
          act_r[c]     <= 1'b1;
          root_r[c]    <= 1'b0;
          age_r[c]     <= TIME_W'(!res_stall);
          seen_r[c]    <= 3'd1;
          bounded_r[c] <= !i_load.hdr.unbounded;
          budget_r[c]  <= i_load.hdr.budget;
          job_r[c]     <= i_load.hdr.job;
          tag_r[c]     <= i_load.hdr.tag;
          hard_r[c]    <= i_load.hdr.out_hard;
          nt_r[c]      <= i_load.hdr.nt;
          beats_r[c]   <= 3'((i_load.hdr.nt + 1'b1) >> 1);
        end
      end
    end
  end

  // Result bits of each context, from the codes it holds
  logic [NUM_CTX-1:0][6:0] code_bits;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      code_bits[c] = '0;
      for (int k = 0; k < NT_MAX; k++) begin
        if (NT_W'(k) < nt_r[c]) begin
          code_bits[c] = code_bits[c] + {3'b000, code_r[c][k], 1'b0};
        end
      end
    end
  end

  // VECTORS IN THE RESULT BUFFER
  // Slot A holds the result from its capture until its last beat enters
  // the output register, and slot B while that last beat waits there.
  logic              a_act_r;
  logic              a_bounded_r;
  logic [ROB_W-1:0]  a_tag_r;
  logic [BUDGET_W-1:0] a_budget_r;
  logic [BEATS_W-1:0]  a_beats_r;  // beats if the result is not killed
  time_t             a_age_r;
  logic              b_act_r;
  logic              b_bounded_r;
  logic [ROB_W-1:0]  b_tag_r;
  logic [BUDGET_W-1:0] b_budget_r;
  time_t             b_age_r;
  logic              a_last_out;

  // Result beats unless the result is killed
  function automatic logic [BEATS_W-1:0] result_beats(logic hard, logic [6:0] bits);
    return hard ? BEATS_W'(1) : BEATS_W'((bits + 7'd15) >> 4);
  endfunction

  assign a_last_out = a_act_r && !cap_valid_r && out_load && res_beat_r == res_last_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_act_r <= 1'b0;
      b_act_r <= 1'b0;
    end else begin
      if (a_act_r && !res_stall && a_age_r != '1) begin
        a_age_r <= a_age_r + 1'b1;
      end
      if (b_act_r && !res_stall && b_age_r != '1) begin
        b_age_r <= b_age_r + 1'b1;
      end
      if (res_fire && b_act_r) begin
        b_act_r <= 1'b0;
      end
      if (a_last_out) begin
        a_act_r     <= 1'b0;
        b_act_r     <= 1'b1;
        b_bounded_r <= a_bounded_r;
        b_tag_r     <= a_tag_r;
        b_budget_r  <= a_budget_r;
        b_age_r     <= a_age_r + TIME_W'(!res_stall);
      end
      if (cap_take) begin
        a_act_r     <= 1'b1;
        a_bounded_r <= bounded_r[cap_pick];
        a_tag_r     <= tag_r[cap_pick];
        a_budget_r  <= budget_r[cap_pick];
        a_beats_r   <= result_beats(hard_r[cap_pick], code_bits[cap_pick]);
        a_age_r     <= age_r[cap_pick] + TIME_W'(!res_stall);
      end
    end
  end

  // TIME LEFT
  // Counted cycles until the last result beat is taken, if the result bus
  // takes every beat from now on. A result of n beats frees the buffer
  // n + 2 cycles after its capture, and its last beat is taken then.
  time_t [NUM_CTX-1:0] limit;
  time_t [NUM_CTX-1:0] search_limit;
  time_t [NUM_CTX-1:0] left;
  time_t [NUM_CTX-1:0] period;  // buffer cycles of the result of a context
  time_t               buffer_left;
  time_t               a_limit;
  time_t               b_limit;
  logic  [NUM_CTX-1:0] searching;
  logic  [NUM_CTX-1:0] waiting;
  logic  [NUM_CTX-1:0] queued;
  logic  [NUM_CTX-1:0] queued_twice;
  logic  [CTX_W:0]     done_count;

  always_comb begin
    buffer_left = '0;
    if (a_act_r) begin
      buffer_left = cap_valid_r ? (cap_killed_r ? TIME_W'(2) : TIME_W'(a_beats_r) + 1'b1)
                                : TIME_W'(res_last_beat_r - res_beat_r) + 1'b1;
    end
    a_limit = (TIME_W'(a_budget_r) << 2) + TIME_W'(SLACK);
    b_limit = (TIME_W'(b_budget_r) << 2) + TIME_W'(SLACK);

    done_count = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [CTX_W-1:0] wait_turn;
      time_t            work;
      wait_turn = CTX_W'(CTX_W'(c) - issue_ctx_r);
      limit[c] = (TIME_W'(budget_r[c]) << 2) + TIME_W'(SLACK);
      search_limit[c] = (TIME_W'(budget_r[c]) << 2) + TIME_W'(beats_r[c]) + TIME_W'(8);
      period[c] = (hard_r[c] || killed_r[job_r[c]] ? TIME_W'(1)
                                                   : TIME_W'(result_beats(1'b0, code_bits[c])))
                + TIME_W'(2);
      work = (TIME_W'(budget_r[c]) - TIME_W'(visits_r[c])) << 2;
      searching[c] = 1'b0;
      waiting[c] = state_r[c] == DONE;
      done_count = done_count + (CTX_W + 1)'(waiting[c]);
      case (state_r[c])
        FREE, LOAD: begin
          searching[c] = 1'b1;
          left[c] = TIME_W'(beats_r[c] - seen_r[c]) + TIME_W'(8) + (TIME_W'(budget_r[c]) << 2);
        end
        ROOT: begin
          searching[c] = 1'b1;
          left[c] = TIME_W'(wait_turn) + (root_r[c] ? '0 : TIME_W'(4)) + work;
        end
        SEARCH: begin
          searching[c] = 1'b1;
          left[c] = TIME_W'(wait_turn) + work;
        end
        default: begin
          left[c] = '0;
        end
      endcase
    end

    // A waiting context is captured once the buffer and every context
    // queued ahead of it are through.
    queued = '0;
    queued_twice = '0;
    begin
      time_t ahead;
      ahead = buffer_left;
      for (int k = 0; k < NUM_CTX; k++) begin
        if (CTX_W'(k) < queue_count_r[CTX_W-1:0] || queue_count_r[CTX_W]) begin
          queued_twice[queue_r[k]] = queued[queue_r[k]];
          queued[queue_r[k]] = 1'b1;
          ahead = ahead + period[queue_r[k]];
          if (waiting[queue_r[k]]) begin
            left[queue_r[k]] = ahead;
          end
        end
      end
    end
  end

  // ASSERTIONS

  // Every bounded vector is out within 4 x budget + SLACK cycles of its
  // first load beat, for contexts, result buffer and output register.
  logic [NUM_CTX-1:0] late;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      late[c] = act_r[c] && bounded_r[c]
             && (TIME_W + 1)'(age_r[c]) + (TIME_W + 1)'(left[c]) > (TIME_W + 1)'(limit[c]);
    end
  end

  a_eng_progress :
  assert property (@(posedge i_clk) !i_rst_n
      || (late == '0
          && !(a_act_r && a_bounded_r
               && (TIME_W + 1)'(a_age_r) + (TIME_W + 1)'(buffer_left) > (TIME_W + 1)'(a_limit))
          && !(b_act_r && b_bounded_r && b_age_r > b_limit)));

  // Up to its end turn a context needs at most 4 x budget + beats + 8
  // cycles: the load, a wait of up to four cycles for the root turn, the
  // root turn, one turn per visit and the end turn.
  logic [NUM_CTX-1:0] search_late;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      search_late[c] = act_r[c] && bounded_r[c] && searching[c]
                    && (TIME_W + 1)'(age_r[c]) + (TIME_W + 1)'(left[c]) > (TIME_W + 1)'(search_limit[c]);
    end
  end

  a_eng_search_time :
  assert property (@(posedge i_clk) !i_rst_n || search_late == '0);

  // A context never visits more pairs than its budget.
  logic [NUM_CTX-1:0] over_budget;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      over_budget[c] = act_r[c] && bounded_r[c] && state_r[c] != FREE && state_r[c] != LOAD
                    && visits_r[c] > budget_r[c];
    end
  end

  a_eng_visits_in_budget :
  assert property (@(posedge i_clk) !i_rst_n || over_budget == '0);

  // A searching context visits or ends on its turn, and a loaded one takes
  // its root turn or ends.
  a_eng_turn_used :
  assert property (@(posedge i_clk) !i_rst_n
      || !(state_r[issue_ctx_r] == SEARCH || (state_r[issue_ctx_r] == ROOT && !root_r[issue_ctx_r]))
      || s1_visit || s1_end || s1_root);

  // A context whose root turn has issued leaves ROOT before its next turn.
  a_eng_root_in_flight :
  assert property (@(posedge i_clk) !i_rst_n
      || !(state_r[issue_ctx_r] == ROOT && root_r[issue_ctx_r]));

  // The contexts that hold a vector are the ones followed here, and the
  // header of each is the one of its first load beat.
  logic [NUM_CTX-1:0] held_mismatch;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      held_mismatch[c] = act_r[c]
          ? !(state_r[c] == FREE ? load_hit_r && load_first_r && load_ctx_r == CTX_W'(c)
                                 : state_r[c] <= DONE
                                   && hdr_r[c].budget == budget_r[c]
                                   && hdr_r[c].unbounded == !bounded_r[c]
                                   && hdr_r[c].job == job_r[c]
                                   && hdr_r[c].nt == nt_r[c]
                                   && hdr_r[c].out_hard == hard_r[c]
                                   && hdr_r[c].tag == tag_r[c]
                                   && nt_r[c] != '0
                                   && NT_W'(beats_r[c]) == (nt_r[c] + 1'b1) >> 1
                                   && (state_r[c] != LOAD || !root_r[c])
                                   && seen_r[c] <= beats_r[c]
                                   && (state_r[c] == LOAD
                                       ? seen_r[c] < beats_r[c]
                                         || (load_hit_r && load_last_r && load_ctx_r == CTX_W'(c))
                                       : seen_r[c] == beats_r[c]))
          : !(state_r[c] == FREE && !(load_hit_r && load_ctx_r == CTX_W'(c)));
    end
  end

  a_eng_ctx_held :
  assert property (@(posedge i_clk) !i_rst_n || held_mismatch == '0);

  // The result queue holds exactly the waiting contexts, each once.
  a_eng_queue_done :
  assert property (@(posedge i_clk) !i_rst_n
      || (queue_count_r <= (CTX_W + 1)'(NUM_CTX) && queued_twice == '0 && queued == waiting
          && done_count == queue_count_r));

  // The result buffer is busy exactly while slot A holds a vector.
  a_eng_buffer_held :
  assert property (@(posedge i_clk) !i_rst_n
      || (a_act_r == (cap_valid_r || !res_empty)
          && (!a_act_r || cap_valid_r || res_beat_r <= res_last_beat_r)));

  // A captured result has the beats of its vector, or one if killed.
  a_eng_buffer_beats :
  assert property (@(posedge i_clk) !i_rst_n || !a_act_r || cap_valid_r || res_last_beat_r == '0
      || BEATS_W'(res_last_beat_r) + 1'b1 == a_beats_r);

  // Slot B is held only while the output register holds a last beat.
  a_eng_out_held :
  assert property (@(posedge i_clk) !i_rst_n || !b_act_r || (o_res_valid && o_res.last));

  // The captured result carries the tag of slot A.
  a_eng_buffer_tag :
  assert property (@(posedge i_clk) !i_rst_n || !a_act_r
      || (cap_valid_r ? cap_tag_r : res_tag_r) == a_tag_r);

  // Every result beat carries the tag of the vector it belongs to.
  a_eng_result_tag :
  assert property (@(posedge i_clk) !i_rst_n || !o_res_valid
      || (b_act_r ? o_res.tag == b_tag_r : (a_act_r && o_res.tag == a_tag_r && !o_res.last)));

endmodule
