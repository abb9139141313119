// In-order release of reorder-buffer entries as output chunks.
module jsd_rob_out
  import jsd_pkg::*;
  import jsd_rob_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_killed,

    // ENTRY STATE
    input logic [ROB_DEPTH-1:0] i_entry_valid,
    input logic [ROB_DEPTH-1:0] i_entry_done,
    input logic [ROB_DEPTH-1:0] i_entry_dead,               // killed at allocation or later
    input logic [ROB_DEPTH-1:0] i_entry_eoj,
    input logic [ROB_DEPTH-1:0] i_entry_bad,
    input logic [    JOB_W-1:0] i_entry_job   [ROB_DEPTH],
    input logic [    NSC_W-1:0] i_entry_sc    [ROB_DEPTH],
    input logic [   BEAT_W-1:0] i_entry_nbeats[ROB_DEPTH],

    // ROW READS
    output logic                               o_rd_en,
    output logic              [ROW_ADDR_W-1:0] o_rd_addr,
    input  logic              [     ROW_W-1:0] i_rd_data,
    output logic                               o_meta_rd_en,
    output logic              [     ROB_W-1:0] o_meta_rd_tag,
    input  jsd_rob_out_meta_t                  i_meta,

    // OUTPUT
    output logic       o_chunk_valid,
    input  logic       i_chunk_ready,
    output jsd_chunk_t o_chunk,

    // ENTRY FREE AND RELEASE
    output logic             o_free_valid,
    output logic [ROB_W-1:0] o_free_tag,
    output logic             o_rel_valid,
    output logic [ROB_W-1:0] o_rel_tag,
    output logic [JOB_W-1:0] o_rel_job,
    output logic [NSC_W-1:0] o_rel_sc,
    output logic             o_rel_end_valid  // an end marker has left
);

  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned RECORD_BYTES = MAX_BEATS * LLR_LANES;
  localparam int unsigned CHUNK_W = BEAT_W;

  typedef enum logic [1:0] {
    KIND_VECTOR = 2'd0,
    KIND_DEAD   = 2'd1,  // released with no chunk
    KIND_END    = 2'd2   // end of job marker
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e       kind;
    logic [ROB_W-1:0] tag;
    logic [JOB_W-1:0] job;
    logic [NSC_W-1:0] sc;
    logic             bad;
  } slot_info_t;

  // SLOTS
  slot_info_t slot_info_r[SLOTS];
  jsd_rob_out_meta_t slot_meta_r[SLOTS];
  logic [ROW_W-1:0] slot_rows_r[SLOTS][MAX_BEATS];
  logic [SLOTS-1:0] slot_ready_r;
  logic [SLOT_IDX_W-1:0] slot_tail_r;
  logic [SLOT_IDX_W-1:0] slot_head_r;
  logic [SLOT_COUNT_W-1:0] slot_count_r;
  logic slot_take;
  logic slot_drop;

  // READ ISSUE
  logic [ROB_W-1:0] read_ptr_r;
  logic [BEAT_W-1:0] read_beat_r;  // next row to read
  logic reading_r;
  logic entry_ready;
  logic entry_live;
  logic start_entry;
  logic row_issue;
  logic row_last;
  logic [BEAT_W-1:0] row_beat;
  slot_info_t new_info;

  assign entry_ready = i_entry_valid[read_ptr_r] && i_entry_done[read_ptr_r]
      && slot_count_r != SLOT_COUNT_W'(SLOTS);
  assign entry_live  = !i_entry_dead[read_ptr_r] && !i_entry_eoj[read_ptr_r]
      && !i_killed[i_entry_job[read_ptr_r]];

  assign row_issue = reading_r || (entry_ready && entry_live);
  assign row_beat = reading_r ? read_beat_r : '0;
  assign row_last = row_beat == i_entry_nbeats[read_ptr_r] - BEAT_W'(1);
  assign start_entry = !reading_r && entry_ready;
  assign slot_take = start_entry;
  assign o_rd_en = row_issue;
  assign o_rd_addr = row_address(read_ptr_r, row_beat);
  assign o_meta_rd_en = start_entry && entry_live;
  assign o_meta_rd_tag = read_ptr_r;

  always_comb begin
    new_info.tag = read_ptr_r;
    new_info.job = i_entry_job[read_ptr_r];
    new_info.sc  = i_entry_sc[read_ptr_r];
    new_info.bad = i_entry_bad[read_ptr_r];
    if (i_entry_eoj[read_ptr_r]) begin
      new_info.kind = KIND_END;
    end else if (entry_live) begin
      new_info.kind = KIND_VECTOR;
    end else begin
      new_info.kind = KIND_DEAD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r  <= '0;
      read_beat_r <= '0;
      reading_r   <= 1'b0;
    end else begin
      if (start_entry && !entry_live) begin
        read_ptr_r <= read_ptr_r + ROB_W'(1);
      end else if (row_issue) begin
        if (row_last) begin
          read_ptr_r  <= read_ptr_r + ROB_W'(1);
          reading_r   <= 1'b0;
          read_beat_r <= '0;
        end else begin
          reading_r   <= 1'b1;
          read_beat_r <= row_beat + BEAT_W'(1);
        end
      end
    end
  end

  // READ RETURN
  logic                  return_valid_r;
  logic                  return_first_r;
  logic                  return_last_r;
  logic [    BEAT_W-1:0] return_beat_r;
  logic [SLOT_IDX_W-1:0] return_slot_r;
  logic [SLOT_IDX_W-1:0] read_slot_r;  // slot being filled
  logic [SLOT_IDX_W-1:0] read_slot;

  assign read_slot = reading_r ? read_slot_r : slot_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_valid_r <= 1'b0;
    end else begin
      return_valid_r <= row_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_entry) begin
      read_slot_r <= slot_tail_r;
    end
    return_first_r <= !reading_r;
    return_last_r  <= row_last;
    return_beat_r  <= row_beat;
    return_slot_r  <= read_slot;
  end

  always_ff @(posedge i_clk) begin
    if (slot_take) begin
      slot_info_r[slot_tail_r] <= new_info;
    end
    if (return_valid_r) begin
      slot_rows_r[return_slot_r][return_beat_r] <= i_rd_data;
      if (return_first_r) begin
        slot_meta_r[return_slot_r] <= i_meta;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_ready_r <= '0;
      slot_tail_r  <= '0;
      slot_head_r  <= '0;
      slot_count_r <= '0;
    end else begin
      if (slot_take) begin
        slot_ready_r[slot_tail_r] <= !entry_live;
        slot_tail_r <= slot_tail_r + SLOT_IDX_W'(1);
      end
      if (return_valid_r && return_last_r) begin
        slot_ready_r[return_slot_r] <= 1'b1;
      end
      if (slot_drop) begin
        slot_head_r <= slot_head_r + SLOT_IDX_W'(1);
      end
      slot_count_r <= slot_count_r + SLOT_COUNT_W'(slot_take) - SLOT_COUNT_W'(slot_drop);
    end
  end

  // CHUNK FORMING
  slot_info_t head_info;
  jsd_rob_out_meta_t head_meta;
  jsd_rob_out_meta_t head_meta_r;  // head slot parameters
  logic [7:0] head_bytes[RECORD_BYTES];
  logic head_ready;
  logic head_killed;
  logic [CHUNK_W-1:0] chunk_r;  // head slot's next chunk
  logic [CHUNK_W-1:0] chunk_count;
  logic chunk_last;
  logic [OFFSET_W-1:0] chunk_start;
  logic [OFFSET_W-1:0] chunk_left;

  assign head_info   = slot_info_r[slot_head_r];
  assign head_meta   = head_meta_r;

  assign head_ready  = slot_count_r != '0 && slot_ready_r[slot_head_r];
  assign head_killed = i_killed[head_info.job];

  // The head slot's parameters are kept in a register of their own, which
  // takes the slot mux off the chunk path.
  logic [SLOT_IDX_W-1:0] next_head;

  assign next_head = slot_head_r + SLOT_IDX_W'(1);

  always_ff @(posedge i_clk) begin
    if (slot_drop) begin
      if (return_valid_r && return_first_r && return_slot_r == next_head) begin
        head_meta_r <= i_meta;
      end else begin
        head_meta_r <= slot_meta_r[next_head];
      end
    end else if (return_valid_r && return_first_r && return_slot_r == slot_head_r) begin
      head_meta_r <= i_meta;
    end
  end

  always_comb begin
    for (int r = 0; r < MAX_BEATS; r++) begin
      for (int b = 0; b < LLR_LANES; b++) begin
        head_bytes[r*LLR_LANES+b] = slot_rows_r[slot_head_r][r][8*b+:8];
      end
    end
  end

  assign chunk_count = CHUNK_W'((head_meta.nbytes + OFFSET_W'(CHUNK_BYTES - 1)) >> $clog2(
      CHUNK_BYTES
  ));
  assign chunk_last = chunk_r == chunk_count - CHUNK_W'(1);
  assign chunk_start = OFFSET_W'(chunk_r) << $clog2(CHUNK_BYTES);
  assign chunk_left = head_meta.nbytes - chunk_start;

  // Soft bytes in stream order
  logic [CHUNK_BYTES-1:0][7:0] soft_bytes;

  always_comb begin
    for (int k = 0; k < CHUNK_BYTES; k++) begin
      logic [OFFSET_W-1:0] position;
      logic [OFFSET_W-1:0] source;
      logic [OFFSET_W-1:0] shift;
      position = chunk_start + OFFSET_W'(k);
      shift    = '0;
      for (int st = 0; st < NT_MAX; st++) begin
        if ((st == 0 || position >= head_meta.stream_end[(st+NT_MAX-1)%NT_MAX])
            && (st == NT_MAX - 1 || position < head_meta.stream_end[st])) begin
          shift = shift | OFFSET_W'(head_meta.stream_shift[st]);
        end
      end
      source = position + shift;
      soft_bytes[k] = source < OFFSET_W'(RECORD_BYTES) ? head_bytes[source] : '0;
    end
  end

  // Hard bytes, metric first
  logic [2*CHUNK_BYTES-1:0][7:0] hard_bytes;
  logic [        ROW_W-1:0]      hard_row;

  assign hard_row = slot_rows_r[slot_head_r][0];

  always_comb begin
    hard_bytes    = '0;
    hard_bytes[0] = hard_row[HARD_METRIC_LSB+:8];
    hard_bytes[1] = hard_row[HARD_METRIC_LSB+8+:8];
    hard_bytes[2] = hard_row[HARD_METRIC_LSB+16+:8];
    hard_bytes[3] = 8'(hard_row[HARD_EXP_LSB+:EXP_W]);
    for (int s = 0; s < NT_MAX; s++) begin
      if (NT_W'(s) < head_meta.nt) begin
        hard_bytes[4+2*s] = hard_row[HARD_INDEX_LSB+INDEX_W*s+:8];
        hard_bytes[5+2*s] = 8'(hard_row[HARD_INDEX_LSB+INDEX_W*s+8+:INDEX_W-8]);
      end
    end
  end

  // OUTPUT REGISTER
  // A dead vector passes the register as an item with no chunk, so its
  // release keeps its place in order behind a chunk that waits for ready.
  logic                   out_valid_r;
  logic                   out_is_chunk_r;
  logic                   out_frees_r;
  logic                   out_rel_r;
  logic       [ROB_W-1:0] out_tag_r;
  logic       [JOB_W-1:0] out_job_r;
  logic       [NSC_W-1:0] out_sc_r;
  jsd_chunk_t             out_chunk_r;
  logic                   out_done;
  logic                   out_load;
  logic                   item_chunk;
  logic                   item_frees;
  logic                   item_rel;
  jsd_chunk_t             item;

  assign out_done = out_valid_r && (!out_is_chunk_r || i_chunk_ready);
  assign out_load = head_ready && (!out_valid_r || out_done);

  always_comb begin
    item       = '0;
    item.job   = head_info.job;
    item.bad   = head_info.bad;
    item_chunk = 1'b1;
    item_frees = 1'b1;
    item_rel   = 1'b0;
    slot_drop  = out_load;
    case (head_info.kind)
      KIND_END: begin
        item.eoj    = 1'b1;
        item.killed = head_killed;
      end
      KIND_VECTOR: begin
        if (chunk_r == '0 && head_killed) begin
          item_chunk = 1'b0;
          item_rel   = 1'b1;
        end else begin
          item.vec_last = chunk_last;
          item.nbytes = chunk_left >= OFFSET_W'(CHUNK_BYTES) ? 5'(CHUNK_BYTES) : 5'(chunk_left);
          item.data     = head_meta.out_hard ? hard_bytes[CHUNK_BYTES*chunk_r[0]+:CHUNK_BYTES]
              : soft_bytes;
          item_frees = chunk_last;
          item_rel = chunk_last;
          slot_drop = out_load && chunk_last;
        end
      end
      default: begin
        item_chunk = 1'b0;
        item_rel   = 1'b1;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_r <= '0;
    end else if (out_load) begin
      chunk_r <= slot_drop ? '0 : chunk_r + CHUNK_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (out_done) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_is_chunk_r <= item_chunk;
      out_frees_r    <= item_frees;
      out_rel_r      <= item_rel;
      out_tag_r      <= head_info.tag;
      out_job_r      <= head_info.job;
      out_sc_r       <= head_info.sc;
      out_chunk_r    <= item;
    end
  end

  assign o_chunk_valid = out_valid_r && out_is_chunk_r;
  assign o_chunk       = out_chunk_r;
  assign o_free_valid  = out_done && out_frees_r;
  assign o_free_tag    = out_tag_r;

  // RELEASE REPORT
  logic             rel_valid_r;
  logic             rel_end_valid_r;
  logic [ROB_W-1:0] rel_tag_r;
  logic [JOB_W-1:0] rel_job_r;
  logic [NSC_W-1:0] rel_sc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r     <= 1'b0;
      rel_end_valid_r <= 1'b0;
    end else begin
      rel_valid_r     <= out_done && out_rel_r;
      rel_end_valid_r <= out_done && out_chunk_r.eoj;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_tag_r <= out_tag_r;
    rel_job_r <= out_job_r;
    rel_sc_r  <= out_sc_r;
  end

  assign o_rel_valid = rel_valid_r;
  assign o_rel_tag   = rel_tag_r;
  assign o_rel_job   = rel_job_r;
  assign o_rel_sc    = rel_sc_r;

  assign o_rel_end_valid = rel_end_valid_r;

  // ASSERTIONS
  a_chunk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_valid && !i_chunk_ready |=> o_chunk_valid && $stable(
      o_chunk
  ));

  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_count_r <= SLOT_COUNT_W'(SLOTS));

  a_free_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> i_entry_valid[o_free_tag]);

  a_beats_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_entry && entry_live |-> i_entry_nbeats[read_ptr_r] != '0
          && i_entry_nbeats[read_ptr_r] <= BEAT_W'(MAX_BEATS));

  a_head_meta_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_ready && head_info.kind == KIND_VECTOR |-> head_meta_r == slot_meta_r[slot_head_r]);

  a_one_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rel_valid && o_rel_end_valid));

  a_end_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && out_chunk_r.eoj |-> out_is_chunk_r && out_frees_r && !out_rel_r);

  a_record_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_ready && head_info.kind == KIND_VECTOR |-> head_meta.nbytes != '0
          && head_meta.nbytes <= OFFSET_W'(RECORD_BYTES));

endmodule
