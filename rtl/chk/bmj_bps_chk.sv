// ============================================================================
// bmj_bps_chk.sv
// Assertions of the phase search
// ============================================================================

module bmj_bps_chk
  import bmj_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input side_t                  in_side,
    input side_t                  out_side,
    input logic                   grad_valid,
    input logic  [SLIP_CNT_W-1:0] out_slips
);

  // --------------------------------------------------------------------------
  // Reference delay line, cleared by reset
  // --------------------------------------------------------------------------
  localparam int DEPTH = LAT_BPS + LAT_FEC;

  side_t side_q[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < DEPTH; k++) begin
        side_q[k] <= SIDE_IDLE;
      end
    end else begin
      side_q[0] <= in_side;
      for (int k = 1; k < DEPTH; k++) begin
        side_q[k] <= side_q[k-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_side_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_side == side_q[LAT_BPS-1]);

  // Gradient returns carry the timing of the output word
  a_grad_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grad_valid == out_side.valid);

  // Slips are counted only in valid words, at most one per symbol, and leave
  // with the word at the framer output
  a_slips_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    !side_q[DEPTH-1].valid |-> (out_slips == '0));

  a_slips_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_slips <= SLIP_CNT_W'(2 * SYMS));

endmodule

bind bmj_bps bmj_bps_chk u_bps_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_side   (in_side),
    .out_side  (out_side),
    .grad_valid(out_grad.valid),
    .out_slips (out_slips)
);
