// ============================================================================
// bmj_adc_pol.sv
// Gain and I/Q orthogonality correction, one polarization
// ============================================================================

module bmj_adc_pol
  import bmj_pkg::*;
#(
    parameter int SAMPLES = LANES,
    parameter int IN_W    = ADC_W + 6,
    parameter int GAIN_W = 18,
    parameter int COEF_W = 16
) (
    input  logic                                    clk,
    input  logic signed [SAMPLES-1:0][    IN_W-1:0] in_i,
    input  logic signed [SAMPLES-1:0][    IN_W-1:0] in_q,
    input  logic        [ GAIN_W-1:0]               in_gain,
    input  logic signed [ COEF_W-1:0]               in_rho,
    input  logic        [ COEF_W-1:0]               in_beta,
    output logic signed [SAMPLES-1:0][SAMPLE_W-1:0] out_i,
    output logic signed [SAMPLES-1:0][SAMPLE_W-1:0] out_q
);

  localparam int GAIN_FRAC = 14;
  localparam int COEF_FRAC = 14;
  localparam int GPROD_W = IN_W + GAIN_W + 1;
  localparam int RPROD_W = SAMPLE_W + COEF_W;
  localparam int QP_W = SAMPLE_W + 2;
  localparam int BPROD_W = QP_W + COEF_W + 1;
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;

  function automatic logic signed [SAMPLE_W-1:0] round_sat(input logic signed [47:0] value,
                                                           input int shift);
    logic signed [47:0] rounded;
    rounded = (value + (48'sd1 <<< (shift - 1))) >>> shift;
    if (rounded > 48'(SAMPLE_MAX)) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end else if (rounded < -48'(SAMPLE_MAX + 1)) begin
      return SAMPLE_W'(-(SAMPLE_MAX + 1));
    end
    return SAMPLE_W'(rounded);
  endfunction

  // --------------------------------------------------------------------------
  // Gain product and rounding
  // --------------------------------------------------------------------------
  logic signed [SAMPLES-1:0][ GPROD_W-1:0] gain_prod_i_s4;
  logic signed [SAMPLES-1:0][ GPROD_W-1:0] gain_prod_q_s4;
  logic signed [SAMPLES-1:0][SAMPLE_W-1:0] gain_i_s5;
  logic signed [SAMPLES-1:0][SAMPLE_W-1:0] gain_q_s5;

  always_ff @(posedge clk) begin
    for (int j = 0; j < SAMPLES; j++) begin
      gain_prod_i_s4[j] <= GPROD_W'($signed(in_i[j]) * $signed({1'b0, in_gain}));
      gain_prod_q_s4[j] <= GPROD_W'($signed(in_q[j]) * $signed({1'b0, in_gain}));
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < SAMPLES; j++) begin
      gain_i_s5[j] <= round_sat(48'($signed(gain_prod_i_s4[j])), GAIN_FRAC);
      gain_q_s5[j] <= round_sat(48'($signed(gain_prod_q_s4[j])), GAIN_FRAC);
    end
  end

  // --------------------------------------------------------------------------
  // Cross term, q' = q - rho * i
  // --------------------------------------------------------------------------
  logic signed [SAMPLES-1:0][ RPROD_W-1:0] rho_prod_s6;
  logic signed [SAMPLES-1:0][SAMPLE_W-1:0] gain_q_s6;
  logic signed [SAMPLES-1:0][    QP_W-1:0] ortho_q_s7;

  always_ff @(posedge clk) begin
    for (int j = 0; j < SAMPLES; j++) begin
      rho_prod_s6[j] <= RPROD_W'($signed(gain_i_s5[j]) * $signed(in_rho));
    end
    gain_q_s6 <= gain_q_s5;
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < SAMPLES; j++) begin
      ortho_q_s7[j] <= QP_W'($signed(gain_q_s6[j])) -
          QP_W'((RPROD_W'($signed(rho_prod_s6[j])) + RPROD_W'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC);
    end
  end

  // --------------------------------------------------------------------------
  // Quadrature scale, q_out = beta * q'
  // --------------------------------------------------------------------------
  logic signed [SAMPLES-1:0][BPROD_W-1:0] beta_prod_s8;

  always_ff @(posedge clk) begin
    for (int j = 0; j < SAMPLES; j++) begin
      beta_prod_s8[j] <= BPROD_W'($signed(ortho_q_s7[j]) * $signed({1'b0, in_beta}));
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < SAMPLES; j++) begin
      out_q[j] <= round_sat(48'($signed(beta_prod_s8[j])), COEF_FRAC);
    end
  end

  // --------------------------------------------------------------------------
  // In-phase delay
  // --------------------------------------------------------------------------
  bmj_delay #(
      .WIDTH (SAMPLES * SAMPLE_W),
      .STAGES(4)
  ) u_i_delay (
      .clk     (clk),
      .in_data (gain_i_s5),
      .out_data(out_i)
  );

endmodule
