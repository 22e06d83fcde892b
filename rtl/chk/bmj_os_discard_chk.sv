// ============================================================================
// bmj_os_discard_chk.sv
// Bound assertions for the overlap-save discard
// ============================================================================

module bmj_os_discard_chk
  import bmj_pkg::*;
  import bmj_fft_pkg::*;
#(
    parameter int POINTS = 1024
) (
    input logic  clk,
    input logic  rst_n,
    input side_t in_side,
    input side_t out_side
);

  localparam int CLOCKS = POINTS / FFT_LANES;
  localparam int LATENCY = discard_latency(POINTS);

  // Cleared by the same reset as the unit, so the properties need no reset
  // term of their own
  logic                      chk_live_q;
  side_t       [LATENCY-1:0] chk_side_line_q;
  int unsigned               chk_in_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live_q      <= 1'b0;
      chk_side_line_q <= '0;
      chk_in_gap_q    <= CLOCKS;
    end else begin
      chk_live_q         <= 1'b1;
      chk_side_line_q[0] <= in_side;
      for (int stage = 1; stage < LATENCY; stage++) begin
        chk_side_line_q[stage] <= chk_side_line_q[stage-1];
      end
      if (in_side.first) begin
        chk_in_gap_q <= 1;
      end else if (chk_in_gap_q < CLOCKS) begin
        chk_in_gap_q <= chk_in_gap_q + 1;
      end
    end
  end

  a_first_spacing :
  assert property (@(posedge clk) chk_live_q && in_side.first |-> (chk_in_gap_q >= CLOCKS))
  else $error("bmj_os_discard: first marks closer than a block");

  a_side_latency :
  assert property (@(posedge clk) chk_live_q |-> (out_side == chk_side_line_q[LATENCY-1]))
  else $error("bmj_os_discard: sideband is not delayed by exactly discard_latency()");

endmodule

bind bmj_os_discard bmj_os_discard_chk #(
    .POINTS(POINTS)
) u_bmj_os_discard_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_side (in_side),
    .out_side(out_side)
);
