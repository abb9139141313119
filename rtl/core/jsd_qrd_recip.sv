// Normalized reciprocal of a diagonal of R by seed table and one Newton step.
module jsd_qrd_recip
  import jsd_pkg::*;
  import jsd_qrd_pkg::*;
#(
    parameter  int TAG_WIDTH = 5,
    localparam int LATENCY   = 5
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic       [TAG_WIDTH-1:0] i_tag,
    input  logic                       i_final,
    input  logic       [      R_W-2:0] i_diag,   // non-negative diagonal
    output logic                       o_valid,
    output logic       [TAG_WIDTH-1:0] o_tag,
    output logic                       o_final,
    output jsd_recip_t                 o_recip
);

  localparam int NORM_BITS = R_W - 1;
  localparam int LZ_W = $clog2(NORM_BITS + 1);
  localparam int FRACTION = 32;
  localparam int ERR_W = 28;  // the table keeps the Newton error term below 2^25
  localparam int PROD_W = NORM_BITS + RECIP_MANT_W;
  localparam logic [RECIP_MANT_W-1:0] MANT_MIN = RECIP_MANT_W'(1) << (RECIP_MANT_W - 1);
  localparam logic [RECIP_MANT_W-1:0] MANT_MAX = '1;

  logic [  LATENCY-1:0] valid_r;
  logic [TAG_WIDTH-1:0] tag_r   [  LATENCY];
  logic [  LATENCY-1:0] final_r;
  logic [  LATENCY-1:0] zero_r;
  logic [     LZ_W-1:0] lz_r    [LATENCY-1];
  logic [     LZ_W-1:0] lz;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_tag;
    lz_r[0]  <= lz;
    for (int s = 1; s < LATENCY; s++) begin
      tag_r[s] <= tag_r[s-1];
    end
    for (int s = 1; s < LATENCY - 1; s++) begin
      lz_r[s] <= lz_r[s-1];
    end
    final_r <= {final_r[LATENCY-2:0], i_final};
    zero_r  <= {zero_r[LATENCY-2:0], i_diag == '0};
  end

  // NORMALIZE AND SEED
  logic [NORM_BITS-1:0] norm;
  logic [NORM_BITS-1:0] norm_r;
  logic [RECIP_MANT_W-1:0] seed;
  logic [RECIP_MANT_W-1:0] seed_r;
  logic [RECIP_MANT_W-1:0] seed_s2_r;

  always_comb begin
    lz = LZ_W'(NORM_BITS);
    for (int b = 0; b < NORM_BITS; b++) begin
      if (i_diag[b]) begin
        lz = LZ_W'(NORM_BITS - 1 - b);
      end
    end
  end

  assign norm = i_diag << lz;

  jsd_qrd_recip_table u_table (
      .i_index(norm[NORM_BITS-2-:6]),
      .o_seed (seed)
  );

  always_ff @(posedge i_clk) begin
    norm_r <= norm;
    seed_r <= seed;
  end

  // NEWTON ERROR TERM
  logic        [  PROD_W-1:0] product;
  logic signed [   ERR_W-1:0] err_r;
  logic signed [FRACTION+1:0] err_wide;

  assign product  = PROD_W'(norm_r) * PROD_W'(seed_r);
  assign err_wide = ((FRACTION + 2)'(1) <<< FRACTION) - $signed((FRACTION + 2)'(product));

  always_ff @(posedge i_clk) begin
    err_r     <= ERR_W'(err_wide);
    seed_s2_r <= seed_r;
  end

  // NEWTON CORRECTION
  // The product of the seed and the error term is taken in two halves of
  // the error term, and the halves are added in the next stage.
  localparam int HALF_W = ERR_W / 2;
  localparam int PART_W = RECIP_MANT_W + HALF_W + 2;

  logic signed [          PART_W-1:0] part_hi_r;
  logic signed [          PART_W-1:0] part_lo_r;
  logic        [    RECIP_MANT_W-1:0] seed_s3_r;
  logic signed [RECIP_MANT_W+ERR_W:0] correction;
  logic signed [    RECIP_MANT_W+1:0] correction_r;
  logic        [    RECIP_MANT_W-1:0] seed_s4_r;

  always_ff @(posedge i_clk) begin
    part_hi_r <= $signed({1'b0, seed_s2_r}) * $signed(err_r[ERR_W-1:HALF_W]);
    part_lo_r <= $signed({1'b0, seed_s2_r}) * $signed({1'b0, err_r[HALF_W-1:0]});
    seed_s3_r <= seed_s2_r;
  end

  assign correction = ((RECIP_MANT_W + ERR_W + 1)'(part_hi_r) <<< HALF_W)
      + (RECIP_MANT_W + ERR_W + 1)'(part_lo_r);

  always_ff @(posedge i_clk) begin
    correction_r <= (RECIP_MANT_W + 2)'(correction >>> FRACTION);
    seed_s4_r    <= seed_s3_r;
  end

  // NEWTON UPDATE
  // A zero diagonal is cleared in this stage, so that every output comes
  // straight from a register. The outputs are written into every tag of two
  // stores.
  logic signed [ RECIP_MANT_W+1:0] mant_wide;
  logic        [ RECIP_MANT_W-1:0] mant_r;
  logic        [RECIP_SHIFT_W-1:0] shift_r;

  assign mant_wide = $signed({2'b00, seed_s4_r}) + correction_r;

  always_ff @(posedge i_clk) begin
    if (zero_r[LATENCY-2]) begin
      mant_r <= '0;
    end else if (mant_wide > $signed({2'b00, MANT_MAX})) begin
      mant_r <= MANT_MAX;
    end else if (mant_wide < $signed({2'b00, MANT_MIN})) begin
      mant_r <= MANT_MIN;
    end else begin
      mant_r <= mant_wide[RECIP_MANT_W-1:0];
    end
    shift_r <= zero_r[LATENCY-2] ? '0 : RECIP_SHIFT_W'(FRACTION - int'(lz_r[LATENCY-2]));
  end

  // OUTPUT
  assign o_valid       = valid_r[LATENCY-1];
  assign o_tag         = tag_r[LATENCY-1];
  assign o_final       = final_r[LATENCY-1];
  assign o_recip.zero  = zero_r[LATENCY-1];
  assign o_recip.mant  = mant_r;
  assign o_recip.shift = shift_r;

  // ASSERTIONS
  a_error_term_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[0] && !zero_r[0] |-> err_wide == (FRACTION + 2)'(ERR_W'(err_wide)));

endmodule
