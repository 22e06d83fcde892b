// ============================================================================
// tb_est_grant.sv
// Estimator grant order and wait with four channels
// ============================================================================

module tb_est_grant;

  import bmj_pkg::*;

  parameter int NUM_CHANNELS = 4;
  parameter int FFT_POINTS = 256;
  parameter int DISP_MAX = 12000;

  localparam int WORDS = 64;
  localparam int WORD_SAMPLES = 128;
  localparam int PATTERNS = 4;
  localparam int CAPTURE_STATE = 2;
  localparam int AMPLITUDE = 1280;
  localparam int PHASES = 3;
  localparam int GRANTS_MAX = 8;
  localparam int RESET_CLOCKS = 3;
  localparam int SETTLE_CLOCKS = 500;

  // Grant handover after an abort (DRAIN_CLOCKS + 2) and sweep limit of the
  // specification
  localparam int HANDOVER_CLOCKS = (FFT_POINTS == 1024) ? 91 : 63;
  localparam longint SWEEP_LIMIT = 333000;

  // Cycle watchdog: every phase holds at most five sweeps
  localparam longint WATCHDOG_CLOCKS = PHASES * 5 * SWEEP_LIMIT;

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

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      $display("tb_est_grant: ERROR at clock %0d: %s", cycle, message);
      $fflush();
      errors++;
    end
  endfunction

  function automatic int granted();
    for (int c = 0; c < NUM_CHANNELS; c++) if (u_dut.grant[c]) return c;
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      check(0, "watchdog");
      $display("tb_est_grant: FAIL (%0d errors)", errors);
      $finish;
    end
  end

  // --------------------------------------------------------------------------
  // Round-robin reference
  // --------------------------------------------------------------------------
  // The reference knows only what the testbench did. A channel is pending
  // from the end of its capture until its grant or its reset, and the
  // next grant goes to the first pending channel out of reset at or after
  // the one after the last grant, channel 0 after rst_n. A channel's wait
  // is the number of grants to other channels while it is pending.
  logic   [NUM_CHANNELS-1:0] pending = '0;
  longint                    pending_since      [NUM_CHANNELS];
  int                        others             [NUM_CHANNELS];
  int                        next_channel = 0;
  logic   [NUM_CHANNELS-1:0] grant_last = '0;
  logic   [NUM_CHANNELS-1:0] eligible_last = '0;

  // Grants, waits and results of the running phase
  int                        phase = 0;
  int                        grant_order        [      PHASES] [$];
  int                        grant_wait         [      PHASES] [$];
  int                        grant_clocks       [      PHASES] [$];
  int                        grant_count = 0;
  longint                    grant_at;
  int                        done_count         [NUM_CHANNELS];
  longint                    sweep_longest = 0;
  longint                    wait_longest = 0;

  function automatic int reference_pick(logic [NUM_CHANNELS-1:0] eligible);
    for (int offset = 0; offset < NUM_CHANNELS; offset++) begin
      int candidate;
      candidate = (next_channel + offset) % NUM_CHANNELS;
      if (eligible[candidate]) return candidate;
    end
    return -1;
  endfunction

  // A grant seen in the clock that ends at this edge was decided at the
  // edge before, from the eligible set of the clock before that
  always @(posedge clk) begin
    logic [NUM_CHANNELS-1:0] grant_now;
    int expected;
    grant_now = u_dut.grant;
    if (rst_n) begin
      for (int g = 0; g < NUM_CHANNELS; g++) begin
        if (grant_now[g] && !grant_last[g]) begin
          expected = reference_pick(eligible_last);
          check(g == expected, $sformatf("grant to channel %0d, reference %0d", g, expected));
          check(others[g] <= NUM_CHANNELS - 1, $sformatf(
                "channel %0d granted after %0d other grants, bound %0d",
                g,
                others[g],
                NUM_CHANNELS - 1
                ));
          grant_order[phase].push_back(g);
          grant_wait[phase].push_back(others[g]);
          grant_clocks[phase].push_back(int'(cycle - pending_since[g]));
          if (cycle - pending_since[g] > wait_longest) wait_longest = cycle - pending_since[g];
          $display(
              "tb_est_grant: phase %0d grant to channel %0d at clock %0d after %0d other grants",
              phase, g, cycle, others[g]);
          $fflush();
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (c != g && pending[c]) others[c]++;
          end
          pending[g] = 1'b0;
          others[g] = 0;
          next_channel = (g + 1) % NUM_CHANNELS;
          grant_count++;
          grant_at = cycle;
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (done[c]) begin
          check(grant_now[c] || grant_last[c], $sformatf(
                "result for channel %0d without its grant", c));
          done_count[c]++;
          if (cycle - grant_at > sweep_longest) sweep_longest = cycle - grant_at;
        end
      end
    end
    grant_last = grant_now;
    eligible_last = pending & ~ch_in_reset;
  end

  // --------------------------------------------------------------------------
  // Capture drive
  // --------------------------------------------------------------------------
  // Four fixed noise snapshots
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

  function automatic bit all_capturing(logic [NUM_CHANNELS-1:0] channels);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (channels[c] && capture_state[c] != 3'(CAPTURE_STATE)) return 0;
    end
    return 1;
  endfunction

  // Starts every listed channel in one clock and plays its own pattern once
  // all of them capture, so their requests rise together. The channels are
  // pending in the reference from the clock after the last word.
  task automatic start_and_play(logic [NUM_CHANNELS-1:0] channels);
    longint waited;
    start = channels;
    @(negedge clk);
    start  = '0;
    waited = 0;
    while (!all_capturing(
        channels
    )) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) begin
        check(0, $sformatf("capture of channels %b never started", channels));
        return;
      end
    end
    for (int w = 0; w < WORDS; w++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (channels[c]) begin
          for (int s = 0; s < WORD_SAMPLES; s++) begin
            tap_x[c][s] = pattern_x[c%PATTERNS][w][s];
            tap_y[c][s] = pattern_y[c%PATTERNS][w][s];
          end
          tap_valid[c] = 1'b1;
        end
      end
      @(negedge clk);
    end
    tap_valid = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (channels[c]) begin
        pending[c] = 1'b1;
        pending_since[c] = cycle;
        others[c] = 0;
      end
    end
  endtask

  // A channel reset of RESET_CLOCKS drops the channel from the reference
  task automatic reset_channel(int c);
    ch_in_reset[c] = 1'b1;
    pending[c] = 1'b0;
    others[c] = 0;
    repeat (RESET_CLOCKS) @(negedge clk);
    ch_in_reset[c] = 1'b0;
  endtask

  // One clock of a wait, ending the run past the watchdog
  task automatic wait_clock(ref longint waited, input string what);
    @(negedge clk);
    waited++;
    if (waited > WATCHDOG_CLOCKS) begin
      check(0, $sformatf("watchdog: %s", what));
      $display("tb_est_grant: FAIL (%0d errors)", errors);
      $finish;
    end
  endtask

  task automatic wait_grants(int count);
    longint waited;
    waited = 0;
    while (grant_count < count) wait_clock(waited, $sformatf("grant %0d never came", count));
  endtask

  task automatic wait_idle();
    longint waited;
    waited = 0;
    while ((busy != '0) || (granted() >= 0)) wait_clock(waited, "estimator never idle");
  endtask

  function automatic string list(int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  function automatic bit same(int seen[$], int expected[$]);
    if (seen.size() != expected.size()) return 0;
    foreach (seen[i]) if (seen[i] != expected[i]) return 0;
    return 1;
  endfunction

  // Every phase ends idle, with its grants, waits and results against the
  // order that the rule gives
  task automatic end_phase(int expected_order[$], int expected_wait[$], int expected_done[]);
    wait_idle();
    check(same(grant_order[phase], expected_order), $sformatf(
          "phase %0d grant order %s, expected %s",
          phase,
          list(
              grant_order[phase]
          ),
          list(
              expected_order
          )
          ));
    check(same(grant_wait[phase], expected_wait), $sformatf(
          "phase %0d waits %s, expected %s", phase, list(grant_wait[phase]), list(expected_wait)));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(done_count[c] == expected_done[c], $sformatf(
            "phase %0d: %0d results on channel %0d, expected %0d",
            phase,
            done_count[c],
            c,
            expected_done[c]
            ));
      done_count[c] = 0;
    end
    $display("tb_est_grant: phase %0d order %s, other grants waited %s, clocks waited %s", phase,
             list(grant_order[phase]), list(grant_wait[phase]), list(grant_clocks[phase]));
    $fflush();
    grant_count = 0;
    phase++;
    repeat (10) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    longint reset_at;
    longint handover;
    longint wait_bound;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    make_patterns();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      others[c] = 0;
      pending_since[c] = 0;
      done_count[c] = 0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Phase 0: all four request after rst_n, and waiting channel 2 is reset
    // and starts again during the first sweep. Its place stays, so channel 3
    // waits for three sweeps.
    start_and_play(4'b1111);
    wait_grants(1);
    repeat (SETTLE_CLOCKS) @(negedge clk);
    reset_channel(2);
    start_and_play(4'b0100);
    end_phase('{0, 1, 2, 3}, '{0, 1, 1, 3}, '{1, 1, 1, 1});

    // Phase 1: all four request, and granted channel 0 is reset in mid-sweep.
    // The grant passes to channel 1 within the handover, and channel 0,
    // started again during that sweep, comes after channels 2 and 3.
    start_and_play(4'b1111);
    wait_grants(1);
    check(granted() == 0, $sformatf("phase 1 starts with channel %0d", granted()));
    repeat (SETTLE_CLOCKS) @(negedge clk);
    reset_at = cycle;
    reset_channel(0);
    wait_grants(2);
    handover = grant_at - reset_at;
    check(handover <= HANDOVER_CLOCKS, $sformatf(
          "grant passed on %0d clocks after the reset, limit %0d", handover, HANDOVER_CLOCKS));
    $display("tb_est_grant: grant passed on %0d clocks after the reset of the granted channel",
             handover);
    repeat (SETTLE_CLOCKS) @(negedge clk);
    start_and_play(4'b0001);
    end_phase('{0, 1, 2, 3, 0}, '{0, 1, 2, 3, 2}, '{1, 1, 1, 1});

    // Phase 2: all four request with channel 1 next in order. Channel 2 is
    // reset in the clock in which the grant after channel 1 is decided, so
    // channel 3 gets it, and channel 2 starts again during that sweep.
    start_and_play(4'b1111);
    wait_grants(1);
    while (!done[1]) @(negedge clk);
    while (granted() >= 0) @(negedge clk);
    reset_channel(2);
    wait_grants(2);
    repeat (SETTLE_CLOCKS) @(negedge clk);
    start_and_play(4'b0100);
    end_phase('{1, 3, 0, 2}, '{0, 1, 2, 1}, '{1, 1, 1, 1});

    // Clock bound of the specification for the longest sweep seen
    wait_bound = (NUM_CHANNELS - 1) * (sweep_longest + HANDOVER_CLOCKS) + 1;
    check(sweep_longest <= SWEEP_LIMIT, $sformatf("sweep of %0d clocks", sweep_longest));
    check(wait_longest <= wait_bound, $sformatf(
          "longest wait %0d clocks, bound %0d", wait_longest, wait_bound));
    $display("tb_est_grant: longest sweep %0d clocks, longest wait %0d clocks against %0d",
             sweep_longest, wait_longest, wait_bound);
    $display("tb_est_grant: %0d checks", checks);
    if (errors == 0) $display("tb_est_grant: PASS");
    else $display("tb_est_grant: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
