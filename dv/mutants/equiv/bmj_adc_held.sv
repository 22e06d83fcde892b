// ============================================================================
// bmj_adc_held.sv
// ADC interface with its reset held high
// ============================================================================

module bmj_adc_if_held
  import bmj_pkg::*;
#(
    parameter int SAMPLES = 4
) (
    input  logic                                                clk,
    input  ch_cfg_t                                             cfg,
    input  logic    [NUM_ADC_LANES-1:0][SAMPLES-1:0][ADC_W-1:0] in_adc,
    input  side_t                                               in_side,
    output cpx_t    [      SAMPLES-1:0]                         out_x,
    output cpx_t    [      SAMPLES-1:0]                         out_y,
    output side_t                                               out_side
);

  bmj_adc_if #(
      .SAMPLES(SAMPLES)
  ) u_if (
      .clk     (clk),
      .rst_n   (1'b1),
      .cfg     (cfg),
      .in_adc  (in_adc),
      .in_side (in_side),
      .out_x   (out_x),
      .out_y   (out_y),
      .out_side(out_side)
  );

endmodule
