// ============================================================================
// tb_carrier_fec_reset.sv
// FEC output framer under reset pulses with random inputs
// ============================================================================

module tb_carrier_fec_reset;

  import bmj_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int PULSES = 12;
  localparam int RESET_CLOCKS[PULSES] = '{8, 1, 4, 2, 6, 3, 1, 5, 2, 7, 1, 3};
  localparam int FIRST_CHECK_CLOCKS = 64;
  localparam int CHECK_CLOCKS = 32;
  localparam int MAX_CLOCKS = 1024;
  localparam int COMPONENTS = 4 * SYMS;
  localparam int FRAC_W = 12;
  localparam int SOFT_HIGH = 127;
  localparam int SOFT_LOW = -128;
  localparam int CFG_WORDS = ($bits(ch_cfg_t) + 31) / 32;
  localparam int SIDE_WORDS = ($bits(side_t) + 31) / 32;

  typedef struct {
    logic              valid;
    logic [15:0]       scale;
    cpx_t [SYMS-1:0]   x;
    cpx_t [SYMS-1:0]   y;
    pilot_info_t [1:0] info;
  } word_t;

  `include "tb_carrier_fec_ports.svh"

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Plan of the clocks
  // --------------------------------------------------------------------------
  // Clock n runs from rising edge n to edge n + 1. Its reset level changes
  // one time step after edge n and its inputs one step later, so the word of
  // clock n is sampled at edge n + 1. A pulse holds RESET_CLOCKS rising edges
  // in reset, and the first one counts the edge before clock 0.
  bit level_plan   [MAX_CLOCKS];
  bit access_plan  [MAX_CLOCKS];
  bit flight_plan  [MAX_CLOCKS];
  int pulse_plan   [MAX_CLOCKS];
  int total_clocks;

  // Every pulse after the first asserts in traffic, with a valid word in
  // each stage of the unit
  function automatic void make_plan();
    int clock = 0;
    int release_clock;
    for (int p = 0; p < PULSES; p++) begin
      if (p > 0) begin
        for (int k = clock - LAT_FEC; k < clock; k++) flight_plan[k] = 1'b1;
      end
      release_clock = clock + RESET_CLOCKS[p] - ((p == 0) ? 1 : 0);
      for (int k = clock; k < release_clock; k++) begin
        level_plan[k] = 1'b0;
        pulse_plan[k] = p;
      end
      clock = release_clock + ((p == 0) ? FIRST_CHECK_CLOCKS : CHECK_CLOCKS);
      for (int k = release_clock; k < clock; k++) begin
        level_plan[k] = 1'b1;
        pulse_plan[k] = p;
      end
      access_plan[release_clock] = 1'b1;
    end
    total_clocks = clock;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // The generator is the testbench's own, so every simulator drives the same
  // sequence to the RTL and to a netlist
  int unsigned stimulus_state;

  function automatic int unsigned next_word();
    stimulus_state ^= stimulus_state << 13;
    stimulus_state ^= stimulus_state >> 17;
    stimulus_state ^= stimulus_state << 5;
    return stimulus_state;
  endfunction

  // Components and scales are shifted down at random, so that words hold
  // both saturated and rounded components
  function automatic logic signed [SAMPLE_W-1:0] random_component();
    int unsigned bits = next_word();
    return $signed(bits[SAMPLE_W-1:0]) >>> bits[SAMPLE_W+2:SAMPLE_W];
  endfunction

  task automatic drive_inputs(bit valid_word);
    logic        [ 32*CFG_WORDS-1:0] cfg_bits;
    logic        [32*SIDE_WORDS-1:0] side_bits;
    int unsigned                     scale_bits;
    logic        [             31:0] info_bits;

    for (int i = 0; i < CFG_WORDS; i++) cfg_bits[32*i+:32] = next_word();
    for (int i = 0; i < SIDE_WORDS; i++) side_bits[32*i+:32] = next_word();
    scale_bits    = next_word();
    cfg           = ch_cfg_t'(cfg_bits[$bits(ch_cfg_t)-1:0]);
    cfg.fec_scale = scale_bits[15:0] >> scale_bits[19:16];
    in_side       = side_t'(side_bits[$bits(side_t)-1:0]);
    in_side.valid = valid_word || (scale_bits[21:20] != 2'b00);
    // Half of the descriptions are LOCKED, with a spacing and position in range
    for (int p = 0; p < 2; p++) begin
      info_bits = next_word();
      in_pilot_info[p] = pilot_info_t'(info_bits[$bits(pilot_info_t)-1:0]);
      in_pilot_info[p].state = info_bits[31] ? PILOT_LOCKED : pilot_state_e'(info_bits[30:29]);
      in_pilot_info[p].spacing = (info_bits[28:27] == 2'd3) ? 2'd0 : info_bits[28:27];
      in_pilot_info[p].position = in_pilot_info[p].position & ((16 << in_pilot_info[p].spacing) - 1);
    end
    for (int i = 0; i < SYMS; i++) begin
      in_x[i].re = random_component();
      in_x[i].im = random_component();
      in_y[i].re = random_component();
      in_y[i].im = random_component();
    end
  endtask

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  word_t       history         [LAT_FEC];
  int unsigned released_clocks;

  // Words sampled while the unit is in reset are never accepted
  always @(posedge clk) begin
    if (!rst_n) begin
      released_clocks = 0;
      for (int k = 0; k < LAT_FEC; k++) history[k].valid = 1'b0;
    end else begin
      released_clocks++;
      for (int k = LAT_FEC - 1; k > 0; k--) history[k] = history[k-1];
      history[0].valid = in_side.valid;
      history[0].scale = cfg.fec_scale;
      history[0].x     = in_x;
      history[0].y     = in_y;
      history[0].info  = in_pilot_info;
    end
  end

  // soft = saturate8(floor(sym * fec_scale / 2^12 + 1/2))
  function automatic int soft_model(logic signed [SAMPLE_W-1:0] sym, logic [15:0] scale,
                                    output bit saturated);
    longint product = longint'(sym) * longint'({1'b0, scale});
    longint rounded = (product + (longint'(1) << (FRAC_W - 1))) >>> FRAC_W;
    saturated = (rounded > longint'(SOFT_HIGH)) || (rounded < longint'(SOFT_LOW));
    if (rounded > longint'(SOFT_HIGH)) return SOFT_HIGH;
    if (rounded < longint'(SOFT_LOW)) return SOFT_LOW;
    return int'(rounded);
  endfunction

  // Mask and start bits of one polarization's word
  function automatic void pilot_model(pilot_info_t info, logic valid, output logic [SYMS-1:0] mask,
                                      output logic [SYMS-1:0] start);
    int spacing = 16 << info.spacing;
    mask  = '0;
    start = '0;
    if (valid && info.state == PILOT_LOCKED) begin
      for (int i = 0; i < SYMS; i++) begin
        if (i % spacing == int'(info.position)) begin
          mask[i]  = 1'b1;
          start[i] = ((int'(info.index) + (i - int'(info.position)) / spacing) % 64) == 0;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks at every falling edge
  // --------------------------------------------------------------------------
  int errors;
  int pulse;
  bit pulse_failed    [PULSES];
  int checked_clocks;
  int words_compared;
  int accesses_seen;
  int words_in_flight;
  int saturated_seen;
  int rounded_seen;
  int marks_seen;

  task automatic report_error(string text);
    string where;
    errors++;
    pulse_failed[pulse] = 1'b1;
    where = rst_n ? $sformatf("clock %0d after release", released_clocks) : "in reset";
    if (errors <= 10) begin
      $display("ERROR %0t: %s, %s %0d of %0d", $time, text, where, pulse + 1, PULSES);
    end
  endtask

  task automatic check_outputs(bit access_due);
    logic                        expected_valid;
    logic        [SAT_CNT_W-1:0] expected_sats;
    int                          soft_expected  [COMPONENTS];
    bit                          sat_expected   [COMPONENTS];
    logic signed [ SAMPLE_W-1:0] component;
    soft_t                       got;
    bit                          saturated;
    int                          mismatches;
    int                          first_bad;
    string                       text;
    logic        [     SYMS-1:0] mask_expected;
    logic        [     SYMS-1:0] start_expected;

    expected_valid = rst_n && (released_clocks >= LAT_FEC) && history[LAT_FEC-1].valid;
    expected_sats  = '0;
    if (expected_valid) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        case (c % 4)
          0: component = history[LAT_FEC-1].x[c/4].re;
          1: component = history[LAT_FEC-1].x[c/4].im;
          2: component = history[LAT_FEC-1].y[c/4].re;
          default: component = history[LAT_FEC-1].y[c/4].im;
        endcase
        soft_expected[c] = soft_model(component, history[LAT_FEC-1].scale, saturated);
        sat_expected[c]  = saturated;
        expected_sats += SAT_CNT_W'(saturated);
      end
    end

    if (out_frame_valid !== expected_valid) begin
      text = $sformatf("out_frame_valid = %b, expected %b", out_frame_valid, expected_valid);
      report_error(text);
    end
    if (out_sats !== expected_sats) begin
      text = $sformatf("out_sats = %0d (%b), expected %0d", out_sats, out_sats, expected_sats);
      report_error(text);
    end

    // Pilot marks are zero in every word that is not valid, reset included
    for (int p = 0; p < 2; p++) begin
      pilot_model(history[LAT_FEC-1].info[p], expected_valid, mask_expected, start_expected);
      if ({out_pilot[p], out_pilot_start[p]} !== {mask_expected, start_expected}) begin
        text = $sformatf(
            "pilot marks %0d = %h %h, expected %h %h",
            p,
            out_pilot[p],
            out_pilot_start[p],
            mask_expected,
            start_expected
        );
        report_error(text);
      end
      if (mask_expected != '0) marks_seen++;
    end
    if (rst_n && (released_clocks >= LAT_FEC) && (out_pilot_info !== history[LAT_FEC-1].info)) begin
      text = $sformatf("out_pilot_info = %h, expected %h", out_pilot_info, history[LAT_FEC-1].info);
      report_error(text);
    end

    // The soft symbols of invalid words are undefined
    if (expected_valid && (out_frame_valid === 1'b1)) begin
      mismatches = 0;
      first_bad  = -1;
      for (int c = 0; c < COMPONENTS; c++) begin
        got = (c % 4 < 2) ? out_x[c/4] : out_y[c/4];
        if (((c % 2 == 0) ? got.re : got.im) !== SOFT_W'(soft_expected[c])) begin
          mismatches++;
          if (first_bad < 0) first_bad = c;
        end else if (sat_expected[c]) begin
          saturated_seen++;
        end else if (soft_expected[c] != 0) begin
          rounded_seen++;
        end
      end
      if (mismatches != 0) begin
        text = $sformatf("%0d soft components differ from the model, first %0d", mismatches,
                         first_bad);
        report_error(text);
      end
      words_compared++;
      if (access_due) accesses_seen++;
    end
    checked_clocks++;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int          access_clock;
    string       text;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stimulus_state  = (seed == 0) ? 32'h1 : seed;
    errors          = 0;
    pulse           = 0;
    checked_clocks  = 0;
    words_compared  = 0;
    accesses_seen   = 0;
    words_in_flight = 0;
    saturated_seen  = 0;
    rounded_seen    = 0;
    marks_seen      = 0;
    released_clocks = 0;
    access_clock    = -1;
    make_plan();
    if (total_clocks > MAX_CLOCKS) $fatal(1, "plan of %0d clocks is too long", total_clocks);

    // Unknown state and random inputs from time zero
    rst_n = 1'b0;
    drive_inputs(1'b0);

    for (int n = 0; n < total_clocks; n++) begin
      @(posedge clk);
      #1;
      if (rst_n && !level_plan[n]) begin
        for (int k = 0; k < LAT_FEC; k++) words_in_flight += int'(history[k].valid);
      end
      rst_n = level_plan[n];
      pulse = pulse_plan[n];
      #1;
      drive_inputs(access_plan[n] || flight_plan[n]);
      if (access_plan[n]) access_clock = n;
      @(negedge clk);
      check_outputs((access_clock >= 0) && (n == access_clock + LAT_FEC));
    end

    // Stimulus that never reached a check is a failure of the test itself
    if (accesses_seen != PULSES) begin
      text = $sformatf("%0d of %0d first words after release compared", accesses_seen, PULSES);
      report_error(text);
    end
    if (marks_seen == 0) begin
      report_error("no pilot mark compared");
    end
    if (saturated_seen == 0 || rounded_seen == 0) begin
      text = $sformatf("%0d saturated and %0d rounded components compared", saturated_seen,
                       rounded_seen);
      report_error(text);
    end
    if (words_in_flight != LAT_FEC * (PULSES - 1)) begin
      text = $sformatf(
          "%0d valid words in flight at the resets, expected %0d",
          words_in_flight,
          LAT_FEC * (PULSES - 1)
      );
      report_error(text);
    end

    if (errors != 0) begin
      $fatal(1,
             "FEC framer reset test FAILED: %0d errors at %0d of %0d releases, %0d checked clocks",
             errors, pulse_failed.sum() with (int'(item)), PULSES, checked_clocks);
    end
    text = $sformatf(
        "%0d resets, %0d checked clocks, %0d valid words compared",
        PULSES,
        checked_clocks,
        words_compared
    );
    text = {text, $sformatf(", %0d first words after release", accesses_seen)};
    text = {text, $sformatf(", %0d valid words dropped in flight", words_in_flight)};
    text = {
      text, $sformatf(", %0d saturated and %0d rounded components", saturated_seen, rounded_seen)
    };
    $display("FEC framer reset test PASSED: %s", text);
    $finish;
  end

endmodule
