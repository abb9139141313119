// Descriptor ring storage, APB ring window and the checking launcher.
module jsd_csr_ring
  import jsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB RING WINDOW
    input  logic                    i_win_req,    // access phase in the ring window
    input  logic                    i_win_write,
    input  logic [       JOB_W-1:0] i_win_entry,
    input  logic [             2:0] i_win_word,
    input  logic [  APB_DATA_W-1:0] i_win_wdata,
    input  logic [APB_DATA_W/8-1:0] i_win_strb,
    output logic                    o_win_done,
    output logic [  APB_DATA_W-1:0] o_win_rdata,

    // RING STATE
    input  logic             i_enable,
    input  logic [IDX_W-1:0] i_prod_idx,
    output logic [IDX_W-1:0] o_launch_idx, // next entry to hand over

    // LAUNCH
    output logic        o_launch_valid,
    input  logic        i_launch_ready,
    output jsd_launch_t o_launch
);

  localparam int unsigned DIV_STEPS = NSC_W;
  localparam int unsigned REM_W = REUSE_W + 1;
  localparam logic [ADDR_W:0] ADDR_TOP = {1'b1, {ADDR_W{1'b0}}};
  // The stream build ignores the three addresses.
`ifdef JSD_STREAM
  localparam logic CHECK_ADDR = 1'b0;
`else
  localparam logic CHECK_ADDR = 1'b1;
