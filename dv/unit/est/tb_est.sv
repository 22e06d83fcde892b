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
  int event_file;
  int cost_lines = 0;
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

  // Grants and sweeps cut by a reset are listed for the cost check
  function automatic void note_abort(int channel);
    if (channel >= 0) $fwrite(event_file, "abort %0d %0d\n", channel, cost_lines);
  endfunction

  // --------------------------------------------------------------------------
  // Tap drivers, one per channel
  // --------------------------------------------------------------------------
  // A driver waits for its controller to enter CAPTURE and then plays the
  // case's 64 words. With a glitch it plays 20 words, one invalid word and
  // then the whole case, so the capture must restart. A lower word limit
  // stops the case early, for a reset in mid-capture.
  logic [NUM_CHANNELS-1:0] drive_go = '0;
  logic [NUM_CHANNELS-1:0] drive_glitch = '0;
  int drive_case[NUM_CHANNELS];
  int drive_limit[NUM_CHANNELS];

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
          for (int w = 0; w < drive_limit[c]; w++) begin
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
      if (rst_n && grant[c] && !grant_before[c]) begin
        grant_cycle[c] = cycle;
        $fwrite(event_file, "grant %0d %0d\n", c, cost_lines);
      end
      if (rst_n && start_error[c]) error_count[c]++;
      if (rst_n && done[c]) begin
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
    if (rst_n && u_dut.u_engine.coef_valid && !u_dut.u_engine.coef_centroid) begin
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
    if (rst_n && u_dut.u_engine.trial_valid) begin
      logic signed [DISP_W-1:0] trial_disp;
      trial_disp = u_dut.u_engine.trial_disp;
      $fwrite(cost_file, "%0d %0d %0d %0d\n", u_dut.u_engine.in_channel, int'(trial_disp),
              u_dut.u_engine.pass_fine, u_dut.u_engine.trial_cost);
      cost_lines++;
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
    drive_limit[channel] = WORDS;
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
      drive_limit[c] = WORDS;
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
    note_abort(other);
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
  // Resets in mid-capture and mid-sweep
  // --------------------------------------------------------------------------
  localparam int REFERENCE_CASE = 3;
  localparam int OTHER_CASE = 4;
  localparam int LOUD_CASE = 5;
  localparam int PART_WORDS = 30;
  localparam int RESET_CLOCKS = 3;
  localparam int CHANNEL_RELEASE = 3;  // clocks from rst_n rising to the channels
  localparam int SNAPSHOT_PASS_AT = 500;  // clocks from grant
  localparam int COARSE_PASS_AT = 30000;
  localparam int FINE_PASS_AT = 70000;

  typedef struct packed {
    logic signed [31:0] disp;
    logic [31:0]        cost;
    logic signed [31:0] freq;
    logic [31:0]        cycles;
    logic [15:0]        fft_ovf;
    logic [15:0]        ifft_ovf;
  } result_t;

  function automatic result_t result_of(int channel);
    result_t result;
    result.disp = result_disp_of[channel];
    result.cost = result_cost[channel];
    result.freq = result_freq_of[channel];
    result.cycles = result_cycles[channel];
    result.fft_ovf = result_fft_ovf[channel];
    result.ifft_ovf = result_ifft_ovf[channel];
    return result;
  endfunction

  function automatic string result_text(result_t result);
    return $sformatf(
        "disp %0d cost %0d freq %0d cycles %0d saturated blocks %0d %0d",
        result.disp,
        result.cost,
        result.freq,
        result.cycles,
        result.fft_ovf,
        result.ifft_ovf
    );
  endfunction

  // A sweep after a reset must give exactly the result of the same snapshot
  // swept from power-up
  function automatic void expect_result(int channel, result_t expected, string label);
    string seen_text;
    string expected_text;
    seen_text = result_text(result_of(channel));
    expected_text = result_text(expected);
    if (result_of(channel) != expected) begin
      fail($sformatf("%s: channel %0d %s, expected %s", label, channel, seen_text, expected_text));
    end
  endfunction

  function automatic void expect_cleared(string label);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (result_disp[c] != '0 || result_cost[c] != '0 || result_freq[c] != '0 ||
          result_cycles[c] != '0 || result_fft_ovf[c] != '0 || result_ifft_ovf[c] != '0) begin
        string seen_text;
        seen_text = result_text(result_of(c));
        fail($sformatf("%s: channel %0d result not cleared (%s)", label, c, seen_text));
      end
    end
  endfunction

  // Start in this clock, with the case played once the capture runs
  task automatic start_now(int channel, int case_index, int words);
    channel_case[channel] = case_index;
    drive_case[channel] = case_index;
    drive_glitch[channel] = 1'b0;
    drive_limit[channel] = words;
    drive_go[channel] = 1'b1;
    start[channel] = 1'b1;
    @(negedge clk);
    start[channel] = 1'b0;
  endtask

  // The start of the clock before must be taken, with no error
  task automatic expect_accepted(int channel, string label);
    int errors_before;
    errors_before = error_count[channel];
    @(negedge clk);
    if (!busy[channel]) fail($sformatf("%s: start on channel %0d not taken", label, channel));
    if (error_count[channel] != errors_before) begin
      fail($sformatf("%s: start_error on channel %0d", label, channel));
    end
  endtask

  task automatic wait_grant(int channel, output longint at);
    longint waited = 0;
    while (granted() != channel) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CLOCKS) begin
        fail($sformatf("watchdog: channel %0d never granted", channel));
        $display("tb_est: FAIL (%0d errors)", errors);
        $finish;
      end
    end
    at = cycle;
  endtask

  // Global reset as the top level gives it: every channel is in reset with
  // the block and leaves it CHANNEL_RELEASE clocks later. A start in reset
  // is ignored without an error. Returns in the first clock out of reset.
  task automatic global_reset(string label);
    int done_before  [NUM_CHANNELS];
    int errors_before[NUM_CHANNELS];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      done_before[c]   = done_count[c];
      errors_before[c] = error_count[c];
    end
    note_abort(granted());
    rst_n = 1'b0;
    ch_in_reset = '1;
    for (int i = 0; i < RESET_CLOCKS; i++) begin
      start = (i == 1) ? '1 : '0;
      @(negedge clk);
      if (busy != '0) fail($sformatf("%s: busy %b under rst_n", label, busy));
      if (done != '0) fail($sformatf("%s: done %b under rst_n", label, done));
      if (start_error != '0) fail($sformatf("%s: start_error under rst_n", label));
      if (granted() >= 0) fail($sformatf("%s: grant under rst_n", label));
      expect_cleared($sformatf("%s, under rst_n", label));
    end
    start = '0;
    rst_n = 1'b1;
    for (int i = 0; i < CHANNEL_RELEASE; i++) begin
      start = (i == 1) ? '1 : '0;
      @(negedge clk);
      if (busy != '0) fail($sformatf("%s: busy %b in channel reset", label, busy));
      if (done != '0) fail($sformatf("%s: done %b in channel reset", label, done));
      if (start_error != '0) fail($sformatf("%s: start_error in channel reset", label));
    end
    start = '0;
    ch_in_reset = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (done_count[c] != done_before[c]) fail($sformatf("%s: result on channel %0d", label, c));
      if (error_count[c] != errors_before[c]) begin
        fail($sformatf("%s: start_error on channel %0d", label, c));
      end
    end
    expect_cleared($sformatf("%s, after rst_n", label));
  endtask

  // Channel reset; returns in the first clock out of it
  task automatic channel_reset(int channel, string label);
    int done_before;
    done_before = done_count[channel];
    if (granted() == channel) note_abort(channel);
    ch_in_reset[channel] = 1'b1;
    repeat (RESET_CLOCKS) @(negedge clk);
    if (busy[channel]) fail($sformatf("%s: busy in channel reset", label));
    if (u_dut.request[channel]) fail($sformatf("%s: request kept in channel reset", label));
    if (done_count[channel] != done_before) fail($sformatf("%s: result in channel reset", label));
    ch_in_reset[channel] = 1'b0;
  endtask

  task automatic run_resets();
    result_t reference;
    result_t other;
    longint grant_at;
    longint reset_at;
    int done_other;

    // Start in the first clock out of rst_n, channel resets low throughout,
    // on the snapshot that every later sweep of channel 0 repeats
    start_now(0, REFERENCE_CASE, WORDS);
    expect_accepted(0, "start after power-up");
    wait_done(0, 1);
    reference = result_of(0);
    $display("tb_est: reference from power-up %s", result_text(reference));

    // rst_n in mid-capture, then a start in the first clock out of reset
    start_now(1, OTHER_CASE, PART_WORDS);
    while (drive_go[1]) @(negedge clk);
    if (!busy[1] || u_dut.request[1]) fail("capture of channel 1 not under way");
    global_reset("rst_n in mid-capture");
    start_now(1, OTHER_CASE, WORDS);
    expect_accepted(1, "start after rst_n in mid-capture");
    wait_done(1, 1);
    other = result_of(1);
    $display("tb_est: channel 1 after rst_n in mid-capture %s", result_text(other));

    // rst_n in the snapshot pass of channel 0, with channel 1 waiting. Both
    // start again in the first clock out of reset and request together, so
    // channel 0, first in order after rst_n, is granted first.
    capture_on(0, LOUD_CASE, 1'b0);
    wait_grant(0, grant_at);
    capture_on(1, OTHER_CASE, 1'b0);
    while (!u_dut.request[1]) @(negedge clk);
    while (cycle < grant_at + SNAPSHOT_PASS_AT) @(negedge clk);
    global_reset("rst_n in the snapshot pass");
    channel_case[1] = OTHER_CASE;
    drive_case[1] = OTHER_CASE;
    drive_glitch[1] = 1'b0;
    drive_limit[1] = WORDS;
    drive_go[1] = 1'b1;
    start[1] = 1'b1;
    start_now(0, REFERENCE_CASE, WORDS);
    start[1] = 1'b0;
    expect_accepted(0, "start after rst_n in the snapshot pass");
    if (!busy[1]) fail("start after rst_n in the snapshot pass: channel 1 not taken");
    while (granted() < 0) @(negedge clk);
    if (granted() != 0) fail($sformatf("first grant after rst_n to channel %0d", granted()));
    wait_done(0, 2);
    if (done_count[1] != 1) fail("channel 1 ended before channel 0 after rst_n");
    expect_result(0, reference, "sweep after rst_n in the snapshot pass");
    wait_done(1, 2);
    expect_result(1, other, "waiting channel after rst_n in the snapshot pass");

    // rst_n in the fine pass of channel 0, then channel 0 alone
    capture_on(0, LOUD_CASE, 1'b0);
    wait_grant(0, grant_at);
    while (cycle < grant_at + FINE_PASS_AT) @(negedge clk);
    global_reset("rst_n in the fine pass");
    start_now(0, REFERENCE_CASE, WORDS);
    expect_accepted(0, "start after rst_n in the fine pass");
    wait_done(0, 3);
    expect_result(0, reference, "sweep after rst_n in the fine pass");

    // Granted channel 0 reset in its coarse pass and started in the first
    // clock out of it, during the drain. Then, while channel 1 sweeps, the
    // waiting channel 0 is reset and started in the first clock out again.
    capture_on(0, LOUD_CASE, 1'b0);
    wait_grant(0, grant_at);
    capture_on(1, OTHER_CASE, 1'b0);
    while (!u_dut.request[1]) @(negedge clk);
    while (cycle < grant_at + COARSE_PASS_AT) @(negedge clk);
    reset_at = cycle;
    channel_reset(0, "granted channel reset");
    start_now(0, REFERENCE_CASE, WORDS);
    expect_accepted(0, "start after the reset of the granted channel");
    wait_grant(1, grant_at);
    if (grant_at - reset_at > ABORT_BOUND + 1) begin
      fail($sformatf("grant passed on %0d clocks after the reset", grant_at - reset_at));
    end
    while (!u_dut.request[0]) @(negedge clk);
    repeat (2000) @(negedge clk);
    if (!u_dut.request[0] || granted() != 1) fail("channel 0 not waiting");
    channel_reset(0, "waiting channel reset");
    start_now(0, REFERENCE_CASE, WORDS);
    expect_accepted(0, "start after the reset of the waiting channel");
    wait_done(1, 3);
    expect_result(1, other, "sweep after the abort of channel 0");
    wait_done(0, 4);
    expect_result(0, reference, "sweep after the resets of channel 0");

    // Channel 1 reset in mid-capture and started in the first clock out
    start_now(1, OTHER_CASE, PART_WORDS);
    while (drive_go[1]) @(negedge clk);
    channel_reset(1, "channel reset in mid-capture");
    start_now(1, OTHER_CASE, WORDS);
    expect_accepted(1, "start after the channel reset in mid-capture");
    wait_done(1, 4);
    expect_result(1, other, "sweep after the channel reset in mid-capture");

    done_other = done_count[0] + done_count[1];
    if (done_other != 8) fail($sformatf("%0d results, expected 8", done_other));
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
    event_file  = $fopen($sformatf("%s/events.txt", dir), "w");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      done_count[c]  = 0;
      error_count[c] = 0;
      grant_cycle[c] = 0;
      drive_limit[c] = WORDS;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (mode == "resets") begin
      run_resets();
    end else begin
      repeat (5) @(negedge clk);
      if (mode == "trials") run_trials();
      else run_unit(accuracy_cases);
    end

    repeat (10) @(negedge clk);
    $fclose(result_file);
    $fclose(coef_file);
    $fclose(cost_file);
    $fclose(event_file);
    if (errors == 0) $display("tb_est: PASS");
    else $display("tb_est: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
