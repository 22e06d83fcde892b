// ============================================================================
// bmj_est_coef.sv
// Trial and centroid coefficients of every engine lane
// ============================================================================

module bmj_est_coef
  import bmj_pkg::*;
  import bmj_est_pkg::*;
#(
    parameter int POINTS       = 1024,
    parameter int ENGINE_LANES = EST_LANES
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic                           in_centroid,
    // Sized for the large build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [     CLOCK_W-1:0] in_clock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [      DISP_W-1:0] in_disp,
    input  logic        [      FREQ_W-1:0] in_khat,
    output logic                           out_valid,
    output logic                           out_centroid,
    output cpx_t        [ENGINE_LANES-1:0] out_coef
);

  localparam int LOG2N = log2_of(POINTS);
  localparam int CLOCKS = engine_clocks(POINTS, ENGINE_LANES);
  localparam int BIN_TO_OFFSET = FREQ_W - LOG2N;
  localparam int BIN_TO_TABLE = TABLE_PHASE_W - LOG2N;
  localparam int QUARTER_W = TABLE_PHASE_W - 2;
  localparam int TABLE_W = bmj_cd_pkg::TABLE_W;
  localparam int BETA_PRODUCT_W = DISP_W + bmj_cd_pkg::BETA_SCALE_W;
  localparam int LOW_W = 16;
  localparam int HIGH_W = OFFSET_SQ_W - LOW_W;
  localparam int PART_LOW_W = BETA_W + LOW_W + 1;
  localparam int PART_HIGH_W = BETA_W + HIGH_W + 1;
  localparam int ROUND_BIT = PHASE_PRODUCT_W - TABLE_PHASE_W - 1;

  // --------------------------------------------------------------------------
  // Bin index table
  // --------------------------------------------------------------------------
  // Lane l at clock c holds bin bitrev(lanes * c + l), so each lane keeps its own
  // short list of bins.
  typedef logic [ENGINE_LANES-1:0][CLOCKS-1:0][LOG2N-1:0] bin_table_t;

  function automatic bin_table_t make_bin_table();
    bin_table_t table_value;
    for (int l = 0; l < ENGINE_LANES; l++) begin
      for (int c = 0; c < CLOCKS; c++) begin
        table_value[l][c] = LOG2N'(lane_bin(POINTS, ENGINE_LANES, c, l));
      end
    end
    return table_value;
  endfunction

  localparam bin_table_t BIN_TABLE = make_bin_table();
  localparam int CLOCK_INDEX_W = (CLOCKS > 1) ? $clog2(CLOCKS) : 1;

  // --------------------------------------------------------------------------
  // Stage 1: dispersion product, offsets from k-hat
  // --------------------------------------------------------------------------
  logic                                                valid_s1;
  logic                                                centroid_s1;
  logic signed [BETA_PRODUCT_W-1:0]                    beta_product_s1;
  logic        [  ENGINE_LANES-1:0][       FREQ_W-1:0] offset_s1;
  logic        [  ENGINE_LANES-1:0][TABLE_PHASE_W-1:0] bin_phase_s1;

  always_ff @(posedge clk) begin
    beta_product_s1 <= in_disp * bmj_cd_pkg::BETA_SCALE;
    for (int l = 0; l < ENGINE_LANES; l++) begin
      offset_s1[l]    <= {BIN_TABLE[l][in_clock[CLOCK_INDEX_W-1:0]], BIN_TO_OFFSET'(0)} - in_khat;
      bin_phase_s1[l] <= {BIN_TABLE[l][in_clock[CLOCK_INDEX_W-1:0]], BIN_TO_TABLE'(0)};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: beta, squared offsets
  // --------------------------------------------------------------------------
  logic        [  ENGINE_LANES-1:0][  OFFSET_SQ_W-1:0] offset_sq_s2;
  logic        [  ENGINE_LANES-1:0][TABLE_PHASE_W-1:0] bin_phase_s2;
  logic                                                valid_s2;
  logic                                                centroid_s2;

  // The upper bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [BETA_PRODUCT_W-1:0]                    beta_rounded_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beta_rounded_s1 = (beta_product_s1 + BETA_PRODUCT_W'(1 << (BETA_DROP - 1))) >>> BETA_DROP;

  // Each lane has its own copy of beta, so that no register drives the
  // products of more than one lane. The copies are kept, or synthesis merges
  // them back into one register.
  (* keep *) logic signed [BETA_W-1:0] beta_s2[ENGINE_LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      beta_s2[l]      <= beta_rounded_s1[BETA_W-1:0];
      offset_sq_s2[l] <= OFFSET_SQ_W'($signed(offset_s1[l]) * $signed(offset_s1[l]));
      bin_phase_s2[l] <= bin_phase_s1[l];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: partial phase products
  // --------------------------------------------------------------------------
  logic [ENGINE_LANES-1:0][   PART_LOW_W-1:0] part_low_s3;
  logic [ENGINE_LANES-1:0][  PART_HIGH_W-1:0] part_high_s3;
  logic [ENGINE_LANES-1:0][TABLE_PHASE_W-1:0] bin_phase_s3;
  logic                                       valid_s3;
  logic                                       centroid_s3;

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      part_low_s3[l] <= PART_LOW_W'(beta_s2[l] * $signed({1'b0, offset_sq_s2[l][LOW_W-1:0]}));
      part_high_s3[l] <= PART_HIGH_W'(beta_s2[l] * $signed(
          {1'b0, offset_sq_s2[l][OFFSET_SQ_W-1:LOW_W]}
      ));
      bin_phase_s3[l] <= bin_phase_s2[l];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: phase in turns, rounded to the table
  // --------------------------------------------------------------------------
  // Only the phase modulo one turn is kept, so the upper product bits drop.
  logic [ENGINE_LANES-1:0][  TABLE_PHASE_W-1:0] phase_s4;
  logic                                         valid_s4;
  logic                                         centroid_s4;

  // Bits below the table resolution are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENGINE_LANES-1:0][PHASE_PRODUCT_W-1:0] phase_full_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      phase_full_s3[l] = {part_high_s3[l][PHASE_PRODUCT_W-LOW_W-1:0], LOW_W'(0)}
          + PHASE_PRODUCT_W'($signed(part_low_s3[l])) + (PHASE_PRODUCT_W'(1) << ROUND_BIT);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      phase_s4[l] <= centroid_s3 ? bin_phase_s3[l] :
          phase_full_s3[l][PHASE_PRODUCT_W-1-:TABLE_PHASE_W];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: table lookup
  // --------------------------------------------------------------------------
  logic [ENGINE_LANES-1:0][        1:0] quadrant_s5;
  logic [ENGINE_LANES-1:0][TABLE_W-1:0] cos_s5;
  logic [ENGINE_LANES-1:0][TABLE_W-1:0] sin_s5;
  logic                                 valid_s5;
  logic                                 centroid_s5;

  for (genvar l = 0; l < ENGINE_LANES; l++) begin : g_lookup
    logic [TABLE_W-1:0] rom_cos;
    logic [TABLE_W-1:0] rom_sin;

    bmj_sincos_rom u_rom (
        .in_address(phase_s4[l][QUARTER_W-1:0]),
        .out_cos   (rom_cos),
        .out_sin   (rom_sin)
    );

    always_ff @(posedge clk) begin
      quadrant_s5[l] <= phase_s4[l][TABLE_PHASE_W-1-:2];
      cos_s5[l]      <= rom_cos;
      sin_s5[l]      <= rom_sin;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: quadrant, exp(-j 2 pi phase)
  // --------------------------------------------------------------------------
  cpx_t        [ENGINE_LANES-1:0]               coef_s6;
  logic                                         valid_s6;
  logic                                         centroid_s6;

  logic signed [ENGINE_LANES-1:0][SAMPLE_W-1:0] cos_signed_s5;
  logic signed [ENGINE_LANES-1:0][SAMPLE_W-1:0] sin_signed_s5;

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      cos_signed_s5[l] = SAMPLE_W'(cos_s5[l]);
      sin_signed_s5[l] = SAMPLE_W'(sin_s5[l]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      case (quadrant_s5[l])
        2'd0:    coef_s6[l] <= '{re: cos_signed_s5[l], im: -sin_signed_s5[l]};
        2'd1:    coef_s6[l] <= '{re: -sin_signed_s5[l], im: -cos_signed_s5[l]};
        2'd2:    coef_s6[l] <= '{re: -cos_signed_s5[l], im: sin_signed_s5[l]};
        default: coef_s6[l] <= '{re: sin_signed_s5[l], im: cos_signed_s5[l]};
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Marks
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  // The centroid mark selects only data that the valid mark qualifies, so it
  // has no reset
  always_ff @(posedge clk) begin
    centroid_s1 <= in_centroid;
    centroid_s2 <= centroid_s1;
    centroid_s3 <= centroid_s2;
    centroid_s4 <= centroid_s3;
    centroid_s5 <= centroid_s4;
    centroid_s6 <= centroid_s5;
  end

  assign out_valid    = valid_s6;
  assign out_centroid = centroid_s6;
  assign out_coef     = coef_s6;

endmodule
