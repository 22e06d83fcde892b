// ============================================================================
// bmj_est_cordic.sv
// Iterative vectoring CORDIC for the offset estimate
// ============================================================================

module bmj_est_cordic
  import bmj_est_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_start,
    input  logic signed [CORDIC_IN_W-1:0] in_re,
    input  logic signed [CORDIC_IN_W-1:0] in_im,
    output logic                          out_valid,
    output logic        [     FREQ_W-1:0] out_angle
);

  localparam int ITERATIONS = bmj_pkg::ATAN_STEPS;
  localparam int XY_W = CORDIC_IN_W + 2;
  localparam int Z_W = 20;  // turns scaled by 2**20
  localparam int COUNT_W = 5;

  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1 << (Z_W - 1));

  logic signed [   XY_W-1:0] x_q;
  logic signed [   XY_W-1:0] y_q;
  logic        [    Z_W-1:0] z_q;
  logic        [COUNT_W-1:0] count_q;
  logic                      running_q;
  logic                      valid_q;

  // --------------------------------------------------------------------------
  // Rotation toward the positive real axis
  // --------------------------------------------------------------------------
  // The start rotates a left-half-plane value by a half turn, so the
  // iterations only cover +-90 degrees.
  always_ff @(posedge clk) begin
    if (in_start) begin
      if (in_re < 0) begin
        x_q <= -XY_W'(in_re);
        y_q <= -XY_W'(in_im);
        z_q <= HALF_TURN;
      end else begin
        x_q <= XY_W'(in_re);
        y_q <= XY_W'(in_im);
        z_q <= '0;
      end
    end else if (running_q) begin
      if (y_q >= 0) begin
        x_q <= x_q + (y_q >>> count_q);
        y_q <= y_q - (x_q >>> count_q);
        z_q <= z_q + bmj_pkg::ATAN_TURNS[count_q];
      end else begin
        x_q <= x_q - (y_q >>> count_q);
        y_q <= y_q + (x_q >>> count_q);
        z_q <= z_q - bmj_pkg::ATAN_TURNS[count_q];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      count_q   <= '0;
      valid_q   <= 1'b0;
    end else begin
      valid_q <= 1'b0;
      if (in_start) begin
        running_q <= 1'b1;
        count_q   <= '0;
      end else if (running_q) begin
        count_q <= count_q + 1'b1;
        if (count_q == COUNT_W'(ITERATIONS - 1)) begin
          running_q <= 1'b0;
          valid_q   <= 1'b1;
        end
      end
    end
  end

  // Angle rounded half up to FREQ_W bits of a turn
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Z_W-1:0] z_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign z_rounded = z_q + Z_W'(1 << (Z_W - FREQ_W - 1));
  assign out_valid = valid_q;
  assign out_angle = z_rounded[Z_W-1-:FREQ_W];

endmodule
