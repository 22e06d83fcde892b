// ============================================================================
// bmj_sync_bit.sv
// Two-flop synchronizer for a level input
// ============================================================================

module bmj_sync_bit #(
    parameter int   STAGES    = 2,
    parameter logic RESET_VAL = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_level,
    output logic out_level
);

  logic [STAGES-1:0] sync_chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= {STAGES{RESET_VAL}};
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], in_level};
    end
  end

  assign out_level = sync_chain_q[STAGES-1];

endmodule
