// ============================================================================
// bmj_pilot_cordic.sv
// Vectoring CORDIC of one pilot window
// ============================================================================

module bmj_pilot_cordic
  import bmj_pkg::*;
#(
    parameter int IN_W       = 22,
    parameter int ANGLE_W    = 16,
    parameter int ITERATIONS = 11,
    parameter int LATENCY    = 7,
    parameter int GUARD_W    = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_re,
    input  logic signed [   IN_W-1:0] in_im,
    output logic                      out_valid,
    output logic        [ANGLE_W-1:0] out_angle
);

  // Angles carry four bits below the output angle and are rounded at the end
  localparam int STAGES = LATENCY - 1;
  localparam int XY_W = IN_W + GUARD_W + 2;
  localparam int Z_W = ANGLE_W + 4;
  localparam int TABLE_SHIFT = ATAN_FRAC - Z_W;
  localparam int ANGLE_SHIFT = Z_W - ANGLE_W;
  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);
  localparam logic [Z_W-1:0] ROUND_HALF = Z_W'(1) << (ANGLE_SHIFT - 1);

  if (2 * STAGES != ITERATIONS + 1) begin : g_bad_stages
    $error("bmj_pilot_cordic: the last stage must hold exactly one micro-rotation");
  end

  // Arctangent step rounded to the angle's fraction
  function automatic logic [Z_W-1:0] atan_step(input int iteration);
    logic [ATAN_FRAC:0] entry;
    entry = (ATAN_FRAC + 1)'(ATAN_TURNS[iteration]) + (ATAN_FRAC + 1)'(1 << (TABLE_SHIFT - 1));
    return Z_W'(entry >> TABLE_SHIFT);
  endfunction

  // Register r holds the results of micro-rotation 2r - 1 for both
  // directions, the direction taken and the direction of micro-rotation 2r.
  // The next stage picks one result, so the sign of the first
  // micro-rotation's result never waits in front of the second one's carry
  // chain.
  logic signed [XY_W-1:0] re_wide;
  logic signed [XY_W-1:0] im_wide;
  logic signed [XY_W-1:0] x_half_q;
  logic signed [XY_W-1:0] y_half_q;
  logic        [ Z_W-1:0] z_half_q;
  logic signed [XY_W-1:0] x_up_q   [1:STAGES-2];
  logic signed [XY_W-1:0] x_down_q [1:STAGES-2];
  logic signed [XY_W-1:0] y_up_q   [1:STAGES-2];
  logic signed [XY_W-1:0] y_down_q [1:STAGES-2];
  logic        [ Z_W-1:0] z_q      [1:STAGES-1];
  logic                   odd_up_q [1:STAGES-1];
  logic                   even_up_q[1:STAGES-1];
  logic signed [XY_W-1:0] x_in     [  STAGES-1];
  logic signed [XY_W-1:0] y_in     [  STAGES-1];
  logic        [ Z_W-1:0] z_in     [    STAGES];
  logic                   even_up  [    STAGES];
  logic        [ Z_W-1:0] z_last;
  logic        [STAGES:0] valid_q;

  // --------------------------------------------------------------------------
  // Half-turn stage, register 0
  // --------------------------------------------------------------------------
  assign re_wide = XY_W'(in_re) <<< GUARD_W;
  assign im_wide = XY_W'(in_im) <<< GUARD_W;

  always_ff @(posedge clk) begin
    if (re_wide < 0) begin
      x_half_q <= -re_wide;
      y_half_q <= -im_wide;
      z_half_q <= HALF_TURN + ROUND_HALF;
    end else begin
      x_half_q <= re_wide;
      y_half_q <= im_wide;
      z_half_q <= ROUND_HALF;
    end
  end

  // --------------------------------------------------------------------------
  // Picked inputs of each stage
  // --------------------------------------------------------------------------
  always_comb begin
    x_in[0]    = x_half_q;
    y_in[0]    = y_half_q;
    z_in[0]    = z_half_q;
    even_up[0] = (y_half_q >= 0);
    for (int r = 1; r < STAGES; r++) begin
      z_in[r]    = odd_up_q[r] ? z_q[r] + atan_step(2 * r - 1) : z_q[r] - atan_step(2 * r - 1);
      even_up[r] = even_up_q[r];
    end
    for (int r = 1; r < STAGES - 1; r++) begin
      x_in[r] = odd_up_q[r] ? x_up_q[r] : x_down_q[r];
      y_in[r] = odd_up_q[r] ? y_up_q[r] : y_down_q[r];
    end
  end

  // --------------------------------------------------------------------------
  // Micro-rotations 2k and 2k + 1, register k + 1
  // --------------------------------------------------------------------------
  for (genvar k = 0; k < STAGES - 1; k++) begin : g_pair
    localparam int FIRST = 2 * k;
    localparam int SECOND = 2 * k + 1;

    logic signed [XY_W-1:0] x_first;
    logic signed [XY_W-1:0] y_first;
    logic        [ Z_W-1:0] z_first;
    logic signed [XY_W-1:0] y_up;
    logic signed [XY_W-1:0] y_down;

    always_comb begin
      if (even_up[k]) begin
        x_first = x_in[k] + (y_in[k] >>> FIRST);
        y_first = y_in[k] - (x_in[k] >>> FIRST);
        z_first = z_in[k] + atan_step(FIRST);
      end else begin
        x_first = x_in[k] - (y_in[k] >>> FIRST);
        y_first = y_in[k] + (x_in[k] >>> FIRST);
        z_first = z_in[k] - atan_step(FIRST);
      end
      y_up   = y_first - (x_first >>> SECOND);
      y_down = y_first + (x_first >>> SECOND);
    end

    always_ff @(posedge clk) begin
      z_q[k+1]       <= z_first;
      odd_up_q[k+1]  <= (y_first >= 0);
      even_up_q[k+1] <= (y_first >= 0) ? (y_up >= 0) : (y_down >= 0);
    end

    // Only the directions are needed after the last pair
    if (k < STAGES - 2) begin : g_xy
      always_ff @(posedge clk) begin
        x_up_q[k+1]   <= x_first + (y_first >>> SECOND);
        x_down_q[k+1] <= x_first - (y_first >>> SECOND);
        y_up_q[k+1]   <= y_up;
        y_down_q[k+1] <= y_down;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Last micro-rotation, angle only
  // --------------------------------------------------------------------------
  always_comb begin
    if (even_up[STAGES-1]) begin
      z_last = z_in[STAGES-1] + atan_step(ITERATIONS - 1);
    end else begin
      z_last = z_in[STAGES-1] - atan_step(ITERATIONS - 1);
    end
  end

  always_ff @(posedge clk) begin
    out_angle <= ANGLE_W'(z_last >> ANGLE_SHIFT);
  end

  // --------------------------------------------------------------------------
  // Valid beside the stages
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES];

endmodule
