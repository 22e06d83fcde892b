// ============================================================================
// bmj_foe_cordic.sv
// Pipelined vectoring CORDIC, angle of a vector
// ============================================================================

module bmj_foe_cordic
  import bmj_foe_tables_pkg::*;
#(
    parameter int IN_W = 25
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_re,
    input  logic signed [   IN_W-1:0] in_im,
    output logic                      out_valid,
    output logic signed [ANGLE_W-1:0] out_angle
);

  // Two guard bits below and growth of 1.65 above
  localparam int GUARD_W = 2;
  localparam int WORK_W = IN_W + GUARD_W + 2;
  localparam int STAGES = CORDIC_ITER;

  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  // --------------------------------------------------------------------------
  // Pre-rotation into the right half plane
  // --------------------------------------------------------------------------
  logic signed [ WORK_W-1:0] re_pre;
  logic signed [ WORK_W-1:0] im_pre;
  logic signed [ WORK_W-1:0] re_q    [STAGES+1];
  logic signed [ WORK_W-1:0] im_q    [STAGES+1];
  logic        [ANGLE_W-1:0] angle_q [STAGES+1];
  logic        [   STAGES:0] valid_q;

  assign re_pre = WORK_W'(in_re) <<< GUARD_W;
  assign im_pre = WORK_W'(in_im) <<< GUARD_W;

  always_ff @(posedge clk) begin
    if (re_pre < 0) begin
      re_q[0]    <= -re_pre;
      im_q[0]    <= -im_pre;
      angle_q[0] <= HALF_TURN;
    end else begin
      re_q[0]    <= re_pre;
      im_q[0]    <= im_pre;
      angle_q[0] <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Micro-rotations, one per stage
  // --------------------------------------------------------------------------
  for (genvar st = 0; st < STAGES; st++) begin : g_stage
    logic signed [ WORK_W-1:0] re_next;
    logic signed [ WORK_W-1:0] im_next;
    logic        [ANGLE_W-1:0] angle_next;

    always_comb begin
      if (im_q[st] >= 0) begin
        re_next    = re_q[st] + (im_q[st] >>> st);
        im_next    = im_q[st] - (re_q[st] >>> st);
        angle_next = angle_q[st] + ATAN_TURNS[st];
      end else begin
        re_next    = re_q[st] - (im_q[st] >>> st);
        im_next    = im_q[st] + (re_q[st] >>> st);
        angle_next = angle_q[st] - ATAN_TURNS[st];
      end
    end

    always_ff @(posedge clk) begin
      re_q[st+1]    <= re_next;
      im_q[st+1]    <= im_next;
      angle_q[st+1] <= angle_next;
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
  assign out_angle = ANGLE_W'(angle_q[STAGES]);

endmodule
