// ============================================================================
// bmj_bps.sv
// Blind phase search carrier recovery, per polarization
// ============================================================================

module bmj_bps
  import bmj_pkg::*;
  import bmj_foe_tables_pkg::*;
#(
    parameter int SYMBOLS     = SYMS,
    parameter int TEST_PHASES = 32
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only its own fields of the configuration
    input  ch_cfg_t                                   cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  cpx_t        [   SYMBOLS-1:0]              in_x,
    input  cpx_t        [   SYMBOLS-1:0]              in_y,
    input  side_t                                     in_side,
    input  theta_t      [           1:0][SYMBOLS-1:0] in_phase,
    input  pilot_info_t [           1:0]              in_pilot_info,
    output cpx_t        [   SYMBOLS-1:0]              out_x,
    output cpx_t        [   SYMBOLS-1:0]              out_y,
    output side_t                                     out_side,
    output pilot_info_t [           1:0]              out_pilot_info,
    output grad_ret_t                                 out_grad,
    output logic        [SLIP_CNT_W-1:0]              out_slips
);

  localparam int INDEX_W = $clog2(TEST_PHASES);
  localparam int DIST_W = 17;
  localparam int SUM_W = 22;
  localparam int COEF_W = 16;
  localparam int COUNT_W = $clog2(SYMBOLS) + 1;
  localparam int TABLE_STEP = (1 << SIN_INDEX_BITS) / TEST_PHASES;
  localparam int STEP_SHIFT = PHASE_W - 2 - INDEX_W;  // pi/64 is 2**9 phase units
  localparam int TURN_SHIFT = PHASE_W - 2;  // quarter turn
  localparam int GRAD_STEP = SYMBOLS / GRAD_SYMS;
  localparam int GRAD_OFFSET_W = $clog2(GRAD_STEP);

  // Stage of each result, counted from the input port
  localparam int ST_DIST = 8;
  localparam int ST_INDEX = 19;
  localparam int ST_UNWRAP = 24;
  localparam int ST_ROTATE = 28;
  localparam int ST_DECIDE = 29;

  localparam logic signed [SAMPLE_W-1:0] QPSK_LEVEL = SAMPLE_W'(2896);
  localparam logic signed [SAMPLE_W-1:0] QAM_INNER = SAMPLE_W'(1295);
  localparam logic signed [SAMPLE_W-1:0] QAM_OUTER = SAMPLE_W'(3886);
  localparam logic signed [SAMPLE_W-1:0] QAM_BORDER = SAMPLE_W'(2591);

  // Gradient symbol g of a word is g * GRAD_STEP plus the word's place in
  // the update period, modulo GRAD_STEP
  function automatic int grad_symbol(int g, logic [GRAD_OFFSET_W-1:0] offset);
    return g * GRAD_STEP + int'(offset);
  endfunction

  // --------------------------------------------------------------------------
  // Control beside the data
  // --------------------------------------------------------------------------
  logic [  LAT_BPS:1]                    valid_q;
  mod_e [  LAT_BPS:1]                    modulation_q;
  logic [ST_ROTATE:1][GRAD_OFFSET_W-1:0] grad_offset_q;
  logic [ ST_INDEX:1][              1:0] locked_q;
  logic [ ST_INDEX:1][              1:0] change_q;
  logic [        1:0]                    in_locked;
  logic [        1:0]                    in_change;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      in_locked[p] = in_pilot_info[p].state == PILOT_LOCKED;
      in_change[p] = in_pilot_info[p].change;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= '0;
      modulation_q  <= {LAT_BPS{MOD_QPSK}};
      grad_offset_q <= '0;
      locked_q      <= '0;
      change_q      <= '0;
    end else begin
      valid_q       <= {valid_q[LAT_BPS-1:1], in_side.valid};
      modulation_q  <= {modulation_q[LAT_BPS-1:1], in_side.modulation};
      grad_offset_q <= {grad_offset_q[ST_ROTATE-1:1], in_side.grad_pos[GRAD_OFFSET_W-1:0]};
      locked_q      <= {locked_q[ST_INDEX-1:1], in_locked};
      change_q      <= {change_q[ST_INDEX-1:1], in_change};
    end
  end

  // The distance units and windows take their marks one clock late, from
  // copies without reset, because a reset register there would start a late
  // path through its clear pin into every instance. The copies load the
  // cleared marks at the first edge in reset.
  logic dist_valid_s2;
  mod_e dist_modulation_s2;
  logic window_valid_s9;

  always_ff @(posedge clk) begin
    dist_valid_s2      <= valid_q[1];
    dist_modulation_s2 <= modulation_q[1];
    window_valid_s9    <= valid_q[ST_DIST];
  end

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(LAT_BPS)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_side),
      .out_data(out_side)
  );

  bmj_delay_ctl #(
      .WIDTH ($bits(pilot_info_t) * 2),
      .STAGES(LAT_BPS)
  ) u_pilot_info_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_pilot_info),
      .out_data(out_pilot_info)
  );

  // A change flag on an invalid word is kept until the next valid word,
  // because the first jump of that word is taken from the last valid
  // estimate before the gap
  logic [1:0] gap_change_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_change_q <= '0;
    end else if (valid_q[ST_INDEX]) begin
      gap_change_q <= '0;
    end else begin
      gap_change_q <= gap_change_q | change_q[ST_INDEX];
    end
  end

  // Slips of a word count only if it is unlocked and no change of the phase
  // source lies in it, in the next word (one stage behind) or in the gap
  // before it
  logic [1:0] count_s19;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      count_s19[p] = !locked_q[ST_INDEX][p] && !change_q[ST_INDEX][p] &&
          !change_q[ST_INDEX-1][p] && !gap_change_q[p];
    end
  end

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------
  cpx_t   [SYMBOLS-1:0]                x_s1;
  cpx_t   [SYMBOLS-1:0]                y_s1;
  theta_t [        1:0][GRAD_SYMS-1:0] grad_phase_s1;

  always_ff @(posedge clk) begin
    x_s1 <= in_x;
    y_s1 <= in_y;
    for (int p = 0; p < 2; p++) begin
      for (int g = 0; g < GRAD_SYMS; g++) begin
        grad_phase_s1[p][g] <= in_phase[p][grad_symbol(g, in_side.grad_pos[GRAD_OFFSET_W-1:0])];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Search, one per polarization
  // --------------------------------------------------------------------------
  logic signed [INDEX_W-1:0] search_s24  [2] [SYMBOLS];
  logic        [        1:0] quadrant_s24[2] [SYMBOLS];
  logic        [COUNT_W-1:0] slips_s24   [2];

  for (genvar p = 0; p < 2; p++) begin : g_pol
    logic [ DIST_W-1:0] dist_s8  [SYMBOLS] [TEST_PHASES];
    logic [  SUM_W-1:0] sum_s16  [SYMBOLS] [TEST_PHASES];
    logic [INDEX_W-1:0] index_s19[SYMBOLS];

    for (genvar i = 0; i < SYMBOLS; i++) begin : g_symbol
      bmj_bps_dist #(
          .TEST_PHASES(TEST_PHASES),
          .DIST_W     (DIST_W)
      ) u_dist (
          .clk          (clk),
          .in_symbol    ((p == 0) ? x_s1[i] : y_s1[i]),
          .in_modulation(dist_modulation_s2),
          .in_valid     (dist_valid_s2),
          .out_dist     (dist_s8[i])
      );

      bmj_bps_argmin #(
          .TEST_PHASES(TEST_PHASES),
          .SUM_W      (SUM_W)
      ) u_argmin (
          .clk      (clk),
          .in_sum   (sum_s16[i]),
          .out_index(index_s19[i])
      );
    end

    bmj_bps_window #(
        .SYMBOLS    (SYMBOLS),
        .TEST_PHASES(TEST_PHASES),
        .DIST_W     (DIST_W),
        .SUM_W      (SUM_W)
    ) u_window (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_half_window(cfg.bps_half_window),
        .in_dist        (dist_s8),
        .in_valid       (window_valid_s9),
        .out_sum        (sum_s16)
    );

    bmj_bps_unwrap #(
        .SYMBOLS(SYMBOLS),
        .INDEX_W(INDEX_W)
    ) u_unwrap (
        .clk               (clk),
        .rst_n             (rst_n),
        .cfg_slip_threshold(cfg.bps_slip_threshold),
        .in_index          (index_s19),
        .in_valid          (valid_q[ST_INDEX]),
        .in_locked         (locked_q[ST_INDEX][p]),
        .in_count          (count_s19[p]),
        .out_search        (search_s24[p]),
        .out_quadrant      (quadrant_s24[p]),
        .out_slips         (slips_s24[p])
    );
  end

  // --------------------------------------------------------------------------
  // Symbols and phases delayed to the estimates
  // --------------------------------------------------------------------------
  cpx_t   [SYMBOLS-1:0]                x_s24;
  cpx_t   [SYMBOLS-1:0]                y_s24;
  theta_t [        1:0][GRAD_SYMS-1:0] grad_phase_s24;

  bmj_delay #(
      .WIDTH ($bits(cpx_t) * SYMBOLS * 2),
      .STAGES(ST_UNWRAP - 1)
  ) u_data_delay (
      .clk     (clk),
      .in_data ({x_s1, y_s1}),
      .out_data({x_s24, y_s24})
  );

  bmj_delay #(
      .WIDTH ($bits(theta_t) * GRAD_SYMS * 2),
      .STAGES(ST_UNWRAP - 1)
  ) u_phase_delay (
      .clk     (clk),
      .in_data (grad_phase_s1),
      .out_data(grad_phase_s24)
  );

  // --------------------------------------------------------------------------
  // Quadrant, test phase coefficients and total phase
  // --------------------------------------------------------------------------
  function automatic logic signed [SAMPLE_W-1:0] negate(logic signed [SAMPLE_W-1:0] value);
    return (value == {1'b1, {(SAMPLE_W - 1) {1'b0}}}) ? {1'b0, {(SAMPLE_W - 1) {1'b1}}} : -value;
  endfunction

  // y * exp(-j * quadrant * pi/2)
  function automatic cpx_t quarter_turn(cpx_t value, logic [1:0] quadrant);
    cpx_t result;
    case (quadrant)
      2'd0: result = value;
      2'd1: result = '{re: value.im, im: negate(value.re)};
      2'd2: result = '{re: negate(value.re), im: negate(value.im)};
      default: result = '{re: negate(value.im), im: value.re};
    endcase
    return result;
  endfunction

  function automatic logic signed [COEF_W-1:0] search_cos(logic signed [INDEX_W-1:0] search);
    logic [INDEX_W-1:0] magnitude;
    magnitude = (search < 0) ? INDEX_W'(-search) : INDEX_W'(search);
    return COEF_W'(SIN_QUARTER[(1<<SIN_INDEX_BITS)-TABLE_STEP*int'(magnitude)]);
  endfunction

  function automatic logic signed [COEF_W-1:0] search_sin(logic signed [INDEX_W-1:0] search);
    logic [INDEX_W-1:0] magnitude;
    magnitude = (search < 0) ? INDEX_W'(-search) : INDEX_W'(search);
    return (search < 0) ? -COEF_W'(SIN_QUARTER[TABLE_STEP*int'(magnitude)])
                        : COEF_W'(SIN_QUARTER[TABLE_STEP*int'(magnitude)]);
  endfunction

  cpx_t        [   SYMBOLS-1:0] turned_s25[2];
  logic signed [    COEF_W-1:0] cos_s25   [2] [SYMBOLS];
  logic signed [    COEF_W-1:0] sin_s25   [2] [SYMBOLS];
  theta_t      [ GRAD_SYMS-1:0] theta_s25 [2];
  logic        [SLIP_CNT_W-1:0] slips_s25;

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      turned_s25[0][i] <= quarter_turn(x_s24[i], quadrant_s24[0][i]);
      turned_s25[1][i] <= quarter_turn(y_s24[i], quadrant_s24[1][i]);
      for (int p = 0; p < 2; p++) begin
        cos_s25[p][i] <= search_cos(search_s24[p][i]);
        sin_s25[p][i] <= search_sin(search_s24[p][i]);
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int g = 0; g < GRAD_SYMS; g++) begin
        theta_s25[p][g] <= grad_phase_s24[p][g] +
            (PHASE_W'(quadrant_s24[p][grad_symbol(g, grad_offset_q[ST_UNWRAP])]) << TURN_SHIFT) +
            (PHASE_W'(search_s24[p][grad_symbol(g, grad_offset_q[ST_UNWRAP])]) << STEP_SHIFT);
      end
    end
    // Slips of words from before a short reset are still in the unwrap
    slips_s25 <= valid_q[ST_UNWRAP] ? SLIP_CNT_W'(slips_s24[0]) + SLIP_CNT_W'(slips_s24[1]) : '0;
  end

  // --------------------------------------------------------------------------
  // Rotation by the search phase
  // --------------------------------------------------------------------------
  cpx_t [SYMBOLS-1:0] rotated_s28[2];

  for (genvar p = 0; p < 2; p++) begin : g_rotate_pol
    for (genvar i = 0; i < SYMBOLS; i++) begin : g_rotate
      bmj_foe_rotate #(
          .COEF_W(COEF_W)
      ) u_rotate (
          .clk       (clk),
          .in_symbol (turned_s25[p][i]),
          .in_cos    (cos_s25[p][i]),
          .in_sin    (sin_s25[p][i]),
          .out_symbol(rotated_s28[p][i])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Decisions of the gradient symbols
  // --------------------------------------------------------------------------
  function automatic logic signed [SAMPLE_W-1:0] decide(logic signed [SAMPLE_W-1:0] value,
                                                        mod_e modulation);
    logic signed [SAMPLE_W-1:0] level;
    logic [SAMPLE_W-1:0] magnitude;
    magnitude = (value < 0) ? SAMPLE_W'(-(SAMPLE_W + 1)'(value)) : SAMPLE_W'(value);
    if (modulation == MOD_QPSK) begin
      level = QPSK_LEVEL;
    end else if (magnitude < SAMPLE_W'(QAM_BORDER)) begin
      level = QAM_INNER;
    end else begin
      level = QAM_OUTER;
    end
    return (value < 0) ? -level : level;
  endfunction

  cpx_t [GRAD_SYMS-1:0] decision_s29[2];

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int g = 0; g < GRAD_SYMS; g++) begin
        decision_s29[p][g].re <= decide(
            rotated_s28[p][grad_symbol(g, grad_offset_q[ST_ROTATE])].re, modulation_q[ST_ROTATE]
        );
        decision_s29[p][g].im <= decide(
            rotated_s28[p][grad_symbol(g, grad_offset_q[ST_ROTATE])].im, modulation_q[ST_ROTATE]
        );
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output alignment
  // --------------------------------------------------------------------------
  cpx_t   [GRAD_SYMS-1:0] decision_out[2];
  theta_t [GRAD_SYMS-1:0] theta_out   [2];

  bmj_delay #(
      .WIDTH ($bits(cpx_t) * SYMBOLS * 2),
      .STAGES(LAT_BPS - ST_ROTATE)
  ) u_out_delay (
      .clk     (clk),
      .in_data ({rotated_s28[0], rotated_s28[1]}),
      .out_data({out_x, out_y})
  );

  bmj_delay #(
      .WIDTH ($bits(cpx_t) * GRAD_SYMS * 2),
      .STAGES(LAT_BPS - ST_DECIDE)
  ) u_decision_delay (
      .clk     (clk),
      .in_data ({decision_s29[0], decision_s29[1]}),
      .out_data({decision_out[0], decision_out[1]})
  );

  bmj_delay #(
      .WIDTH ($bits(theta_t) * GRAD_SYMS * 2),
      .STAGES(LAT_BPS - ST_UNWRAP - 1)
  ) u_theta_delay (
      .clk     (clk),
      .in_data ({theta_s25[0], theta_s25[1]}),
      .out_data({theta_out[0], theta_out[1]})
  );

  // Slips leave LAT_FEC clocks after their word, so that the counter adds
  // them as the word is sampled at the soft-symbol ports
  bmj_delay_ctl #(
      .WIDTH (SLIP_CNT_W),
      .STAGES(LAT_BPS + LAT_FEC - ST_UNWRAP - 1)
  ) u_slip_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (slips_s25),
      .out_data(out_slips)
  );

  assign out_grad.valid   = out_side.valid;
  assign out_grad.dec_x   = decision_out[0];
  assign out_grad.dec_y   = decision_out[1];
  assign out_grad.theta_x = theta_out[0];
  assign out_grad.theta_y = theta_out[1];

endmodule
