// ============================================================================
// bmj_dbp_filter_seq.sv
// Backpropagation intensity filter against its mutated copy
// ============================================================================

module bmj_dbp_filter_seq
  import bmj_pkg::*;
  import bmj_dbp_pkg::*;
#(
    parameter int SAMPLES = LANES
) (
    input logic                    clk,
    input cpx_t     [ SAMPLES-1:0] in_x,
    input cpx_t     [ SAMPLES-1:0] in_y,
    input logic                    in_valid_s1,
    input dbp_tap_t [DBP_TAPS-1:0] in_taps_s4
);

  // --------------------------------------------------------------------------
  // Original and mutant
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][Q_W-1:0] gold_q;
  logic [SAMPLES-1:0]          gold_sat;
  logic [SAMPLES-1:0][Q_W-1:0] gate_q;
  logic [SAMPLES-1:0]          gate_sat;

  bmj_dbp_filter #(
      .SAMPLES(SAMPLES)
  ) u_gold (
      .clk        (clk),
      .in_x       (in_x),
      .in_y       (in_y),
      .in_valid_s1(in_valid_s1),
      .in_taps_s4 (in_taps_s4),
      .out_q_s8   (gold_q),
      .out_sat_s8 (gold_sat)
  );

  bmj_dbp_filter_mutant #(
      .SAMPLES(SAMPLES)
  ) u_gate (
      .clk        (clk),
      .in_x       (in_x),
      .in_y       (in_y),
      .in_valid_s1(in_valid_s1),
      .in_taps_s4 (in_taps_s4),
      .out_q_s8   (gate_q),
      .out_sat_s8 (gate_sat)
  );

  // --------------------------------------------------------------------------
  // Every output at every clock
  // --------------------------------------------------------------------------
  // The filter has no reset, and the copies' registers merge where their
  // inputs are the same, so both start from one power-up state
  always_ff @(posedge clk) begin
    assert (gold_q == gate_q);
    assert (gold_sat == gate_sat);
  end

endmodule
