// Dense test of the clip conversion over every 1/sigma^2 value.
module jsd_qhy_clip_tb;
  import jsd_pkg::*;

  localparam int unsigned TAG_W = 3;
  localparam int unsigned PER_SIGMA = 4;  // clip and shift pairs per 1/sigma^2 value
  localparam longint unsigned MAX = (1 << METRIC_W) - 1;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                in_valid;
  logic [   TAG_W-1:0] in_tag;
  logic [ SIGMA_W-1:0] in_sigma;
  logic [  CLIP_W-1:0] in_clip;
  logic [ SHIFT_W-1:0] in_shift;
  logic [   EXP_W-1:0] in_exponent;
  logic                out_valid;
  logic [   TAG_W-1:0] out_tag;
  logic [METRIC_W-1:0] out_metric;

  always #1 clk = ~clk;

  jsd_qhy_clip #(
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (in_valid),
      .i_tag        (in_tag),
      .i_sigma      (in_sigma),
      .i_clip       (in_clip),
      .i_llr_shift  (in_shift),
      .i_exponent   (in_exponent),
      .o_valid      (out_valid),
      .o_tag        (out_tag),
      .o_clip_metric(out_metric)
  );

  // C = min(MAX, ceil(clip 2^t / sigma)), and MAX for sigma = 0.
  function automatic longint unsigned reference(int sigma, int clip, int t);
    longint unsigned scaled;
    longint unsigned quotient;
    if (sigma == 0 || t >= 48) return MAX;
    scaled   = longint'(clip) << t;
    quotient = (scaled + longint'(sigma) - 1) / longint'(sigma);
    return quotient > MAX ? MAX : quotient;
  endfunction

  longint unsigned expected[$];
  int              checked;
  int              errors;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("result with nothing expected");
        errors++;
      end else begin
        if (longint'(out_metric) != expected[0]) begin
          $error("got %0d, expected %0d", out_metric, expected[0]);
          errors++;
        end
        void'(expected.pop_front());
        checked++;
      end
    end
  end

  initial begin
    rst_n    = 1'b0;
    in_valid = 1'b0;
    checked  = 0;
    errors   = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int sigma = 0; sigma < (1 << SIGMA_W); sigma++) begin
      for (int n = 0; n < PER_SIGMA; n++) begin
        int clip;
        int t;
        clip = 1 + $urandom % 127;
        if (n == 0) begin
          // Near the saturation edge, where clip 2^t / sigma is close to 2^24.
          t = 24 + $clog2(sigma + 1) - $clog2(clip + 1) + $urandom % 3 - 1;
          t = t < 0 ? 0 : t;
        end else begin
          t = $urandom % 46;
        end
        if (t > 93) t = 93;
        @(negedge clk);
        in_valid    = 1'b1;
        in_tag      = TAG_W'(n);
        in_sigma    = SIGMA_W'(sigma);
        in_clip     = CLIP_W'(clip);
        in_exponent = EXP_W'(t > 63 ? (t - 63 + 1) / 2 : $urandom % (t / 2 + 1));
        in_shift    = SHIFT_W'(t - 2 * int'(in_exponent));
        expected.push_back(reference(sigma, clip, t));
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (40) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%0d results missing", expected.size());
    end else if (errors != 0) begin
      $error("%0d wrong results of %0d", errors, checked);
    end else begin
      $display("jsd_qhy_clip: %0d results checked", checked);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
