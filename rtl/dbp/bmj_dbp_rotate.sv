// ============================================================================
// bmj_dbp_rotate.sv
// Rotation of one sample pair by a table phase
// ============================================================================

module bmj_dbp_rotate
  import bmj_pkg::*;
  import bmj_dbp_pkg::*;
(
    input  logic               clk,
    input  logic [ANGLE_W-1:0] in_angle_s10,
    input  cpx_t               in_x_s11,
    input  cpx_t               in_y_s11,
    output cpx_t               out_x,
    output cpx_t               out_y
);

  localparam int QUARTER_W = ANGLE_W - 2;
  localparam int TABLE_W = 15;
  localparam int FRAC_W = 14;
  localparam int COEF_W = TABLE_W + 1;
  localparam int PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFTED_W = SUM_W - FRAC_W;
  localparam int POLS = 2;

  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (FRAC_W - 1);
  localparam logic signed [SUM_W-1:0] ROUND_HALF_NEG = ROUND_HALF + SUM_W'(1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MAX = SHIFTED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MIN = -SHIFTED_W'(1 << (SAMPLE_W - 1));

  // --------------------------------------------------------------------------
  // Stage 11: quarter-wave table
  // --------------------------------------------------------------------------
  logic        [TABLE_W-1:0] table_cos;
  logic        [TABLE_W-1:0] table_sin;
  logic signed [ COEF_W-1:0] cos_s11;
  logic signed [ COEF_W-1:0] sin_s11;
  logic        [        1:0] quadrant_s11;

  bmj_sincos_rom u_table (
      .in_address(in_angle_s10[QUARTER_W-1:0]),
      .out_cos   (table_cos),
      .out_sin   (table_sin)
  );

  always_ff @(posedge clk) begin
    cos_s11      <= $signed({1'b0, table_cos});
    sin_s11      <= $signed({1'b0, table_sin});
    quadrant_s11 <= in_angle_s10[ANGLE_W-1-:2];
  end

  // --------------------------------------------------------------------------
  // Stage 12: products of the first-quadrant rotation
  // --------------------------------------------------------------------------
  cpx_t                        sample_s11   [POLS];
  logic signed [PRODUCT_W-1:0] re_cos_s12   [POLS];
  logic signed [PRODUCT_W-1:0] im_sin_s12   [POLS];
  logic signed [PRODUCT_W-1:0] im_cos_s12   [POLS];
  logic signed [PRODUCT_W-1:0] re_sin_s12   [POLS];
  logic        [          1:0] quadrant_s12;

  assign sample_s11[0] = in_x_s11;
  assign sample_s11[1] = in_y_s11;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      re_cos_s12[pol] <= sample_s11[pol].re * cos_s11;
      im_sin_s12[pol] <= sample_s11[pol].im * sin_s11;
      im_cos_s12[pol] <= sample_s11[pol].im * cos_s11;
      re_sin_s12[pol] <= sample_s11[pol].re * sin_s11;
    end
    quadrant_s12 <= quadrant_s11;
  end

  // --------------------------------------------------------------------------
  // Stage 13: sums, quadrant and rounding
  // --------------------------------------------------------------------------
  // The quadrant multiplies by j**quadrant. A negated sum is rounded as
  // ~sum + 1 + ROUND_HALF, which keeps the stage at two adder levels.
  logic signed [SHIFTED_W-1:0] re_shifted_s13[POLS];
  logic signed [SHIFTED_W-1:0] im_shifted_s13[POLS];
  logic                        re_from_im;
  logic                        re_negate;
  logic                        im_negate;

  assign re_from_im = quadrant_s12[0];
  assign re_negate  = quadrant_s12[1] ^ quadrant_s12[0];
  assign im_negate  = quadrant_s12[1];

  function automatic logic signed [SHIFTED_W-1:0] round_shift(logic signed [SUM_W-1:0] value,
                                                              logic negate);
    logic signed [SUM_W-1:0] rounded;
    rounded = negate ? (~value + ROUND_HALF_NEG) : (value + ROUND_HALF);
    return SHIFTED_W'(rounded >>> FRAC_W);
  endfunction

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      logic signed [SUM_W-1:0] re_sum;
      logic signed [SUM_W-1:0] im_sum;
      re_sum = SUM_W'(re_cos_s12[pol]) - SUM_W'(im_sin_s12[pol]);
      im_sum = SUM_W'(im_cos_s12[pol]) + SUM_W'(re_sin_s12[pol]);
      re_shifted_s13[pol] <= round_shift(re_from_im ? im_sum : re_sum, re_negate);
      im_shifted_s13[pol] <= round_shift(re_from_im ? re_sum : im_sum, im_negate);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 14: saturation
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
    out_x.re <= saturate(re_shifted_s13[0]);
    out_x.im <= saturate(im_shifted_s13[0]);
    out_y.re <= saturate(re_shifted_s13[1]);
    out_y.im <= saturate(im_shifted_s13[1]);
  end

endmodule
