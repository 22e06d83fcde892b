// ============================================================================
// tb_est.sv
// Dispersion estimator unit testbench
// ============================================================================

module tb_est;

  import bmj_pkg::*;

  parameter int NUM_CHANNELS = 2;
  parameter int FFT_POINTS = 256;
  parameter int DISP_MAX = 12000;
  parameter int ENGINE_LANES = bmj_est_pkg::EST_LANES;

  // --------------------------------------------------------------------------
  // Figures from the specification
  // --------------------------------------------------------------------------
  localparam int SWEEP_LIMIT = 333000;  // clocks from grant to done
  localparam int WORDS = 64;
  localparam int WORD_SAMPLES = 128;
  localparam int CASE_SAMPLES = WORDS * 2 * WORD_SAMPLES;
  localparam int CLOCKS = FFT_POINTS / ENGINE_LANES;
  localparam int DRAIN_CLOCKS = bmj_fft_pkg::fft_latency(FFT_POINTS, 32, 1'b0) + 40;
  localparam int ABORT_BOUND = DRAIN_CLOCKS + 2;  // reset seen to next grant
  localparam int CAPTURE_STATE = 2;
  localparam int MAX_CASES = 256;

  // A wait for a result ends the run past the sweeps of every channel, each
  // stretched by the lane ratio, with a capture allowance
  localparam longint WATCHDOG_CLOCKS =
      longint'(NUM_CHANNELS) * (longint'(SWEEP_LIMIT) * bmj_est_pkg::EST_LANES / ENGINE_LANES +
      ABORT_BOUND + 2 * WORDS) + 50000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_CHANNELS-1:0] ch_in_reset = '0;
  cpx_t [NUM_CHANNELS-1:0][127:0] tap_x;
  cpx_t [NUM_CHANNELS-1:0][127:0] tap_y;
  logic [NUM_CHANNELS-1:0] tap_valid = '0;
  logic [NUM_CHANNELS-1:0] start = '0;
  logic [NUM_CHANNELS-1:0] busy;
  logic [NUM_CHANNELS-1:0] done;
  logic [NUM_CHANNELS-1:0] start_error;
  logic signed [NUM_CHANNELS-1:0][DISP_W-1:0] result_disp;
  logic [NUM_CHANNELS-1:0][31:0] result_cost;
  logic signed [NUM_CHANNELS-1:0][15:0] result_freq;
  logic [NUM_CHANNELS-1:0][31:0] result_cycles;
  logic [NUM_CHANNELS-1:0][15:0] result_fft_ovf;
  logic [NUM_CHANNELS-1:0][15:0] result_ifft_ovf;

  always #1.5 clk = !clk;

  bmj_est #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FFT_POINTS  (FFT_POINTS),
      .DISP_MAX    (DISP_MAX),
      .ENGINE_LANES(ENGINE_LANES)
  ) u_dut (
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

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  string dir;
  string mode;
  int errors = 0;
  int case_count = 0;
  longint cycle = 0;
  logic [31:0] snapshot[MAX_CASES][CASE_SAMPLES];
  logic [31:0] load_buffer[CASE_SAMPLES];
  int channel_case[NUM_CHANNELS];
  longint grant_cycle[NUM_CHANNELS];
  int done_count[NUM_CHANNELS];
  int error_count[NUM_CHANNELS];
  int result_file;
  int coef_file;
  int cost_file;
  logic [NUM_CHANNELS-1:0] grant;
  logic [NUM_CHANNELS-1:0][2:0] capture_state;

  assign grant = u_dut.grant;

  // Per-channel copies, printed as plain integers
  int result_disp_of[NUM_CHANNELS];
  int result_freq_of[NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_result
    logic signed [DISP_W-1:0] disp_value;
    logic signed [15:0] freq_value;
    assign disp_value = result_disp[c];
    assign freq_value = result_freq[c];
    assign result_disp_of[c] = int'(disp_value);
    assign result_freq_of[c] = int'(freq_value);
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("tb_est: ERROR %s", message);
    errors++;
  endfunction

  // --------------------------------------------------------------------------
  // Tap drivers, one per channel
  // --------------------------------------------------------------------------
  // A driver waits for its controller to enter CAPTURE and then plays the
  // case's 64 words. With a glitch it plays 20 words, one invalid word and
  // then the whole case, so the capture must restart.
  logic [NUM_CHANNELS-1:0] drive_go = '0;
  logic [NUM_CHANNELS-1:0] drive_glitch = '0;
  int drive_case[NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_driver
    assign capture_state[c] = u_dut.g_capture[c].u_capture.state_q;

    task automatic put_word(int case_index, int word, bit valid);
      for (int s = 0; s < WORD_SAMPLES; s++) begin
        tap_x[c][s] = snapshot[case_index][(word*2+0)*WORD_SAMPLES+s];
        tap_y[c][s] = snapshot[case_index][(word*2+1)*WORD_SAMPLES+s];
      end
      tap_valid[c] = valid;
    endtask

    initial begin
      tap_x[c] = '0;
      tap_y[c] = '0;
      forever begin
        @(negedge clk);
        if (drive_go[c]) begin
          while (capture_state[c] != 3'(CAPTURE_STATE)) @(negedge clk);
          if (drive_glitch[c]) begin
            for (int w = 0; w < 20; w++) begin
              put_word(drive_case[c], w, 1'b1);
              @(negedge clk);
            end
            put_word(drive_case[c], 20, 1'b0);
            @(negedge clk);
          end
          for (int w = 0; w < WORDS; w++) begin
            put_word(drive_case[c], w, 1'b1);
            @(negedge clk);
          end
          // Random data marked invalid afterwards
          put_word((drive_case[c] + 1) % case_count, 7, 1'b0);
          drive_go[c] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] grant_before = '0;

  always @(posedge clk) begin
    grant_before <= grant;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (grant[c] && !grant_before[c]) grant_cycle[c] = cycle;
      if (start_error[c]) error_count[c]++;
      if (done[c]) begin
        longint measured;
        measured = cycle - grant_cycle[c];
        done_count[c]++;
        $fwrite(result_file, "result %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", c, channel_case[c],
                result_disp_of[c], result_cost[c], result_freq_of[c], result_cycles[c], measured,
                result_fft_ovf[c], result_ifft_ovf[c]);
        $display(
            "tb_est: channel %0d case %0d disp %0d freq %0d cycles %0d saturated blocks %0d %0d",
            c, channel_case[c], result_disp_of[c], result_freq_of[c], result_cycles[c],
            result_fft_ovf[c], result_ifft_ovf[c]);
        $fflush(result_file);
        $fflush();
        if (longint'(result_cycles[c]) != measured) begin
          fail($sformatf("channel %0d cycles %0d, measured %0d", c, result_cycles[c], measured));
        end
        if (result_cycles[c] > SWEEP_LIMIT) begin
          fail($sformatf(
               "channel %0d sweep of %0d clocks over %0d", c, result_cycles[c], SWEEP_LIMIT));
        end
      end
    end
  end

  // Coefficients of the first block of every trial, and every trial cost
  int coef_row = 0;
  bit dump_coef = 1'b1;

  always @(posedge clk) begin
    if (u_dut.u_engine.coef_valid && !u_dut.u_engine.coef_centroid) begin
      bmj_est_pkg::row_tag_t tag;
      cpx_t [ENGINE_LANES-1:0] coef_word;
      logic signed [15:0] coef_re;
      logic signed [15:0] coef_im;
      logic signed [DISP_W-1:0] tag_disp;
      tag = u_dut.u_engine.trial_tag_q[bmj_est_pkg::COEF_LATENCY];
      tag_disp = tag.disp;
      coef_word = u_dut.u_engine.coef;
      if (tag.trial_first) coef_row = 0;
      if (dump_coef && coef_row < 2 * CLOCKS) begin
        for (int l = 0; l < ENGINE_LANES; l++) begin
          coef_re = coef_word[l].re;
          coef_im = coef_word[l].im;
          $fwrite(coef_file, "%0d %0d %0d %0d %0d %0d %0d\n", tag.channel, int'(tag_disp),
                  u_dut.u_engine.khat_q, tag.clock, l, int'(coef_re), int'(coef_im));
        end
      end
      coef_row++;
    end
    if (u_dut.u_engine.trial_valid) begin
      logic signed [DISP_W-1:0] trial_disp;
      trial_disp = u_dut.u_engine.trial_disp;
      $fwrite(cost_file, "%0d %0d %0d %0d\n", u_dut.u_engine.in_channel, int'(trial_disp),
              u_dut.u_engine.pass_fine, u_dut.u_engine.trial_cost);
    end
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------
  task automatic capture_on(int channel, int case_index, bit glitch);
    @(negedge clk);
    channel_case[channel] = case_index;
    drive_case[channel] = case_index;
    drive_glitch[channel] = glitch;
    drive_go[channel] = 1'b1;
    start[channel] = 1'b1;
    @(negedge clk);
    start[channel] = 1'b0;
  endtask

  task automatic wait_done(int channel, int count);
    longint waited = 0;
    while (done_count[channel] < count) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CLOCKS) begin
        fail($sformatf("watchdog: no result on channel %0d in %0d clocks", channel, waited));
        $display("tb_est: FAIL (%0d errors)", errors);
        $finish;
      end
    end
  endtask

  task automatic reset_channel(int channel, int clocks);
    @(negedge clk);
    ch_in_reset[channel] = 1'b1;
    repeat (clocks) @(negedge clk);
    ch_in_reset[channel] = 1'b0;
  endtask

  function automatic int granted();
    for (int c = 0; c < NUM_CHANNELS; c++) if (grant[c]) return c;
    return -1;
  endfunction

  task automatic run_trials();
    for (int i = 0; i < case_count; i++) begin
      int done_before;
      done_before = done_count[0];
      capture_on(0, i, 1'b0);
      wait_done(0, done_before + 1);
    end
  endtask

  task automatic run_unit(int accuracy_cases);
    int first;
    int other;
    int before_first;
    int before_other;
    int errors_before;
    longint reset_cycle;

    // Accuracy cases, one sweep at a time, on alternating channels; the
    // second case restarts its capture after an invalid word
    for (int i = 0; i < accuracy_cases; i++) begin
      int channel;
      int done_before;
      channel = i % NUM_CHANNELS;
      done_before = done_count[channel];
      capture_on(channel, i, i == 1);
      @(negedge clk);
      if (!busy[channel]) fail("busy low after start");
      wait_done(channel, done_before + 1);
    end

    // Every channel requests; a waiting channel resets and starts again
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      channel_case[c] = c;
      drive_case[c] = c;
      drive_glitch[c] = 1'b0;
      drive_go[c] = 1'b1;
    end
    @(negedge clk);
    start = '1;
    @(negedge clk);
    start = '0;
    while (granted() < 0) @(negedge clk);
    first = granted();
    other = (first + 1) % NUM_CHANNELS;
    before_first = done_count[first];
    before_other = done_count[other];
    repeat (2000) @(negedge clk);
    if (!u_dut.request[other]) fail("waiting channel has no request");
    reset_channel(other, 4);
    if (u_dut.request[other] || busy[other]) fail("reset did not drop the request");
    if (grant[other]) fail("grant went to a channel in reset");

    // A start to a pending channel is ignored with start_error
    errors_before = error_count[first];
    @(negedge clk);
    start[first] = 1'b1;
    @(negedge clk);
    start[first] = 1'b0;
    @(negedge clk);
    if (error_count[first] != errors_before + 1) fail("no start_error for a pending channel");

    capture_on(other, other, 1'b0);
    wait_done(first, before_first + 1);
    repeat (3) @(negedge clk);
    if (granted() != other) fail("grant did not pass to the waiting channel");

    // The granted channel resets in mid-sweep while the other requests
    capture_on(first, 2, 1'b0);
    repeat (40000) @(negedge clk);
    if (granted() != other) fail("grant lost done_before the reset");
    @(negedge clk);
    ch_in_reset[other] = 1'b1;
    reset_cycle = cycle;
    repeat (3) @(negedge clk);
    ch_in_reset[other] = 1'b0;
    // Start again at once, while the engine still drains the old sweep
    capture_on(other, 3, 1'b0);
    while (granted() != first) begin
      @(negedge clk);
      if (cycle - reset_cycle > ABORT_BOUND + 1) begin
        fail($sformatf("grant not passed on within %0d clocks", ABORT_BOUND));
        break;
      end
    end
    $display("tb_est: grant passed on %0d clocks after the reset", cycle - reset_cycle);
    wait_done(first, before_first + 2);
    wait_done(other, before_other + 1);
    if (done_count[other] != before_other + 1) fail("aborted sweep gave a result");
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int accuracy_cases;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("mode=%s", mode)) mode = "unit";
    if (!$value$plusargs("cases=%d", case_count)) case_count = 4;
    if (!$value$plusargs("accuracy=%d", accuracy_cases)) accuracy_cases = case_count;
    if ($test$plusargs("no_coef")) dump_coef = 1'b0;
    for (int i = 0; i < case_count; i++) begin
      $readmemh($sformatf("%s/case_%03d.hex", dir, i), load_buffer);
      snapshot[i] = load_buffer;
    end
    result_file = $fopen($sformatf("%s/results.txt", dir), "w");
    coef_file   = $fopen($sformatf("%s/coef.txt", dir), "w");
    cost_file   = $fopen($sformatf("%s/cost.txt", dir), "w");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      done_count[c]  = 0;
      error_count[c] = 0;
      grant_cycle[c] = 0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    if (mode == "trials") begin
      run_trials();
    end else begin
      run_unit(accuracy_cases);
    end

    repeat (10) @(negedge clk);
    $fclose(result_file);
    $fclose(coef_file);
    $fclose(cost_file);
    if (errors == 0) $display("tb_est: PASS");
    else $display("tb_est: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
