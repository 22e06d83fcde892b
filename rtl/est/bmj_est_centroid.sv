// ============================================================================
// bmj_est_centroid.sv
// Power-spectrum centroid and offset estimate
// ============================================================================

module bmj_est_centroid
  import bmj_pkg::*;
  import bmj_est_pkg::*;
#(
    parameter int ENGINE_LANES = EST_LANES
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic                    in_first,
    input  logic                    in_last,
    input  cpx_t [ENGINE_LANES-1:0] in_data,
    input  cpx_t [ENGINE_LANES-1:0] in_coef,
    output logic                    out_valid,
    output logic [      FREQ_W-1:0] out_khat
);

  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int PRODUCT_W = BIN_POWER_W + SAMPLE_W + 1;
  localparam int GROUPS = ENGINE_LANES / 4;  // first sums of four lanes each
  localparam int HALF_GROUPS = GROUPS / 2;
  localparam int TREE1_W = PRODUCT_W + 2;
  localparam int TREE2_W = TREE1_W + $clog2(HALF_GROUPS);
  localparam int ALIGN = COEF_LATENCY - 2;
  localparam int CORDIC_STEPS = 18;

  // --------------------------------------------------------------------------
  // Bin power
  // --------------------------------------------------------------------------
  logic [ENGINE_LANES-1:0][SQUARE_W-1:0] square_re_s1;
  logic [ENGINE_LANES-1:0][SQUARE_W-1:0] square_im_s1;
  logic [ENGINE_LANES-1:0][BIN_POWER_W-1:0] power_s2;
  // Low bits of the bin power are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENGINE_LANES-1:0][SQUARE_W:0] power_sum_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      power_sum_s1[l] = (SQUARE_W + 1)'(square_re_s1[l]) + (SQUARE_W + 1)'(square_im_s1[l]);
    end
  end

  logic [ALIGN-1:0][ENGINE_LANES-1:0][BIN_POWER_W-1:0] power_line_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      square_re_s1[l] <= SQUARE_W'(in_data[l].re * in_data[l].re);
      square_im_s1[l] <= SQUARE_W'(in_data[l].im * in_data[l].im);
    end
    for (int l = 0; l < ENGINE_LANES; l++) begin
      power_s2[l] <= power_sum_s1[l][SQUARE_W-:BIN_POWER_W];
    end
    power_line_q[0] <= power_s2;
    for (int s = 1; s < ALIGN; s++) begin
      power_line_q[s] <= power_line_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Weighting by exp(-j 2 pi k / N) and lane sum
  // --------------------------------------------------------------------------
  logic [ENGINE_LANES-1:0][PRODUCT_W-1:0] weighted_re_s7;
  logic [ENGINE_LANES-1:0][PRODUCT_W-1:0] weighted_im_s7;
  logic [GROUPS-1:0][TREE1_W-1:0] tree_re_s8;
  logic [GROUPS-1:0][TREE1_W-1:0] tree_im_s8;
  logic [1:0][TREE2_W-1:0] tree_re_s9;
  logic [1:0][TREE2_W-1:0] tree_im_s9;
  logic [GROUPS-1:0][TREE1_W-1:0] group_re_s7;
  logic [GROUPS-1:0][TREE1_W-1:0] group_im_s7;
  logic [1:0][TREE2_W-1:0] half_re_s8;
  logic [1:0][TREE2_W-1:0] half_im_s8;
  logic signed [CENTROID_W-1:0] sum_re_q;
  logic signed [CENTROID_W-1:0] sum_im_q;

  // Sums of four lanes, then of half the groups each
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_re_s7[g] = '0;
      group_im_s7[g] = '0;
      for (int l = 4 * g; l < 4 * g + 4; l++) begin
        group_re_s7[g] = group_re_s7[g] + TREE1_W'($signed(weighted_re_s7[l]));
        group_im_s7[g] = group_im_s7[g] + TREE1_W'($signed(weighted_im_s7[l]));
      end
    end
    for (int h = 0; h < 2; h++) begin
      half_re_s8[h] = '0;
      half_im_s8[h] = '0;
      for (int g = h * HALF_GROUPS; g < (h + 1) * HALF_GROUPS; g++) begin
        half_re_s8[h] = half_re_s8[h] + TREE2_W'($signed(tree_re_s8[g]));
        half_im_s8[h] = half_im_s8[h] + TREE2_W'($signed(tree_im_s8[g]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      weighted_re_s7[l] <= PRODUCT_W'($signed({1'b0, power_line_q[ALIGN-1][l]}) * in_coef[l].re);
      weighted_im_s7[l] <= PRODUCT_W'($signed({1'b0, power_line_q[ALIGN-1][l]}) * in_coef[l].im);
    end
    tree_re_s8 <= group_re_s7;
    tree_im_s8 <= group_im_s7;
    tree_re_s9 <= half_re_s8;
    tree_im_s9 <= half_im_s8;
  end

  // --------------------------------------------------------------------------
  // Marks
  // --------------------------------------------------------------------------
  localparam int MARK_STAGES = COEF_LATENCY + 3;

  logic [  MARK_STAGES:1] valid_line_q;
  logic [MARK_STAGES-1:1] first_line_q;
  logic [  MARK_STAGES:1] last_line_q;
  logic                   valid_s9;
  logic                   first_s9;
  logic                   cordic_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line_q   <= '0;
      cordic_start_q <= 1'b0;
    end else begin
      valid_line_q   <= {valid_line_q[MARK_STAGES-1:1], in_valid};
      cordic_start_q <= valid_line_q[MARK_STAGES] && last_line_q[MARK_STAGES];
    end
  end

  // The first and last marks are read only with the valid mark, so they have
  // no reset
  always_ff @(posedge clk) begin
    first_line_q <= {first_line_q[MARK_STAGES-2:1], in_first};
    last_line_q  <= {last_line_q[MARK_STAGES-1:1], in_last};
  end

  // The marks that steer the accumulators have no reset, so that no clear arc
  // starts the wide adders. The valid mark reloads from cleared stages at
  // every edge, and so is low from the first edge in reset.
  always_ff @(posedge clk) begin
    valid_s9 <= valid_line_q[MARK_STAGES-1];
    first_s9 <= first_line_q[MARK_STAGES-1];
  end

  // --------------------------------------------------------------------------
  // Accumulation over the snapshot
  // --------------------------------------------------------------------------
  // The two half sums and the running sum are compressed to two words, which
  // a carry-select adder resolves. The first word of a snapshot starts from
  // zero.
  logic [CENTROID_W-1:0] base_re_s9;
  logic [CENTROID_W-1:0] base_im_s9;
  logic [CENTROID_W-1:0] half0_re_s9;
  logic [CENTROID_W-1:0] half0_im_s9;
  logic [CENTROID_W-1:0] half1_re_s9;
  logic [CENTROID_W-1:0] half1_im_s9;
  logic [CENTROID_W-1:0] save_sum_re_s9;
  logic [CENTROID_W-1:0] save_sum_im_s9;
  logic [CENTROID_W-1:0] save_carry_re_s9;
  logic [CENTROID_W-1:0] save_carry_im_s9;
  logic [CENTROID_W-1:0] sum_re_next;
  logic [CENTROID_W-1:0] sum_im_next;

  assign base_re_s9 = first_s9 ? '0 : sum_re_q;
  assign base_im_s9 = first_s9 ? '0 : sum_im_q;
  assign half0_re_s9 = CENTROID_W'($signed(tree_re_s9[0]));
  assign half0_im_s9 = CENTROID_W'($signed(tree_im_s9[0]));
  assign half1_re_s9 = CENTROID_W'($signed(tree_re_s9[1]));
  assign half1_im_s9 = CENTROID_W'($signed(tree_im_s9[1]));

  assign save_sum_re_s9 = base_re_s9 ^ half0_re_s9 ^ half1_re_s9;
  assign save_sum_im_s9 = base_im_s9 ^ half0_im_s9 ^ half1_im_s9;
  assign save_carry_re_s9 = (base_re_s9 & half0_re_s9 | base_re_s9 & half1_re_s9 |
                             half0_re_s9 & half1_re_s9) << 1;
  assign save_carry_im_s9 = (base_im_s9 & half0_im_s9 | base_im_s9 & half1_im_s9 |
                             half0_im_s9 & half1_im_s9) << 1;

  bmj_est_select_add #(
      .WIDTH(CENTROID_W)
  ) u_sum_re_add (
      .in_a   (save_sum_re_s9),
      .in_b   (save_carry_re_s9),
      .out_sum(sum_re_next)
  );

  bmj_est_select_add #(
      .WIDTH(CENTROID_W)
  ) u_sum_im_add (
      .in_a   (save_sum_im_s9),
      .in_b   (save_carry_im_s9),
      .out_sum(sum_im_next)
  );

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      sum_re_q <= sum_re_next;
      sum_im_q <= sum_im_next;
    end
  end

  // --------------------------------------------------------------------------
  // Angle
  // --------------------------------------------------------------------------
  // The weights carry exp(-j...), so the conjugate sum has the angle of +k-hat.
  logic signed [CORDIC_IN_W-1:0] cordic_re;
  logic signed [CORDIC_IN_W-1:0] cordic_im;

  assign cordic_re = sum_re_q[CORDIC_LOW+:CORDIC_IN_W];
  assign cordic_im = -sum_im_q[CORDIC_LOW+:CORDIC_IN_W];

  bmj_cordic_vec #(
      .IN_W         (CORDIC_IN_W),
      .ANGLE_W      (FREQ_W),
      .ITERATIONS   (CORDIC_STEPS),
      .GUARD_W      (0),
      .ANGLE_GUARD_W(4)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_start_q),
      .in_re    (cordic_re),
      .in_im    (cordic_im),
      .out_valid(out_valid),
      .out_angle(out_khat)
  );

endmodule
