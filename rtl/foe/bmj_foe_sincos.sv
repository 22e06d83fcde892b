// ============================================================================
// bmj_foe_sincos.sv
// Cosine and sine of a 10-bit phase
// ============================================================================

// Quarter-wave lookup, two stages. One turn is 2**PHASE_INDEX_W.
module bmj_foe_sincos
  import bmj_foe_tables_pkg::*;
#(
    parameter int COEF_W = 16
) (
    input  logic                             clk,
    input  logic        [SIN_INDEX_BITS+1:0] in_phase,
    output logic signed [        COEF_W-1:0] out_cos,
    output logic signed [        COEF_W-1:0] out_sin
);

  localparam int PHASE_INDEX_W = SIN_INDEX_BITS + 2;
  localparam int QUARTER = 1 << SIN_INDEX_BITS;

  // --------------------------------------------------------------------------
  // Table lookup
  // --------------------------------------------------------------------------
  logic [               1:0] quadrant_s1;
  logic [         SIN_W-1:0] sin_fold_s1;
  logic [         SIN_W-1:0] cos_fold_s1;
  logic [SIN_INDEX_BITS-1:0] fold_index;
  logic [  SIN_INDEX_BITS:0] cos_index;

  assign fold_index = in_phase[SIN_INDEX_BITS-1:0];
  assign cos_index  = (SIN_INDEX_BITS + 1)'(QUARTER) - (SIN_INDEX_BITS + 1)'(fold_index);

  always_ff @(posedge clk) begin
    quadrant_s1 <= in_phase[PHASE_INDEX_W-1-:2];
    sin_fold_s1 <= SIN_QUARTER[{1'b0, fold_index}];
    cos_fold_s1 <= SIN_QUARTER[cos_index];
  end

  // --------------------------------------------------------------------------
  // Quadrant
  // --------------------------------------------------------------------------
  logic signed [COEF_W-1:0] sin_pos;
  logic signed [COEF_W-1:0] cos_pos;

  assign sin_pos = COEF_W'(sin_fold_s1);
  assign cos_pos = COEF_W'(cos_fold_s1);

  always_ff @(posedge clk) begin
    case (quadrant_s1)
      2'd0: begin
        out_cos <= cos_pos;
        out_sin <= sin_pos;
      end
      2'd1: begin
        out_cos <= -sin_pos;
        out_sin <= cos_pos;
      end
      2'd2: begin
        out_cos <= -cos_pos;
        out_sin <= -sin_pos;
      end
      default: begin
        out_cos <= sin_pos;
        out_sin <= -cos_pos;
      end
    endcase
  end

endmodule
