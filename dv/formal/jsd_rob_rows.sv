// Reorder buffer row checker: row 0 of a complete entry holds the output mode and Nt of its allocation.
module jsd_rob_rows
  import jsd_pkg::*;
  import jsd_rob_pkg::*;
(
  input logic                        i_clk,
  input logic                        i_rst_n,

  // ALLOCATION AND PARAMETERS
  input logic                        alloc_fire,
  input logic [ROB_W-1:0]            tail_r,
  input logic [ROB_W-1:0]            head_r,
  input logic [$clog2(ROB_DEPTH+1)-1:0] count_r,
  input logic [2:0]                  prep_stage_valid,  // stages 1 to 3 of the parameters
  input logic [2:0][ROB_W-1:0]       prep_stage_tag,
  input logic                        prep_valid,
  input logic [ROB_W-1:0]            prep_tag,
  input jsd_rob_scale_meta_t         prep_scale,
  input jsd_rob_out_meta_t           prep_out,

  // SCALING AND ROW WRITES
  input logic                        scale_meta_rd_en,
  input logic [ROB_W-1:0]            scale_meta_rd_tag,
  input jsd_rob_scale_meta_t         scale_meta,
  input logic                        wr_valid,
  input logic [4:0]                  scale_valid,  // S2 to S6
  input logic [4:0][ROB_W-1:0]       scale_tag,
  input logic [4:0][BEAT_W-1:0]      scale_beat,
  input logic [3:0]                  scale_hard,   // S3 to S6
  input logic [NT_W-1:0]             scale_nt,     // S3
  input logic [ROW_ADDR_W-1:0]       wr_addr,
  input logic                        done_valid,
  input logic [ROB_W-1:0]            done_tag,

  // RELEASE
  input logic                        out_meta_rd_en,
  input logic [ROB_W-1:0]            out_meta_rd_tag,
  input jsd_rob_out_meta_t           out_meta,
  input logic                        free_valid,
  input logic [ROB_W-1:0]            free_tag,
  input logic [ROB_W-1:0]            read_ptr_r,
  input logic                        reading_r,
  input logic [3:0][ROB_W-1:0]       slot_tag,
  input logic [1:0]                  slot_head_r,
  input logic [3:0]                  slot_ready_r,
  input logic [1:0]                  read_slot_r,
  input logic                        return_valid_r,
  input logic                        return_first_r,
  input logic [3:0]                  slot_vector,     // slot holds a live vector
  input logic [3:0]                  slot_hard,       // output mode and Nt of each slot
  input logic [3:0][NT_W-1:0]        slot_nt,
  input logic                        head_hard,       // copy of the head slot's
  input logic [NT_W-1:0]             head_nt,
  input logic [1:0]                  return_slot_r,
  input logic [1:0]                  slot_tail_r,
  input logic [2:0]                  slot_count_r,
  input logic                        out_valid_r,
  input logic                        out_frees_r,
  input logic [ROB_W-1:0]            out_tag_r,

  // ENTRY STATE
  input logic [ROB_DEPTH-1:0]        entry_valid_r,
  input logic [ROB_DEPTH-1:0]        entry_done_r,
  input logic [ROB_DEPTH-1:0]        entry_dead_r,
  input logic [ROB_DEPTH-1:0]        entry_eoj_r,
  input logic [ROB_DEPTH-1:0]        entry_meta_r
);

  localparam int unsigned COUNT_W = $clog2(ROB_DEPTH + 1);
  localparam int unsigned STAGES = 5;  // parameter read to row write

  typedef struct packed {
    logic            out_hard;
    logic [NT_W-1:0] nt;
  } mode_t;

  // PARAMETERS WRITTEN PER ENTRY
  mode_t [ROB_DEPTH-1:0] param_r;
  logic [ROB_DEPTH-1:0]  param_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      param_known_r <= '0;
    end else if (prep_valid) begin
      param_known_r[prep_tag] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_valid) begin
      param_r[prep_tag] <= '{out_hard: prep_out.out_hard, nt: prep_out.nt};
    end
  end

  // PARAMETER READS
  // Both reads return the data of the cycle before, and a write in the
  // cycle of the read is not seen, so the expected value is taken then.
  logic  scale_read_r;
  logic  scale_known_r;
  mode_t scale_expect_r;
  logic  release_read_r;
  logic  release_known_r;
  mode_t release_expect_r;
  logic [ROB_W-1:0] release_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_read_r <= 1'b0;
      release_read_r <= 1'b0;
    end else begin
      scale_read_r   <= scale_meta_rd_en;
      release_read_r <= out_meta_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    scale_known_r  <= param_known_r[scale_meta_rd_tag];
    scale_expect_r <= param_r[scale_meta_rd_tag];
    release_known_r  <= param_known_r[out_meta_rd_tag];
    release_expect_r <= param_r[out_meta_rd_tag];
    release_tag_r    <= out_meta_rd_tag;
  end

  // SCALING PIPELINE
  typedef struct packed {
    logic             valid;
    logic [ROB_W-1:0] tag;
    mode_t            mode;
  } stage_t;

  stage_t [STAGES-1:0] stage_r;
  logic [ROB_W-1:0]    read_tag_r;
  stage_t              last;

  always_ff @(posedge i_clk) begin
    read_tag_r <= scale_meta_rd_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0],
                  stage_t'{valid: scale_read_r, tag: read_tag_r,
                           mode: '{out_hard: scale_meta.out_hard, nt: scale_meta.nt}}};
    end
  end

  assign last = stage_r[STAGES-1];

  // ROW 0 OF EACH ENTRY
  mode_t [ROB_DEPTH-1:0] row_r;
  logic [ROB_DEPTH-1:0]  row_fresh_r;  // written since the allocation
  logic                  row0_write;

  assign row0_write = wr_valid && last.valid && wr_addr == row_address(last.tag, '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_fresh_r <= '0;
    end else begin
      if (alloc_fire) begin
        row_fresh_r[tail_r] <= 1'b0;
      end
      if (row0_write) begin
        row_fresh_r[last.tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row0_write) begin
      row_r[last.tag] <= last.mode;
    end
  end

  // Release order: the output register, the slots and the read pointer hold
  // the entries from head_r on, in order.
  logic             out_frees;
  logic [2:0]       taken;  // entries in the output register and the slots
  logic [2:0]       released;
  logic [ROB_W-1:0] slot_first;

  assign out_frees  = out_valid_r && out_frees_r;
  assign taken      = 3'(out_frees) + slot_count_r;
  assign released   = taken - 3'(reading_r);
  assign slot_first = head_r + ROB_W'(out_frees);

  // ASSERTIONS
  // The proof reads the parameter RAMs as black boxes and takes these two
  // as assumptions, so JSD_ROB_RAM_FACT turns them into assume there.
`ifndef JSD_ROB_RAM_FACT
`define JSD_ROB_RAM_FACT assert
`endif

  a_rob_scale_params :
  `JSD_ROB_RAM_FACT property (@(posedge i_clk) !i_rst_n || !scale_read_r
                     || (scale_known_r && scale_expect_r
                         == mode_t'{out_hard: scale_meta.out_hard, nt: scale_meta.nt}));

  a_rob_out_params :
  `JSD_ROB_RAM_FACT property (@(posedge i_clk) !i_rst_n || !release_read_r
                     || (release_known_r && release_expect_r
                         == mode_t'{out_hard: out_meta.out_hard, nt: out_meta.nt}));

  a_rob_param_copy :
  assert property (@(posedge i_clk) !i_rst_n || !prep_valid
                   || (prep_scale.out_hard == prep_out.out_hard && prep_scale.nt == prep_out.nt));

  // Every row write and completion is the one of the oldest read in flight.
  a_rob_write_aligned :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((!wr_valid || (last.valid && wr_addr >= row_address(last.tag, '0)
                                      && wr_addr < row_address(last.tag, '0)
                                          + ROW_ADDR_W'(MAX_BEATS)))
                       && (!done_valid || (last.valid && done_tag == last.tag))));

  // Parameters are worked out only for entries that wait for them.
  logic [3:0]            prep_all_valid;
  logic [3:0][ROB_W-1:0] prep_all_tag;

  assign prep_all_valid = {prep_valid, prep_stage_valid};
  assign prep_all_tag   = {prep_tag, prep_stage_tag};

  for (genvar k = 0; k < 4; k++) begin : g_prep
    logic             valid;
    logic [ROB_W-1:0] tag;

    assign valid = prep_all_valid[k];
    assign tag   = prep_all_tag[k];

    a_rob_prep_open :
    assert property (@(posedge i_clk) !i_rst_n || !valid
                     || (entry_valid_r[tag] && !entry_done_r[tag] && !entry_meta_r[tag]));
  end

  for (genvar i = 0; i < 4; i++) begin : g_prep_pair
    for (genvar j = i + 1; j < 4; j++) begin : g_other
      a_rob_prep_distinct :
      assert property (@(posedge i_clk) !i_rst_n || !g_prep[i].valid || !g_prep[j].valid
                       || g_prep[i].tag != g_prep[j].tag);
    end
  end

  a_rob_stage_aligned :
  assert property (@(posedge i_clk) !i_rst_n
                   || (scale_read_r == scale_valid[0]
                       && (!scale_read_r || (read_tag_r == scale_tag[0]
                                             && scale_beat[0] < BEAT_W'(MAX_BEATS)))
                       && (!stage_r[0].valid || stage_r[0].mode.nt == scale_nt)));

  for (genvar k = 0; k < STAGES - 1; k++) begin : g_aligned
    a_rob_stage_aligned :
    assert property (@(posedge i_clk) !i_rst_n
                     || (stage_r[k].valid == scale_valid[k+1]
                         && (!scale_valid[k+1] || scale_beat[k+1] < BEAT_W'(MAX_BEATS))
                         && (!stage_r[k].valid || (stage_r[k].tag == scale_tag[k+1]
                                                   && stage_r[k].mode.out_hard == scale_hard[k]))));
  end

  a_rob_hard_row_zero :
  assert property (@(posedge i_clk) !i_rst_n || !wr_valid || !last.mode.out_hard
                   || wr_addr == row_address(last.tag, '0));

  // The main property: the parameters taken for a release match row 0.
  a_rob_row_params :
  assert property (@(posedge i_clk) !i_rst_n || !release_read_r
                   || (row_fresh_r[release_tag_r] && row_r[release_tag_r] == release_expect_r));

  for (genvar t = 0; t < ROB_DEPTH; t++) begin : g_entry
    logic             live_done;
    logic [ROB_W-1:0] offset;
    logic             in_window;

    assign live_done = entry_valid_r[t] && entry_done_r[t] && !entry_dead_r[t]
        && !entry_eoj_r[t];
    assign offset    = ROB_W'(t) - head_r;
    assign in_window = COUNT_W'(offset) < count_r;

    a_rob_row_written :
    assert property (@(posedge i_clk) !i_rst_n || !live_done
                     || (row_fresh_r[t] && param_known_r[t] && row_r[t] == param_r[t]));

    a_rob_entry_window :
    assert property (@(posedge i_clk) !i_rst_n || entry_valid_r[t] == in_window);

    a_rob_read_done :
    assert property (@(posedge i_clk) !i_rst_n || COUNT_W'(offset) >= COUNT_W'(taken)
                     || (entry_valid_r[t] && entry_done_r[t]));

    a_rob_meta_known :
    assert property (@(posedge i_clk) !i_rst_n || !entry_meta_r[t] || param_known_r[t]);
  end

  a_rob_read_open :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((!scale_meta_rd_en || (entry_valid_r[scale_meta_rd_tag]
                                              && !entry_done_r[scale_meta_rd_tag]
                                              && entry_meta_r[scale_meta_rd_tag]))
                       && (!scale_read_r || (entry_valid_r[read_tag_r] && !entry_done_r[read_tag_r]
                                             && entry_meta_r[read_tag_r]))));

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    a_rob_stage_open :
    assert property (@(posedge i_clk) !i_rst_n || !stage_r[s].valid
                     || (entry_valid_r[stage_r[s].tag] && !entry_done_r[stage_r[s].tag]
                         && entry_meta_r[stage_r[s].tag]
                         && stage_r[s].mode == param_r[stage_r[s].tag]));
  end

  a_rob_tail :
  assert property (@(posedge i_clk) !i_rst_n
                   || (tail_r == head_r + ROB_W'(count_r) && count_r <= COUNT_W'(ROB_DEPTH)));

  a_rob_free_head :
  assert property (@(posedge i_clk) !i_rst_n || !free_valid || free_tag == head_r);

  a_rob_out_head :
  assert property (@(posedge i_clk) !i_rst_n || !out_valid_r || out_tag_r == head_r);

  a_rob_read_ptr :
  assert property (@(posedge i_clk) !i_rst_n
                   || (read_ptr_r == head_r + ROB_W'(released)
                       && COUNT_W'(taken) <= count_r && slot_count_r <= 3'd4
                       && slot_tail_r == slot_head_r + 2'(slot_count_r)
                       && (!reading_r || slot_count_r != '0)));

  // The slot being filled is the one taken last, and is not ready to leave.
  a_rob_slot_filling :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((!reading_r || (read_slot_r == slot_tail_r - 2'd1 && !slot_ready_r[read_slot_r]))
                       && (!return_valid_r || (slot_count_r != '0
                                               && return_slot_r == slot_tail_r - 2'd1
                                               && !slot_ready_r[return_slot_r]))));

  // The head slot's parameters are kept in a register of their own, which
  // holds those of the head vector once its first row has come back.
  a_rob_head_params :
  assert property (@(posedge i_clk) !i_rst_n || slot_count_r == '0 || !slot_vector[slot_head_r]
                   || (return_valid_r && return_first_r && return_slot_r == slot_head_r)
                   || (head_hard == slot_hard[slot_head_r] && head_nt == slot_nt[slot_head_r]));

  for (genvar i = 0; i < 4; i++) begin : g_slot
    a_rob_slot_tag :
    assert property (@(posedge i_clk) !i_rst_n || 3'(i) >= slot_count_r
                     || slot_tag[2'(slot_head_r + 2'(i))] == slot_first + ROB_W'(i));
  end

endmodule
