// ============================================================================
// bmj_pilot_rotate.sv
// Rotation of one symbol by its table angle
// ============================================================================

module bmj_pilot_rotate
  import bmj_pkg::*;
  import bmj_pilot_pkg::*;
(
    input  logic         clk,
    input  table_angle_t in_angle_s17,
    input  cpx_t         in_sym_s17,
    input  theta_t       in_phase_s17,
    output cpx_t         out_sym,
    output theta_t       out_phase
);

  localparam int QUARTER_W = TABLE_ANGLE_W - 2;
  localparam int TABLE_W = 15;
  localparam int COEF_W = TABLE_W + 1;
  localparam int PHASE_STAGES = 4;

  // --------------------------------------------------------------------------
  // Stage 18: quarter-wave table and quadrant fold
  // --------------------------------------------------------------------------
  logic        [TABLE_W-1:0] table_cos;
  logic        [TABLE_W-1:0] table_sin;
  logic signed [ COEF_W-1:0] ct;
  logic signed [ COEF_W-1:0] st;
  logic signed [ COEF_W-1:0] cos_s18;
  logic signed [ COEF_W-1:0] sin_s18;
  cpx_t                      sym_s18;
  theta_t                    phase_s18;

  bmj_sincos_rom u_table (
      .in_address(in_angle_s17[QUARTER_W-1:0]),
      .out_cos   (table_cos),
      .out_sin   (table_sin)
  );

  assign ct = $signed({1'b0, table_cos});
  assign st = $signed({1'b0, table_sin});

  always_ff @(posedge clk) begin
    unique case (in_angle_s17[TABLE_ANGLE_W-1-:2])
      2'd0: begin
        cos_s18 <= ct;
        sin_s18 <= st;
      end
      2'd1: begin
        cos_s18 <= -st;
        sin_s18 <= ct;
      end
      2'd2: begin
        cos_s18 <= -ct;
        sin_s18 <= -st;
      end
      default: begin
        cos_s18 <= st;
        sin_s18 <= -ct;
      end
    endcase
    sym_s18   <= in_sym_s17;
    phase_s18 <= in_phase_s17 + theta_t'({in_angle_s17, 4'b0});
  end

  // --------------------------------------------------------------------------
  // Stages 19 to 21: products, rounding and saturation
  // --------------------------------------------------------------------------
  cpx_t sym_s21;

  bmj_foe_rotate #(
      .COEF_W(COEF_W)
  ) u_rotate (
      .clk       (clk),
      .in_symbol (sym_s18),
      .in_cos    (cos_s18),
      .in_sin    (sin_s18),
      .out_symbol(sym_s21)
  );

  // --------------------------------------------------------------------------
  // Stage 22: output register
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_sym <= sym_s21;
  end

  bmj_delay #(
      .WIDTH (PHASE_W),
      .STAGES(PHASE_STAGES)
  ) u_phase_delay (
      .clk     (clk),
      .in_data (phase_s18),
      .out_data(out_phase)
  );

endmodule
