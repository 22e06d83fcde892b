// ============================================================================
// bmj_rst_sync.sv
// Reset synchronizer, asynchronous assert, synchronous release
// ============================================================================

module bmj_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic in_rst_n,
    output logic out_rst_n
);

  logic [STAGES-1:0] sync_chain_q;

  always_ff @(posedge clk or negedge in_rst_n) begin
    if (!in_rst_n) begin
      sync_chain_q <= '0;
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign out_rst_n = sync_chain_q[STAGES-1];

endmodule
