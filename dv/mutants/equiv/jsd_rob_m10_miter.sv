// Miter of the reorder buffer against its M10 mutant, in the environment of the row proof.
module jsd_rob_m10_miter
  import jsd_pkg::*;
  import jsd_rob_pkg::*;
#(
  parameter int unsigned ENGINES     = 2,
  parameter int unsigned FIELD_SHIFT = 0   // 1 checks the flow: the masks miss the mutant's field
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic [RING_DEPTH-1:0]  i_killed,
  input logic                   i_alloc_valid,
  input jsd_robmeta_t           i_alloc,
  input logic [ENGINES-1:0]     i_res_valid,
  input jsd_res_t [ENGINES-1:0] i_res,
  input logic                   i_chunk_ready,
  input logic [ROW_W-1:0]       i_row_free  // the mutant's extra index on a row read
);

  localparam int unsigned SLOT_W = MAX_BEATS * ROW_W;

  // UNITS
  // The design runs inside the harness of the row proof, whose assertions
  // are taken as assumptions here.
  jsd_rob_formal #(
    .ENGINES (ENGINES)
  ) u_gold (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_killed      (i_killed),
    .i_alloc_valid (i_alloc_valid),
    .i_alloc       (i_alloc),
    .i_res_valid   (i_res_valid),
    .i_res         (i_res),
    .i_chunk_ready (i_chunk_ready)
  );

  logic                   mut_alloc_ready;
  logic [ROB_W-1:0]       mut_alloc_tag;
  logic [ENGINES-1:0]     mut_res_ready;
  logic                   mut_chunk_valid;
  jsd_chunk_t             mut_chunk;
  logic                   mut_rel_valid;
  logic [ROB_W-1:0]       mut_rel_tag;
  logic [JOB_W-1:0]       mut_rel_job;
  logic [NSC_W-1:0]       mut_rel_sc;

  jsd_rob_mutant u_mut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_killed      (i_killed),
    .i_alloc_valid (i_alloc_valid),
    .o_alloc_ready (mut_alloc_ready),
    .i_alloc       (i_alloc),
    .o_alloc_tag   (mut_alloc_tag),
    .i_res_valid   (i_res_valid),
    .o_res_ready   (mut_res_ready),
    .i_res         (i_res),
    .o_chunk_valid (mut_chunk_valid),
    .i_chunk_ready (i_chunk_ready),
    .o_chunk       (mut_chunk),
    .o_rel_valid   (mut_rel_valid),
    .o_rel_tag     (mut_rel_tag),
    .o_rel_job     (mut_rel_job),
    .o_rel_sc      (mut_rel_sc)
  );

  // SIGNALS OF BOTH UNITS
  // Driven after flattening, as in the row proof.
  jsd_rob_scale_meta_t gold_s3_meta;
  logic                gold_s6_hard;
  logic [ROW_W-1:0]    gold_s4_row;
  logic [ROW_W-1:0]    gold_s5_row;
  logic [ROW_W-1:0]    gold_s6_row;
  logic [ROW_W-1:0]    gold_row_data;
  logic [ROW_W-1:0]    gold_rd_data;
  logic [ROW_W-1:0]    mut_s4_row;
  logic [ROW_W-1:0]    mut_s5_row;
  logic [ROW_W-1:0]    mut_s6_row;
  logic [ROW_W-1:0]    mut_row_data;
  logic [ROW_W-1:0]    mut_rd_data;
  logic [SLOT_W-1:0]   gold_slot_rows_0;
  logic [SLOT_W-1:0]   gold_slot_rows_1;
  logic [SLOT_W-1:0]   gold_slot_rows_2;
  logic [SLOT_W-1:0]   gold_slot_rows_3;
  logic [SLOT_W-1:0]   mut_slot_rows_0;
  logic [SLOT_W-1:0]   mut_slot_rows_1;
  logic [SLOT_W-1:0]   mut_slot_rows_2;
  logic [SLOT_W-1:0]   mut_slot_rows_3;
  logic [3:0][SLOT_W-1:0] gold_slot_rows;
  logic [3:0][SLOT_W-1:0] mut_slot_rows;
  // RAM pins of each unit: parameter writes and reads, row writes and reads
  logic                  gold_prep_valid;
  logic [ROB_W-1:0]      gold_prep_tag;
  jsd_rob_scale_meta_t   gold_prep_scale;
  jsd_rob_out_meta_t     gold_prep_out;
  logic                  gold_scale_meta_rd_en;
  logic [ROB_W-1:0]      gold_scale_meta_rd_tag;
  logic                  gold_out_meta_rd_en;
  logic [ROB_W-1:0]      gold_out_meta_rd_tag;
  logic                  gold_wr_valid;
  logic [ROW_ADDR_W-1:0] gold_wr_addr;
  logic                  gold_rd_en;
  logic [ROW_ADDR_W-1:0] gold_rd_addr;
  logic                  mut_prep_valid;
  logic [ROB_W-1:0]      mut_prep_tag;
  jsd_rob_scale_meta_t   mut_prep_scale;
  jsd_rob_out_meta_t     mut_prep_out;
  logic                  mut_scale_meta_rd_en;
  logic [ROB_W-1:0]      mut_scale_meta_rd_tag;
  logic                  mut_out_meta_rd_en;
  logic [ROB_W-1:0]      mut_out_meta_rd_tag;
  logic                  mut_wr_valid;
  logic [ROW_ADDR_W-1:0] mut_wr_addr;
  logic                  mut_rd_en;
  logic [ROW_ADDR_W-1:0] mut_rd_addr;
  logic                gold_alloc_ready;
  logic [ROB_W-1:0]    gold_alloc_tag;
  logic [ENGINES-1:0]  gold_res_ready;
  logic                gold_chunk_valid;
  jsd_chunk_t          gold_chunk;
  logic                gold_rel_valid;
  logic [ROB_W-1:0]    gold_rel_tag;
  logic [JOB_W-1:0]    gold_rel_job;
  logic [NSC_W-1:0]    gold_rel_sc;

  assign gold_slot_rows = {gold_slot_rows_3, gold_slot_rows_2, gold_slot_rows_1, gold_slot_rows_0};
  assign mut_slot_rows  = {mut_slot_rows_3, mut_slot_rows_2, mut_slot_rows_1, mut_slot_rows_0};

  // Index field of a stored hard row, none for Nt of 8 or more
  function automatic logic [ROW_W-1:0] field(input logic hard, input logic [NT_W-1:0] nt);
    logic [ROW_W-1:0] mask;
    mask = '0;
    if (hard && nt < NT_W'(NT_MAX)) begin
      mask[HARD_INDEX_LSB+:INDEX_W] = '1;
      mask = mask << (INDEX_W * (nt + NT_W'(FIELD_SHIFT)));
    end
    return mask;
  endfunction

  // ROW READS OF THE MUTANT
  // Both units read their row RAMs as black boxes. The mutant reads the
  // design's row, except that row 0 of a hard entry may differ in the index
  // field at its Nt, which is where the mutant writes one slot more. Row 0
  // is read together with the parameters of its entry, which the row proof
  // shows to be those that wrote it.
  // The two RAMs start with one content, so the first read is the same.
  logic             started_r = 1'b0;
  logic [ROW_W-1:0] read_mask;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign read_mask   = started_r && u_gold.return_first
      ? field(u_gold.out_meta.out_hard, u_gold.out_meta.nt) : '0;
  assign mut_rd_data = (gold_rd_data & ~read_mask) | (i_row_free & read_mask);

  // FIELD OF EACH SCALING STAGE
  logic [NT_W-1:0]  nt4_r;
  logic [NT_W-1:0]  nt5_r;
  logic [NT_W-1:0]  nt6_r;
  logic [ROW_W-1:0] write_mask_r;

  always_ff @(posedge i_clk) begin
    nt4_r        <= gold_s3_meta.nt;
    nt5_r        <= nt4_r;
    nt6_r        <= nt5_r;
    write_mask_r <= field(gold_s6_hard, nt6_r);
  end

  // ASSERTIONS
  // Every other register of the two units is asserted equal by the script.
  a_m10_stage_rows :
  assert property (@(posedge i_clk) ((gold_s4_row ^ mut_s4_row) & ~field(1'b1, nt4_r)) == '0
                   && ((gold_s5_row ^ mut_s5_row) & ~field(1'b1, nt5_r)) == '0
                   && ((gold_s6_row ^ mut_s6_row) & ~field(1'b1, nt6_r)) == '0);

  a_m10_row_write :
  assert property (@(posedge i_clk) ((gold_row_data ^ mut_row_data) & ~write_mask_r) == '0);

  for (genvar k = 0; k < 4; k++) begin : g_slot
    logic [SLOT_W-1:0] mask;

    // Row 0 is the top row of the slot word.
    assign mask = {field(u_gold.u_rows.slot_hard[k], u_gold.u_rows.slot_nt[k]),
                   (SLOT_W - ROW_W)'(0)};

    a_m10_slot_rows :
    assert property (@(posedge i_clk) ((gold_slot_rows[k] ^ mut_slot_rows[k]) & ~mask) == '0);
  end

  // The mutant reads the design's parameter RAMs, which is sound because it
  // writes and reads them at the same pins.
  a_m10_ram_pins :
  assert property (@(posedge i_clk)
                   mut_prep_valid == gold_prep_valid && mut_prep_tag == gold_prep_tag
                   && mut_prep_scale == gold_prep_scale && mut_prep_out == gold_prep_out
                   && mut_scale_meta_rd_en == gold_scale_meta_rd_en
                   && mut_scale_meta_rd_tag == gold_scale_meta_rd_tag
                   && mut_out_meta_rd_en == gold_out_meta_rd_en
                   && mut_out_meta_rd_tag == gold_out_meta_rd_tag
                   && mut_wr_valid == gold_wr_valid && mut_wr_addr == gold_wr_addr
                   && mut_rd_en == gold_rd_en && mut_rd_addr == gold_rd_addr);

  a_m10_outputs :
  assert property (@(posedge i_clk)
                   (mut_alloc_ready == gold_alloc_ready && mut_alloc_tag == gold_alloc_tag
                       && mut_res_ready == gold_res_ready && mut_chunk_valid == gold_chunk_valid
                       && mut_chunk == gold_chunk && mut_rel_valid == gold_rel_valid
                       && mut_rel_tag == gold_rel_tag && mut_rel_job == gold_rel_job
                       && mut_rel_sc == gold_rel_sc));

endmodule
