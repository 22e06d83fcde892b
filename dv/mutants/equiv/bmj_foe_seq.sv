// ============================================================================
// bmj_foe_seq.sv
// Frequency estimator against its mutated copy, step state
// ============================================================================

module bmj_foe_seq
  import bmj_pkg::*;
#(
    parameter bit STEP_HELD = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input ch_cfg_t            cfg,
    input cpx_t    [SYMS-1:0] in_x,
    input cpx_t    [SYMS-1:0] in_y,
    input side_t              in_side
);

  // --------------------------------------------------------------------------
  // Original and mutant
  // --------------------------------------------------------------------------
  cpx_t   [   SYMS-1:0] gold_x;
  cpx_t   [   SYMS-1:0] gold_y;
  side_t                gold_side;
  theta_t [   SYMS-1:0] gold_phase;
  logic   [PHASE_W-1:0] gold_step;
  cpx_t   [   SYMS-1:0] gate_x;
  cpx_t   [   SYMS-1:0] gate_y;
  side_t                gate_side;
  theta_t [   SYMS-1:0] gate_phase;
  logic   [PHASE_W-1:0] gate_step;

  bmj_foe u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_side  (in_side),
      .out_x    (gold_x),
      .out_y    (gold_y),
      .out_side (gold_side),
      .out_phase(gold_phase),
      .out_step (gold_step)
  );

  bmj_foe_mutant u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_side  (in_side),
      .out_x    (gate_x),
      .out_y    (gate_y),
      .out_side (gate_side),
      .out_phase(gate_phase),
      .out_step (gate_step)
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
  // Step and load state
  // --------------------------------------------------------------------------
  // Only these registers are compared. The proof script checks on the
  // netlist that every other register reading the mutated state loads a
  // function of it under the same enable as a register compared here.
  always_ff @(posedge clk) begin
    if (!initial_q) begin
      if (STEP_HELD) begin
        assert (u_gold.est_step_q == u_gate.est_step_q);
        assert (!u_gold.est_load_q || u_gate.est_load_q);
        assert (u_gold.pend_step_q == u_gate.pend_step_q);
        assert (u_gold.applied_step_q == u_gate.applied_step_q);
      end else begin
        assert (u_gold.est_load_q == u_gate.est_load_q);
        if (u_gold.est_load_q) assert (u_gold.est_step_q == u_gate.est_step_q);
      end
    end
  end

endmodule
