// ============================================================================
// bmj_tb_adc_model.svh
// ADC lanes, sampling phase and lane-valid gaps of one channel
// ============================================================================

// ----------------------------------------------------------------------------
// Seeded generator, the same sequence in every simulator
// ----------------------------------------------------------------------------
class bmj_tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
  endfunction

  function bit [63:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // Uniform in [low, high]
  function int range(int low, int high);
    return low + int'(next() % 64'(high - low + 1));
  endfunction

  function bit chance(real probability);
    return real'(next() % 64'd1000000) < probability * 1.0e6;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Clock synthesizer: integrates synth_word into the sampling phase
// ----------------------------------------------------------------------------
class bmj_tb_synth_model;
  longint        phi_q30;
  longint        phi_previous_q30;
  longint        phi_init_q30;
  bit     [15:0] word_min;
  bit     [15:0] word_max;
  bit     [15:0] history          [$];
  int            words;

  function void start(longint phi_init_q30);
    this.phi_init_q30 = phi_init_q30;
    phi_q30           = phi_init_q30;
    phi_previous_q30  = phi_init_q30;
    word_min          = 16'hFFFF;
    word_max          = 16'h0000;
    words             = 0;
    history.delete();
  endfunction

  // synth_word at the edge that sampled the word just presented
  function void advance(bit [15:0] word);
    phi_previous_q30 = phi_q30;
    phi_q30          = phi_q30 - 128 * (longint'(word) - 32768);
    if (word < word_min) word_min = word;
    if (word > word_max) word_max = word;
    history.push_back(word);
    words++;
  endfunction
endclass

typedef enum int {
  SRC_IDLE,
  SRC_RANDOM,
  SRC_SCENARIO,
  SRC_DC,
  SRC_IMPULSE
} adc_source_e;

class bmj_tb_adc_model;
  int                channel;
  bmj_tb_cfg         cfg;
  bmj_tb_rng         rng;
  bmj_tb_synth_model synth;
  adc_source_e       source;

  // Random source
  real               gap_probability;
  int                amplitude;

  // Constant sources: every code, or sample 0 of every word, at code
  int                code;

  // Samples at which every lane is held invalid, whatever the source
  bit                drop_at                                                           [longint];

  // Scenario source
  bmj_tb_scenario    scenario;
  bit                use_wave;
  int                word_index;  // next scenario word to present
  int                skew                                                              [4];

  // Per presented word
  longint            start_sample;  // first sample that may carry a word
  int                presented_word;  // scenario word in the current clock, -1 if none
  int                gaps;
  int                words_driven;

  function new(int channel, bmj_tb_cfg cfg);
    this.channel = channel;
    this.cfg     = cfg;
    rng          = new(64'(cfg.seed) * 64'd1000003 + 64'(channel) * 64'd7919 + 64'd17);
    synth        = new();
    synth.start(0);
    source          = SRC_IDLE;
    gap_probability = 0.25;
    amplitude       = 100;
    presented_word  = -1;
  endfunction

  function void start_random(real gap_probability, int amplitude);
    this.gap_probability = gap_probability;
    this.amplitude       = amplitude;
    source               = SRC_RANDOM;
  endfunction

  function void start_constant(adc_source_e source, int code);
    this.code   = code;
    this.source = source;
  endfunction

  function void start_scenario(bmj_tb_scenario scenario);
    this.scenario = scenario;
    use_wave      = scenario.get("adc_source") == 1;
    word_index    = 0;
    for (int l = 0; l < 4; l++) skew[l] = scenario.get($sformatf("skew_%0d", l));
    synth.start(longint'(scenario.get("phi_init_q30")));
    source = SRC_SCENARIO;
  endfunction

  function bit scenario_done();
    return source == SRC_SCENARIO && word_index >= scenario.get("clocks");
  endfunction

  // --------------------------------------------------------------------------
  // Waveform resampling of the vector format
  // --------------------------------------------------------------------------
  function bit [7:0] wave_code(int lane, longint n, longint phase_q30);
    real    position;
    longint index;
    real    f;
    real a, b, d, e, v;
    real    w [4];
    longint code;
    position = real'(scenario.get("wave_pad")) +
        real'(scenario.get("wave_os")) * (real'(n) + real'(phase_q30) * (1.0 / 1073741824.0));
    index = longint'($floor(position));
    f = position - real'(index);
    if (index - 1 < 0 || index + 2 >= scenario.get("wave_points")) begin
      tb_error($sformatf("channel %0d: waveform index %0d outside wave.hex", channel, index));
      $fatal(1, "ADC model ran off the waveform");
    end
    for (int k = 0; k < 4; k++) w[k] = real'($signed(scenario.wave[index-1+k][16*lane+:16]));
    a = -f * (f - 1) * (f - 2) / 6;
    b = (f + 1) * (f - 1) * (f - 2) / 2;
    d = -(f + 1) * f * (f - 2) / 2;
    e = (f + 1) * f * (f - 1) / 6;
    v = a * w[0] + b * w[1] + d * w[2] + e * w[3];
    code = longint'($floor(v / 128.0 + 0.5));
    if (code > 127) code = 127;
    if (code < -128) code = -128;
    return 8'(code);
  endfunction

  // Word c of the scenario from the waveform at the current phase
  function logic [3:0][127:0][7:0] wave_word(int c, longint phase_q30, longint previous_q30);
    logic [3:0][127:0][7:0] word;
    longint n;
    longint phase;
    for (int l = 0; l < 4; l++) begin
      for (int s = 0; s < LANES; s++) begin
        n = 128 * longint'(c) + s - skew[l];
        if (n < 0) phase = synth.phi_init_q30;
        else if (n < 128 * longint'(c)) phase = previous_q30;
        else phase = phase_q30;
        word[l][s] = wave_code(l, n, phase);
      end
    end
    return word;
  endfunction

  // The model's own ADC words must equal ours at a fixed phase
  function void check_against_adc_hex(int words);
    logic [3:0][127:0][7:0] word;
    int mismatches;
    mismatches = 0;
    for (int c = 0; c < words && c < scenario.get("clocks"); c++) begin
      word = wave_word(c, synth.phi_init_q30, synth.phi_init_q30);
      if (word !== scenario.adc_words[c]) begin
        mismatches++;
        if (mismatches <= 3) tb_error($sformatf("ADC model word %0d differs from adc.hex", c));
      end
    end
    tb_info(
        $sformatf(
        "channel %0d: ADC model against adc.hex, %0d words, %0d differ", channel, words, mismatches
        ));
  endfunction

  // --------------------------------------------------------------------------
  // Next clock word; hold keeps every lane invalid
  // --------------------------------------------------------------------------
  function void next_word(longint target, bit hold, output logic [3:0][127:0][7:0] data,
                          output logic [3:0] valid);
    presented_word = -1;
    data           = '0;
    valid          = 4'h0;
    if (hold || source == SRC_IDLE || target < start_sample) return;
    if (drop_at.exists(target)) begin
      gaps++;
      return;
    end
    if (source inside {SRC_DC, SRC_IMPULSE}) begin
      for (int l = 0; l < 4; l++) begin
        for (int s = 0; s < LANES; s++) begin
          if (source == SRC_DC || s == 0) data[l][s] = 8'(code);
        end
      end
      valid = 4'hF;
      words_driven++;
      return;
    end
    if (source == SRC_RANDOM) begin
      for (int l = 0; l < 4; l++)
      for (int s = 0; s < LANES; s++) data[l][s] = 8'(rng.range(-amplitude, amplitude));
      valid = 4'hF;
      if (rng.chance(gap_probability)) begin
        gaps++;
        case (rng.range(
            0, 2
        ))
          0: valid = 4'h0;
          1: valid[rng.range(0, 3)] = 1'b0;
          default: valid = 4'(rng.range(0, 14));
        endcase
      end
      words_driven++;
      return;
    end
    if (scenario_done()) return;
    presented_word = word_index;
    if (use_wave) data = wave_word(word_index, synth.phi_q30, synth.phi_previous_q30);
    else data = scenario.adc_words[word_index];
    valid = 4'hF;
    word_index++;
    words_driven++;
  endfunction
endclass
