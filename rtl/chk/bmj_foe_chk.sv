// ============================================================================
// bmj_foe_chk.sv
// Assertions of the frequency-offset unit
// ============================================================================

module bmj_foe_chk
  import bmj_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      foe_en,
    input side_t                     in_side,
    input side_t                     out_side,
    input logic signed [PHASE_W-1:0] out_step
);

  // --------------------------------------------------------------------------
  // Reference delay line, cleared by reset
  // --------------------------------------------------------------------------
  side_t       side_q   [LAT_FOE];
  logic  [3:0] enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LAT_FOE; k++) begin
        side_q[k] <= SIDE_IDLE;
      end
      enable_q <= '1;
    end else begin
      side_q[0] <= in_side;
      for (int k = 1; k < LAT_FOE; k++) begin
        side_q[k] <= side_q[k-1];
      end
      enable_q <= {enable_q[2:0], foe_en};
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Sideband delayed by exactly the latency, idle while the pipeline fills
  a_side_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_side == side_q[LAT_FOE-1]);

  // A disabled estimator holds the step
  a_step_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) (!foe_en && (enable_q == '0)) |=> $stable(
      out_step
  ));

endmodule

bind bmj_foe bmj_foe_chk u_foe_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .foe_en  (cfg.foe_en),
    .in_side (in_side),
    .out_side(out_side),
    .out_step(out_step)
);
