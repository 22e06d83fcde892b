// ============================================================================
// bmj_bps_dist.sv
// Distances of one symbol at every test phase
// ============================================================================

module bmj_bps_dist
  import bmj_pkg::*;
  import bmj_foe_tables_pkg::*;
#(
    parameter int TEST_PHASES = 32,
    parameter int DIST_W      = 17
) (
    input  logic              clk,
    input  cpx_t              in_symbol,
    // One clock behind the symbol
    input  mod_e              in_modulation,
    input  logic              in_valid,
    output logic [DIST_W-1:0] out_dist     [TEST_PHASES]
);

  // Test phase t is (t - 16) * pi/64, so index 16 is zero and index 0 is -pi/4
  localparam int HALF = TEST_PHASES / 2;
  localparam int TABLE_STEP = (1 << SIN_INDEX_BITS) / TEST_PHASES;
  localparam int FRAC_W = SIN_SCALE_LOG2;
  localparam int COEF_W = 16;
  localparam int PROD_W = SAMPLE_W + COEF_W;
  localparam int TERM_W = SAMPLE_W + 1;
  localparam int ROT_W = TERM_W + 1;
  localparam int MAG_W = ROT_W - 1;
  localparam int ERR_W = MAG_W + 1;
  localparam int ERR_SHIFT = 4;
  localparam int ERR_Q_W = 8;
  localparam int SQ_W = 2 * ERR_Q_W;

  // Constellation levels at the symbol scale
  localparam logic [MAG_W-1:0] QPSK_LEVEL = MAG_W'(2896);
  localparam logic [MAG_W-1:0] QAM_INNER = MAG_W'(1295);
  localparam logic [MAG_W-1:0] QAM_OUTER = MAG_W'(3886);
  localparam logic [MAG_W-1:0] QAM_BORDER = MAG_W'(2591);
  localparam logic [ERR_W-2:0] ERR_Q_LIMIT = (ERR_W - 1)'((1 << ERR_Q_W) - 1);

  function automatic logic signed [COEF_W-1:0] test_cos(int m);
    return COEF_W'(SIN_QUARTER[(1<<SIN_INDEX_BITS)-TABLE_STEP*m]);
  endfunction

  function automatic logic signed [COEF_W-1:0] test_sin(int m);
    return COEF_W'(SIN_QUARTER[TABLE_STEP*m]);
  endfunction

  // --------------------------------------------------------------------------
  // Control beside the data
  // --------------------------------------------------------------------------
  mod_e [3:2] modulation_q;
  logic [6:2] valid_q;

  always_ff @(posedge clk) begin
    modulation_q <= {modulation_q[2], in_modulation};
    valid_q      <= {valid_q[5:2], in_valid};
  end

  // --------------------------------------------------------------------------
  // Test rotation products
  // --------------------------------------------------------------------------
  // Phases +m and -m share the four products of cos(m*pi/64) and sin(m*pi/64)
  logic signed [TERM_W-1:0] re_cos_s1 [HALF];
  logic signed [TERM_W-1:0] im_sin_s1 [HALF];
  logic signed [TERM_W-1:0] im_cos_s1 [HALF];
  logic signed [TERM_W-1:0] re_sin_s1 [HALF];
  cpx_t                     symbol_s1;

  always_ff @(posedge clk) begin
    symbol_s1 <= in_symbol;
    for (int m = 1; m < HALF; m++) begin
      re_cos_s1[m] <= TERM_W'((PROD_W'(in_symbol.re) * PROD_W'(test_cos(m))) >>> FRAC_W);
      im_sin_s1[m] <= TERM_W'((PROD_W'(in_symbol.im) * PROD_W'(test_sin(m))) >>> FRAC_W);
      im_cos_s1[m] <= TERM_W'((PROD_W'(in_symbol.im) * PROD_W'(test_cos(m))) >>> FRAC_W);
      re_sin_s1[m] <= TERM_W'((PROD_W'(in_symbol.re) * PROD_W'(test_sin(m))) >>> FRAC_W);
    end
    re_cos_s1[0] <= TERM_W'((PROD_W'(in_symbol.re) * PROD_W'(test_cos(HALF))) >>> FRAC_W);
    im_cos_s1[0] <= TERM_W'((PROD_W'(in_symbol.im) * PROD_W'(test_cos(HALF))) >>> FRAC_W);
    im_sin_s1[0] <= '0;
    re_sin_s1[0] <= '0;
  end

  // --------------------------------------------------------------------------
  // Rotated symbols
  // --------------------------------------------------------------------------
  logic signed [ROT_W-1:0] rot_re_s2[TEST_PHASES];
  logic signed [ROT_W-1:0] rot_im_s2[TEST_PHASES];

  always_ff @(posedge clk) begin
    rot_re_s2[HALF] <= ROT_W'(symbol_s1.re);
    rot_im_s2[HALF] <= ROT_W'(symbol_s1.im);
    for (int m = 1; m < HALF; m++) begin
      rot_re_s2[HALF+m] <= ROT_W'(re_cos_s1[m]) + ROT_W'(im_sin_s1[m]);
      rot_im_s2[HALF+m] <= ROT_W'(im_cos_s1[m]) - ROT_W'(re_sin_s1[m]);
      rot_re_s2[HALF-m] <= ROT_W'(re_cos_s1[m]) - ROT_W'(im_sin_s1[m]);
      rot_im_s2[HALF-m] <= ROT_W'(im_cos_s1[m]) + ROT_W'(re_sin_s1[m]);
    end
    rot_re_s2[0] <= ROT_W'(re_cos_s1[0]) - ROT_W'(im_cos_s1[0]);
    rot_im_s2[0] <= ROT_W'(im_cos_s1[0]) + ROT_W'(re_cos_s1[0]);
  end

  // --------------------------------------------------------------------------
  // Error to the nearest level, per component
  // --------------------------------------------------------------------------
  function automatic logic signed [ERR_W-1:0] level_error(logic [MAG_W-1:0] magnitude,
                                                          mod_e modulation);
    if (modulation == MOD_QPSK) begin
      return ERR_W'(magnitude) - ERR_W'(QPSK_LEVEL);
    end else if (magnitude < QAM_BORDER) begin
      return ERR_W'(magnitude) - ERR_W'(QAM_INNER);
    end
    return ERR_W'(magnitude) - ERR_W'(QAM_OUTER);
  endfunction

  function automatic logic [ERR_Q_W-1:0] quantize(logic signed [ERR_W-1:0] error);
    logic [ERR_W-2:0] magnitude;
    magnitude = (error < 0) ? (ERR_W - 1)'(-error) : (ERR_W - 1)'(error);
    magnitude = magnitude >> ERR_SHIFT;
    if (magnitude > ERR_Q_LIMIT) begin
      return ERR_Q_W'(ERR_Q_LIMIT);
    end
    return ERR_Q_W'(magnitude);
  endfunction

  logic        [  MAG_W-1:0] mag_re_s3  [TEST_PHASES];
  logic        [  MAG_W-1:0] mag_im_s3  [TEST_PHASES];
  logic signed [  ERR_W-1:0] err_re_s4  [TEST_PHASES];
  logic signed [  ERR_W-1:0] err_im_s4  [TEST_PHASES];
  logic        [ERR_Q_W-1:0] err_q_re_s5[TEST_PHASES];
  logic        [ERR_Q_W-1:0] err_q_im_s5[TEST_PHASES];
  logic        [   SQ_W-1:0] sq_re_s6   [TEST_PHASES];
  logic        [   SQ_W-1:0] sq_im_s6   [TEST_PHASES];

  always_ff @(posedge clk) begin
    for (int t = 0; t < TEST_PHASES; t++) begin
      mag_re_s3[t] <= (rot_re_s2[t] < 0) ? MAG_W'(-rot_re_s2[t]) : MAG_W'(rot_re_s2[t]);
      mag_im_s3[t] <= (rot_im_s2[t] < 0) ? MAG_W'(-rot_im_s2[t]) : MAG_W'(rot_im_s2[t]);

      err_re_s4[t] <= level_error(mag_re_s3[t], modulation_q[3]);
      err_im_s4[t] <= level_error(mag_im_s3[t], modulation_q[3]);

      err_q_re_s5[t] <= quantize(err_re_s4[t]);
      err_q_im_s5[t] <= quantize(err_im_s4[t]);

      sq_re_s6[t] <= err_q_re_s5[t] * err_q_re_s5[t];
      sq_im_s6[t] <= err_q_im_s5[t] * err_q_im_s5[t];

      out_dist[t] <= valid_q[6] ? DIST_W'(sq_re_s6[t]) + DIST_W'(sq_im_s6[t]) : '0;
    end
  end

endmodule
