// H staging buffer that hands whole matrices and end markers to the QR in order.
module jsd_hbuf_stage
  import jsd_pkg::*;
#(
    parameter int unsigned DEPTH = 64  // beats
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_DEPTH-1:0] i_killed,

    // H IN
    input  logic                  i_hbeat_valid,
    output logic                  o_hbeat_ready,
    input  jsd_hbeat_t            i_hbeat,
    input  logic       [NT_W-1:0] i_hbeat_nt,     // from the slot table
    input  logic       [NT_W-1:0] i_hbeat_nr,

    // QR IN
    output logic     o_qin_valid,
    input  logic     i_qin_ready,
    output jsd_qin_t o_qin,

    // STATUS
    output logic              o_room,         // a full-size matrix fits
    output logic              o_start_valid,  // first beat of a matrix written
    output logic [SLOT_W-1:0] o_start_slot,
    output logic              o_drop_valid,   // a started matrix was discarded
    output logic [SLOT_W-1:0] o_drop_slot
);

  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = RAM_ADDR_W + 1;
  localparam int unsigned MATRIX_BEATS_MAX = NT_MAX * NR_MAX / 4;

  typedef struct packed {
    logic [JOB_W-1:0]       job;
    logic [SLOT_W-1:0]      slot;
    logic [NT_W-1:0]        nt;
    logic [NT_W-1:0]        nr;
    logic                   eoj;
    logic                   last;
    logic [3:0][WORD_W-1:0] data;
  } entry_t;

  // POINTERS
  logic   [     PTR_W-1:0] wr_ptr_r;
  logic   [     PTR_W-1:0] wr_ptr_nxt;
  logic   [     PTR_W-1:0] commit_ptr_r;  // end of the last whole matrix or marker
  logic   [     PTR_W-1:0] commit_ptr_nxt;
  logic   [     PTR_W-1:0] rd_ptr_r;
  logic   [     PTR_W-1:0] rd_ptr_nxt;
  logic   [     PTR_W-1:0] used_nxt;
  logic                    in_matrix_r;
  logic                    in_matrix_nxt;
  logic   [    SLOT_W-1:0] cur_slot_r;
  logic                    ready_r;
  logic                    room_r;

  logic                    hbeat_fire;
  logic                    wr_en;
  logic   [RAM_ADDR_W-1:0] wr_addr;
  entry_t                  wr_entry;
  logic                    read_issue;

  assign hbeat_fire    = i_hbeat_valid && ready_r;
  assign o_hbeat_ready = ready_r;
  assign o_room        = room_r;

  // WRITE SIDE
  // An end marker always lands at the commit point. When it cuts a matrix
  // short, the partial beats behind the commit point are overwritten, so the
  // QR never sees a matrix of a job whose mover stopped mid-transfer.
  always_comb begin
    wr_ptr_nxt     = wr_ptr_r;
    commit_ptr_nxt = commit_ptr_r;
    in_matrix_nxt  = in_matrix_r;
    wr_en          = 1'b0;
    wr_addr        = wr_ptr_r[RAM_ADDR_W-1:0];
    o_start_valid  = 1'b0;
    o_drop_valid   = 1'b0;
    o_drop_slot    = cur_slot_r;

    if (hbeat_fire) begin
      wr_en = 1'b1;
      if (i_hbeat.eoj) begin
        wr_addr        = commit_ptr_r[RAM_ADDR_W-1:0];
        wr_ptr_nxt     = commit_ptr_r + 1'b1;
        commit_ptr_nxt = commit_ptr_r + 1'b1;
        in_matrix_nxt  = 1'b0;
        o_drop_valid   = in_matrix_r;
      end else begin
        wr_ptr_nxt    = wr_ptr_r + 1'b1;
        o_start_valid = !in_matrix_r;
        in_matrix_nxt = !i_hbeat.last;
        if (i_hbeat.last) begin
          if (i_killed[i_hbeat.job]) begin
            // whole matrix of a killed job
            wr_ptr_nxt   = commit_ptr_r;
            o_drop_valid = 1'b1;
            o_drop_slot  = i_hbeat.slot;
          end else begin
            commit_ptr_nxt = wr_ptr_r + 1'b1;
          end
        end
      end
    end
  end

  assign o_start_slot = i_hbeat.slot;

  always_comb begin
    wr_entry      = '0;
    wr_entry.job  = i_hbeat.job;
    wr_entry.slot = i_hbeat.slot;
    wr_entry.nt   = i_hbeat.eoj ? '0 : i_hbeat_nt;
    wr_entry.nr   = i_hbeat.eoj ? '0 : i_hbeat_nr;
    wr_entry.eoj  = i_hbeat.eoj;
    wr_entry.last = i_hbeat.last;
    wr_entry.data = i_hbeat.eoj ? '0 : i_hbeat.data;
  end

  assign rd_ptr_nxt = rd_ptr_r + PTR_W'(read_issue);
  assign used_nxt   = wr_ptr_nxt - rd_ptr_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      commit_ptr_r <= '0;
      rd_ptr_r     <= '0;
      in_matrix_r  <= 1'b0;
      cur_slot_r   <= '0;
      ready_r      <= 1'b0;
      room_r       <= 1'b0;
    end else begin
      wr_ptr_r     <= wr_ptr_nxt;
      commit_ptr_r <= commit_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      in_matrix_r  <= in_matrix_nxt;
      if (o_start_valid) begin
        cur_slot_r <= i_hbeat.slot;
      end
      ready_r <= used_nxt < PTR_W'(DEPTH);
      room_r  <= used_nxt <= PTR_W'(DEPTH - MATRIX_BEATS_MAX);
    end
  end

  // STORAGE
  entry_t rd_entry;

  jsd_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (read_issue),
      .i_rd_addr(rd_ptr_r[RAM_ADDR_W-1:0]),
      .o_rd_data(rd_entry),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_entry)
  );

  // READ SIDE
  // Committed beats are prefetched into a two-entry output buffer. A read is
  // issued only when the buffer has room for its data.
  logic         read_pending_r;
  entry_t       out_entry_r    [2];
  logic         out_head_r;
  logic   [1:0] out_count_r;
  logic         out_tail;
  logic         qin_fire;
  logic         first_r;
  entry_t       head;

  assign qin_fire = o_qin_valid && i_qin_ready;
  assign read_issue = commit_ptr_r != rd_ptr_r
      && (out_count_r + 2'(read_pending_r) - 2'(qin_fire)) <= 2'd1;
  assign out_tail = out_head_r ^ out_count_r[0];

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      out_entry_r[out_tail] <= rd_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      out_head_r     <= 1'b0;
      out_count_r    <= '0;
      first_r        <= 1'b1;
    end else begin
      read_pending_r <= read_issue;
      out_head_r     <= out_head_r ^ qin_fire;
      out_count_r    <= out_count_r + 2'(read_pending_r) - 2'(qin_fire);
      if (qin_fire) begin
        first_r <= head.last || head.eoj;
      end
    end
  end

  assign head        = out_entry_r[out_head_r];
  assign o_qin_valid = out_count_r != '0;

  always_comb begin
    o_qin       = '0;
    o_qin.job   = head.job;
    o_qin.slot  = head.slot;
    o_qin.nt    = head.nt;
    o_qin.nr    = head.nr;
    o_qin.eoj   = head.eoj;
    o_qin.first = first_r;
    o_qin.last  = head.last || head.eoj;
    o_qin.data  = head.data;
  end

  // ASSERTIONS
  a_hbeat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_hbeat_valid));

  a_qin_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qin_valid && !i_qin_ready |=> o_qin_valid && $stable(
      o_qin
  ));

  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] committed;

  assign used      = wr_ptr_r - rd_ptr_r;
  assign committed = commit_ptr_r - rd_ptr_r;

  a_commit_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) committed <= used);

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= PTR_W'(DEPTH));

  a_one_slot_per_matrix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hbeat_fire && in_matrix_r && !i_hbeat.eoj |-> i_hbeat.slot == cur_slot_r);

  a_marker_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_qin_valid && o_qin.eoj |-> first_r);

  a_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r <= 2'd2);

endmodule
