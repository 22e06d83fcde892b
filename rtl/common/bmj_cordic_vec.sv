// ============================================================================
// bmj_cordic_vec.sv
// Pipelined vectoring CORDIC, angle of a complex value
// ============================================================================

module bmj_cordic_vec #(
    parameter int IN_W                = 32,
    parameter int ANGLE_W             = 16,
    parameter int ITERATIONS          = 16,
    parameter int GUARD_W             = 0,
    parameter int ANGLE_GUARD_W       = 4,
    parameter int ROTATIONS_PER_STAGE = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_re,
    input  logic signed [   IN_W-1:0] in_im,
    output logic                      out_valid,
    output logic        [ANGLE_W-1:0] out_angle
);

  // Sign, negation of the most negative input and a gain of 1.65
  localparam int XY_W = IN_W + GUARD_W + 2;
  localparam int Z_W = ANGLE_W + ANGLE_GUARD_W;
  localparam int STAGES = (ITERATIONS + ROTATIONS_PER_STAGE - 1) / ROTATIONS_PER_STAGE;
  localparam int TABLE_SHIFT = bmj_pkg::ATAN_FRAC - Z_W;
  localparam int TABLE_LIFT = (TABLE_SHIFT < 0) ? -TABLE_SHIFT : 0;
  localparam int ENTRY_W = bmj_pkg::ATAN_FRAC + 1 + TABLE_LIFT;

  if (ITERATIONS > bmj_pkg::ATAN_STEPS) begin : g_bad_iterations
    $error("bmj_cordic_vec: ITERATIONS must not exceed the arctangent table length");
  end

  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);
  localparam logic [Z_W-1:0] ROUND_HALF = (ANGLE_GUARD_W > 0) ? Z_W'(1) << (ANGLE_GUARD_W - 1) : '0;

  // Table entries rounded to the angle's own fraction
  function automatic logic [Z_W-1:0] atan_step(input int iteration);
    logic [ENTRY_W-1:0] entry;
    entry = ENTRY_W'(bmj_pkg::ATAN_TURNS[iteration]);
    if (TABLE_SHIFT > 0) begin
      entry = (entry + (ENTRY_W'(1) << (TABLE_SHIFT - 1))) >> TABLE_SHIFT;
    end else begin
      entry = entry << TABLE_LIFT;
    end
    return Z_W'(entry);
  endfunction

  // --------------------------------------------------------------------------
  // Half-turn pre-rotation into the right half plane
  // --------------------------------------------------------------------------
  // The angle starts at half an output LSB, so the truncated result is
  // rounded half up.
  logic signed [XY_W-1:0] re_wide;
  logic signed [XY_W-1:0] im_wide;
  logic signed [XY_W-1:0] x_q     [  STAGES];
  logic signed [XY_W-1:0] y_q     [  STAGES];
  logic        [ Z_W-1:0] z_q     [STAGES+1];
  logic        [STAGES:0] valid_q;

  assign re_wide = XY_W'(in_re) <<< GUARD_W;
  assign im_wide = XY_W'(in_im) <<< GUARD_W;

  always_ff @(posedge clk) begin
    if (re_wide < 0) begin
      x_q[0] <= -re_wide;
      y_q[0] <= -im_wide;
      z_q[0] <= HALF_TURN + ROUND_HALF;
    end else begin
      x_q[0] <= re_wide;
      y_q[0] <= im_wide;
      z_q[0] <= ROUND_HALF;
    end
  end

  // --------------------------------------------------------------------------
  // Micro-rotations driving y to zero
  // --------------------------------------------------------------------------
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic signed [XY_W-1:0] x_next;
    logic signed [XY_W-1:0] y_next;
    logic        [ Z_W-1:0] z_next;

    always_comb begin
      logic signed [XY_W-1:0] x_old;
      x_next = x_q[s];
      y_next = y_q[s];
      z_next = z_q[s];
      for (int r = 0; r < ROTATIONS_PER_STAGE; r++) begin
        if (s * ROTATIONS_PER_STAGE + r < ITERATIONS) begin
          x_old = x_next;
          if (y_next >= 0) begin
            x_next = x_next + (y_next >>> (s * ROTATIONS_PER_STAGE + r));
            y_next = y_next - (x_old >>> (s * ROTATIONS_PER_STAGE + r));
            z_next = z_next + atan_step(s * ROTATIONS_PER_STAGE + r);
          end else begin
            x_next = x_next - (y_next >>> (s * ROTATIONS_PER_STAGE + r));
            y_next = y_next + (x_old >>> (s * ROTATIONS_PER_STAGE + r));
            z_next = z_next - atan_step(s * ROTATIONS_PER_STAGE + r);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      z_q[s+1] <= z_next;
    end

    // The last stage keeps only the angle
    if (s < STAGES - 1) begin : g_xy
      always_ff @(posedge clk) begin
        x_q[s+1] <= x_next;
        y_q[s+1] <= y_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Valid
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES];
  assign out_angle = z_q[STAGES][Z_W-1-:ANGLE_W];

endmodule
