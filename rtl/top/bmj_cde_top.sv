// ============================================================================
// bmj_cde_top.sv
// Bermejo-CDE top level, channels and registers
// ============================================================================

module bmj_cde_top
  import bmj_pkg::*;
#(
    parameter int NUM_CHANNELS = LARGE_NUM_CHANNELS,
    parameter int FFT_POINTS   = LARGE_FFT_POINTS,
    parameter int DISP_MAX     = LARGE_DISP_MAX
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  logic  [NUM_CHANNELS-1:0]                                          ch_rst_n,
    input  logic  [NUM_CHANNELS-1:0][NUM_ADC_LANES-1:0][LANES-1:0][ADC_W-1:0] adc_data,
    input  logic  [NUM_CHANNELS-1:0][NUM_ADC_LANES-1:0]                       adc_valid,
    output soft_t [NUM_CHANNELS-1:0][         SYMS-1:0]                       fec_x,
    output soft_t [NUM_CHANNELS-1:0][         SYMS-1:0]                       fec_y,
    output logic  [NUM_CHANNELS-1:0]                                          fec_frame_valid,
    output logic  [NUM_CHANNELS-1:0][         SYMS-1:0]                       fec_pilot_x,
    output logic  [NUM_CHANNELS-1:0][         SYMS-1:0]                       fec_pilot_y,
    output logic  [NUM_CHANNELS-1:0][         SYMS-1:0]                       fec_pilot_start_x,
    output logic  [NUM_CHANNELS-1:0][         SYMS-1:0]                       fec_pilot_start_y,
    output logic  [NUM_CHANNELS-1:0][      SYNTH_W-1:0]                       synth_word,
    input  logic                                                              psel,
    input  logic                                                              penable,
    input  logic                                                              pwrite,
    input  logic  [            11:0]                                          paddr,
    input  logic  [            31:0]                                          pwdata,
    input  logic  [             3:0]                                          pstrb,
    input  logic  [             2:0]                                          pprot,
    output logic  [            31:0]                                          prdata,
    output logic                                                              pready,
    output logic                                                              pslverr,
    output logic                                                              irq
);

  localparam int LATENCY = bmj_build_pkg::latency(FFT_POINTS);

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  logic                    sync_all_rst_n;
  logic                    sync_regs_released;
  logic [NUM_CHANNELS-1:0] reset_chan_rst_n;
  logic [NUM_CHANNELS-1:0] reset_regs_in_reset;
  logic [NUM_CHANNELS-1:0] regs_reset_soft;

  bmj_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk         (clk),
      .in_rst_n    (rst_n),
      .out_rst_n   (sync_all_rst_n),
      .out_released(sync_regs_released)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ch_reset
    bmj_ch_reset u_ch_reset (
        .clk          (clk),
        .rst_n        (sync_all_rst_n),
        .in_pin_rst_n (ch_rst_n[c]),
        .in_soft_reset(regs_reset_soft[c]),
        .out_rst_n    (reset_chan_rst_n[c]),
        .out_in_reset (reset_regs_in_reset[c])
    );
  end

  // --------------------------------------------------------------------------
  // Register block
  // --------------------------------------------------------------------------
  ch_cfg_t     [NUM_CHANNELS-1:0]             regs_chan_cfg;
  logic        [NUM_CHANNELS-1:0]             regs_chan_apply;
  logic signed [NUM_CHANNELS-1:0][DISP_W-1:0] regs_chan_disp;
  logic        [NUM_CHANNELS-1:0]             regs_chan_reinit;
  logic        [NUM_CHANNELS-1:0]             regs_est_start;
  logic        [NUM_CHANNELS-1:0]             chan_regs_boundary;
  ch_evt_t     [NUM_CHANNELS-1:0]             chan_merge_evt;
  ch_stat_t    [NUM_CHANNELS-1:0]             chan_merge_stat;
  ch_evt_t     [NUM_CHANNELS-1:0]             merge_regs_evt;
  ch_stat_t    [NUM_CHANNELS-1:0]             merge_regs_stat;

  bmj_apb_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FFT_POINTS  (FFT_POINTS),
      .DISP_MAX    (DISP_MAX),
      .LATENCY     (LATENCY)
  ) u_regs (
      .clk           (clk),
      .rst_n         (sync_all_rst_n),
      .sync_released (sync_regs_released),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .ch_in_reset   (reset_regs_in_reset),
      .ch_boundary   (chan_regs_boundary),
      .ch_soft_reset (regs_reset_soft),
      .ch_cfg        (regs_chan_cfg),
      .ch_apply      (regs_chan_apply),
      .ch_disp       (regs_chan_disp),
      .ch_mimo_reinit(regs_chan_reinit),
      .ch_sweep_start(regs_est_start),
      .ch_evt        (merge_regs_evt),
      .ch_stat       (merge_regs_stat)
  );

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------
  cpx_t [NUM_CHANNELS-1:0][LANES-1:0] chan_est_tap_x;
  cpx_t [NUM_CHANNELS-1:0][LANES-1:0] chan_est_tap_y;
  logic [NUM_CHANNELS-1:0]            chan_est_tap_valid;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    bmj_channel #(
        .FFT_POINTS(FFT_POINTS),
        .DISP_MAX  (DISP_MAX)
    ) u_channel (
        .clk              (clk),
        .rst_n            (reset_chan_rst_n[c]),
        .cfg              (regs_chan_cfg[c]),
        .in_apply         (regs_chan_apply[c]),
        .in_disp          (regs_chan_disp[c]),
        .in_mimo_reinit   (regs_chan_reinit[c]),
        .in_adc           (adc_data[c]),
        .in_adc_valid     (adc_valid[c]),
        .out_fec_x        (fec_x[c]),
        .out_fec_y        (fec_y[c]),
        .out_frame_valid  (fec_frame_valid[c]),
        .out_pilot_x      (fec_pilot_x[c]),
        .out_pilot_y      (fec_pilot_y[c]),
        .out_pilot_start_x(fec_pilot_start_x[c]),
        .out_pilot_start_y(fec_pilot_start_y[c]),
        .out_synth_word   (synth_word[c]),
        .out_boundary     (chan_regs_boundary[c]),
        .out_tap_x        (chan_est_tap_x[c]),
        .out_tap_y        (chan_est_tap_y[c]),
        .out_tap_valid    (chan_est_tap_valid[c]),
        .out_evt          (chan_merge_evt[c]),
        .out_stat         (chan_merge_stat[c])
    );
  end

  // --------------------------------------------------------------------------
  // Shared dispersion estimator
  // --------------------------------------------------------------------------
  logic        [NUM_CHANNELS-1:0]             est_merge_busy;
  logic        [NUM_CHANNELS-1:0]             est_merge_done;
  logic        [NUM_CHANNELS-1:0]             est_merge_start_error;
  logic signed [NUM_CHANNELS-1:0][DISP_W-1:0] est_merge_disp;
  logic        [NUM_CHANNELS-1:0][      31:0] est_merge_cost;
  logic signed [NUM_CHANNELS-1:0][      15:0] est_merge_freq;
  logic        [NUM_CHANNELS-1:0][      31:0] est_merge_cycles;
  logic        [NUM_CHANNELS-1:0][      15:0] est_merge_fft_ovf;
  logic        [NUM_CHANNELS-1:0][      15:0] est_merge_ifft_ovf;

  bmj_est #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FFT_POINTS  (FFT_POINTS),
      .DISP_MAX    (DISP_MAX)
  ) u_est (
      .clk            (clk),
      .rst_n          (sync_all_rst_n),
      .ch_in_reset    (reset_regs_in_reset),
      .tap_x          (chan_est_tap_x),
      .tap_y          (chan_est_tap_y),
      .tap_valid      (chan_est_tap_valid),
      .start          (regs_est_start),
      .busy           (est_merge_busy),
      .done           (est_merge_done),
      .start_error    (est_merge_start_error),
      .result_disp    (est_merge_disp),
      .result_cost    (est_merge_cost),
      .result_freq    (est_merge_freq),
      .result_cycles  (est_merge_cycles),
      .result_fft_ovf (est_merge_fft_ovf),
      .result_ifft_ovf(est_merge_ifft_ovf)
  );

  always_comb begin
    merge_regs_evt  = chan_merge_evt;
    merge_regs_stat = chan_merge_stat;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      merge_regs_evt[c].est_done        = est_merge_done[c];
      merge_regs_evt[c].est_start_error = est_merge_start_error[c];
      merge_regs_stat[c].est_busy       = est_merge_busy[c];
      merge_regs_stat[c].est_disp       = est_merge_disp[c];
      merge_regs_stat[c].est_cost       = est_merge_cost[c];
      merge_regs_stat[c].est_freq       = est_merge_freq[c];
      merge_regs_stat[c].est_cycles     = est_merge_cycles[c];
      merge_regs_stat[c].est_fft_ovf    = est_merge_fft_ovf[c];
      merge_regs_stat[c].est_ifft_ovf   = est_merge_ifft_ovf[c];
    end
  end

endmodule
