// ============================================================================
// bmj_adc_if_chk.sv
// Assertions on the ADC lane interface
// ============================================================================

module bmj_adc_if_chk
  import bmj_pkg::*;
#(
    parameter int GAIN_W = 18,
    parameter int COEF_W = 16,
    parameter int DC_W   = ADC_W + 16
) (
    input logic                                        clk,
    input logic                                        rst_n,
    // Only the loop enables of the configuration are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ch_cfg_t                                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input side_t                                       in_side,
    input side_t                                       out_side,
    input logic        [              1:0][GAIN_W-1:0] loop_pol_gain,
    input logic signed [              1:0][COEF_W-1:0] loop_pol_rho,
    input logic        [              1:0][COEF_W-1:0] loop_pol_beta,
    input logic signed [NUM_ADC_LANES-1:0][  DC_W-1:0] dc_lane_level
);

  // The clock count is reset with the unit, so every property below looks
  // only at clocks after the reset ended
  // Longest path from an input word to a loop state update
  localparam int UPDATE_DEPTH = 24;

  // --------------------------------------------------------------------------
  // History since reset
  // --------------------------------------------------------------------------
  logic        [UPDATE_DEPTH-1:0] valid_history_q;
  int unsigned                    cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history_q <= '0;
      cycles_q        <= 0;
    end else begin
      valid_history_q <= {valid_history_q[UPDATE_DEPTH-2:0], in_side.valid};
      if (cycles_q < UPDATE_DEPTH) cycles_q <= cycles_q + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Fixed latency of the sideband
  // --------------------------------------------------------------------------
  side_latency :
  assert property (@(posedge clk) (cycles_q >= LAT_ADC_IF) |-> (out_side == $past(
      in_side, LAT_ADC_IF
  )))
  else $error("ADC interface sideband is not its input delayed by LAT_ADC_IF");

  // --------------------------------------------------------------------------
  // Loops hold while disabled
  // --------------------------------------------------------------------------
  dc_hold :
  assert property (@(posedge clk) (cycles_q >= 1 && $past(!cfg.dc_en)) |-> $stable(dc_lane_level))
  else $error("DC level moved with the DC loop disabled");

  gain_hold :
  assert property (@(posedge clk) (cycles_q >= 2 && $past(
      !cfg.gain_en
  ) && $past(
      !cfg.gain_en, 2
  )) |-> $stable(
      loop_pol_gain
  ))
  else $error("gain moved with the gain loop disabled");

  iq_hold :
  assert property (@(posedge clk) (cycles_q >= 2 && $past(
      !cfg.iq_en
  ) && $past(
      !cfg.iq_en, 2
  )) |-> ($stable(
      loop_pol_rho
  ) && $stable(
      loop_pol_beta
  )))
  else $error("I/Q correction moved with the I/Q loop disabled");

  // --------------------------------------------------------------------------
  // Loops hold across rejected words
  // --------------------------------------------------------------------------
  rejected_hold :
  assert property (@(posedge clk) (cycles_q >= UPDATE_DEPTH && valid_history_q == '0) |-> ($stable(
      dc_lane_level
  ) && $stable(
      loop_pol_gain
  ) && $stable(
      loop_pol_rho
  ) && $stable(
      loop_pol_beta
  )))
  else $error("a loop state moved with no accepted word in flight");

endmodule

bind bmj_adc_if bmj_adc_if_chk u_adc_if_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .in_side      (in_side),
    .out_side     (out_side),
    .loop_pol_gain(loop_pol_gain),
    .loop_pol_rho (loop_pol_rho),
    .loop_pol_beta(loop_pol_beta),
    .dc_lane_level(dc_lane_level)
);
