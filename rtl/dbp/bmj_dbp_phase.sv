// ============================================================================
// bmj_dbp_phase.sv
// Nonlinear phase of each sample, rounded for the table
// ============================================================================

// XI * d = 16 * XI * q - XI * floor(QBAR / 2**6) holds exactly, so the
// sample product and the word product run side by side and one subtraction
// forms the phase. Only the low TURN_W bits of XI * d reach the phase.
module bmj_dbp_phase
  import bmj_pkg::*;
  import bmj_dbp_pkg::*;
#(
    parameter int SAMPLES    = LANES,
    parameter int XI_SAMPLES = SAMPLES
) (
    input  logic                                              clk,
    input  logic        [           SAMPLES-1:0][    Q_W-1:0] in_q_s8,
    input  logic signed [            QBAR_W-1:0]              in_qbar_s7,
    input  dbp_xi_t                                           in_xi_s7,
    input  dbp_xi_t     [SAMPLES/XI_SAMPLES-1:0]              in_xi_s8,
    input  logic                                              in_en_s9,
    output logic        [           SAMPLES-1:0][ANGLE_W-1:0] out_angle_s10
);

  localparam int ROUND_SHIFT = TURN_W - ANGLE_W;

  localparam logic [TURN_W-1:0] ROUND_HALF = TURN_W'(1) << (ROUND_SHIFT - 1);

  // --------------------------------------------------------------------------
  // Stage 8: word product
  // --------------------------------------------------------------------------
  logic signed [QBAR_REF_W-1:0] qbar_ref;
  logic        [    TURN_W-1:0] xi_mean;
  logic        [    TURN_W-1:0] xi_mean_s8;

  assign qbar_ref = QBAR_REF_W'(in_qbar_s7 >>> QBAR_DROP);
  assign xi_mean  = in_xi_s7 * qbar_ref;

  always_ff @(posedge clk) begin
    xi_mean_s8 <= xi_mean;
  end

  // --------------------------------------------------------------------------
  // Stage 9: sample products, and the word term less the rounding half
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][XI_Q_W-1:0] xi_q_s9;
  logic [ TURN_W-1:0]             offset_s9;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      xi_q_s9[n] <= in_xi_s8[n/XI_SAMPLES] * $signed(in_q_s8[n]);
    end
    offset_s9 <= xi_mean_s8 - ROUND_HALF;
  end

  // --------------------------------------------------------------------------
  // Stage 10: phase, rounded half up to ANGLE_W bits, zero while disabled
  // --------------------------------------------------------------------------
  // A zero angle reads exactly one and zero from the table, so a disabled
  // word leaves the rotation bit for bit as it entered.
  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      // The bits below the angle only carry into it
      /* verilator lint_off UNUSEDSIGNAL */
      logic [TURN_W-1:0] turn;
      /* verilator lint_on UNUSEDSIGNAL */
      turn = {xi_q_s9[n], Q_SCALE'(0)} - offset_s9;
      out_angle_s10[n] <= in_en_s9 ? turn[TURN_W-1-:ANGLE_W] : '0;
    end
  end

endmodule
