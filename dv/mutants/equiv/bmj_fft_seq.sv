// ============================================================================
// bmj_fft_seq.sv
// FFT against its mutated copy, equal saturation flag
// ============================================================================

module bmj_fft_seq
  import bmj_pkg::*;
#(
    parameter int POINTS  = 16,
    parameter int LANES   = 4,
    parameter bit INVERSE = 1'b0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic                          in_first,
    input logic          [LOG2N_MAX-1:0] in_shift,
    input bmj_pkg::cpx_t [    LANES-1:0] in_data
);

  // --------------------------------------------------------------------------
  // Original and mutant
  // --------------------------------------------------------------------------
  logic                      gold_valid;
  logic                      gold_first;
  logic                      gold_ovf;
  bmj_pkg::cpx_t [LANES-1:0] gold_data;
  logic                      gate_valid;
  logic                      gate_first;
  logic                      gate_ovf;
  bmj_pkg::cpx_t [LANES-1:0] gate_data;

  bmj_fft #(
      .POINTS (POINTS),
      .LANES  (LANES),
      .INVERSE(INVERSE)
  ) u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_shift (in_shift),
      .in_data  (in_data),
      .out_valid(gold_valid),
      .out_first(gold_first),
      .out_ovf  (gold_ovf),
      .out_data (gold_data)
  );

  bmj_fft_mutant #(
      .POINTS (POINTS),
      .LANES  (LANES),
      .INVERSE(INVERSE)
  ) u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_shift (in_shift),
      .in_data  (in_data),
      .out_valid(gate_valid),
      .out_first(gate_first),
      .out_ovf  (gate_ovf),
      .out_data (gate_data)
  );

  // --------------------------------------------------------------------------
  // Reset in the first cycle, then free inputs
  // --------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Block saturation flag at every clock
  // --------------------------------------------------------------------------
  // The other outputs are outside the fan-out of the mutated register, which
  // the proof script checks on the netlist before it runs this miter.
  always_ff @(posedge clk) begin
    if (!initial_q) begin
      assert (gold_ovf == gate_ovf);
    end
  end

endmodule
