// ============================================================================
// tb_est_meet.sv
// Estimator requests that meet resets and results
// ============================================================================

module tb_est_meet;

  import bmj_pkg::*;

  parameter int NUM_CHANNELS = 2;
  parameter int FFT_POINTS = 256;
  parameter int DISP_MAX = 12000;

  localparam int WORDS = 64;
  localparam int WORD_SAMPLES = 128;
  localparam int PATTERNS = 2;
  localparam int CAPTURE_STATE = 2;
  localparam int AMPLITUDE = 1280;
  localparam longint WATCHDOG_CLOCKS = 400000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_CHANNELS-1:0] ch_in_reset = '0;
  cpx_t [NUM_CHANNELS-1:0][127:0] tap_x = '0;
  cpx_t [NUM_CHANNELS-1:0][127:0] tap_y = '0;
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
      .DISP_MAX    (DISP_MAX)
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
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  cpx_t pattern_x[PATTERNS][WORDS][WORD_SAMPLES];
  cpx_t pattern_y[PATTERNS][WORDS][WORD_SAMPLES];
  logic [NUM_CHANNELS-1:0][2:0] capture_state;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_state
    assign capture_state[c] = u_dut.g_capture[c].u_capture.state_q;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Clock in which each request last rose
  logic   [NUM_CHANNELS-1:0] request_before = '0;
  longint                    request_rose        [NUM_CHANNELS];

  always @(posedge clk) begin
    request_before <= u_dut.request;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (u_dut.request[c] && !request_before[c]) request_rose[c] = cycle;
    end
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      $display("tb_est_meet: ERROR at clock %0d: %s", cycle, message);
      $fflush();
      errors++;
    end
  endfunction

  function automatic int granted();
    for (int c = 0; c < NUM_CHANNELS; c++) if (u_dut.grant[c]) return c;
    return -1;
  endfunction

  // Two fixed noise snapshots, so a repeated pattern gives a sweep of the
  // same length
  task automatic make_patterns();
    for (int p = 0; p < PATTERNS; p++) begin
      for (int w = 0; w < WORDS; w++) begin
        for (int s = 0; s < WORD_SAMPLES; s++) begin
          pattern_x[p][w][s].re = SAMPLE_W'($urandom_range(2 * AMPLITUDE) - AMPLITUDE);
          pattern_x[p][w][s].im = SAMPLE_W'($urandom_range(2 * AMPLITUDE) - AMPLITUDE);
          pattern_y[p][w][s].re = SAMPLE_W'($urandom_range(2 * AMPLITUDE) - AMPLITUDE);
          pattern_y[p][w][s].im = SAMPLE_W'($urandom_range(2 * AMPLITUDE) - AMPLITUDE);
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Capture drive
  // --------------------------------------------------------------------------
  // Plays a pattern on every listed channel once all of them capture, so
  // their requests rise in the same clock
  task automatic play(logic [NUM_CHANNELS-1:0] channels, int p);
    longint waited;
    waited = 0;
    while (!all_capturing(
        channels
    )) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) begin
        check(0, "capture never started");
        return;
      end
    end
    for (int w = 0; w < WORDS; w++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (channels[c]) begin
          for (int s = 0; s < WORD_SAMPLES; s++) begin
            tap_x[c][s] = pattern_x[p][w][s];
            tap_y[c][s] = pattern_y[p][w][s];
          end
          tap_valid[c] = 1'b1;
        end
      end
      @(negedge clk);
    end
    tap_valid = '0;
  endtask

  function automatic bit all_capturing(logic [NUM_CHANNELS-1:0] channels);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (channels[c] && capture_state[c] != 3'(CAPTURE_STATE)) return 0;
    end
    return 1;
  endfunction

  task automatic pulse_start(int c);
    start[c] = 1'b1;
    @(negedge clk);
    start[c] = 1'b0;
  endtask

  // One clock of a wait, ending the run past the watchdog
  task automatic wait_clock(ref longint waited, input string what);
    @(negedge clk);
    waited++;
    if (waited > WATCHDOG_CLOCKS) begin
      check(0, $sformatf("watchdog: %s", what));
      $display("tb_est_meet: FAIL (%0d errors)", errors);
      $finish;
    end
  endtask

  task automatic wait_grant(int c, output longint at);
    longint waited;
    waited = 0;
    while (granted() != c) wait_clock(waited, $sformatf("channel %0d never granted", c));
    at = cycle;
  endtask

  task automatic wait_done(int c, output longint at);
    longint waited;
    waited = 0;
    while (!done[c]) wait_clock(waited, $sformatf("no result on channel %0d", c));
    at = cycle;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    longint grant_at;
    longint done_at;
    longint sweep_clocks;
    longint reset_at;
    logic [31:0] cost_p;
    logic [31:0] cost_q;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    make_patterns();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Round robin from channel 0 after rst_n, with channel 1 started first
    pulse_start(1);
    repeat (3) @(negedge clk);
    pulse_start(0);
    play(2'b11, 0);
    while (granted() < 0 && cycle < request_rose[0] + 1000) @(negedge clk);
    check(granted() == 0, $sformatf("first grant to channel %0d, expected 0", granted()));
    wait_grant(0, grant_at);
    check(request_rose[0] == request_rose[1], $sformatf(
          "requests rose at clocks %0d and %0d", request_rose[0], request_rose[1]));
    check(u_dut.request[1], "channel 1 lost its request");
    $display("tb_est_meet: first grant after rst_n to channel %0d at clock %0d", granted(),
             grant_at);
    $fflush();

    // Sweep A on pattern 0, and SWEEP_START in the clock BUSY falls
    wait_done(0, done_at);
    sweep_clocks = done_at - grant_at;
    cost_p = result_cost[0];
    check(busy[0], "BUSY low in the clock of the result event");
    start[0] = 1'b1;
    @(negedge clk);
    start[0] = 1'b0;
    check(start_error[0], "SWEEP_START in the clock BUSY falls not refused");
    check(!busy[0], "SWEEP_START in the clock BUSY falls was accepted");
    check(granted() == 1, "grant did not pass to the waiting channel 1");
    pulse_start(0);
    check(!start_error[0], "SWEEP_START after BUSY fell refused");
    check(busy[0], "SWEEP_START after BUSY fell not accepted");
    $display("tb_est_meet: sweep of %0d clocks from grant to result", sweep_clocks);
    $fflush();

    // Channel 1 aborted, sweep D on pattern 1 gives a second result
    ch_in_reset[1] = 1'b1;
    repeat (3) @(negedge clk);
    ch_in_reset[1] = 1'b0;
    play(2'b01, 1);
    wait_grant(0, grant_at);
    wait_done(0, done_at);
    cost_q = result_cost[0];
    check(cost_q != cost_p, "two snapshots gave one cost");
    repeat (2) @(negedge clk);

    // Sweep B on pattern 0, reset entered one edge before the result edge
    pulse_start(0);
    play(2'b01, 0);
    wait_grant(0, grant_at);
    while (cycle < grant_at + sweep_clocks - 1) @(negedge clk);
    ch_in_reset[0] = 1'b1;
    reset_at = cycle;
    repeat (4) begin
      @(negedge clk);
      check(!done[0], "result event of a channel that entered reset before the result edge");
    end
    ch_in_reset[0] = 1'b0;
    check(result_cost[0] == cost_q, "result written for a channel in reset before the result edge");
    check(!busy[0], "BUSY after the channel reset");
    $display("tb_est_meet: sweep B reset at grant + %0d", reset_at - grant_at);
    $fflush();
    while (granted() >= 0 && cycle < reset_at + 1000) @(negedge clk);
    check(granted() < 0, "grant not released after the reset");
    repeat (2) @(negedge clk);

    // Sweep C on pattern 0, reset entered at the result edge
    pulse_start(0);
    play(2'b01, 0);
    wait_grant(0, grant_at);
    while (cycle < grant_at + sweep_clocks) @(negedge clk);
    ch_in_reset[0] = 1'b1;
    check(done[0], "no result event for a channel entering reset at the result edge");
    check(result_cost[0] == cost_p,
          "results not written for a channel entering reset at the result edge");
    repeat (3) @(negedge clk);
    ch_in_reset[0] = 1'b0;
    @(negedge clk);
    check(!busy[0], "BUSY after the channel reset");
    check(result_cost[0] == cost_p, "results lost through the channel reset");

    repeat (10) @(negedge clk);
    $display("tb_est_meet: %0d checks", checks);
    if (errors == 0) $display("tb_est_meet: PASS");
    else $display("tb_est_meet: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
