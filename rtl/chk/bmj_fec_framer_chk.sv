// ============================================================================
// bmj_fec_framer_chk.sv
// Assertions of the FEC output framer
// ============================================================================

module bmj_fec_framer_chk
  import bmj_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic                 out_frame_valid,
    input logic [SAT_CNT_W-1:0] out_sats
);

  // --------------------------------------------------------------------------
  // Reference delay line, cleared by reset
  // --------------------------------------------------------------------------
  logic [LAT_FEC-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAT_FEC-2:0], in_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_frame_valid == valid_q[LAT_FEC-1]);

  // Saturations are counted only in valid words
  a_sats_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !out_frame_valid |-> (out_sats == '0));

  a_sats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_sats <= SAT_CNT_W'(4 * SYMS));

endmodule

bind bmj_fec_framer bmj_fec_framer_chk u_fec_framer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_side.valid),
    .out_frame_valid(out_frame_valid),
    .out_sats       (out_sats)
);
