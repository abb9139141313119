// Metric-domain clip of a vector by radix-4 long division.
module jsd_qhy_clip
  import jsd_pkg::*;
#(
    parameter int unsigned TAG_W = 3
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic [   TAG_W-1:0] i_tag,
    input  logic [ SIGMA_W-1:0] i_sigma,
    input  logic [  CLIP_W-1:0] i_clip,
    input  logic [ SHIFT_W-1:0] i_llr_shift,
    input  logic [   EXP_W-1:0] i_exponent,
    output logic                o_valid,
    output logic [   TAG_W-1:0] o_tag,
    output logic [METRIC_W-1:0] o_clip_metric
);

  localparam int unsigned T_W = 7;  // llr_shift + 2E, up to 93
  localparam int unsigned T_LIMIT = 40;  // from here on the clip always saturates
  localparam int unsigned N_W = CLIP_W + T_LIMIT - 1;  // clip 2^t below the limit
  localparam int unsigned HIGH_W = N_W - METRIC_W;  // dividend bits above the quotient
  localparam int unsigned STEPS = METRIC_W / 2;  // two quotient bits per step
  localparam int unsigned PART_W = SIGMA_W + 2;  // 4 r + 3, below 4 sigma2inv
  localparam int unsigned STAGES = STEPS + 3;

  // VALID AND TAG PIPE
  logic [STAGES-1:0]            valid_r;
  logic [STAGES-1:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[STAGES-2:0], i_tag};
  end

  // S1 INPUTS
  logic [SIGMA_W-1:0] s1_sigma_r;
  logic [ CLIP_W-1:0] s1_clip_r;
  logic [    T_W-1:0] s1_t_r;

  always_ff @(posedge i_clk) begin
    s1_sigma_r <= i_sigma;
    s1_clip_r  <= i_clip;
    s1_t_r     <= T_W'(i_llr_shift) + T_W'({i_exponent, 1'b0});
  end

  // S2 DIVIDEND AND SATURATION
  // The quotient fits METRIC_W bits exactly when the dividend bits above
  // them are below sigma2inv. They then form the first remainder, and the
  // low METRIC_W bits are brought down two per step.
  typedef struct packed {
    logic [SIGMA_W-1:0]  rem;
    logic [METRIC_W-1:0] bits;    // dividend bits still to come, then quotient bits
    logic [SIGMA_W-1:0]  sigma;
    logic [PART_W-1:0]   sigma3;
    logic                sat;
  } step_t;

  logic  [   N_W-1:0] s2_dividend;
  logic  [HIGH_W-1:0] s2_high;
  step_t              step_r      [STEPS+1];

  assign s2_dividend = N_W'(s1_clip_r) << s1_t_r;
  assign s2_high     = s2_dividend[N_W-1:METRIC_W];

  always_ff @(posedge i_clk) begin
    step_r[0].rem <= SIGMA_W'(s2_high);
    step_r[0].bits <= s2_dividend[METRIC_W-1:0];
    step_r[0].sigma <= s1_sigma_r;
    step_r[0].sigma3 <= PART_W'(s1_sigma_r) + (PART_W'(s1_sigma_r) << 1);
    step_r[0].sat <= s1_sigma_r == '0 || s1_t_r >= T_W'(T_LIMIT) || s2_high >= HIGH_W'(s1_sigma_r);
  end

  // S3 TO S14 RADIX-4 STEPS
  // Each step is two steps of restoring division: the remainder stays below
  // sigma2inv, so 4 r plus two dividend bits is below 4 sigma2inv and the
  // quotient digit is the number of multiples of sigma2inv it holds.
  function automatic step_t divide_step(step_t step);
    step_t              next;
    logic  [PART_W-1:0] part;
    logic  [PART_W-1:0] sigma1;
    logic  [PART_W-1:0] sigma2;
    logic  [       1:0] digit;
    part   = {step.rem, step.bits[METRIC_W-1-:2]};
    sigma1 = PART_W'(step.sigma);
    sigma2 = PART_W'(step.sigma) << 1;
    next   = step;
    if (part >= step.sigma3) begin
      digit    = 2'd3;
      next.rem = SIGMA_W'(part - step.sigma3);
    end else if (part >= sigma2) begin
      digit    = 2'd2;
      next.rem = SIGMA_W'(part - sigma2);
    end else if (part >= sigma1) begin
      digit    = 2'd1;
      next.rem = SIGMA_W'(part - sigma1);
    end else begin
      digit    = 2'd0;
      next.rem = SIGMA_W'(part);
    end
    next.bits = {step.bits[METRIC_W-3:0], digit};
    return next;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < STEPS; k++) begin
      step_r[k+1] <= divide_step(step_r[k]);
    end
  end

  // S15 CEILING AND SATURATION
  logic                last_exact;
  logic [METRIC_W-1:0] metric_r;

  assign last_exact = step_r[STEPS].rem == '0;

  always_ff @(posedge i_clk) begin
    if (step_r[STEPS].sat || (!last_exact && step_r[STEPS].bits == METRIC_MAX)) begin
      metric_r <= METRIC_MAX;
    end else begin
      metric_r <= step_r[STEPS].bits + METRIC_W'(!last_exact);
    end
  end

  // The divisor is not needed after the last step.
  logic unused_divisor;
  assign unused_divisor = ^{step_r[STEPS].sigma, step_r[STEPS].sigma3};

  assign o_valid        = valid_r[STAGES-1];
  assign o_tag          = tag_r[STAGES-1];
  assign o_clip_metric  = metric_r;

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  // Unless the clip saturates, every remainder stays below sigma2inv.
  for (genvar k = 0; k <= STEPS; k++) begin : g_step_checks
    a_remainder_below_divisor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[k+1] && !step_r[k].sat |-> step_r[k].rem < step_r[k].sigma);
  end

endmodule
