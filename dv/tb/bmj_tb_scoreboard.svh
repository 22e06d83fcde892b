// ============================================================================
// bmj_tb_scoreboard.svh
// Word conservation, exact latency and pattern check per channel
// ============================================================================

class bmj_tb_scoreboard;
  int        channel;
  bmj_tb_cfg cfg;
  int        latency;

  // History from the first sample, one entry per sample
  longint    first_sample;
  bit        accepted_history  [$];
  bit        output_history    [$];
  longint    last_reset_history[$];
  int        word_history      [$];
  longint    last_reset;
  localparam int SETTLE_SAMPLES = 2;

  // Counts
  int             accepted_words;
  int             output_words;
  int             discarded_words;
  int             mismatches;
  int             pattern_words;
  int             pattern_errors;

  // Pattern scenario and dump
  bmj_tb_scenario scenario;
  bit             pattern_on;
  int             dump_fd;
  int             dump_lines;
  int             dump_out_of_order;

  function new(int channel, bmj_tb_cfg cfg);
    this.channel = channel;
    this.cfg     = cfg;
    this.latency = cfg.latency;
    first_sample = -1;
    last_reset   = -1;
    dump_fd      = 0;
  endfunction

  function void open_dump(string path);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) tb_error($sformatf("cannot open %s", path));
  endfunction

  function void close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  function bit accepted_at(longint sample);
    if (sample < first_sample) return 0;
    return accepted_history[sample-first_sample];
  endfunction

  // Valid mark expected at sample when it lags the port by offset clocks
  function bit expected_valid(longint sample, int offset);
    longint source;
    source = sample - offset;
    if (sample < first_sample || sample - first_sample >= last_reset_history.size()) return 0;
    return accepted_at(source) && last_reset_history[sample-first_sample] < source + 1;
  endfunction

  // One sample: inputs of this clock and outputs of this clock
  function void step(longint sample, bit accepted, bit in_reset, bit out_valid,
                     soft_t [SYMS-1:0] out_x, soft_t [SYMS-1:0] out_y, int presented_word);
    bit     expected;
    longint source;
    if (first_sample < 0) first_sample = sample;
    if (in_reset) last_reset = sample;
    accepted_history.push_back(accepted);
    output_history.push_back(out_valid);
    last_reset_history.push_back(last_reset);
    word_history.push_back(presented_word);
    if (accepted) accepted_words++;

    // The word of sample - L leaves now unless a reset came in between
    source   = sample - latency;
    expected = accepted_at(source) && last_reset < source + 1;
    if (accepted_at(source) && !expected) discarded_words++;
    if (out_valid) output_words++;
    // Resets derived from flops act at the first edge in simulation, so the
    // first two samples are not compared
    if (out_valid != expected && sample >= SETTLE_SAMPLES) begin
      mismatches++;
      tb_error($sformatf(
               "channel %0d: fec_frame_valid %0d, expected %0d (input sample %0d accepted %0d, last reset %0d)",
               channel,
               out_valid,
               expected,
               source,
               accepted_at(
                   source
               ),
               last_reset
               ));
    end

    if (out_valid && dump_fd != 0) begin
      $fdisplay(dump_fd, "%h %h", out_x, out_y);
      dump_lines++;
      if (!expected) dump_out_of_order++;
    end

    if (pattern_on && expected && out_valid && source >= first_sample) begin
      int word;
      word = word_history[source-first_sample];
      if (word >= 0) check_pattern(word, out_x, out_y);
    end
  endfunction

  // Signs of symbols 8 to 23 and 40 to 55 carry the mark of the word
  function void check_pattern(int word, soft_t [SYMS-1:0] out_x, soft_t [SYMS-1:0] out_y);
    bit [7:0] mark;
    int       bad;
    mark = scenario.marks[word];
    bad  = 0;
    for (int half = 0; half < 2; half++) begin
      for (int i = 8; i < 24; i++) begin
        soft_t sx, sy;
        sx = out_x[32*half+i];
        sy = out_y[32*half+i];
        if (!sign_matches(sx.re, mark[2*half])) bad++;
        if (!sign_matches(sx.im, mark[2*half+1])) bad++;
        if (!sign_matches(sy.re, mark[4+2*half])) bad++;
        if (!sign_matches(sy.im, mark[5+2*half])) bad++;
      end
    end
    pattern_words++;
    if (bad != 0) begin
      pattern_errors++;
      tb_error($sformatf(
               "channel %0d: output of word %0d does not carry mark 0x%02h (%0d signs wrong)",
               channel,
               word,
               mark,
               bad
               ));
    end
  endfunction

  static function bit sign_matches(logic signed [SOFT_W-1:0] value, bit one);
    return one ? (value < 0) : (value > 0);
  endfunction

  // Lag between accepted words and frame-valid, found without the design's
  // value: the only lag at which every sample agrees.
  function int measure_latency(int max_lag, output int candidates, output int compared);
    int found;
    found      = -1;
    candidates = 0;
    compared   = 0;
    for (int lag = 0; lag <= max_lag; lag++) begin
      int errors;
      int words;
      errors = 0;
      words  = 0;
      for (int i = lag; i < output_history.size(); i++) begin
        bit expected;
        if (last_reset_history[i] >= first_sample + i - lag + 1) continue;
        expected = accepted_history[i-lag];
        if (expected != output_history[i]) begin
          errors++;
          break;
        end
        if (expected) words++;
      end
      if (errors == 0 && words > 0) begin
        candidates++;
        if (found < 0) begin
          found    = lag;
          compared = words;
        end
      end
    end
    return found;
  endfunction

  function void report();
    tb_info($sformatf(
            "channel %0d: %0d words accepted, %0d left with frame-valid, %0d discarded by reset, %0d mismatches",
            channel,
            accepted_words,
            output_words,
            discarded_words,
            mismatches
            ));
    if (pattern_on) begin
      tb_info($sformatf(
              "channel %0d: pattern checked on %0d words, %0d wrong",
              channel,
              pattern_words,
              pattern_errors
              ));
      if (pattern_words == 0)
        tb_error($sformatf("channel %0d: pattern check saw no word", channel));
    end
    if (dump_out_of_order != 0)
      tb_error($sformatf(
               "channel %0d: %0d dumped words were not expected", channel, dump_out_of_order));
  endfunction
endclass
