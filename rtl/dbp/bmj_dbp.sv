// ============================================================================
// bmj_dbp.sv
// Nonlinear step of single-step digital backpropagation
// ============================================================================

module bmj_dbp
  import bmj_pkg::*;
  import bmj_dbp_pkg::*;
#(
    parameter int SAMPLES = LANES
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  cpx_t     [SAMPLES-1:0] in_x,
    input  cpx_t     [SAMPLES-1:0] in_y,
    input  side_t                  in_side,
    input  dbp_cfg_t               in_cfg,
    output cpx_t     [SAMPLES-1:0] out_x,
    output cpx_t     [SAMPLES-1:0] out_y,
    output side_t                  out_side,
    output logic                   out_sat
);

  localparam int WORD_W = 2 * SAMPLES * $bits(cpx_t);
  localparam int STAGE_TAPS = 4;
  localparam int STAGE_XI = STAGE_Q;
  localparam int STAGE_EN = STAGE_ANGLE - 1;
  localparam int STAGE_EVENT = STAGE_Q + 1;
  localparam int GROUP_SAMPLES = (SAMPLES < COPY_SAMPLES) ? SAMPLES : COPY_SAMPLES;
  localparam int COPIES = SAMPLES / GROUP_SAMPLES;

  if (SAMPLES < REACH) begin : g_bad_samples
    $error("bmj_dbp: SAMPLES must be at least %0d, the filter reaches one word each side", REACH);
  end

  if (STAGE_OUT != LAT_DBP) begin : g_bad_latency
    $error("bmj_dbp: the rotation ends at stage %0d, not at LAT_DBP", STAGE_OUT);
  end

  // --------------------------------------------------------------------------
  // Sideband and enable, reset
  // --------------------------------------------------------------------------
  side_t side_q[ 1:LAT_DBP];
  logic  en_q  [1:STAGE_EN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= LAT_DBP; s++) begin
        side_q[s] <= SIDE_IDLE;
      end
      for (int s = 1; s <= STAGE_EN; s++) begin
        en_q[s] <= 1'b0;
      end
    end else begin
      side_q[1] <= in_side;
      for (int s = 2; s <= LAT_DBP; s++) begin
        side_q[s] <= side_q[s-1];
      end
      en_q[1] <= in_cfg.en;
      for (int s = 2; s <= STAGE_EN; s++) begin
        en_q[s] <= en_q[s-1];
      end
    end
  end

  assign out_side = side_q[LAT_DBP];

  // --------------------------------------------------------------------------
  // Taps and xi beside their words
  // --------------------------------------------------------------------------
  dbp_tap_t [DBP_TAPS-1:0] taps_q[1:STAGE_TAPS-1];
  dbp_xi_t                 xi_q  [  1:STAGE_XI-1];

  always_ff @(posedge clk) begin
    taps_q[1] <= in_cfg.taps;
    for (int s = 2; s < STAGE_TAPS; s++) begin
      taps_q[s] <= taps_q[s-1];
    end
    xi_q[1] <= in_cfg.xi;
    for (int s = 2; s < STAGE_XI; s++) begin
      xi_q[s] <= xi_q[s-1];
    end
  end

  // The last stage of each line is one copy per group of samples, so that no
  // register drives the products of more than COPY_SAMPLES samples. The copies
  // are kept, or synthesis merges them back into one register.
  (* keep *)dbp_tap_t [COPIES-1:0][DBP_TAPS-1:0] taps_copy_s4;
  (* keep *)dbp_xi_t  [COPIES-1:0]               xi_copy_s8;

  always_ff @(posedge clk) begin
    for (int c = 0; c < COPIES; c++) begin
      taps_copy_s4[c] <= taps_q[STAGE_TAPS-1];
      xi_copy_s8[c]   <= xi_q[STAGE_XI-1];
    end
  end

  // --------------------------------------------------------------------------
  // Filtered intensity
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][Q_W-1:0] filter_q_s8;
  logic [SAMPLES-1:0]          filter_sat_s8;

  bmj_dbp_filter #(
      .SAMPLES   (SAMPLES),
      .TAP_SAMPLES(GROUP_SAMPLES)
  ) u_filter (
      .clk        (clk),
      .in_x       (in_x),
      .in_y       (in_y),
      .in_valid_s1(side_q[1].valid),
      .in_taps_s4 (taps_copy_s4),
      .out_q_s8   (filter_q_s8),
      .out_sat_s8 (filter_sat_s8)
  );

  // --------------------------------------------------------------------------
  // Running mean
  // --------------------------------------------------------------------------
  logic signed [QBAR_W-1:0] mean_qbar_s7;

  bmj_dbp_mean #(
      .SAMPLES(SAMPLES)
  ) u_mean (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_q_s8    (filter_q_s8),
      .in_valid_s8(side_q[STAGE_Q].valid),
      .out_qbar_s7(mean_qbar_s7)
  );

  // --------------------------------------------------------------------------
  // Phase
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][ANGLE_W-1:0] phase_angle_s10;

  bmj_dbp_phase #(
      .SAMPLES(SAMPLES),
      .XI_SAMPLES(GROUP_SAMPLES)
  ) u_phase (
      .clk          (clk),
      .in_q_s8      (filter_q_s8),
      .in_qbar_s7   (mean_qbar_s7),
      .in_xi_s7     (xi_q[STAGE_XI-1]),
      .in_xi_s8     (xi_copy_s8),
      .in_en_s9     (en_q[STAGE_EN]),
      .out_angle_s10(phase_angle_s10)
  );

  // --------------------------------------------------------------------------
  // Samples beside the phase, and the rotation
  // --------------------------------------------------------------------------
  cpx_t [SAMPLES-1:0] word_x_s11;
  cpx_t [SAMPLES-1:0] word_y_s11;

  bmj_delay #(
      .WIDTH (WORD_W),
      .STAGES(STAGE_TABLE)
  ) u_word_delay (
      .clk     (clk),
      .in_data ({in_x, in_y}),
      .out_data({word_x_s11, word_y_s11})
  );

  for (genvar n = 0; n < SAMPLES; n++) begin : g_rotate
    bmj_dbp_rotate u_rotate (
        .clk         (clk),
        .in_angle_s10(phase_angle_s10[n]),
        .in_x_s11    (word_x_s11[n]),
        .in_y_s11    (word_y_s11[n]),
        .out_x       (out_x[n]),
        .out_y       (out_y[n])
    );
  end

  // --------------------------------------------------------------------------
  // Saturation event, on the last word of a block
  // --------------------------------------------------------------------------
  // The word behind at stage STAGE_Q - 1 tells whether the word at STAGE_Q
  // ends its block. A block opens with a first mark, so words before the
  // first mark after a reset belong to no block.
  logic block_open_q;
  logic block_sat_q;
  logic block_open;
  logic block_sat;
  logic word_sat;
  logic block_last;
  logic event_sat_s9;

  assign word_sat   = side_q[STAGE_Q].valid && (|filter_sat_s8);
  assign block_open = side_q[STAGE_Q].first || block_open_q;
  assign block_sat  = (block_sat_q && !side_q[STAGE_Q].first) || word_sat;
  assign block_last = side_q[STAGE_Q-1].first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open_q <= 1'b0;
      block_sat_q  <= 1'b0;
      event_sat_s9 <= 1'b0;
    end else begin
      block_open_q <= block_open;
      block_sat_q  <= block_sat;
      event_sat_s9 <= block_last && block_open && block_sat && en_q[STAGE_Q];
    end
  end

  bmj_delay_ctl #(
      .WIDTH (1),
      .STAGES(LAT_DBP - STAGE_EVENT)
  ) u_event_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (event_sat_s9),
      .out_data(out_sat)
  );

endmodule
