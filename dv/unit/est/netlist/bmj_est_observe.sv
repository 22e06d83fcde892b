// ============================================================================
// bmj_est_observe.sv
// Estimator with its internal test signals on ports
// ============================================================================

// Synthesized in place of bmj_est for the netlist run of the unit
// testbench. The testbench and the bound checker read scheduler, capture and
// engine signals that a flat netlist renames or merges away, so they leave
// here as ports. The estimator itself is the RTL, unchanged.

module bmj_est_observe
  import bmj_pkg::*;
  import bmj_est_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int FFT_POINTS   = 1024,
    parameter int DISP_MAX     = 50000
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic     [NUM_CHANNELS-1:0]                  ch_in_reset,
    input  cpx_t     [NUM_CHANNELS-1:0][          127:0] tap_x,
    input  cpx_t     [NUM_CHANNELS-1:0][          127:0] tap_y,
    input  logic     [NUM_CHANNELS-1:0]                  tap_valid,
    input  logic     [NUM_CHANNELS-1:0]                  start,
    output logic     [NUM_CHANNELS-1:0]                  busy,
    output logic     [NUM_CHANNELS-1:0]                  done,
    output logic     [NUM_CHANNELS-1:0]                  start_error,
    output logic     [NUM_CHANNELS-1:0][     DISP_W-1:0] result_disp,
    output logic     [NUM_CHANNELS-1:0][           31:0] result_cost,
    output logic     [NUM_CHANNELS-1:0][           15:0] result_freq,
    output logic     [NUM_CHANNELS-1:0][           31:0] result_cycles,
    output logic     [NUM_CHANNELS-1:0][OVF_COUNT_W-1:0] result_fft_ovf,
    output logic     [NUM_CHANNELS-1:0][OVF_COUNT_W-1:0] result_ifft_ovf,
    // Scheduler and capture
    output logic     [NUM_CHANNELS-1:0]                  grant,
    output logic     [NUM_CHANNELS-1:0]                  request,
    output logic     [NUM_CHANNELS-1:0]                  capture_write,
    output logic     [NUM_CHANNELS-1:0][            2:0] capture_state,
    output logic                                         read_enable,
    output logic                                         sweep_start,
    output logic                                         sweep_abort,
    output logic                                         sweep_done,
    output logic                                         draining,
    // Engine
    output logic     [   CHANNEL_W-1:0]                  engine_in_channel,
    output logic                                         engine_coef_valid,
    output logic                                         engine_coef_centroid,
    output cpx_t     [   EST_LANES-1:0]                  engine_coef,
    output row_tag_t                                     engine_coef_tag,
    output logic     [      FREQ_W-1:0]                  engine_khat,
    output logic                                         engine_trial_valid,
    output logic     [      DISP_W-1:0]                  engine_trial_disp,
    output logic     [      COST_W-1:0]                  engine_trial_cost,
    output logic                                         engine_pass_fine,
    output logic                                         engine_fft_out_valid,
    output logic                                         engine_fft_tag_valid,
    output logic     [   CHANNEL_W-1:0]                  engine_fft_tag_channel,
    output logic                                         engine_fft_live,
    output logic                                         engine_fft_ovf_live,
    output logic     [ OVF_COUNT_W-1:0]                  engine_fft_ovf_count,
    output logic                                         engine_ifft_out_valid,
    output logic                                         engine_ifft_tag_valid,
    output logic     [   CHANNEL_W-1:0]                  engine_ifft_tag_channel,
    output logic                                         engine_cost_tag_valid,
    output logic                                         engine_ifft_ovf_live,
    output logic     [ OVF_COUNT_W-1:0]                  engine_ifft_ovf_count
);

  bmj_est #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FFT_POINTS  (FFT_POINTS),
      .DISP_MAX    (DISP_MAX)
  ) u_est (
      .clk            (clk),
      .rst_n          (rst_n),
      .ch_in_reset    (ch_in_reset),
      .tap_x          (tap_x),
      .tap_y          (tap_y),
      .tap_valid      (tap_valid),
      .start          (start),
      .busy           (busy),
      .done           (done),
      .start_error    (start_error),
      .result_disp    (result_disp),
      .result_cost    (result_cost),
      .result_freq    (result_freq),
      .result_cycles  (result_cycles),
      .result_fft_ovf (result_fft_ovf),
      .result_ifft_ovf(result_ifft_ovf)
  );

  // Scheduler and capture
  assign grant         = u_est.grant;
  assign request       = u_est.request;
  assign capture_write = u_est.capture_write;
  assign read_enable   = u_est.read_enable;
  assign sweep_start   = u_est.sweep_start;
  assign sweep_abort   = u_est.sweep_abort;
  assign sweep_done    = u_est.sweep_done;
  assign draining      = u_est.draining;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_capture
    assign capture_state[c] = u_est.g_capture[c].u_capture.state_q;
  end

  // Engine
  assign engine_in_channel       = u_est.u_engine.in_channel;
  assign engine_coef_valid       = u_est.u_engine.coef_valid;
  assign engine_coef_centroid    = u_est.u_engine.coef_centroid;
  assign engine_coef             = u_est.u_engine.coef;
  assign engine_coef_tag         = u_est.u_engine.trial_tag_q[COEF_LATENCY];
  assign engine_khat             = u_est.u_engine.khat_q;
  assign engine_trial_valid      = u_est.u_engine.trial_valid;
  assign engine_trial_disp       = u_est.u_engine.trial_disp;
  assign engine_trial_cost       = u_est.u_engine.trial_cost;
  assign engine_pass_fine        = u_est.u_engine.pass_fine;
  assign engine_fft_out_valid    = u_est.u_engine.fft_out_valid;
  assign engine_fft_tag_valid    = u_est.u_engine.fft_tag.valid;
  assign engine_fft_tag_channel  = u_est.u_engine.fft_tag.channel;
  assign engine_fft_live         = u_est.u_engine.fft_live;
  assign engine_fft_ovf_live     = u_est.u_engine.fft_ovf_live;
  assign engine_fft_ovf_count    = u_est.u_engine.fft_ovf_count_q;
  assign engine_ifft_out_valid   = u_est.u_engine.ifft_out_valid;
  assign engine_ifft_tag_valid   = u_est.u_engine.ifft_tag.valid;
  assign engine_ifft_tag_channel = u_est.u_engine.ifft_tag.channel;
  assign engine_cost_tag_valid   = u_est.u_engine.cost_tag.valid;
  assign engine_ifft_ovf_live    = u_est.u_engine.ifft_ovf_live;
  assign engine_ifft_ovf_count   = u_est.u_engine.ifft_ovf_count_q;

endmodule
