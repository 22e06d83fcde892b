// ============================================================================
// bmj_rst_sync.sv
// Reset synchronizer, asynchronous assert, synchronous release
// ============================================================================

module bmj_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic in_rst_n,
    output logic out_rst_n,
    output logic out_released
);

  logic [STAGES-1:0] sync_chain_q;

  // A second last stage for a load that needs the release as data, so the
  // reset net reaches reset pins only. Both last stages sample the same first
  // stage, so they can differ only when it stays metastable for a whole clock,
  // the synchronizer's own failure. Synthesis would merge the two without keep.
  (* keep *) logic sync_released_q;

  always_ff @(posedge clk or negedge in_rst_n) begin
    if (!in_rst_n) begin
      sync_chain_q <= '0;
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk or negedge in_rst_n) begin
    if (!in_rst_n) begin
      sync_released_q <= 1'b0;
    end else begin
      sync_released_q <= sync_chain_q[STAGES-2];
    end
  end

  assign out_rst_n    = sync_chain_q[STAGES-1];
  assign out_released = sync_released_q;

endmodule
