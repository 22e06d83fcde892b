// ============================================================================
// bmj_est.sv
// Shared blind dispersion estimator
// ============================================================================

module bmj_est #(
    parameter int NUM_CHANNELS = 4,
    parameter int FFT_POINTS   = 1024,
    parameter int DISP_MAX     = 50000,
    parameter int ENGINE_LANES = bmj_est_pkg::EST_LANES
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic          [NUM_CHANNELS-1:0]                               ch_in_reset,
    input  bmj_pkg::cpx_t [NUM_CHANNELS-1:0][                       127:0] tap_x,
    input  bmj_pkg::cpx_t [NUM_CHANNELS-1:0][                       127:0] tap_y,
    input  logic          [NUM_CHANNELS-1:0]                               tap_valid,
    input  logic          [NUM_CHANNELS-1:0]                               start,
    output logic          [NUM_CHANNELS-1:0]                               busy,
    output logic          [NUM_CHANNELS-1:0]                               done,
    output logic          [NUM_CHANNELS-1:0]                               start_error,
    output logic signed   [NUM_CHANNELS-1:0][         bmj_pkg::DISP_W-1:0] result_disp,
    output logic          [NUM_CHANNELS-1:0][                        31:0] result_cost,
    output logic signed   [NUM_CHANNELS-1:0][                        15:0] result_freq,
    output logic          [NUM_CHANNELS-1:0][                        31:0] result_cycles,
    output logic          [NUM_CHANNELS-1:0][bmj_est_pkg::OVF_COUNT_W-1:0] result_fft_ovf,
    output logic          [NUM_CHANNELS-1:0][bmj_est_pkg::OVF_COUNT_W-1:0] result_ifft_ovf
);

  import bmj_pkg::*;
  import bmj_est_pkg::*;

  // Longest path an aborted sweep can still have in flight: snapshot read,
  // forward transform, centroid and CORDIC, or trial multiply, inverse
  // transform and cost.
  localparam int FFT_LATENCY = bmj_fft_pkg::fft_latency(FFT_POINTS, ENGINE_LANES, 1'b0);
  localparam int DRAIN_CLOCKS = FFT_LATENCY + 40;
  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  if ((NUM_CHANNELS < 1) || (NUM_CHANNELS > (1 << CHANNEL_W))) begin : g_bad_channels
    $error("bmj_est: NUM_CHANNELS must be 1 to 4");
  end

  // --------------------------------------------------------------------------
  // Capture controllers
  // --------------------------------------------------------------------------
  logic          [  NUM_CHANNELS-1:0] request;
  logic          [  NUM_CHANNELS-1:0] grant;
  logic          [  NUM_CHANNELS-1:0] capture_write;
  capture_word_t [  NUM_CHANNELS-1:0] capture_read_data;
  logic                               read_enable;
  logic          [CAPTURE_ADDR_W-1:0] read_address;

  // The capture RAM reads select the granted channel by the channel index,
  // which has no reset, so that no clear arc of the grant reaches the RAM
  // pins. The engine reads only while it holds a grant, and the index names
  // that grant.
  logic          [       INDEX_W-1:0] grant_channel;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_capture
    bmj_est_capture u_capture (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_reset       (ch_in_reset[c]),
        .in_start       (start[c]),
        .in_tap_x       (tap_x[c]),
        .in_tap_y       (tap_y[c]),
        .in_tap_valid   (tap_valid[c]),
        .in_grant       (grant[c]),
        .in_read_enable (read_enable && (grant_channel == INDEX_W'(c))),
        .in_read_address(read_address),
        .out_read_data  (capture_read_data[c]),
        .out_request    (request[c]),
        .out_busy       (busy[c]),
        .out_start_error(start_error[c]),
        .out_write      (capture_write[c])
    );
  end

  // --------------------------------------------------------------------------
  // Scheduler
  // --------------------------------------------------------------------------
  logic sweep_start;
  logic sweep_abort;
  logic sweep_done;
  logic draining;

  bmj_est_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .DRAIN_CLOCKS(DRAIN_CLOCKS)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_request   (request),
      .in_reset     (ch_in_reset),
      .in_sweep_done(sweep_done),
      .out_grant    (grant),
      .out_channel  (grant_channel),
      .out_start    (sweep_start),
      .out_abort    (sweep_abort),
      .out_draining (draining)
  );

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------
  logic        [  CHANNEL_W-1:0] engine_channel;
  logic        [  CHANNEL_W-1:0] result_channel;
  logic signed [     DISP_W-1:0] engine_disp;
  logic        [           31:0] engine_cost;
  logic signed [     FREQ_W-1:0] engine_freq;
  logic        [           31:0] engine_cycles;
  logic        [OVF_COUNT_W-1:0] engine_fft_ovf;
  logic        [OVF_COUNT_W-1:0] engine_ifft_ovf;

  assign engine_channel = CHANNEL_W'(grant_channel);

  bmj_est_engine #(
      .FFT_POINTS  (FFT_POINTS),
      .DISP_MAX    (DISP_MAX),
      .ENGINE_LANES(ENGINE_LANES)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_start        (sweep_start),
      .in_abort        (sweep_abort),
      .in_channel      (engine_channel),
      .out_read_enable (read_enable),
      .out_read_address(read_address),
      .in_read_data    (capture_read_data[grant_channel]),
      .out_done        (sweep_done),
      .out_channel     (result_channel),
      .out_disp        (engine_disp),
      .out_cost        (engine_cost),
      .out_freq        (engine_freq),
      .out_cycles      (engine_cycles),
      .out_fft_ovf     (engine_fft_ovf),
      .out_ifft_ovf    (engine_ifft_ovf)
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  // A channel that entered reset in the clock of its result gets none.
  logic [NUM_CHANNELS-1:0] done_q;
  logic [NUM_CHANNELS-1:0] result_loaded_q;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_result
    logic                          result_write;
    logic signed [     DISP_W-1:0] disp_q;
    logic        [           31:0] cost_q;
    logic signed [     FREQ_W-1:0] freq_q;
    logic        [           31:0] cycles_q;
    logic        [OVF_COUNT_W-1:0] fft_ovf_q;
    logic        [OVF_COUNT_W-1:0] ifft_ovf_q;

    assign result_write = sweep_done && (result_channel == CHANNEL_W'(c)) && !ch_in_reset[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q[c]          <= 1'b0;
        result_loaded_q[c] <= 1'b0;
      end else begin
        done_q[c] <= result_write;
        if (result_write) begin
          result_loaded_q[c] <= 1'b1;
        end
      end
    end

    // The result words have no reset. Their ports read zero until the first
    // result is loaded, as the registers' reset values say.
    always_ff @(posedge clk) begin
      if (result_write) begin
        disp_q     <= engine_disp;
        cost_q     <= engine_cost;
        freq_q     <= engine_freq;
        cycles_q   <= engine_cycles;
        fft_ovf_q  <= engine_fft_ovf;
        ifft_ovf_q <= engine_ifft_ovf;
      end
    end

    assign result_disp[c]     = result_loaded_q[c] ? disp_q : '0;
    assign result_cost[c]     = result_loaded_q[c] ? cost_q : '0;
    assign result_freq[c]     = result_loaded_q[c] ? freq_q : '0;
    assign result_cycles[c]   = result_loaded_q[c] ? cycles_q : '0;
    assign result_fft_ovf[c]  = result_loaded_q[c] ? fft_ovf_q : '0;
    assign result_ifft_ovf[c] = result_loaded_q[c] ? ifft_ovf_q : '0;
  end

  assign done = done_q;

endmodule
