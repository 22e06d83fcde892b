// ============================================================================
// bmj_foe_rotate.sv
// Symbol rotation by a cosine and sine pair
// ============================================================================

// out = in * (cos - j*sin), coefficients scaled by 2**14, three stages.
module bmj_foe_rotate
  import bmj_pkg::*;
#(
    parameter int COEF_W = 16
) (
    input  logic                     clk,
    input  cpx_t                     in_symbol,
    input  logic signed [COEF_W-1:0] in_cos,
    input  logic signed [COEF_W-1:0] in_sin,
    output cpx_t                     out_symbol
);

  localparam int FRAC_W = 14;
  localparam int PROD_W = SAMPLE_W + COEF_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int SHIFTED_W = SUM_W - FRAC_W;

  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (FRAC_W - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MAX = SHIFTED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MIN = -SHIFTED_W'(1 << (SAMPLE_W - 1));

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  logic signed [PROD_W-1:0] re_cos_s1;
  logic signed [PROD_W-1:0] im_sin_s1;
  logic signed [PROD_W-1:0] im_cos_s1;
  logic signed [PROD_W-1:0] re_sin_s1;

  always_ff @(posedge clk) begin
    re_cos_s1 <= in_symbol.re * in_cos;
    im_sin_s1 <= in_symbol.im * in_sin;
    im_cos_s1 <= in_symbol.im * in_cos;
    re_sin_s1 <= in_symbol.re * in_sin;
  end

  // --------------------------------------------------------------------------
  // Sums and rounding
  // --------------------------------------------------------------------------
  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;
  logic signed [SHIFTED_W-1:0] re_shifted_s2;
  logic signed [SHIFTED_W-1:0] im_shifted_s2;

  assign re_sum = SUM_W'(re_cos_s1) + SUM_W'(im_sin_s1) + ROUND_HALF;
  assign im_sum = SUM_W'(im_cos_s1) - SUM_W'(re_sin_s1) + ROUND_HALF;

  always_ff @(posedge clk) begin
    re_shifted_s2 <= SHIFTED_W'(re_sum >>> FRAC_W);
    im_shifted_s2 <= SHIFTED_W'(im_sum >>> FRAC_W);
  end

  // --------------------------------------------------------------------------
  // Saturation
  // --------------------------------------------------------------------------
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [SHIFTED_W-1:0] value);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end else if (value < SAMPLE_MIN) begin
      return SAMPLE_W'(SAMPLE_MIN);
    end
    return SAMPLE_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    out_symbol.re <= saturate(re_shifted_s2);
    out_symbol.im <= saturate(im_shifted_s2);
  end

endmodule
