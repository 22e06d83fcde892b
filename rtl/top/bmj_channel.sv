// ============================================================================
// bmj_channel.sv
// One channel's live datapath in unit order
// ============================================================================

module bmj_channel
  import bmj_pkg::*;
#(
    parameter int FFT_POINTS = 1024,
    parameter int DISP_MAX   = 50000
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  ch_cfg_t                                           cfg,
    input  logic                                              in_apply,
    input  logic signed [DISP_W-1:0]                          in_disp,
    input  logic                                              in_mimo_reinit,
    input  logic        [NUM_ADC_LANES-1:0][LANES-1:0][ADC_W-1:0] in_adc,
    input  logic        [NUM_ADC_LANES-1:0]                   in_adc_valid,
    output soft_t       [SYMS-1:0]                            out_fec_x,
    output soft_t       [SYMS-1:0]                            out_fec_y,
    output logic                                              out_frame_valid,
    output logic        [SYMS-1:0]                            out_pilot_x,
    output logic        [SYMS-1:0]                            out_pilot_y,
    output logic        [SYMS-1:0]                            out_pilot_start_x,
    output logic        [SYMS-1:0]                            out_pilot_start_y,
    output logic        [SYNTH_W-1:0]                         out_synth_word,
    output logic                                              out_boundary,
    output cpx_t        [LANES-1:0]                           out_tap_x,
    output cpx_t        [LANES-1:0]                           out_tap_y,
    output logic                                              out_tap_valid,
    output ch_evt_t                                           out_evt,
    output ch_stat_t                                          out_stat
);

  localparam int BLOCK_CLOCKS = block_clocks(FFT_POINTS);
  localparam int BLOCK_CNT_W  = (BLOCK_CLOCKS > 1) ? $clog2(BLOCK_CLOCKS) : 1;
  localparam int SIDE_W       = $bits(side_t);
  localparam int LAT_FFT      = bmj_fft_pkg::fft_latency(FFT_POINTS, FFT_LANES, 1'b0);
  localparam int LAT_IFFT     = bmj_fft_pkg::fft_latency(FFT_POINTS, FFT_LANES, 1'b1);
  localparam int LAT_FRAMER   = bmj_fft_pkg::framer_latency(FFT_POINTS);
  localparam int LAT_DISCARD  = bmj_fft_pkg::discard_latency(FFT_POINTS);
  localparam int LAT_TO_DBP   = LAT_ADC_IF + LAT_FRAMER + LAT_FFT + LAT_CD_MULT + LAT_IFFT + LAT_DISCARD;
  localparam int DBP_DATA_W   = $bits(dbp_cfg_t) - 1;
  localparam int LAT_TO_PILOT = LAT_TO_DBP + LAT_DBP + LAT_FARROW + LAT_MIMO + LAT_FOE;
  localparam int PILOT_DATA_W = $bits(pilot_cfg_t) - 1;
  localparam int PILOT_STATUS_W = $bits(out_stat.pilot) / 2;
  localparam int PILOT_ERRORS_W = $bits(out_evt.pilot_errors);
  localparam int PILOT_LOSSES_W = $bits(out_evt.pilot_losses);

  // --------------------------------------------------------------------------
  // Block counter and input sideband
  // --------------------------------------------------------------------------
  logic   [BLOCK_CNT_W-1:0] block_count_q;
  logic                     block_last;
  side_t                    pin_adcif_side;

  assign block_last = (block_count_q == BLOCK_CNT_W'(BLOCK_CLOCKS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count_q <= '0;
    end else if (block_last) begin
      block_count_q <= '0;
    end else begin
      block_count_q <= block_count_q + 1'b1;
    end
  end

  always_comb begin
    pin_adcif_side            = SIDE_IDLE;
    pin_adcif_side.valid      = &in_adc_valid;
    pin_adcif_side.first      = (block_count_q == '0);
    pin_adcif_side.fft_shift  = cfg.fft_shift;
    pin_adcif_side.ifft_shift = cfg.ifft_shift;
    pin_adcif_side.modulation = cfg.modulation;
  end

  // No boundary is reported before the first clock out of reset
  logic block_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_running_q <= 1'b0;
    end else begin
      block_running_q <= 1'b1;
    end
  end

  assign out_boundary = block_last && block_running_q;

  // --------------------------------------------------------------------------
  // ADC lane interface
  // --------------------------------------------------------------------------
  cpx_t  [LANES-1:0] adcif_framer_x_s0;
  cpx_t  [LANES-1:0] adcif_framer_y_s0;
  side_t             adcif_framer_side_s0;

  bmj_adc_if u_adc_if (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .in_adc  (in_adc),
      .in_side (pin_adcif_side),
      .out_x   (adcif_framer_x_s0),
      .out_y   (adcif_framer_y_s0),
      .out_side(adcif_framer_side_s0)
  );

  // Read-only tap of the corrected samples for the shared estimator
  assign out_tap_x     = adcif_framer_x_s0;
  assign out_tap_y     = adcif_framer_y_s0;
  assign out_tap_valid = adcif_framer_side_s0.valid;

  // --------------------------------------------------------------------------
  // Overlap-save framer
  // --------------------------------------------------------------------------
  cpx_t  [FFT_LANES-1:0] framer_fft_x_s0;
  cpx_t  [FFT_LANES-1:0] framer_fft_y_s0;
  side_t                 framer_fft_side_s0;

  bmj_os_framer #(
      .POINTS(FFT_POINTS)
  ) u_framer (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_x    (adcif_framer_x_s0),
      .in_y    (adcif_framer_y_s0),
      .in_side (adcif_framer_side_s0),
      .out_x   (framer_fft_x_s0),
      .out_y   (framer_fft_y_s0),
      .out_side(framer_fft_side_s0)
  );

  // --------------------------------------------------------------------------
  // Forward transforms
  // --------------------------------------------------------------------------
  cpx_t  [FFT_LANES-1:0] fft_mult_x_s0;
  cpx_t  [FFT_LANES-1:0] fft_mult_y_s0;
  side_t                 fft_mult_side_s0;
  logic                  fft_mult_valid_x;
  logic                  fft_mult_first_x;
  logic                  fft_mult_ovf_x;
  logic                  fft_mult_valid_y;
  logic                  fft_mult_first_y;
  logic                  fft_mult_ovf_y;

  bmj_fft #(
      .POINTS (FFT_POINTS),
      .LANES  (FFT_LANES),
      .INVERSE(1'b0)
  ) u_fft_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (framer_fft_side_s0.valid),
      .in_first (framer_fft_side_s0.first),
      .in_shift (framer_fft_side_s0.fft_shift),
      .in_data  (framer_fft_x_s0),
      .out_valid(fft_mult_valid_x),
      .out_first(fft_mult_first_x),
      .out_ovf  (fft_mult_ovf_x),
      .out_data (fft_mult_x_s0)
  );

  bmj_fft #(
      .POINTS (FFT_POINTS),
      .LANES  (FFT_LANES),
      .INVERSE(1'b0)
  ) u_fft_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (framer_fft_side_s0.valid),
      .in_first (framer_fft_side_s0.first),
      .in_shift (framer_fft_side_s0.fft_shift),
      .in_data  (framer_fft_y_s0),
      .out_valid(fft_mult_valid_y),
      .out_first(fft_mult_first_y),
      .out_ovf  (fft_mult_ovf_y),
      .out_data (fft_mult_y_s0)
  );

  bmj_delay_ctl #(
      .WIDTH (SIDE_W),
      .STAGES(LAT_FFT)
  ) u_fft_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (framer_fft_side_s0),
      .out_data(fft_mult_side_s0)
  );

  // --------------------------------------------------------------------------
  // Dispersion coefficients and multiplier
  // --------------------------------------------------------------------------
  cpx_t  [FFT_LANES-1:0]  mult_ifft_x_s0;
  cpx_t  [FFT_LANES-1:0]  mult_ifft_y_s0;
  side_t                  mult_side_s0;
  side_t                  mult_ifft_side_s0;
  logic                   mult_ifft_valid;
  logic                   mult_ifft_first;
  logic                   coef_stat_busy;
  logic                   mult_stat_bank_valid;
  logic signed [DISP_W-1:0] mult_stat_disp;
  logic                   mult_evt_swap;
  bmj_cd_pkg::bank_wr_t   coef_mult_bank;
  logic                   coef_mult_ready;
  logic                   mult_coef_taken;

  bmj_cd_coef #(
      .POINTS  (FFT_POINTS),
      .DISP_MAX(DISP_MAX)
  ) u_cd_coef (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_apply (in_apply),
      .in_disp  (in_disp),
      .in_edge  (cfg.cd_edge),
      .out_bank (coef_mult_bank),
      .out_ready(coef_mult_ready),
      .in_taken (mult_coef_taken),
      .out_busy (coef_stat_busy)
  );

  bmj_cd_mult #(
      .POINTS(FFT_POINTS)
  ) u_cd_mult (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_bank        (coef_mult_bank),
      .in_ready       (coef_mult_ready),
      .out_taken      (mult_coef_taken),
      .in_valid       (fft_mult_side_s0.valid),
      .in_first       (fft_mult_side_s0.first),
      .in_x           (fft_mult_x_s0),
      .in_y           (fft_mult_y_s0),
      .out_valid      (mult_ifft_valid),
      .out_first      (mult_ifft_first),
      .out_x          (mult_ifft_x_s0),
      .out_y          (mult_ifft_y_s0),
      .out_bank_valid (mult_stat_bank_valid),
      .out_disp_active(mult_stat_disp),
      .out_bank_swap  (mult_evt_swap)
  );

  bmj_delay_ctl #(
      .WIDTH (SIDE_W),
      .STAGES(LAT_CD_MULT)
  ) u_mult_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (fft_mult_side_s0),
      .out_data(mult_side_s0)
  );

  // --------------------------------------------------------------------------
  // Timing recovery
  // --------------------------------------------------------------------------
  logic signed [MU_W-1:0]    ted_ifft_mu;
  logic signed [MU_W-1:0]    ted_block_mu_q;
  logic signed [PHASE_W-1:0] ted_stat_tau;

  bmj_ted #(
      .POINTS(FFT_POINTS)
  ) u_ted (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in_valid      (mult_side_s0.valid),
      .in_first      (mult_side_s0.first),
      .in_x          (mult_ifft_x_s0),
      .in_y          (mult_ifft_y_s0),
      .out_mu        (ted_ifft_mu),
      .out_synth_word(out_synth_word),
      .out_tau       (ted_stat_tau)
  );

  // The delay entering the inverse transform is held for the whole block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_block_mu_q <= '0;
    end else if (mult_side_s0.first) begin
      ted_block_mu_q <= ted_ifft_mu;
    end
  end

  always_comb begin
    mult_ifft_side_s0    = mult_side_s0;
    mult_ifft_side_s0.mu = mult_side_s0.first ? ted_ifft_mu : ted_block_mu_q;
  end

  // --------------------------------------------------------------------------
  // Inverse transforms
  // --------------------------------------------------------------------------
  cpx_t  [FFT_LANES-1:0] ifft_discard_x_s0;
  cpx_t  [FFT_LANES-1:0] ifft_discard_y_s0;
  side_t                 ifft_discard_side_s0;
  logic                  ifft_discard_valid_x;
  logic                  ifft_discard_first_x;
  logic                  ifft_discard_ovf_x;
  logic                  ifft_discard_valid_y;
  logic                  ifft_discard_first_y;
  logic                  ifft_discard_ovf_y;

  bmj_fft #(
      .POINTS (FFT_POINTS),
      .LANES  (FFT_LANES),
      .INVERSE(1'b1)
  ) u_ifft_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mult_ifft_side_s0.valid),
      .in_first (mult_ifft_side_s0.first),
      .in_shift (mult_ifft_side_s0.ifft_shift),
      .in_data  (mult_ifft_x_s0),
      .out_valid(ifft_discard_valid_x),
      .out_first(ifft_discard_first_x),
      .out_ovf  (ifft_discard_ovf_x),
      .out_data (ifft_discard_x_s0)
  );

  bmj_fft #(
      .POINTS (FFT_POINTS),
      .LANES  (FFT_LANES),
      .INVERSE(1'b1)
  ) u_ifft_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mult_ifft_side_s0.valid),
      .in_first (mult_ifft_side_s0.first),
      .in_shift (mult_ifft_side_s0.ifft_shift),
      .in_data  (mult_ifft_y_s0),
      .out_valid(ifft_discard_valid_y),
      .out_first(ifft_discard_first_y),
      .out_ovf  (ifft_discard_ovf_y),
      .out_data (ifft_discard_y_s0)
  );

  bmj_delay_ctl #(
      .WIDTH (SIDE_W),
      .STAGES(LAT_IFFT)
  ) u_ifft_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (mult_ifft_side_s0),
      .out_data(ifft_discard_side_s0)
  );

  // --------------------------------------------------------------------------
  // Overlap discard
  // --------------------------------------------------------------------------
  cpx_t  [LANES-1:0] discard_dbp_x_s0;
  cpx_t  [LANES-1:0] discard_dbp_y_s0;
  side_t             discard_dbp_side_s0;

  bmj_os_discard #(
      .POINTS(FFT_POINTS)
  ) u_discard (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_x    (ifft_discard_x_s0),
      .in_y    (ifft_discard_y_s0),
      .in_side (ifft_discard_side_s0),
      .out_x   (discard_dbp_x_s0),
      .out_y   (discard_dbp_y_s0),
      .out_side(discard_dbp_side_s0)
  );

  // --------------------------------------------------------------------------
  // Backpropagation settings beside the words
  // --------------------------------------------------------------------------
  // The settings are tagged in the clock that the sideband enters the ADC
  // interface and reach the discard output with their own word.
  dbp_cfg_t discard_dbp_cfg_s0;

  bmj_delay_ctl #(
      .WIDTH (1),
      .STAGES(LAT_TO_DBP)
  ) u_dbp_en_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (cfg.dbp.en),
      .out_data(discard_dbp_cfg_s0.en)
  );

  bmj_delay #(
      .WIDTH (DBP_DATA_W),
      .STAGES(LAT_TO_DBP)
  ) u_dbp_cfg_delay (
      .clk     (clk),
      .in_data ({cfg.dbp.xi, cfg.dbp.taps}),
      .out_data({discard_dbp_cfg_s0.xi, discard_dbp_cfg_s0.taps})
  );

  // --------------------------------------------------------------------------
  // Backpropagation
  // --------------------------------------------------------------------------
  cpx_t  [LANES-1:0] dbp_farrow_x_s0;
  cpx_t  [LANES-1:0] dbp_farrow_y_s0;
  side_t             dbp_farrow_side_s0;
  logic              dbp_evt_sat;

  bmj_dbp u_dbp (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_x    (discard_dbp_x_s0),
      .in_y    (discard_dbp_y_s0),
      .in_side (discard_dbp_side_s0),
      .in_cfg  (discard_dbp_cfg_s0),
      .out_x   (dbp_farrow_x_s0),
      .out_y   (dbp_farrow_y_s0),
      .out_side(dbp_farrow_side_s0),
      .out_sat (dbp_evt_sat)
  );

  // --------------------------------------------------------------------------
  // Farrow interpolator
  // --------------------------------------------------------------------------
  cpx_t  [LANES-1:0] farrow_mimo_x_s0;
  cpx_t  [LANES-1:0] farrow_mimo_y_s0;
  side_t             farrow_mimo_side_s0;
  logic              farrow_evt_clamp;

  bmj_farrow u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_x     (dbp_farrow_x_s0),
      .in_y     (dbp_farrow_y_s0),
      .in_side  (dbp_farrow_side_s0),
      .out_x    (farrow_mimo_x_s0),
      .out_y    (farrow_mimo_y_s0),
      .out_side (farrow_mimo_side_s0),
      .out_clamp(farrow_evt_clamp)
  );

  // --------------------------------------------------------------------------
  // MIMO equalizer
  // --------------------------------------------------------------------------
  cpx_t      [SYMS-1:0] mimo_foe_x_s0;
  cpx_t      [SYMS-1:0] mimo_foe_y_s0;
  side_t                mimo_foe_side_s0;
  grad_ret_t            bps_mimo_grad;
  eq_mode_e             mimo_stat_mode;
  logic      [15:0]     mimo_stat_updates;

  bmj_mimo u_mimo (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .in_reinit  (in_mimo_reinit),
      .in_x       (farrow_mimo_x_s0),
      .in_y       (farrow_mimo_y_s0),
      .in_side    (farrow_mimo_side_s0),
      .out_x      (mimo_foe_x_s0),
      .out_y      (mimo_foe_y_s0),
      .out_side   (mimo_foe_side_s0),
      .in_grad    (bps_mimo_grad),
      .out_mode   (mimo_stat_mode),
      .out_updates(mimo_stat_updates)
  );

  // --------------------------------------------------------------------------
  // Frequency-offset recovery
  // --------------------------------------------------------------------------
  cpx_t   [SYMS-1:0]         foe_pilot_x_s0;
  cpx_t   [SYMS-1:0]         foe_pilot_y_s0;
  side_t                     foe_pilot_side_s0;
  theta_t [SYMS-1:0]         foe_pilot_phase_s0;
  logic signed [PHASE_W-1:0] foe_stat_step;

  bmj_foe u_foe (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_x     (mimo_foe_x_s0),
      .in_y     (mimo_foe_y_s0),
      .in_side  (mimo_foe_side_s0),
      .out_x    (foe_pilot_x_s0),
      .out_y    (foe_pilot_y_s0),
      .out_side (foe_pilot_side_s0),
      .out_phase(foe_pilot_phase_s0),
      .out_step (foe_stat_step)
  );

  // --------------------------------------------------------------------------
  // Pilot settings beside the words
  // --------------------------------------------------------------------------
  // Tagged like the backpropagation settings and delayed to the pilot unit
  // input. The enable is control state, so every word in flight at a reset
  // reaches the unit with pilot mode off. The other fields, below the enable
  // in the packed settings, are too wide for flops and travel in a RAM.
  // They are zeroed while the enable is clear: the RAM holds unknown data
  // after power-on, and the unit's restart test compares every field.
  pilot_cfg_t                    foe_pilot_cfg_s0;
  logic                          pilot_en_s0;
  logic       [PILOT_DATA_W-1:0] pilot_data_s0;

  bmj_delay_ctl #(
      .WIDTH (1),
      .STAGES(LAT_TO_PILOT)
  ) u_pilot_en_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (cfg.pilot.en),
      .out_data(pilot_en_s0)
  );

  bmj_delay_ram #(
      .WIDTH (PILOT_DATA_W),
      .STAGES(LAT_TO_PILOT)
  ) u_pilot_cfg_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (cfg.pilot[PILOT_DATA_W-1:0]),
      .out_data(pilot_data_s0)
  );

  assign foe_pilot_cfg_s0 = pilot_en_s0 ? {1'b1, pilot_data_s0} : '0;

  // --------------------------------------------------------------------------
  // Pilot-aided carrier recovery
  // --------------------------------------------------------------------------
  cpx_t        [SYMS-1:0]           pilot_bps_x_s0;
  cpx_t        [SYMS-1:0]           pilot_bps_y_s0;
  side_t                            pilot_bps_side_s0;
  theta_t      [     1:0][SYMS-1:0] pilot_bps_phase_s0;
  pilot_info_t [     1:0]           pilot_bps_info_s0;

  bmj_pilot u_pilot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_x     (foe_pilot_x_s0),
      .in_y     (foe_pilot_y_s0),
      .in_side  (foe_pilot_side_s0),
      .in_phase (foe_pilot_phase_s0),
      .in_cfg   (foe_pilot_cfg_s0),
      .out_x    (pilot_bps_x_s0),
      .out_y    (pilot_bps_y_s0),
      .out_side (pilot_bps_side_s0),
      .out_phase(pilot_bps_phase_s0),
      .out_info (pilot_bps_info_s0)
  );

  // --------------------------------------------------------------------------
  // Blind phase search
  // --------------------------------------------------------------------------
  cpx_t        [      SYMS-1:0] bps_fec_x_s0;
  cpx_t        [      SYMS-1:0] bps_fec_y_s0;
  side_t                        bps_fec_side_s0;
  pilot_info_t [           1:0] bps_fec_info_s0;
  logic        [SLIP_CNT_W-1:0] bps_evt_slips;

  bmj_bps u_bps (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in_x          (pilot_bps_x_s0),
      .in_y          (pilot_bps_y_s0),
      .in_side       (pilot_bps_side_s0),
      .in_phase      (pilot_bps_phase_s0),
      .in_pilot_info (pilot_bps_info_s0),
      .out_x         (bps_fec_x_s0),
      .out_y         (bps_fec_y_s0),
      .out_side      (bps_fec_side_s0),
      .out_pilot_info(bps_fec_info_s0),
      .out_grad      (bps_mimo_grad),
      .out_slips     (bps_evt_slips)
  );

  // --------------------------------------------------------------------------
  // FEC output framer
  // --------------------------------------------------------------------------
  logic        [SAT_CNT_W-1:0] fec_evt_sats;
  pilot_info_t [          1:0] fec_stat_info;

  bmj_fec_framer u_fec_framer (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .in_x             (bps_fec_x_s0),
      .in_y             (bps_fec_y_s0),
      .in_side          (bps_fec_side_s0),
      .in_pilot_info    (bps_fec_info_s0),
      .out_x            (out_fec_x),
      .out_y            (out_fec_y),
      .out_frame_valid  (out_frame_valid),
      .out_pilot_x      (out_pilot_x),
      .out_pilot_y      (out_pilot_y),
      .out_pilot_start_x(out_pilot_start_x),
      .out_pilot_start_y(out_pilot_start_y),
      .out_pilot_info   (fec_stat_info),
      .out_sats         (fec_evt_sats)
  );

  // --------------------------------------------------------------------------
  // Pilot status and events of the word at the ports
  // --------------------------------------------------------------------------
  // Read from the framer's register of the description, so status, counts
  // and events belong to the word that the soft-symbol ports carry
  logic [               1:0][PILOT_STATUS_W-1:0] fec_stat_pilot;
  logic [               1:0]                     fec_stat_exchanged;
  logic [               1:0]                     fec_evt_lock;
  logic [PILOT_ERRORS_W-1:0]                     fec_evt_pilot_errors;
  logic [PILOT_LOSSES_W-1:0]                     fec_evt_pilot_losses;

  // An output is exchanged while it tracks the other polarization's sequence
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      fec_stat_exchanged[p] = (fec_stat_info[p].state inside {PILOT_VERIFY, PILOT_LOCKED})
          && (fec_stat_info[p].sequence_id != 1'(p));
      fec_stat_pilot[p] = {
        fec_stat_info[p].shift,
        fec_stat_info[p].position,
        fec_stat_exchanged[p],
        fec_stat_info[p].sequence_id,
        fec_stat_info[p].state
      };
      fec_evt_lock[p] = (fec_stat_info[p].state == PILOT_LOCKED) && fec_stat_info[p].change;
    end
  end

  assign fec_evt_pilot_errors = PILOT_ERRORS_W'(fec_stat_info[0].errors)
      + PILOT_ERRORS_W'(fec_stat_info[1].errors);
  assign fec_evt_pilot_losses = PILOT_LOSSES_W'(fec_stat_info[0].loss)
      + PILOT_LOSSES_W'(fec_stat_info[1].loss);

  // --------------------------------------------------------------------------
  // Events and status
  // --------------------------------------------------------------------------
  always_comb begin
    out_evt              = '0;
    out_evt.bank_swap    = mult_evt_swap;
    out_evt.fft_ovf      = fft_mult_ovf_x | fft_mult_ovf_y;
    out_evt.ifft_ovf     = ifft_discard_ovf_x | ifft_discard_ovf_y;
    out_evt.farrow_clamp = farrow_evt_clamp;
    out_evt.word_invalid = !pin_adcif_side.valid;
    out_evt.slips        = bps_evt_slips;
    out_evt.fec_sats     = fec_evt_sats;
    out_evt.dbp_sat      = dbp_evt_sat;
    out_evt.pilot_errors = fec_evt_pilot_errors;
    out_evt.pilot_lock   = |fec_evt_lock;
    out_evt.pilot_losses = fec_evt_pilot_losses;
  end

  always_comb begin
    out_stat              = '0;
    out_stat.bank_valid   = mult_stat_bank_valid;
    out_stat.apply_busy   = coef_stat_busy;
    out_stat.disp_active  = mult_stat_disp;
    out_stat.ted_tau      = ted_stat_tau;
    out_stat.synth_word   = out_synth_word;
    out_stat.mimo_mode    = mimo_stat_mode;
    out_stat.mimo_updates = mimo_stat_updates;
    out_stat.foe_step     = foe_stat_step;
    out_stat.pilot        = fec_stat_pilot;
  end

endmodule
