// ============================================================================
// bmj_est_names.svh
// Estimator's internal names on the netlist's ports
// ============================================================================

// Placed inside the netlist shell of bmj_est, ahead of the netlist instance,
// whose extra ports (bmj_est_observe) connect to the nets below by name. The
// generate blocks carry the RTL's instance names, so the unit testbench and
// the bound checker reach the same names as in the RTL.

  // The bound checker takes the drain bound of the RTL
  localparam int DRAIN_CLOCKS = bmj_fft_pkg::fft_latency(
      FFT_POINTS, bmj_est_pkg::EST_LANES, 1'b0
  ) + 40;

  // Scheduler and capture
  logic [NUM_CHANNELS-1:0]      grant;
  logic [NUM_CHANNELS-1:0]      request;
  logic [NUM_CHANNELS-1:0]      capture_write;
  logic [NUM_CHANNELS-1:0][2:0] capture_state;
  logic                         read_enable;
  logic                         sweep_start;
  logic                         sweep_abort;
  logic                         sweep_done;
  logic                         draining;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_capture
    // verilog_lint: waive generate-label-prefix
    if (1) begin : u_capture
      logic [2:0] state_q;
      assign state_q = capture_state[c];
    end
  end

  // Engine
  logic                  [  bmj_est_pkg::CHANNEL_W-1:0] engine_in_channel;
  logic                                                 engine_coef_valid;
  logic                                                 engine_coef_centroid;
  bmj_pkg::cpx_t         [  bmj_est_pkg::EST_LANES-1:0] engine_coef;
  bmj_est_pkg::row_tag_t                                engine_coef_tag;
  logic                  [     bmj_est_pkg::FREQ_W-1:0] engine_khat;
  logic                                                 engine_trial_valid;
  logic signed           [         bmj_pkg::DISP_W-1:0] engine_trial_disp;
  logic                  [     bmj_est_pkg::COST_W-1:0] engine_trial_cost;
  logic                                                 engine_pass_fine;
  logic                                                 engine_fft_out_valid;
  logic                                                 engine_fft_tag_valid;
  logic                  [  bmj_est_pkg::CHANNEL_W-1:0] engine_fft_tag_channel;
  logic                                                 engine_fft_live;
  logic                                                 engine_fft_ovf_live;
  logic                  [bmj_est_pkg::OVF_COUNT_W-1:0] engine_fft_ovf_count;
  logic                                                 engine_ifft_out_valid;
  logic                                                 engine_ifft_tag_valid;
  logic                  [  bmj_est_pkg::CHANNEL_W-1:0] engine_ifft_tag_channel;
  logic                                                 engine_cost_tag_valid;
  logic                                                 engine_ifft_ovf_live;
  logic                  [bmj_est_pkg::OVF_COUNT_W-1:0] engine_ifft_ovf_count;

  // Only the row tag of the coefficient stage is kept, at its RTL index. The
  // transform tags carry just the fields that the checker reads.
  // verilog_lint: waive generate-label-prefix
  if (1) begin : u_engine
    typedef struct packed {
      logic                              valid;
      logic [bmj_est_pkg::CHANNEL_W-1:0] channel;
    } tag_seen_t;

    localparam int COEF_STAGE = bmj_est_pkg::COEF_LATENCY;

    logic                  [  bmj_est_pkg::CHANNEL_W-1:0] in_channel;
    logic                                                 coef_valid;
    logic                                                 coef_centroid;
    bmj_pkg::cpx_t         [  bmj_est_pkg::EST_LANES-1:0] coef;
    bmj_est_pkg::row_tag_t [       COEF_STAGE:COEF_STAGE] trial_tag_q;
    logic                  [     bmj_est_pkg::FREQ_W-1:0] khat_q;
    logic                                                 trial_valid;
    logic signed           [         bmj_pkg::DISP_W-1:0] trial_disp;
    logic                  [     bmj_est_pkg::COST_W-1:0] trial_cost;
    logic                                                 pass_fine;
    logic                                                 fft_out_valid;
    tag_seen_t                                            fft_tag;
    logic                                                 fft_live;
    logic                                                 fft_ovf_live;
    logic                  [bmj_est_pkg::OVF_COUNT_W-1:0] fft_ovf_count_q;
    logic                                                 ifft_out_valid;
    tag_seen_t                                            ifft_tag;
    tag_seen_t                                            cost_tag;
    logic                                                 ifft_ovf_live;
    logic                  [bmj_est_pkg::OVF_COUNT_W-1:0] ifft_ovf_count_q;

    assign in_channel       = engine_in_channel;
    assign coef_valid       = engine_coef_valid;
    assign coef_centroid    = engine_coef_centroid;
    assign coef             = engine_coef;
    assign trial_tag_q      = engine_coef_tag;
    assign khat_q           = engine_khat;
    assign trial_valid      = engine_trial_valid;
    assign trial_disp       = engine_trial_disp;
    assign trial_cost       = engine_trial_cost;
    assign pass_fine        = engine_pass_fine;
    assign fft_out_valid    = engine_fft_out_valid;
    assign fft_tag          = '{valid: engine_fft_tag_valid, channel: engine_fft_tag_channel};
    assign fft_live         = engine_fft_live;
    assign fft_ovf_live     = engine_fft_ovf_live;
    assign fft_ovf_count_q  = engine_fft_ovf_count;
    assign ifft_out_valid   = engine_ifft_out_valid;
    assign ifft_tag         = '{valid: engine_ifft_tag_valid, channel: engine_ifft_tag_channel};
    assign cost_tag         = '{valid: engine_cost_tag_valid, channel: engine_ifft_tag_channel};
    assign ifft_ovf_live    = engine_ifft_ovf_live;
    assign ifft_ovf_count_q = engine_ifft_ovf_count;
  end
