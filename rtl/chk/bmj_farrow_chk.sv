// ============================================================================
// bmj_farrow_chk.sv
// Assertions on the Farrow interpolator
// ============================================================================

module bmj_farrow_chk
  import bmj_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input side_t in_side,
    input side_t out_side,
    input logic  out_clamp
);

  // The clock count is reset with the unit, so every property below looks
  // only at clocks after the reset ended
  int unsigned cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= 0;
    end else if (cycles_q < LAT_FARROW) begin
      cycles_q <= cycles_q + 1;
    end
  end

  // Every word in gives one word out, LAT_FARROW clocks later
  side_latency :
  assert property (@(posedge clk) (cycles_q >= LAT_FARROW) |-> (out_side == $past(
      in_side, LAT_FARROW
  )))
  else $error("Farrow sideband is not its input delayed by LAT_FARROW");

  clamp_once_per_block :
  assert property (@(posedge clk) out_clamp |-> (out_side.first && out_side.valid))
  else $error("clamp event away from the first word of a valid block");

endmodule

bind bmj_farrow bmj_farrow_chk u_farrow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_side  (in_side),
    .out_side (out_side),
    .out_clamp(out_clamp)
);
