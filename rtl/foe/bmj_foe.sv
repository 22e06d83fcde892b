// ============================================================================
// bmj_foe.sv
// Frequency-offset estimator and per-symbol derotator
// ============================================================================

module bmj_foe
  import bmj_pkg::*;
  import bmj_foe_tables_pkg::*;
#(
    parameter int SYMBOLS = SYMS
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only its own fields of the configuration
    input  ch_cfg_t                   cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  cpx_t        [SYMBOLS-1:0] in_x,
    input  cpx_t        [SYMBOLS-1:0] in_y,
    input  side_t                     in_side,
    output cpx_t        [SYMBOLS-1:0] out_x,
    output cpx_t        [SYMBOLS-1:0] out_y,
    output side_t                     out_side,
    output theta_t      [SYMBOLS-1:0] out_phase,
    output logic signed [PHASE_W-1:0] out_step
);

  localparam int AVG_W = 27;
  localparam int STEP_W = ANGLE_W;
  localparam int PHASE_INDEX_W = SIN_INDEX_BITS + 2;
  localparam int COEF_W = 16;
  localparam int SYMS_LOG2 = $clog2(SYMS);
  localparam int LOW_W = 3;
  localparam int INDEX_SHIFT = STEP_W - PHASE_INDEX_W;
  localparam int STATUS_SHIFT = STEP_W - PHASE_W;

  localparam logic signed [STEP_W-1:0] STATUS_HALF = STEP_W'(1) <<< (STATUS_SHIFT - 1);

  // Derotator stages: phase add, index, table (2), rotation (3)
  localparam int ROT_DONE = 7;
  localparam int TAIL = LAT_FOE - ROT_DONE;
  localparam int PHASE_OUT = LAT_FOE - 2;

  // --------------------------------------------------------------------------
  // Estimator
  // --------------------------------------------------------------------------
  logic                      avg_valid;
  logic signed [  AVG_W-1:0] avg_re;
  logic signed [  AVG_W-1:0] avg_im;
  logic                      angle_valid;
  logic signed [ANGLE_W-1:0] angle;

  // A reduced SYMBOLS gives the estimator zeros for the other symbols, and
  // synthesis removes their logic
  cpx_t        [   SYMS-1:0] est_x;
  cpx_t        [   SYMS-1:0] est_y;

  assign est_x = $bits(est_x)'(in_x);
  assign est_y = $bits(est_y)'(in_y);

  bmj_foe_est #(
      .AVG_W(AVG_W)
  ) u_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_avg_log2  (cfg.foe_avg_log2),
      .in_x          (est_x),
      .in_y          (est_y),
      .in_valid      (in_side.valid),
      .in_ring_select(cfg.foe_ring_select && in_side.modulation == MOD_16QAM),
      .out_valid     (avg_valid),
      .out_re        (avg_re),
      .out_im        (avg_im)
  );

  bmj_cordic_vec #(
      .IN_W         (AVG_W),
      .ANGLE_W      (ANGLE_W),
      .ITERATIONS   (CORDIC_ITER),
      .GUARD_W      (2),
      .ANGLE_GUARD_W(0)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (avg_valid),
      .in_re    (avg_re),
      .in_im    (avg_im),
      .out_valid(angle_valid),
      .out_angle(angle)
  );

  // --------------------------------------------------------------------------
  // Step per symbol
  // --------------------------------------------------------------------------
  logic signed [STEP_W-1:0] est_step_q;
  logic                     est_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_step_q <= '0;
      est_load_q <= 1'b0;
    end else begin
      est_load_q <= angle_valid && cfg.foe_en;
      if (angle_valid && cfg.foe_en) begin
        est_step_q <= angle >>> 2;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_step <= '0;
    end else if (est_load_q) begin
      out_step <= PHASE_W'((est_step_q + STATUS_HALF) >>> STATUS_SHIFT);
    end
  end

  // --------------------------------------------------------------------------
  // Symbol offsets i * step
  // --------------------------------------------------------------------------
  // The offsets and the applied step change in the same clock, so every word
  // sees one step and phi_word stays continuous.
  logic [STEP_W-1:0] offset_low_q   [SYMBOLS];
  logic [STEP_W-1:0] offset_high_q  [SYMBOLS];
  logic [STEP_W-1:0] offset_q       [SYMBOLS];
  logic [STEP_W-1:0] pend_step_q;
  logic [STEP_W-1:0] applied_step_q;
  logic              offset_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_load_q <= 1'b0;
    end else begin
      offset_load_q <= est_load_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_step_q <= '0;
      for (int i = 0; i < SYMBOLS; i++) begin
        offset_low_q[i]  <= '0;
        offset_high_q[i] <= '0;
      end
    end else if (est_load_q) begin
      pend_step_q <= est_step_q;
      for (int i = 0; i < SYMBOLS; i++) begin
        offset_low_q[i]  <= est_step_q * STEP_W'(i % (1 << LOW_W));
        offset_high_q[i] <= est_step_q * STEP_W'(i >> LOW_W);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_step_q <= '0;
      for (int i = 0; i < SYMBOLS; i++) begin
        offset_q[i] <= '0;
      end
    end else if (offset_load_q) begin
      applied_step_q <= pend_step_q;
      for (int i = 0; i < SYMBOLS; i++) begin
        offset_q[i] <= offset_low_q[i] + (offset_high_q[i] << LOW_W);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Word phase
  // --------------------------------------------------------------------------
  logic [STEP_W-1:0] word_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_phase_q <= '0;
    end else begin
      word_phase_q <= word_phase_q + (applied_step_q << SYMS_LOG2);
    end
  end

  // --------------------------------------------------------------------------
  // Symbol phase and table index
  // --------------------------------------------------------------------------
  logic [       STEP_W-1:0] symbol_phase_s1[SYMBOLS];
  logic [PHASE_INDEX_W-1:0] phase_index_s2 [SYMBOLS];
  cpx_t [      SYMBOLS-1:0] x_s1;
  cpx_t [      SYMBOLS-1:0] y_s1;

  always_ff @(posedge clk) begin
    x_s1 <= in_x;
    y_s1 <= in_y;
    for (int i = 0; i < SYMBOLS; i++) begin
      symbol_phase_s1[i] <= word_phase_q + offset_q[i];
      phase_index_s2[i] <= PHASE_INDEX_W'((symbol_phase_s1[i] + (STEP_W'(1) << (INDEX_SHIFT - 1)))
                                          >> INDEX_SHIFT);
    end
  end

  // --------------------------------------------------------------------------
  // Derotation
  // --------------------------------------------------------------------------
  cpx_t [SYMBOLS-1:0] x_s4;
  cpx_t [SYMBOLS-1:0] y_s4;
  cpx_t [SYMBOLS-1:0] x_s7;
  cpx_t [SYMBOLS-1:0] y_s7;

  bmj_delay #(
      .WIDTH ($bits(cpx_t) * SYMBOLS * 2),
      .STAGES(3)
  ) u_data_delay (
      .clk     (clk),
      .in_data ({x_s1, y_s1}),
      .out_data({x_s4, y_s4})
  );

  for (genvar i = 0; i < SYMBOLS; i++) begin : g_symbol
    logic signed [COEF_W-1:0] cos_s4;
    logic signed [COEF_W-1:0] sin_s4;

    bmj_foe_sincos #(
        .COEF_W(COEF_W)
    ) u_sincos (
        .clk     (clk),
        .in_phase(phase_index_s2[i]),
        .out_cos (cos_s4),
        .out_sin (sin_s4)
    );

    bmj_foe_rotate #(
        .COEF_W(COEF_W)
    ) u_rotate_x (
        .clk       (clk),
        .in_symbol (x_s4[i]),
        .in_cos    (cos_s4),
        .in_sin    (sin_s4),
        .out_symbol(x_s7[i])
    );

    bmj_foe_rotate #(
        .COEF_W(COEF_W)
    ) u_rotate_y (
        .clk       (clk),
        .in_symbol (y_s4[i]),
        .in_cos    (cos_s4),
        .in_sin    (sin_s4),
        .out_symbol(y_s7[i])
    );
  end

  // --------------------------------------------------------------------------
  // Output alignment
  // --------------------------------------------------------------------------
  theta_t [SYMBOLS-1:0] phase_s2;

  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) begin
      phase_s2[i] = {phase_index_s2[i], (PHASE_W - PHASE_INDEX_W)'(0)};
    end
  end

  bmj_delay #(
      .WIDTH ($bits(cpx_t) * SYMBOLS * 2),
      .STAGES(TAIL)
  ) u_out_delay (
      .clk     (clk),
      .in_data ({x_s7, y_s7}),
      .out_data({out_x, out_y})
  );

  bmj_delay #(
      .WIDTH ($bits(theta_t) * SYMBOLS),
      .STAGES(PHASE_OUT)
  ) u_phase_delay (
      .clk     (clk),
      .in_data (phase_s2),
      .out_data(out_phase)
  );

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(LAT_FOE)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_side),
      .out_data(out_side)
  );

endmodule