`endif

  typedef enum logic [2:0] {
    L_IDLE,
    L_FETCH,
    L_DIVIDE,
    L_PART,
    L_SIZE,
    L_END,
    L_HOLD
  } launch_state_e;

  typedef enum logic [0:0] {
    W_IDLE,
    W_DATA
  } window_state_e;

  // RAM
  logic                       ram_en;
  logic                       ram_we;
  logic          [ JOB_W-1:0] ram_addr;
  logic          [DESC_W-1:0] ram_wdata;
  logic          [DESC_W-1:0] ram_rdata;

  launch_state_e              state_r;
  launch_state_e              state_nxt;
  window_state_e              win_state_r;
  window_state_e              win_state_nxt;
  logic                       launcher_read;
  logic                       window_read;
  logic                       window_write;
  logic          [ IDX_W-1:0] check_idx_r;  // entry the launcher works on
  logic          [ IDX_W-1:0] launch_idx_r;

  assign launcher_read = state_r == L_IDLE && i_enable && check_idx_r != i_prod_idx
      && win_state_r == W_IDLE;
  assign window_read = win_state_r == W_IDLE && i_win_req && !launcher_read;
  // A write lands only while its access is still on the bus. The reset input
  // drops PSEL a cycle before this unit's reset copy follows, and the access
  // left then must write nothing.
  assign window_write = win_state_r == W_DATA && i_win_req && i_win_write;

  // Word writes merge into the stored entry, because the macro has no write mask.
  always_comb begin
    ram_wdata = ram_rdata;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      if (i_win_strb[b]) begin
        ram_wdata[{i_win_word, 5'd0}+8'(8*b)+:8] = i_win_wdata[8*b+:8];
      end
    end
  end

  assign ram_en   = i_rst_n && (launcher_read || window_read || window_write);
  assign ram_we   = window_write;
  assign ram_addr = launcher_read ? check_idx_r[JOB_W-1:0] : i_win_entry;

  jsd_ram_1p #(
      .DEPTH(RING_DEPTH),
      .WIDTH(DESC_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // WINDOW
  always_comb begin
    win_state_nxt = win_state_r;
    if (window_read) begin
      win_state_nxt = W_DATA;
    end else if (win_state_r == W_DATA) begin
      win_state_nxt = W_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_state_r <= W_IDLE;
    end else begin
      win_state_r <= win_state_nxt;
    end
  end

  assign o_win_done  = win_state_r == W_DATA;
  assign o_win_rdata = ram_rdata[{i_win_word, 5'd0}+:APB_DATA_W];

  // DESCRIPTOR CAPTURE
  jsd_desc_t desc_r;
  jsd_desc_t desc_in;
  logic      fetch_data_r;

  assign desc_in = jsd_desc_t'(ram_rdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_data_r <= 1'b0;
    end else begin
      fetch_data_r <= launcher_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_data_r) begin
      desc_r <= desc_in;
    end
  end

  // FIELD CHECKS
  logic field_bad;
  logic qam_bad;
  logic budget_bad;
  logic reserved_bad;
  logic align_bad;

  always_comb begin
    qam_bad = 1'b0;
    for (int s = 0; s < NT_MAX; s++) begin
      if (s < 32'(desc_r.nt)) begin
        qam_bad |= desc_r.qam[4*s+:4] == 4'd0 || desc_r.qam[4*s+:4] > 4'd6;
      end else begin
        qam_bad |= desc_r.qam[4*s+:4] != 4'd0;
      end
    end
  end

  assign budget_bad   = desc_r.budget != BUDGET_UNBOUNDED
      && (desc_r.budget < 16'(desc_r.nt) || desc_r.budget > 16'(BUDGET_LIMIT));
  assign reserved_bad = |{desc_r.rsvd0a, desc_r.rsvd0b, desc_r.rsvd0c, desc_r.rsvd2, desc_r.rsvd7};
  assign align_bad = CHECK_ADDR && |{desc_r.h_addr_lo[3:0], desc_r.y_addr_lo[3:0], desc_r.o_addr_lo[3:0]};
  assign field_bad    = desc_r.nt == '0 || desc_r.nt > 4'(NT_MAX) || desc_r.nr < desc_r.nt
      || desc_r.nr > 4'(NR_MAX) || qam_bad || budget_bad || desc_r.clip == '0
      || desc_r.nsc == '0 || desc_r.reuse == '0 || reserved_bad || align_bad;

  // GROUP COUNT
  // Restoring division one quotient bit per cycle, since a launch is rare.
  logic [            NSC_W-1:0] quot_r;
  logic [            REM_W-1:0] rem_r;
  logic [            REM_W-1:0] rem_shift;
  logic [$clog2(DIV_STEPS)-1:0] step_r;

  assign rem_shift = {rem_r[REM_W-2:0], quot_r[NSC_W-1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quot_r <= '0;
      rem_r  <= '0;
      step_r <= '0;
    end else if (state_r == L_FETCH) begin
      quot_r <= desc_in.nsc;
      rem_r  <= '0;
      step_r <= '0;
    end else if (state_r == L_DIVIDE) begin
      step_r <= step_r + 1'b1;
      if (rem_shift >= REM_W'(desc_r.reuse)) begin
        rem_r  <= rem_shift - REM_W'(desc_r.reuse);
        quot_r <= {quot_r[NSC_W-2:0], 1'b1};
      end else begin
        rem_r  <= rem_shift;
        quot_r <= {quot_r[NSC_W-2:0], 1'b0};
      end
    end
  end

  // REGION SIZES
  localparam int unsigned BYTES_W = 26;

  logic [        7:0] llr_bytes;  // output record bytes in LLR mode
  logic [        5:0] hard_bytes;
  logic [        7:0] out_rec_bytes;
  logic [        4:0] y_rec_words;
  logic [        7:0] mat_words;
  logic [        7:0] out_rec_bytes_r;
  logic [        4:0] y_rec_words_r;
  logic [        7:0] mat_words_r;
  logic [BYTES_W-1:0] h_bytes_r;
  logic [BYTES_W-1:0] y_bytes_r;
  logic [BYTES_W-1:0] out_bytes_r;

  always_comb begin
    llr_bytes = '0;
    for (int s = 0; s < NT_MAX; s++) begin
      if (s < 32'(desc_r.nt)) begin
        llr_bytes = llr_bytes + {3'd0, desc_r.qam[4*s+:4], 1'b0};
      end
    end
  end

  assign hard_bytes    = 6'd4 + {1'b0, {desc_r.nt + 4'd1, 1'b0} & 5'h1C};
  assign out_rec_bytes = desc_r.out_mode ? {2'd0, hard_bytes} : llr_bytes;
  assign y_rec_words   = {1'b0, desc_r.nr} + 5'(desc_r.sigma_mode);
  assign mat_words     = desc_r.nr * desc_r.nt;

  // The record sizes are taken while the division runs. Each region size is
  // formed from two nibble products and summed a cycle later, to keep a full
  // multiply out of one stage.
  always_ff @(posedge i_clk) begin
    if (state_r == L_DIVIDE) begin
      out_rec_bytes_r <= out_rec_bytes;
      y_rec_words_r   <= y_rec_words;
      mat_words_r     <= mat_words;
    end
  end

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned PART_W = NSC_W + NIBBLE_W;

  logic [PART_W-1:0] h_part_low_r;
  logic [PART_W-1:0] h_part_high_r;
  logic [       7:0] h_part_round_r;  // one more group when the division left a remainder
  logic [PART_W-1:0] y_part_low_r;
  logic [PART_W-1:0] y_part_high_r;
  logic [PART_W-1:0] out_part_low_r;
  logic [PART_W-1:0] out_part_high_r;

  always_ff @(posedge i_clk) begin
    if (state_r == L_PART) begin
      h_part_low_r <= PART_W'(quot_r) * PART_W'(mat_words_r[NIBBLE_W-1:0]);
      h_part_high_r <= PART_W'(quot_r) * PART_W'(mat_words_r[2*NIBBLE_W-1:NIBBLE_W]);
      h_part_round_r <= rem_r != '0 ? mat_words_r : '0;
      y_part_low_r <= PART_W'(desc_r.nsc) * PART_W'(y_rec_words_r[NIBBLE_W-1:0]);
      y_part_high_r <= y_rec_words_r[NIBBLE_W] ? PART_W'(desc_r.nsc) : '0;
      out_part_low_r <= PART_W'(desc_r.nsc) * PART_W'(out_rec_bytes_r[NIBBLE_W-1:0]);
      out_part_high_r <= PART_W'(desc_r.nsc) * PART_W'(out_rec_bytes_r[2*NIBBLE_W-1:NIBBLE_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == L_SIZE) begin
      h_bytes_r <= ((BYTES_W'(h_part_high_r) << NIBBLE_W) + BYTES_W'(h_part_low_r)
          + BYTES_W'(h_part_round_r)) << 2;
      y_bytes_r <= ((BYTES_W'(y_part_high_r) << NIBBLE_W) + BYTES_W'(y_part_low_r)) << 2;
      out_bytes_r <= (BYTES_W'(out_part_high_r) << NIBBLE_W) + BYTES_W'(out_part_low_r);
    end
  end

  // REGION ENDS
  logic [ADDR_W-1:0] h_addr;
  logic [ADDR_W-1:0] y_addr;
  logic [ADDR_W-1:0] out_addr;
  logic [  ADDR_W:0] h_end;
  logic [  ADDR_W:0] y_end;
  logic [  ADDR_W:0] out_end;
  logic              region_bad;
  logic              bad_r;

  assign h_addr = {desc_r.h_addr_hi, desc_r.h_addr_lo};
  assign y_addr = {desc_r.y_addr_hi, desc_r.y_addr_lo};
  assign out_addr = {desc_r.o_addr_hi, desc_r.o_addr_lo};
  assign h_end = {1'b0, h_addr} + (ADDR_W + 1)'(h_bytes_r);
  assign y_end = {1'b0, y_addr} + (ADDR_W + 1)'(y_bytes_r);
  assign out_end = {1'b0, out_addr} + (ADDR_W + 1)'(out_bytes_r);
  assign region_bad = CHECK_ADDR && (h_end > ADDR_TOP || y_end > ADDR_TOP || out_end > ADDR_TOP);

  always_ff @(posedge i_clk) begin
    if (state_r == L_END) begin
      bad_r <= field_bad || region_bad;
    end
  end

  // LAUNCH STATE
  logic launch_fire;
  logic out_load;

  assign launch_fire = o_launch_valid && i_launch_ready;
  assign out_load    = state_r == L_HOLD && (!o_launch_valid || launch_fire);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      L_IDLE:   if (launcher_read) state_nxt = L_FETCH;
      L_FETCH:  state_nxt = L_DIVIDE;
      L_DIVIDE: if (step_r == ($clog2(DIV_STEPS))'(DIV_STEPS - 1)) state_nxt = L_PART;
      L_PART:   state_nxt = L_SIZE;
      L_SIZE:   state_nxt = L_END;
      L_END:    state_nxt = L_HOLD;
      L_HOLD:   if (out_load) state_nxt = L_IDLE;
      default:  state_nxt = L_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= L_IDLE;
      check_idx_r  <= '0;
      launch_idx_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (out_load) begin
        check_idx_r <= check_idx_r + 1'b1;
      end
      if (launch_fire) begin
        launch_idx_r <= launch_idx_r + 1'b1;
      end
    end
  end

  assign o_launch_idx = launch_idx_r;

  // LAUNCH RECORD
  jsd_launch_t launch_nxt;
  logic        launch_valid_r;
  jsd_launch_t launch_r;

  always_comb begin
    launch_nxt           = '0;
    launch_nxt.job       = check_idx_r[JOB_W-1:0];
    launch_nxt.bad       = bad_r;
    launch_nxt.params.nt = desc_r.nt;
    launch_nxt.params.nr = desc_r.nr;
    for (int s = 0; s < NT_MAX; s++) begin
      launch_nxt.params.qam[s] = desc_r.qam[4*s+:QAM_W];
    end
    launch_nxt.params.out_hard     = desc_r.out_mode;
    launch_nxt.params.sigma_per_sc = desc_r.sigma_mode;
    launch_nxt.params.irq          = desc_r.irq;
    launch_nxt.params.clip         = desc_r.clip;
    launch_nxt.params.llr_shift    = desc_r.llr_shift;
    launch_nxt.params.unbounded    = desc_r.budget == BUDGET_UNBOUNDED;
    launch_nxt.params.budget       = desc_r.budget[BUDGET_W-1:0];
    launch_nxt.params.lookahead    = desc_r.lookahead;
    launch_nxt.params.sigma2inv    = desc_r.sigma2inv;
    launch_nxt.params.nsc          = desc_r.nsc;
    launch_nxt.params.reuse        = desc_r.reuse;
    launch_nxt.h_addr              = h_addr;
    launch_nxt.y_addr              = y_addr;
    launch_nxt.o_addr              = out_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_valid_r <= 1'b0;
    end else if (out_load) begin
      launch_valid_r <= 1'b1;
    end else if (launch_fire) begin
      launch_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      launch_r <= launch_nxt;
    end
  end

  assign o_launch_valid = launch_valid_r && i_rst_n;
  assign o_launch       = launch_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_launch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_launch_valid && !i_launch_ready |=> o_launch_valid && $stable(
      o_launch
  ));

  a_launch_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_launch_valid |-> o_launch.job == launch_idx_r[JOB_W-1:0]);

  a_check_ahead_by_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_idx_r - launch_idx_r == IDX_W'(o_launch_valid));

  a_one_ram_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {launcher_read, window_read, window_write}
  ));

  a_unbounded_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_launch_valid && !o_launch.bad && !o_launch.params.unbounded
      |-> o_launch.params.budget <= BUDGET_W'(BUDGET_LIMIT));
`endif

endmodule
