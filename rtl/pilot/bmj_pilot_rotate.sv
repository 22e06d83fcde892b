// ============================================================================
// bmj_pilot_rotate.sv
// Rotation of one symbol by its table angle
// ============================================================================

module bmj_pilot_rotate
  import bmj_pkg::*;
  import bmj_pilot_pkg::*;
(
    input  logic         clk,
    input  table_angle_t in_angle_s17,
    input  cpx_t         in_sym_s17,
    input  theta_t       in_phase_s17,
    output cpx_t         out_sym,
    output theta_t       out_phase
);

  localparam int QUARTER_W = TABLE_ANGLE_W - 2;
  localparam int TABLE_W = 15;
  localparam int FRAC_W = 14;
  localparam int COEF_W = TABLE_W + 1;
  localparam int PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFTED_W = SUM_W - FRAC_W;
  localparam int PHASE_STAGES = 4;

  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (FRAC_W - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MAX = SHIFTED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MIN = -SHIFTED_W'(1 << (SAMPLE_W - 1));

  // --------------------------------------------------------------------------
  // Stage 18: quarter-wave table and quadrant fold
  // --------------------------------------------------------------------------
  logic        [TABLE_W-1:0] table_cos;
  logic        [TABLE_W-1:0] table_sin;
  logic signed [ COEF_W-1:0] ct;
  logic signed [ COEF_W-1:0] st;
  logic signed [ COEF_W-1:0] cos_s18;
  logic signed [ COEF_W-1:0] sin_s18;
  cpx_t                      sym_s18;
  theta_t                    phase_s18;

  bmj_sincos_rom u_table (
      .in_address(in_angle_s17[QUARTER_W-1:0]),
      .out_cos   (table_cos),
      .out_sin   (table_sin)
  );

  assign ct = $signed({1'b0, table_cos});
  assign st = $signed({1'b0, table_sin});

  always_ff @(posedge clk) begin
    unique case (in_angle_s17[TABLE_ANGLE_W-1-:2])
      2'd0: begin
        cos_s18 <= ct;
        sin_s18 <= st;
      end
      2'd1: begin
        cos_s18 <= -st;
        sin_s18 <= ct;
      end
      2'd2: begin
        cos_s18 <= -ct;
        sin_s18 <= -st;
      end
      default: begin
        cos_s18 <= st;
        sin_s18 <= -ct;
      end
    endcase
    sym_s18   <= in_sym_s17;
    phase_s18 <= in_phase_s17 + theta_t'({in_angle_s17, 4'b0});
  end

  // --------------------------------------------------------------------------
  // Stage 19: products
  // --------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] re_cos_s19;
  logic signed [PRODUCT_W-1:0] im_sin_s19;
  logic signed [PRODUCT_W-1:0] im_cos_s19;
  logic signed [PRODUCT_W-1:0] re_sin_s19;

  always_ff @(posedge clk) begin
    re_cos_s19 <= sym_s18.re * cos_s18;
    im_sin_s19 <= sym_s18.im * sin_s18;
    im_cos_s19 <= sym_s18.im * cos_s18;
    re_sin_s19 <= sym_s18.re * sin_s18;
  end

  // --------------------------------------------------------------------------
  // Stage 20: sums and rounding
  // --------------------------------------------------------------------------
  logic signed [SHIFTED_W-1:0] re_s20;
  logic signed [SHIFTED_W-1:0] im_s20;

  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] re_sum;
    logic signed [SUM_W-1:0] im_sum;
    re_sum = SUM_W'(re_cos_s19) + SUM_W'(im_sin_s19) + ROUND_HALF;
    im_sum = SUM_W'(im_cos_s19) - SUM_W'(re_sin_s19) + ROUND_HALF;
    re_s20 <= SHIFTED_W'(re_sum >>> FRAC_W);
    im_s20 <= SHIFTED_W'(im_sum >>> FRAC_W);
  end

  // --------------------------------------------------------------------------
  // Stages 21 and 22: saturation and output register
  // --------------------------------------------------------------------------
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [SHIFTED_W-1:0] value);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end else if (value < SAMPLE_MIN) begin
      return SAMPLE_W'(SAMPLE_MIN);
    end
    return SAMPLE_W'(value);
  endfunction

  cpx_t sym_s21;

  always_ff @(posedge clk) begin
    sym_s21.re <= saturate(re_s20);
    sym_s21.im <= saturate(im_s20);
    out_sym    <= sym_s21;
  end

  bmj_delay #(
      .WIDTH (PHASE_W),
      .STAGES(PHASE_STAGES)
  ) u_phase_delay (
      .clk     (clk),
      .in_data (phase_s18),
      .out_data(out_phase)
  );

endmodule
