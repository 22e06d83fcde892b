// ============================================================================
// bmj_cordic_vec.sv
// Pipelined vectoring CORDIC, angle of a complex value
// ============================================================================

module bmj_cordic_vec #(
    parameter int IN_W       = 32,
    parameter int ANGLE_W    = 16,
    parameter int ITERATIONS = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_re,
    input  logic signed [   IN_W-1:0] in_im,
    output logic                      out_valid,
    output logic signed [ANGLE_W-1:0] out_angle
);

  localparam int GUARD_W = 4;
  localparam int Z_FRAC = ANGLE_W + GUARD_W;
  localparam int Z_W = Z_FRAC + 2;
  localparam int XY_W = IN_W + 2;

  function automatic logic signed [Z_W-1:0] atan_step(input int iteration);
    return Z_W'(signed'({1'b0, bmj_pkg::ATAN_TURNS[iteration]}) >>> (20 - Z_FRAC));
  endfunction

  // --------------------------------------------------------------------------
  // Quadrant pre-rotation into the right half plane
  // --------------------------------------------------------------------------
  logic signed [ITERATIONS-2:0][XY_W-1:0] stage_x_q;
  logic signed [ITERATIONS-1:0][XY_W-1:0] stage_y_q;
  logic signed [  ITERATIONS:0][ Z_W-1:0] stage_z_q;
  logic        [ITERATIONS+1:0]           stage_valid_q;

  localparam logic signed [Z_W-1:0] QUARTER_TURN = Z_W'(1 << (Z_FRAC - 2));

  always_ff @(posedge clk) begin
    if (in_re < 0) begin
      if (in_im >= 0) begin
        stage_x_q[0] <= XY_W'(in_im);
        stage_y_q[0] <= -XY_W'(in_re);
        stage_z_q[0] <= QUARTER_TURN;
      end else begin
        stage_x_q[0] <= -XY_W'(in_im);
        stage_y_q[0] <= XY_W'(in_re);
        stage_z_q[0] <= -QUARTER_TURN;
      end
    end else begin
      stage_x_q[0] <= XY_W'(in_re);
      stage_y_q[0] <= XY_W'(in_im);
      stage_z_q[0] <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Micro-rotations driving y to zero
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iter
    logic signed [XY_W-1:0] y_in;

    assign y_in = $signed(stage_y_q[i]);

    always_ff @(posedge clk) begin
      if (y_in >= 0) begin
        stage_z_q[i+1] <= $signed(stage_z_q[i]) + atan_step(i);
      end else begin
        stage_z_q[i+1] <= $signed(stage_z_q[i]) - atan_step(i);
      end
    end

    // The last micro-rotation needs only the sign of y, the one before it no x
    if (i < ITERATIONS - 1) begin : g_y
      logic signed [XY_W-1:0] x_in;

      assign x_in = $signed(stage_x_q[i]);

      always_ff @(posedge clk) begin
        stage_y_q[i+1] <= (y_in >= 0) ? (y_in - (x_in >>> i)) : (y_in + (x_in >>> i));
      end

      if (i < ITERATIONS - 2) begin : g_x
        always_ff @(posedge clk) begin
          stage_x_q[i+1] <= (y_in >= 0) ? (x_in + (y_in >>> i)) : (x_in - (y_in >>> i));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rounded angle
  // --------------------------------------------------------------------------
  logic signed [Z_W-1:0] final_z;

  assign final_z = $signed(stage_z_q[ITERATIONS]);

  always_ff @(posedge clk) begin
    out_angle <= ANGLE_W'((final_z + Z_W'(1 << (GUARD_W - 1))) >>> GUARD_W);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[ITERATIONS:0], in_valid};
    end
  end

  assign out_valid = stage_valid_q[ITERATIONS+1];

endmodule
