// ============================================================================
// bmj_farrow_seq.sv
// Farrow interpolator against its mutated copy, equal outputs
// ============================================================================

module bmj_farrow_seq
  import bmj_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input ch_cfg_t             cfg,
    input cpx_t    [LANES-1:0] in_x,
    input cpx_t    [LANES-1:0] in_y,
    input side_t               in_side
);

  // --------------------------------------------------------------------------
  // Original and mutant
  // --------------------------------------------------------------------------
  cpx_t  [LANES-1:0] gold_x;
  cpx_t  [LANES-1:0] gold_y;
  side_t             gold_side;
  logic              gold_clamp;
  cpx_t  [LANES-1:0] gate_x;
  cpx_t  [LANES-1:0] gate_y;
  side_t             gate_side;
  logic              gate_clamp;

  bmj_farrow u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_side  (in_side),
      .out_x    (gold_x),
      .out_y    (gold_y),
      .out_side (gold_side),
      .out_clamp(gold_clamp)
  );

  bmj_farrow_mutant u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_side  (in_side),
      .out_x    (gate_x),
      .out_y    (gate_y),
      .out_side (gate_side),
      .out_clamp(gate_clamp)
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
  // Every output at every clock
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!initial_q) begin
      assert (gold_x == gate_x);
      assert (gold_y == gate_y);
      assert (gold_side == gate_side);
      assert (gold_clamp == gate_clamp);
    end
  end

endmodule
