// ============================================================================
// bmj_pilot_phase.sv
// Interpolated pilot phase and phase source per symbol
// ============================================================================

module bmj_pilot_phase
  import bmj_pkg::*;
  import bmj_pilot_pkg::*;
(
    input  logic                            clk,
    input  theta_t        [WORD_THETAS-1:0] in_theta_s11,
    input  logic signed   [    PHASE_W-1:0] in_delta_s12 [WORD_DELTAS],
    input  logic          [            1:0] in_spacing,
    input  logic          [PILOT_IDX_W-1:0] in_position,
    input  phase_source_e                   in_source_s16,
    input  table_angle_t                    in_held_s16,
    output table_angle_t                    out_last_s16,
    output table_angle_t  [       SYMS-1:0] out_angle_s17
);

  localparam int OFFSET_W = PILOT_IDX_W + 1;
  localparam int LANE_W = 3;
  localparam int LANE_SLOTS = 1 << LANE_W;

  // --------------------------------------------------------------------------
  // Bracketing pilots of each symbol
  // --------------------------------------------------------------------------
  // Symbol i lies between entries l and l + 1, at i - o + P = l * P + offset.
  // The candidate is steady while it is tracked, so the places are registered
  // to keep the candidate's registers off the interpolation products. They
  // reload every clock and have no reset, so that a reset edge never starts
  // the product path.
  logic [     LANE_W-1:0] lane_q  [SYMS];
  logic [PILOT_IDX_W-1:0] offset_q[SYMS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMS; i++) begin
      logic [OFFSET_W:0] from_base;
      from_base = (OFFSET_W + 1)'(i) - (OFFSET_W + 1)'(in_position)
          + (OFFSET_W + 1)'(16 << in_spacing);
      lane_q[i]   <= LANE_W'(from_base >> (4 + in_spacing));
      offset_q[i] <= PILOT_IDX_W'(from_base & (OFFSET_W + 1)'((16 << in_spacing) - 1));
    end
  end

  // --------------------------------------------------------------------------
  // Stage 12: base phases with the table rounding
  // --------------------------------------------------------------------------
  theta_t [WORD_DELTAS-1:0] base_s12;
  theta_t [WORD_DELTAS-1:0] base_s13;
  theta_t [WORD_DELTAS-1:0] base_s14;

  always_ff @(posedge clk) begin
    for (int l = 0; l < WORD_DELTAS; l++) begin
      base_s12[l] <= in_theta_s11[l] + PHASE_W'(8);
    end
    base_s13 <= base_s12;
    base_s14 <= base_s13;
  end

  // Lanes past the last pilot interval read zero. A lane never gets there,
  // but a read past the array end would leave the netlist unspecified.
  logic signed [PHASE_W-1:0] delta_lane_s12[LANE_SLOTS];
  theta_t                    base_lane_s14 [LANE_SLOTS];

  always_comb begin
    for (int l = 0; l < LANE_SLOTS; l++) begin
      delta_lane_s12[l] = (l < WORD_DELTAS) ? in_delta_s12[l%WORD_DELTAS] : '0;
      base_lane_s14[l]  = (l < WORD_DELTAS) ? base_s14[l%WORD_DELTAS] : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Stages 13 to 15: interpolation and table angle
  // --------------------------------------------------------------------------
  logic signed  [INTERP_W-1:0] product_s13[SYMS];
  theta_t                      step_s14   [SYMS];
  table_angle_t [    SYMS-1:0] angle_s15;
  table_angle_t [    SYMS-1:0] angle_s16;

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMS; i++) begin
      logic signed [INTERP_W-1:0] rounded;
      product_s13[i] <= $signed({1'b0, offset_q[i]}) * delta_lane_s12[lane_q[i]];
      rounded = product_s13[i] + INTERP_W'(8 << in_spacing);
      step_s14[i] <= PHASE_W'(rounded >>> (4 + in_spacing));
      angle_s15[i] <= table_angle_t'((base_lane_s14[lane_q[i]] + step_s14[i])
          >> (PHASE_W - TABLE_ANGLE_W));
    end
    angle_s16 <= angle_s15;
  end

  assign out_last_s16 = angle_s16[SYMS-1];

  // --------------------------------------------------------------------------
  // Stage 17: phase source
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMS; i++) begin
      unique case (in_source_s16)
        SOURCE_PILOT: out_angle_s17[i] <= angle_s16[i];
        SOURCE_HELD:  out_angle_s17[i] <= in_held_s16;
        default:      out_angle_s17[i] <= '0;
      endcase
    end
  end

endmodule
