// ============================================================================
// bmj_adc_if.sv
// ADC lane interface with deskew and correction loops
// ============================================================================

module bmj_adc_if
  import bmj_pkg::*;
#(
    parameter int SAMPLES = LANES
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Only the ADC fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ch_cfg_t                                             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [NUM_ADC_LANES-1:0][SAMPLES-1:0][ADC_W-1:0] in_adc,
    input  side_t                                               in_side,
    output cpx_t    [      SAMPLES-1:0]                         out_x,
    output cpx_t    [      SAMPLES-1:0]                         out_y,
    output side_t                                               out_side
);

  localparam int POLS = 2;
  localparam int DC_OUT_W = ADC_W + 6;
  localparam int DC_W = ADC_W + 16;
  localparam int GAIN_W = 18;
  localparam int COEF_W = 16;
  localparam int SIDE_W = $bits(side_t);

  // --------------------------------------------------------------------------
  // Input register and valid marks
  // --------------------------------------------------------------------------
  logic [NUM_ADC_LANES-1:0][SAMPLES-1:0][ADC_W-1:0] adc_samples_s0;
  logic                                             valid_s0;
  logic                                             valid_prev_s0;
  logic                                             clean_s0;
  logic                                             reset_mark_q;
  logic                                             accept_s0;
  logic                                             deskew_valid_s0;

  always_ff @(posedge clk) begin
    adc_samples_s0 <= in_adc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0      <= 1'b0;
      valid_prev_s0 <= 1'b0;
    end else begin
      valid_s0      <= in_side.valid;
      valid_prev_s0 <= valid_s0;
    end
  end

  // A deskewed word also holds samples of the word before it
  assign clean_s0 = valid_s0 && valid_prev_s0;

  // Set by the reset and cleared at the first clock edge after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_mark_q <= 1'b1;
    end else begin
      reset_mark_q <= 1'b0;
    end
  end

  // A reset that asserts just after a word was taken clears valid_s0 before
  // the deskew marks load it, so a copy without reset keeps that word's mark
  // for the later words that a long skew reads. A word taken at the only edge
  // between two resets is the one it misses.
  always_ff @(posedge clk) begin
    accept_s0 <= in_side.valid && !reset_mark_q;
  end

  assign deskew_valid_s0 = valid_s0 || accept_s0;

  // --------------------------------------------------------------------------
  // Per-lane deskew and DC removal
  // --------------------------------------------------------------------------
  // Samples of words that are not valid, and of every word taken in reset,
  // leave the deskew as zeros
  logic        [NUM_ADC_LANES-1:0][SAMPLES-1:0][   ADC_W-1:0] deskew_dc_samples_s2;
  logic signed [NUM_ADC_LANES-1:0][SAMPLES-1:0][DC_OUT_W-1:0] dc_pol_samples_s3;
  logic signed [NUM_ADC_LANES-1:0][   DC_W-1:0]               dc_lane_level;
  logic                                                       clean_s2;

  for (genvar lane = 0; lane < NUM_ADC_LANES; lane++) begin : g_lane
    bmj_adc_deskew #(
        .SAMPLES(SAMPLES)
    ) u_deskew (
        .clk        (clk),
        .cfg_deskew (cfg.deskew[lane]),
        .in_valid   (deskew_valid_s0),
        .in_samples (adc_samples_s0[lane]),
        .out_samples(deskew_dc_samples_s2[lane])
    );

    bmj_adc_dc #(
        .SAMPLES (SAMPLES),
        .DC_OUT_W(DC_OUT_W),
        .DC_W    (DC_W)
    ) u_dc (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg_dc_en   (cfg.dc_en),
        .cfg_dc_shift(cfg.dc_shift),
        .in_samples  (deskew_dc_samples_s2[lane]),
        .in_clean    (clean_s2),
        .out_samples (dc_pol_samples_s3[lane]),
        .out_level   (dc_lane_level[lane])
    );
  end

  bmj_delay_ctl #(
      .WIDTH (1),
      .STAGES(2)
  ) u_clean_s2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (clean_s0),
      .out_data(clean_s2)
  );

  // --------------------------------------------------------------------------
  // Per-polarization gain and I/Q correction, lanes 2p (I) and 2p+1 (Q)
  // --------------------------------------------------------------------------
  logic signed [POLS-1:0][SAMPLES-1:0][SAMPLE_W-1:0] pol_out_i_s9;
  logic signed [POLS-1:0][SAMPLES-1:0][SAMPLE_W-1:0] pol_out_q_s9;
  logic        [POLS-1:0][ GAIN_W-1:0]               loop_pol_gain;
  logic signed [POLS-1:0][ COEF_W-1:0]               loop_pol_rho;
  logic        [POLS-1:0][ COEF_W-1:0]               loop_pol_beta;
  logic                                              clean_s9;

  bmj_delay_ctl #(
      .WIDTH (1),
      .STAGES(7)
  ) u_clean_s9 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (clean_s2),
      .out_data(clean_s9)
  );

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    bmj_adc_pol #(
        .SAMPLES(SAMPLES),
        .IN_W   (DC_OUT_W),
        .GAIN_W(GAIN_W),
        .COEF_W(COEF_W)
    ) u_pol (
        .clk    (clk),
        .in_i   (dc_pol_samples_s3[2*pol]),
        .in_q   (dc_pol_samples_s3[2*pol+1]),
        .in_gain(loop_pol_gain[pol]),
        .in_rho (loop_pol_rho[pol]),
        .in_beta(loop_pol_beta[pol]),
        .out_i  (pol_out_i_s9[pol]),
        .out_q  (pol_out_q_s9[pol])
    );

    bmj_adc_pol_loop #(
        .SAMPLES(SAMPLES),
        .GAIN_W (GAIN_W),
        .COEF_W (COEF_W)
    ) u_loop (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_gain_en    (cfg.gain_en),
        .cfg_iq_en      (cfg.iq_en),
        .cfg_gain_shift (cfg.gain_shift),
        .cfg_iq_shift   (cfg.iq_shift),
        .cfg_gain_target(cfg.gain_target),
        .in_i           (pol_out_i_s9[pol]),
        .in_q           (pol_out_q_s9[pol]),
        .in_clean       (clean_s9),
        .out_gain       (loop_pol_gain[pol]),
        .out_rho        (loop_pol_rho[pol]),
        .out_beta       (loop_pol_beta[pol])
    );
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      out_x[j].re = pol_out_i_s9[0][j];
      out_x[j].im = pol_out_q_s9[0][j];
      out_y[j].re = pol_out_i_s9[1][j];
      out_y[j].im = pol_out_q_s9[1][j];
    end
  end

  bmj_delay_ctl #(
      .WIDTH (SIDE_W),
      .STAGES(LAT_ADC_IF)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_side),
      .out_data(out_side)
  );

endmodule
