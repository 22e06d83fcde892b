// ============================================================================
// bmj_adc_seq.sv
// ADC interface against its mutated copy, equal valid words
// ============================================================================

module bmj_adc_seq
  import bmj_pkg::*;
#(
    parameter int SAMPLES       = 4,
    parameter int SETTLE_CLOCKS = 16
) (
    input logic                                                clk,
    input ch_cfg_t                                             cfg,
    input logic    [NUM_ADC_LANES-1:0][SAMPLES-1:0][ADC_W-1:0] in_adc,
    input side_t                                               in_side
);

  // --------------------------------------------------------------------------
  // Reset in the first clock only
  // --------------------------------------------------------------------------
  // The reset is driven here rather than assumed, so the clocks after it
  // start from constants. A later reset returns both copies to the state that
  // this one leaves from any state before it.
  localparam int CLOCK_W = $clog2(SETTLE_CLOCKS + 1);

  logic               initial_q = 1'b1;
  logic               rst_n;
  logic [CLOCK_W-1:0] clock_q = '0;

  assign rst_n = !initial_q;

  // Clocks since reset, held at SETTLE_CLOCKS
  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
    if (clock_q != CLOCK_W'(SETTLE_CLOCKS)) begin
      clock_q <= clock_q + CLOCK_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Original and mutant
  // --------------------------------------------------------------------------
  cpx_t  [SAMPLES-1:0] gold_x;
  cpx_t  [SAMPLES-1:0] gold_y;
  side_t               gold_side;
  cpx_t  [SAMPLES-1:0] gate_x;
  cpx_t  [SAMPLES-1:0] gate_y;
  side_t               gate_side;

  bmj_adc_if #(
      .SAMPLES(SAMPLES)
  ) u_gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .in_adc  (in_adc),
      .in_side (in_side),
      .out_x   (gold_x),
      .out_y   (gold_y),
      .out_side(gold_side)
  );

  bmj_adc_if_mutant #(
      .SAMPLES(SAMPLES)
  ) u_gate (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .in_adc  (in_adc),
      .in_side (in_side),
      .out_x   (gate_x),
      .out_y   (gate_y),
      .out_side(gate_side)
  );

  // --------------------------------------------------------------------------
  // Sideband always, samples of every valid word
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!initial_q) begin
      assert (gold_side == gate_side);
      if (gold_side.valid) begin
        assert (gold_x == gate_x);
        assert (gold_y == gate_y);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Loop states always, the gain from the fourth clock
  // --------------------------------------------------------------------------
  // The gain register loads its reset value at the clock edge in reset and at
  // the next, while the reset mark is set, and then the rounded gain state.
  for (genvar pol = 0; pol < 2; pol++) begin : g_pol
    always_ff @(posedge clk) begin
      if (!initial_q) begin
        assert (u_gold.g_pol[pol].u_loop.gain_state_q == u_gate.g_pol[pol].u_loop.gain_state_q);
        assert (u_gold.g_pol[pol].u_loop.rho_state_q == u_gate.g_pol[pol].u_loop.rho_state_q);
        assert (u_gold.g_pol[pol].u_loop.beta_state_q == u_gate.g_pol[pol].u_loop.beta_state_q);
        assert (u_gold.g_pol[pol].u_loop.out_rho == u_gate.g_pol[pol].u_loop.out_rho);
        assert (u_gold.g_pol[pol].u_loop.out_beta == u_gate.g_pol[pol].u_loop.out_beta);
        if (clock_q >= CLOCK_W'(3)) begin
          assert (u_gold.g_pol[pol].u_loop.out_gain == u_gate.g_pol[pol].u_loop.out_gain);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Every register of the mutated copy at the settling clock
  // --------------------------------------------------------------------------
  // The proof script writes this list from the harness netlist.
`ifdef BMJ_SETTLE
  always_ff @(posedge clk) begin
    if (clock_q == CLOCK_W'(SETTLE_CLOCKS)) begin
`include "settle.svh"
    end
  end
`endif

endmodule
