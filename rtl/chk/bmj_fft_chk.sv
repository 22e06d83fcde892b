// ============================================================================
// bmj_fft_chk.sv
// Bound assertions for the FFT block marks
// ============================================================================

module bmj_fft_chk
  import bmj_fft_pkg::*;
#(
    parameter int POINTS  = 1024,
    parameter int LANES   = 256,
    parameter bit INVERSE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic out_valid,
    input logic out_first,
    input logic out_ovf,
    input logic tag_first
);

  localparam int CLOCKS = POINTS / LANES;
  localparam int LATENCY = fft_latency(POINTS, LANES, INVERSE);

  // ----------------------------------------------------------------------------
  // Reference marks and clocks since each first mark
  // ----------------------------------------------------------------------------
  // The checker's own lines are cleared by the same reset as the block, so the
  // properties need no reset term of their own.
  logic                      chk_live_q;
  logic        [LATENCY-1:0] chk_valid_line_q;
  logic        [LATENCY-1:0] chk_first_line_q;
  int unsigned               chk_in_gap_q;
  int unsigned               chk_out_gap_q;
  int unsigned               chk_out_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live_q       <= 1'b0;
      chk_valid_line_q <= '0;
      chk_first_line_q <= '0;
      chk_in_gap_q     <= CLOCKS;
      chk_out_gap_q    <= CLOCKS;
    end else begin
      chk_live_q          <= 1'b1;
      chk_valid_line_q[0] <= in_valid;
      chk_first_line_q[0] <= in_first;
      for (int stage = 1; stage < LATENCY; stage++) begin
        chk_valid_line_q[stage] <= chk_valid_line_q[stage-1];
        chk_first_line_q[stage] <= chk_first_line_q[stage-1];
      end
      if (in_first) begin
        chk_in_gap_q <= 1;
      end else if (chk_in_gap_q < CLOCKS) begin
        chk_in_gap_q <= chk_in_gap_q + 1;
      end
      if (out_first) begin
        chk_out_gap_q <= 1;
      end else if (chk_out_gap_q < CLOCKS) begin
        chk_out_gap_q <= chk_out_gap_q + 1;
      end
    end
  end

  assign chk_out_word = out_first ? 0 : chk_out_gap_q;

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  a_in_first_spacing :
  assert property (@(posedge clk) chk_live_q && in_first |-> (chk_in_gap_q >= CLOCKS))
  else $error("bmj_fft: in_first less than POINTS/LANES clocks after the previous one");

  a_out_first_spacing :
  assert property (@(posedge clk) chk_live_q && out_first |-> (chk_out_gap_q >= CLOCKS))
  else $error("bmj_fft: out_first less than POINTS/LANES clocks after the previous one");

  a_ovf_last_word :
  assert property (@(posedge clk) chk_live_q && out_ovf |-> (chk_out_word == CLOCKS - 1))
  else $error("bmj_fft: out_ovf away from the last word of a block");

  a_first_latency :
  assert property (@(posedge clk) chk_live_q |-> (out_first == chk_first_line_q[LATENCY-1]))
  else $error("bmj_fft: out_first is not in_first delayed by fft_latency()");

  a_valid_latency :
  assert property (@(posedge clk) chk_live_q |-> (out_valid == chk_valid_line_q[LATENCY-1]))
  else $error("bmj_fft: out_valid is not in_valid delayed by fft_latency()");

  a_stage_first :
  assert property (@(posedge clk) chk_live_q |-> (tag_first == out_first))
  else $error("bmj_fft: block phase in the stages disagrees with out_first");

endmodule

bind bmj_fft bmj_fft_chk #(
    .POINTS (POINTS),
    .LANES  (LANES),
    .INVERSE(INVERSE)
) u_bmj_fft_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_first (in_first),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_ovf  (out_ovf),
    .tag_first(node_tag[NUM_OPS].first)
);
