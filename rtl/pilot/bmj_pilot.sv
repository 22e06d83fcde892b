// ============================================================================
// bmj_pilot.sv
// Pilot-aided carrier recovery unit
// ============================================================================

module bmj_pilot
  import bmj_pkg::*;
  import bmj_pilot_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  cpx_t        [SYMS-1:0]           in_x,
    input  cpx_t        [SYMS-1:0]           in_y,
    input  side_t                            in_side,
    input  theta_t      [SYMS-1:0]           in_phase,
    input  pilot_cfg_t                       in_cfg,
    output cpx_t        [SYMS-1:0]           out_x,
    output cpx_t        [SYMS-1:0]           out_y,
    output side_t                            out_side,
    output theta_t      [     1:0][SYMS-1:0] out_phase,
    output pilot_info_t [     1:0]           out_info
);

  localparam int POLS = 2;
  localparam int DATA_STAGES = STATE_STAGE + 2;
  localparam int INFO_STAGES = LAT_PILOT - STATE_STAGE - 2;
  localparam int FLAG_STAGES = STATE_STAGE;

  // --------------------------------------------------------------------------
  // Stage 1: input register, restart and word number
  // --------------------------------------------------------------------------
  // A word restarts when any pilot field differs from the word before it.
  // The settings before word 0 count as zero, which the reset gives.
  cpx_t       [       SYMS-1:0] x_s1;
  cpx_t       [       SYMS-1:0] y_s1;
  theta_t     [       SYMS-1:0] phase_s1;
  logic                         valid_s1;
  pilot_cfg_t                   cfg_s1;
  logic                         restart_s1;
  logic       [PILOT_IDX_W-1:0] word_s1;

  always_ff @(posedge clk) begin
    x_s1     <= in_x;
    y_s1     <= in_y;
    phase_s1 <= in_phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      cfg_s1     <= '0;
      restart_s1 <= 1'b0;
      word_s1    <= '1;
    end else begin
      valid_s1   <= in_side.valid;
      cfg_s1     <= in_cfg;
      restart_s1 <= (in_cfg != cfg_s1);
      word_s1    <= word_s1 + 1'b1;
    end
  end

  // The controllers read copies of the settings and word number without
  // reset, so that a reset edge never starts their schedule and index paths.
  // A copy differs from its original only in a reset and the clock after it,
  // when neither controller has a scan, candidate or state to use it.
  pilot_cfg_t                   cfg_copy_s1;
  logic       [PILOT_IDX_W-1:0] word_copy_s1;

  always_ff @(posedge clk) begin
    cfg_copy_s1  <= in_cfg;
    word_copy_s1 <= word_s1 + 1'b1;
  end

  // Restart and enable of the word whose state is decided
  logic restart_s15;
  logic en_s15;

  bmj_delay_ctl #(
      .WIDTH (2),
      .STAGES(FLAG_STAGES)
  ) u_flag_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({restart_s1, cfg_s1.en}),
      .out_data({restart_s15, en_s15})
  );

  // --------------------------------------------------------------------------
  // Polarizations
  // --------------------------------------------------------------------------
  cpx_t [POLS-1:0][SYMS-1:0] pol_in;
  cpx_t [POLS-1:0][SYMS-1:0] pol_s1;
  table_angle_t [POLS-1:0][SYMS-1:0] angle_s17;
  pilot_info_t [POLS-1:0] info_s16;

  assign pol_in[0] = in_x;
  assign pol_in[1] = in_y;
  assign pol_s1[0] = x_s1;
  assign pol_s1[1] = y_s1;

  for (genvar p = 0; p < POLS; p++) begin : g_pol
    logic                              ctrl_scan_scan;
    logic                              ctrl_scan_dwell_first;
    logic                              ctrl_scan_dwell_last;
    logic                              ctrl_scan_scan_first;
    logic                              ctrl_scan_scan_last;
    logic          [  PILOT_IDX_W-1:0] ctrl_scan_position;
    logic          [              1:0] ctrl_scan_spacing;
    logic          [  PILOT_IDX_W-1:0] ctrl_scan_slot;
    logic                              scan_ctrl_done;
    logic                              scan_ctrl_pass;
    logic                              scan_ctrl_sequence_id;
    logic          [  PILOT_IDX_W-1:0] scan_ctrl_shift;
    logic          [  PILOT_IDX_W-1:0] scan_ctrl_position;
    logic                              ctrl_track_track;
    logic          [  PILOT_IDX_W-1:0] ctrl_track_index;
    logic          [              1:0] ctrl_track_spacing;
    logic          [              2:0] ctrl_track_half_window;
    logic          [  PILOT_IDX_W-1:0] ctrl_track_position;
    logic          [  PILOT_SEQ_W-1:0] ctrl_track_sequence;
    logic          [WORD_ERRORS_W-1:0] track_ctrl_errors_s15;
    theta_t        [  WORD_THETAS-1:0] track_phase_theta_s11;
    logic signed   [      PHASE_W-1:0] track_phase_delta_s12  [WORD_DELTAS];
    table_angle_t                      phase_ctrl_last_s16;
    phase_source_e                     ctrl_phase_source_s16;
    table_angle_t                      ctrl_phase_held_s16;

    bmj_pilot_scan u_scan (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_sym         (pol_s1[p]),
        .in_valid       (valid_s1),
        .in_scan        (ctrl_scan_scan),
        .in_dwell_first (ctrl_scan_dwell_first),
        .in_dwell_last  (ctrl_scan_dwell_last),
        .in_scan_first  (ctrl_scan_scan_first),
        .in_scan_last   (ctrl_scan_scan_last),
        .in_position    (ctrl_scan_position),
        .in_spacing     (ctrl_scan_spacing),
        .in_slot        (ctrl_scan_slot),
        .in_seq_x       (cfg_s1.seq_x),
        .in_seq_y       (cfg_s1.seq_y),
        .out_done       (scan_ctrl_done),
        .out_pass       (scan_ctrl_pass),
        .out_sequence_id(scan_ctrl_sequence_id),
        .out_shift      (scan_ctrl_shift),
        .out_position   (scan_ctrl_position)
    );

    bmj_pilot_ctrl u_ctrl (
        .clk                  (clk),
        .rst_n                (rst_n),
        .in_restart_s1        (restart_s1),
        .in_cfg_s1            (cfg_copy_s1),
        .in_word_s1           (word_copy_s1),
        .out_scan             (ctrl_scan_scan),
        .out_dwell_first      (ctrl_scan_dwell_first),
        .out_dwell_last       (ctrl_scan_dwell_last),
        .out_scan_first       (ctrl_scan_scan_first),
        .out_scan_last        (ctrl_scan_scan_last),
        .out_scan_position    (ctrl_scan_position),
        .out_scan_spacing     (ctrl_scan_spacing),
        .out_scan_slot        (ctrl_scan_slot),
        .in_done              (scan_ctrl_done),
        .in_pass              (scan_ctrl_pass),
        .in_sequence_id       (scan_ctrl_sequence_id),
        .in_shift             (scan_ctrl_shift),
        .in_position          (scan_ctrl_position),
        .out_track            (ctrl_track_track),
        .out_track_index      (ctrl_track_index),
        .out_track_spacing    (ctrl_track_spacing),
        .out_track_half_window(ctrl_track_half_window),
        .out_track_position   (ctrl_track_position),
        .out_track_sequence   (ctrl_track_sequence),
        .in_restart_s15       (restart_s15),
        .in_en_s15            (en_s15),
        .in_errors_s15        (track_ctrl_errors_s15),
        .in_last_s16          (phase_ctrl_last_s16),
        .out_source_s16       (ctrl_phase_source_s16),
        .out_held_s16         (ctrl_phase_held_s16),
        .out_info_s16         (info_s16[p])
    );

    bmj_pilot_track u_track (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_sym        (pol_in[p]),
        .in_valid      (in_side.valid),
        .in_track      (ctrl_track_track),
        .in_index      (ctrl_track_index),
        .in_spacing    (ctrl_track_spacing),
        .in_half_window(ctrl_track_half_window),
        .in_position   (ctrl_track_position),
        .in_sequence   (ctrl_track_sequence),
        .out_theta_s11 (track_phase_theta_s11),
        .out_delta_s12 (track_phase_delta_s12),
        .out_errors_s15(track_ctrl_errors_s15)
    );

    bmj_pilot_phase u_phase (
        .clk          (clk),
        .in_theta_s11 (track_phase_theta_s11),
        .in_delta_s12 (track_phase_delta_s12),
        .in_spacing   (ctrl_track_spacing),
        .in_position  (ctrl_track_position),
        .in_source_s16(ctrl_phase_source_s16),
        .in_held_s16  (ctrl_phase_held_s16),
        .out_last_s16 (phase_ctrl_last_s16),
        .out_angle_s17(angle_s17[p])
    );
  end

  // --------------------------------------------------------------------------
  // Data and phase delay line
  // --------------------------------------------------------------------------
  // Word w waits for the phases of the pilots of words w + 1 and w + 2
  cpx_t   [SYMS-1:0] x_s17;
  cpx_t   [SYMS-1:0] y_s17;
  theta_t [SYMS-1:0] phase_s17;

  bmj_pilot_data_delay #(
      .WIDTH (SYMS * (4 * SAMPLE_W + PHASE_W)),
      .STAGES(DATA_STAGES)
  ) u_data_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({x_s1, y_s1, phase_s1}),
      .out_data({x_s17, y_s17, phase_s17})
  );

  // --------------------------------------------------------------------------
  // Stages 18 to 22: rotation
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < SYMS; i++) begin : g_symbol
    bmj_pilot_rotate u_rotate_x (
        .clk         (clk),
        .in_angle_s17(angle_s17[0][i]),
        .in_sym_s17  (x_s17[i]),
        .in_phase_s17(phase_s17[i]),
        .out_sym     (out_x[i]),
        .out_phase   (out_phase[0][i])
    );

    bmj_pilot_rotate u_rotate_y (
        .clk         (clk),
        .in_angle_s17(angle_s17[1][i]),
        .in_sym_s17  (y_s17[i]),
        .in_phase_s17(phase_s17[i]),
        .out_sym     (out_y[i]),
        .out_phase   (out_phase[1][i])
    );
  end

  // --------------------------------------------------------------------------
  // Sideband
  // --------------------------------------------------------------------------
  // Only the marks that later units read as control are reset. The other
  // fields of the words that leave in the first LAT_PILOT clocks after a
  // reset are undefined, as their symbols are.
  side_t side_fields;
  logic  side_valid;
  logic  side_first;

  bmj_delay_ctl #(
      .WIDTH (2),
      .STAGES(LAT_PILOT)
  ) u_side_mark_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({in_side.valid, in_side.first}),
      .out_data({side_valid, side_first})
  );

  bmj_delay #(
      .WIDTH ($bits(side_t)),
      .STAGES(LAT_PILOT)
  ) u_side_delay (
      .clk     (clk),
      .in_data (in_side),
      .out_data(side_fields)
  );

  always_comb begin
    out_side       = side_fields;
    out_side.valid = side_valid;
    out_side.first = side_first;
  end

  // --------------------------------------------------------------------------
  // Description
  // --------------------------------------------------------------------------
  // The state and the change and loss flags are reset. The other fields run
  // without reset and are cleared until the line has filled after a reset,
  // because the description of every word must be zero until then.
  typedef struct packed {
    pilot_state_e state;
    logic         change;
    logic         loss;
  } info_marks_t;

  info_marks_t [POLS-1:0] info_marks_s16;
  info_marks_t [POLS-1:0] info_marks;
  pilot_info_t [POLS-1:0] info_fields;
  logic                   info_filled;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      info_marks_s16[p].state  = info_s16[p].state;
      info_marks_s16[p].change = info_s16[p].change;
      info_marks_s16[p].loss   = info_s16[p].loss;
    end
  end

  bmj_delay_ctl #(
      .WIDTH (POLS * $bits(info_marks_t)),
      .STAGES(INFO_STAGES)
  ) u_info_mark_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (info_marks_s16),
      .out_data(info_marks)
  );

  bmj_delay_ctl #(
      .WIDTH (1),
      .STAGES(INFO_STAGES)
  ) u_info_fill (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (1'b1),
      .out_data(info_filled)
  );

  bmj_delay #(
      .WIDTH (POLS * $bits(pilot_info_t)),
      .STAGES(INFO_STAGES)
  ) u_info_delay (
      .clk     (clk),
      .in_data (info_s16),
      .out_data(info_fields)
  );

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      out_info[p]        = info_filled ? info_fields[p] : '0;
      out_info[p].state  = info_marks[p].state;
      out_info[p].change = info_marks[p].change;
      out_info[p].loss   = info_marks[p].loss;
    end
  end

endmodule
