// ============================================================================
// bmj_tb_scoreboard.svh
// Word conservation, exact latency, pattern and loop checks
// ============================================================================

// ----------------------------------------------------------------------------
// Loop lock at the reset settings
// ----------------------------------------------------------------------------
typedef enum int {
  LOCK_DC,
  LOCK_GAIN,
  LOCK_IQ,
  LOCK_TIMING,
  LOCK_MIMO,
  LOCK_FOE,
  LOCK_OUTPUT,
  LOCK_LOOPS
} lock_loop_e;

class bmj_tb_lock_check;
  bmj_tb_cfg cfg;
  bmj_tb_scenario scenario;
  bmj_tb_apb_agent apb;
  longint stream_start[NUM_CHANNELS_MAX];
  int words;
  int poll_words;
  int window_words;
  int block_words;
  int next_poll[NUM_CHANNELS_MAX];

  // Stated lock word of each loop, and per channel the word after the last
  // failing measurement, the measurements from the stated word on, the
  // failures among them and the words between measurements
  int stated[LOCK_LOOPS];
  int lock_word[NUM_CHANNELS_MAX][LOCK_LOOPS];
  int checked[NUM_CHANNELS_MAX][LOCK_LOOPS];
  int failed[NUM_CHANNELS_MAX][LOCK_LOOPS];
  int resolution[LOCK_LOOPS];

  // ADC interface output, sums over the current window: lanes XI, XQ, YI, YQ
  real adc_sum[NUM_CHANNELS_MAX][4];
  real adc_square[NUM_CHANNELS_MAX][4];
  real adc_cross[NUM_CHANNELS_MAX][2];
  int adc_count[NUM_CHANNELS_MAX];
  int adc_window[NUM_CHANNELS_MAX];
  int adc_words[NUM_CHANNELS_MAX];

  // Soft-symbol components, sums over the current block
  real soft_sum[NUM_CHANNELS_MAX];
  real soft_square[NUM_CHANNELS_MAX];
  int soft_count[NUM_CHANNELS_MAX];
  int soft_block[NUM_CHANNELS_MAX];
  int soft_words[NUM_CHANNELS_MAX];

  static
  string
  names[LOCK_LOOPS] = '{"DC", "gain", "I/Q", "timing", "MIMO mode", "frequency", "output"};

  function new(bmj_tb_cfg cfg, bmj_tb_scenario scenario, bmj_tb_apb_agent apb,
               longint stream_start[NUM_CHANNELS_MAX]);
    this.cfg                = cfg;
    this.scenario           = scenario;
    this.apb                = apb;
    this.stream_start       = stream_start;
    words                   = scenario.get("clocks");
    poll_words              = scenario.get("lock_poll_words");
    window_words            = scenario.get("lock_window_words");
    block_words             = scenario.get("lock_block_words");
    stated[LOCK_DC]         = scenario.get("lock_dc_word");
    stated[LOCK_GAIN]       = scenario.get("lock_gain_word");
    stated[LOCK_IQ]         = scenario.get("lock_iq_word");
    stated[LOCK_TIMING]     = scenario.get("lock_timing_word");
    stated[LOCK_MIMO]       = scenario.get("lock_mimo_word");
    stated[LOCK_FOE]        = scenario.get("lock_foe_word");
    stated[LOCK_OUTPUT]     = scenario.get("lock_output_word");
    resolution[LOCK_DC]     = window_words;
    resolution[LOCK_GAIN]   = window_words;
    resolution[LOCK_IQ]     = window_words;
    resolution[LOCK_TIMING] = poll_words;
    resolution[LOCK_MIMO]   = poll_words;
    resolution[LOCK_FOE]    = poll_words;
    resolution[LOCK_OUTPUT] = block_words;
    if (poll_words < 64 || window_words < 64 || block_words < 64)
      tb_error("lock check: poll, window and block lengths must be 64 words or more");
    for (int c = 0; c < cfg.num_channels; c++) begin
      next_poll[c]  = poll_words;
      adc_window[c] = 0;
      soft_block[c] = 0;
      clear_adc(c);
      clear_soft(c);
      for (int k = 0; k < LOCK_LOOPS; k++) begin
        lock_word[c][k] = 0;
        checked[c][k]   = 0;
        failed[c][k]    = 0;
      end

      // Every word at the ADC interface output, LAT_ADC_IF after the port
      bmj_tb_probe_hub::tap_from[c]  = stream_start[c] + longint'(LAT_ADC_IF);
      bmj_tb_probe_hub::tap_until[c] = stream_start[c] + longint'(LAT_ADC_IF + words - 1);
      bmj_tb_probe_hub::tap_on[c]    = 1;
    end
  endfunction

  function void clear_adc(int c);
    for (int l = 0; l < 4; l++) begin
      adc_sum[c][l]    = 0.0;
      adc_square[c][l] = 0.0;
    end
    adc_cross[c][0] = 0.0;
    adc_cross[c][1] = 0.0;
    adc_count[c]    = 0;
  endfunction

  function void clear_soft(int c);
    soft_sum[c]    = 0.0;
    soft_square[c] = 0.0;
    soft_count[c]  = 0;
  endfunction

  // One measurement covering words word to word + span - 1, a register read
  // covering one word
  function void record(int c, lock_loop_e loop, int word, int span, bit pass, string detail);
    if (!pass && word + span > lock_word[c][loop]) lock_word[c][loop] = word + span;
    if (word < stated[loop]) return;
    checked[c][loop]++;
    if (!pass) begin
      failed[c][loop]++;
      tb_error($sformatf(
               "channel %0d: %s loop not locked at word %0d, stated lock by word %0d: %s",
               c,
               names[loop],
               word,
               stated[loop],
               detail
               ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // ADC interface statistics per window
  // --------------------------------------------------------------------------
  function void drain_taps(int c);
    longint sample;
    if (bmj_tb_probe_hub::taps[c].first(sample) != 0) begin
      do begin
        bmj_tb_tap_word tap;
        int             word;
        tap  = bmj_tb_probe_hub::taps[c][sample];
        word = int'(sample - stream_start[c] - longint'(LAT_ADC_IF));
        if (!tap.valid)
          tb_error($sformatf("channel %0d: word %0d invalid at the ADC interface", c, word));
        else adc_word(c, word, tap);
      end while (bmj_tb_probe_hub::taps[c].next(
          sample
      ) != 0);
    end
    bmj_tb_probe_hub::taps[c].delete();
  endfunction

  function void adc_word(int c, int word, bmj_tb_tap_word tap);
    if (word / window_words != adc_window[c]) begin
      if (adc_count[c] == window_words) adc_check(c);
      clear_adc(c);
      adc_window[c] = word / window_words;
    end
    for (int i = 0; i < LANES; i++) begin
      real v[4];
      v[0] = real'(tap.x[i].re);
      v[1] = real'(tap.x[i].im);
      v[2] = real'(tap.y[i].re);
      v[3] = real'(tap.y[i].im);
      for (int l = 0; l < 4; l++) begin
        adc_sum[c][l] += v[l];
        adc_square[c][l] += v[l] * v[l];
      end
      adc_cross[c][0] += v[0] * v[1];
      adc_cross[c][1] += v[2] * v[3];
    end
    adc_count[c]++;
    adc_words[c]++;
  endfunction

  // DC of each lane against its rms, power of each polarization against the
  // gain target, I/Q correlation and I/Q power ratio
  function void adc_check(int c);
    real n;
    real target;
    real dc_limit;
    real gain_limit;
    real corr_limit;
    real ratio_limit;
    real dc_worst;
    real gain_worst;
    real corr_worst;
    real ratio_worst;
    int  word;
    n           = real'(adc_count[c]) * LANES;
    target      = real'(scenario.get("reg_GAIN_TARGET") & 32'hFFFF) * 1024.0;
    dc_limit    = real'(scenario.get("lock_dc_limit_e4")) * 1.0e-4;
    gain_limit  = real'(scenario.get("lock_gain_limit_e4")) * 1.0e-4;
    corr_limit  = real'(scenario.get("lock_iq_corr_e4")) * 1.0e-4;
    ratio_limit = real'(scenario.get("lock_iq_ratio_e4")) * 1.0e-4;
    dc_worst    = 0.0;
    gain_worst  = 0.0;
    corr_worst  = 0.0;
    ratio_worst = 0.0;
    for (int l = 0; l < 4; l++) begin
      real dc;
      dc = magnitude(adc_sum[c][l] / n) / $sqrt(adc_square[c][l] / n);
      if (dc > dc_worst) dc_worst = dc;
    end
    for (int p = 0; p < 2; p++) begin
      real power_i;
      real power_q;
      real value;
      power_i = adc_square[c][2*p] / n;
      power_q = adc_square[c][2*p+1] / n;
      value   = magnitude((power_i + power_q) / target - 1.0);
      if (value > gain_worst) gain_worst = value;
      value = magnitude(adc_cross[c][p] / n) / $sqrt(power_i * power_q);
      if (value > corr_worst) corr_worst = value;
      value = magnitude(power_i / power_q - 1.0);
      if (value > ratio_worst) ratio_worst = value;
    end
    word = adc_window[c] * window_words;
    record(c, LOCK_DC, word, window_words, dc_worst <= dc_limit, $sformatf(
           "DC %.4f of rms, limit %.4f", dc_worst, dc_limit));
    record(c, LOCK_GAIN, word, window_words, gain_worst <= gain_limit, $sformatf(
           "power %.4f off the target, limit %.4f", gain_worst, gain_limit));
    record(c, LOCK_IQ, word, window_words, corr_worst <= corr_limit && ratio_worst <= ratio_limit,
           $sformatf(
           "I/Q correlation %.4f, limit %.4f, power ratio %.4f off one, limit %.4f",
           corr_worst,
           corr_limit,
           ratio_worst,
           ratio_limit
           ));
    if (c == 0)
      tb_info($sformatf(
              "lock trace: channel 0 words %0d to %0d at the ADC interface: DC %.4f, power %.4f, correlation %.4f, ratio %.4f",
              word,
              word + window_words - 1,
              dc_worst,
              gain_worst,
              corr_worst,
              ratio_worst
              ));
  endfunction

  static function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // --------------------------------------------------------------------------
  // Soft-symbol SNR per block: squared mean magnitude of the QPSK components
  // over their variance, which is Es/N0 for a locked output
  // --------------------------------------------------------------------------
  function void output_word(int c, soft_t [SYMS-1:0] out_x, soft_t [SYMS-1:0] out_y);
    int word;
    word = soft_words[c];
    soft_words[c]++;
    if (word / block_words != soft_block[c]) begin
      if (soft_count[c] == block_words) output_check(c);
      clear_soft(c);
      soft_block[c] = word / block_words;
    end
    for (int i = 0; i < SYMS; i++) begin
      real v[4];
      v[0] = magnitude(real'(out_x[i].re));
      v[1] = magnitude(real'(out_x[i].im));
      v[2] = magnitude(real'(out_y[i].re));
      v[3] = magnitude(real'(out_y[i].im));
      for (int k = 0; k < 4; k++) begin
        soft_sum[c] += v[k];
        soft_square[c] += v[k] * v[k];
      end
    end
    soft_count[c]++;
  endfunction

  function void output_check(int c);
    real n;
    real mean;
    real variance;
    real snr_db;
    real limit_db;
    int  word;
    n        = real'(soft_count[c]) * SYMS * 4;
    mean     = soft_sum[c] / n;
    variance = soft_square[c] / n - mean * mean;
    snr_db   = variance > 0.0 ? 10.0 * $log10(mean * mean / variance) : 99.0;
    limit_db = real'(scenario.get("lock_snr_mdb")) / 1000.0;
    word     = soft_block[c] * block_words;
    record(c, LOCK_OUTPUT, word, block_words, snr_db >= limit_db, $sformatf(
           "soft-symbol SNR %.2f dB, limit %.2f dB", snr_db, limit_db));
    if (c == 0 && word % (4 * block_words) == 0)
      tb_info($sformatf(
              "lock trace: channel 0 output words %0d to %0d: SNR %.2f dB",
              word,
              word + block_words - 1,
              snr_db
              ));
  endfunction

  // --------------------------------------------------------------------------
  // Register polls. The scenario test calls poll_until before each timed
  // command, with the edge that the command must keep free.
  // --------------------------------------------------------------------------
  localparam int POLL_CLOCKS = 16;

  task poll_until(longint limit);
    forever begin
      int     c;
      longint due;
      c   = 0;
      due = -1;
      for (int k = 0; k < cfg.num_channels; k++) begin
        longint at;
        at = stream_start[k] + longint'(next_poll[k]);
        if (next_poll[k] <= words && (due < 0 || at < due)) begin
          c   = k;
          due = at;
        end
      end
      if (due < 0) return;
      if (limit >= 0 && (due > limit - longint'(POLL_CLOCKS)
          || edge_now() > limit - longint'(POLL_CLOCKS)))
        return;
      while (edge_now() < due) @(apb.vif.cb);
      drain_taps(c);
      poll(c);
      next_poll[c] += poll_words;
    end
  endtask

  task poll(int c);
    bit [31:0] tau_value;
    bit [31:0] synth_value;
    bit [31:0] step_value;
    bit [31:0] status_value;
    bit [31:0] count_value;
    int        word;
    int        tau;
    int        synth_offset;
    int        step;
    int        mode;
    int        count;
    int        count_low;
    int        count_high;
    word = int'(edge_now() - stream_start[c]);
    apb.read(ch_addr(c, CH_TED_TAU), tau_value);
    apb.read(ch_addr(c, CH_SYNTH), synth_value);
    apb.read(ch_addr(c, CH_FOE_STEP), step_value);
    apb.read(ch_addr(c, CH_STATUS), status_value);
    apb.read(ch_addr(c, CH_MIMO_COUNT), count_value);
    tau          = int'($signed(tau_value[15:0]));
    synth_offset = int'(synth_value[15:0]) - 32768;
    step         = int'($signed(step_value[15:0]));
    mode         = int'(status_value[5:4]);
    count        = int'(count_value[15:0]);

    record(c, LOCK_TIMING, word, 1, abs_int(synth_offset - scenario.get("lock_synth_need")
           ) <= scenario.get("lock_synth_limit") && abs_int(tau) <= scenario.get("lock_tau_limit"),
           $sformatf(
           "SYNTH 0x%04h, need 0x%04h within %0d, TED_TAU %0d within %0d",
           synth_value[15:0],
           32'h8000 + scenario.get(
               "lock_synth_need"
           ),
           scenario.get(
               "lock_synth_limit"
           ),
           tau,
           scenario.get(
               "lock_tau_limit"
           )
           ));
    record(c, LOCK_FOE, word, 1, abs_int(step - scenario.get("lock_foe_step")) <= scenario.get(
           "lock_foe_limit"), $sformatf(
           "FOE_STEP %0d, applied offset %0d within %0d",
           step,
           scenario.get(
               "lock_foe_step"
           ),
           scenario.get(
               "lock_foe_limit"
           )
           ));

    // One update per 16 output words, at most 256 words behind the port
    count_low  = (word > 256) ? (word - 256) / 16 : 0;
    count_high = word / 16;
    record(c, LOCK_MIMO, word, 1, mode == 2 && count >= count_low && count <= count_high, $sformatf(
           "MIMO_MODE %0d, decision directed is 2, MIMO_COUNT %0d within %0d to %0d",
           mode,
           count,
           count_low,
           count_high
           ));
    if (c == 0 && word % 1024 < poll_words)
      tb_info($sformatf(
              "lock trace: channel 0 word %0d: SYNTH 0x%04h, TED_TAU %0d, FOE_STEP %0d, MIMO_MODE %0d, MIMO_COUNT %0d",
              word,
              synth_value[15:0],
              tau,
              step,
              mode,
              count
              ));
  endtask

  static function int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // --------------------------------------------------------------------------
  // Lock words against the stated ones
  // --------------------------------------------------------------------------
  function void report();
    for (int c = 0; c < cfg.num_channels; c++) begin
      drain_taps(c);
      if (adc_count[c] == window_words) adc_check(c);
      if (soft_count[c] == block_words) output_check(c);
      bmj_tb_probe_hub::tap_on[c] = 0;
      if (adc_words[c] != words)
        tb_error($sformatf(
                 "channel %0d: %0d words seen at the ADC interface, scenario has %0d",
                 c,
                 adc_words[c],
                 words
                 ));
      for (int k = 0; k < LOCK_LOOPS; k++) begin
        tb_info($sformatf(
                "channel %0d: %s loop locked from word %0d on (one measurement per %0d words), stated %0d, %0d measurements from then, %0d failed",
                c,
                names[k],
                lock_word[c][k],
                resolution[k],
                stated[k],
                checked[c][k],
                failed[c][k]
                ));
        if (checked[c][k] == 0)
          tb_error($sformatf(
                   "channel %0d: no %s lock measurement after word %0d", c, names[k], stated[k]));
      end
    end
  endfunction
endclass


// ----------------------------------------------------------------------------
// Timing loop under clock drift
// ----------------------------------------------------------------------------
class bmj_tb_drift_check;
  bmj_tb_cfg         cfg;
  bmj_tb_scenario    scenario;
  bmj_tb_apb_agent   apb;
  bmj_tb_synth_model synth       [NUM_CHANNELS_MAX];
  longint            stream_start[NUM_CHANNELS_MAX];
  int                words;
  int                settle_word;
  int                poll_words;
  int                next_poll   [NUM_CHANNELS_MAX];

  // TED_TAU reads from the settling word on
  int                tau_reads   [NUM_CHANNELS_MAX];
  longint            tau_sum     [NUM_CHANNELS_MAX];
  int                tau_worst   [NUM_CHANNELS_MAX];

  localparam int POLL_CLOCKS = 8;

  function new(bmj_tb_cfg cfg, bmj_tb_scenario scenario, bmj_tb_apb_agent apb,
               bmj_tb_synth_model synth[NUM_CHANNELS_MAX], longint stream_start[NUM_CHANNELS_MAX]);
    this.cfg          = cfg;
    this.scenario     = scenario;
    this.apb          = apb;
    this.synth        = synth;
    this.stream_start = stream_start;
    words             = scenario.get("clocks");
    settle_word       = scenario.get("drift_settle_word");
    poll_words        = scenario.get("drift_poll_words");
    if (poll_words < 16) tb_error("drift check: reads must be 16 words or more apart");
    if (scenario.get("adc_source") != 1)
      tb_error("drift check: the scenario does not drive the synthesizer model");
    for (int c = 0; c < cfg.num_channels; c++) begin
      next_poll[c] = settle_word;
      tau_reads[c] = 0;
      tau_sum[c]   = 0;
      tau_worst[c] = 0;
    end
  endfunction

  // Reads between the scenario's timed commands, as the lock check does
  task poll_until(longint limit);
    forever begin
      int     c;
      longint due;
      c   = 0;
      due = -1;
      for (int k = 0; k < cfg.num_channels; k++) begin
        longint at;
        at = stream_start[k] + longint'(next_poll[k]);
        if (next_poll[k] < words && (due < 0 || at < due)) begin
          c   = k;
          due = at;
        end
      end
      if (due < 0) return;
      if (limit >= 0 && (due > limit - longint'(POLL_CLOCKS)
          || edge_now() > limit - longint'(POLL_CLOCKS)))
        return;
      while (edge_now() < due) @(apb.vif.cb);
      read_tau(c);
      next_poll[c] += poll_words;
    end
  endtask

  task read_tau(int c);
    bit [31:0] value;
    int        tau;
    int        limit;
    apb.read(ch_addr(c, CH_TED_TAU), value);
    tau   = int'($signed(value[15:0]));
    limit = scenario.get("drift_tau_limit");
    tau_reads[c]++;
    tau_sum[c] += longint'(tau);
    if (abs_int(tau) > tau_worst[c]) tau_worst[c] = abs_int(tau);
    if (abs_int(tau) > limit)
      tb_error($sformatf(
               "channel %0d: TED_TAU %0d at word %0d, limit %0d from word %0d on",
               c,
               tau,
               int'(edge_now() - stream_start[c]),
               limit,
               settle_word
               ));
  endtask

  static function int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // Word at the port over the run against the word the clock offset needs
  function void check_words(int c);
    int  need;
    int  word_limit;
    int  mean_words;
    int  mean_limit;
    int  worst;
    real mean_worst;
    need       = 32'h8000 + scenario.get("drift_synth_need");
    word_limit = scenario.get("drift_word_limit");
    mean_words = scenario.get("drift_mean_words");
    mean_limit = scenario.get("drift_mean_limit");
    worst      = 0;
    mean_worst = 0.0;
    if (synth[c].history.size() != words) begin
      tb_error($sformatf(
               "channel %0d: %0d synthesizer words recorded, scenario has %0d",
               c,
               synth[c].history.size(),
               words
               ));
      return;
    end
    if (synth[c].word_min == 16'h0000 || synth[c].word_max == 16'hFFFF)
      tb_error($sformatf(
               "channel %0d: synthesizer word saturated (lowest 0x%04h, highest 0x%04h)",
               c,
               synth[c].word_min,
               synth[c].word_max
               ));
    for (int w = settle_word; w < words; w++) begin
      int deviation;
      deviation = int'(synth[c].history[w]) - need;
      if (abs_int(deviation) > worst) worst = abs_int(deviation);
      if (abs_int(deviation) > word_limit)
        tb_error($sformatf(
                 "channel %0d: synth_word 0x%04h at word %0d, need 0x%04h within %0d",
                 c,
                 synth[c].history[w],
                 w,
                 need,
                 word_limit
                 ));
    end
    for (int first = settle_word; first + mean_words <= words; first += mean_words) begin
      longint sum;
      real    mean;
      sum = 0;
      for (int w = first; w < first + mean_words; w++) sum += longint'(synth[c].history[w]) - need;
      mean = real'(sum) / real'(mean_words);
      if ((mean < 0.0 ? -mean : mean) > mean_worst) mean_worst = mean < 0.0 ? -mean : mean;
      if ((mean < 0.0 ? -mean : mean) > real'(mean_limit))
        tb_error($sformatf(
                 "channel %0d: mean synth_word of words %0d to %0d is %0.1f from the need 0x%04h, limit %0d",
                 c,
                 first,
                 first + mean_words - 1,
                 mean,
                 need,
                 mean_limit
                 ));
    end
    tb_info($sformatf(
            "channel %0d: synth_word 0x%04h to 0x%04h over the run, need 0x%04h; from word %0d at most %0d from it (limit %0d), means of %0d words at most %0.1f (limit %0d)",
            c,
            synth[c].word_min,
            synth[c].word_max,
            need,
            settle_word,
            worst,
            word_limit,
            mean_words,
            mean_worst,
            mean_limit
            ));
  endfunction

  function void report();
    for (int c = 0; c < cfg.num_channels; c++) begin
      real mean;
      int  mean_limit;
      check_words(c);
      mean_limit = scenario.get("drift_tau_mean_limit");
      if (tau_reads[c] == 0) begin
        tb_error($sformatf("channel %0d: no TED_TAU read after word %0d", c, settle_word));
        continue;
      end
      mean = real'(tau_sum[c]) / real'(tau_reads[c]);
      tb_info($sformatf(
              "channel %0d: %0d TED_TAU reads from word %0d, at most %0d (limit %0d), mean %0.1f (limit %0d)",
              c,
              tau_reads[c],
              settle_word,
              tau_worst[c],
              scenario.get(
                  "drift_tau_limit"
              ),
              mean,
              mean_limit
              ));
      if ((mean < 0.0 ? -mean : mean) > real'(mean_limit))
        tb_error($sformatf(
                 "channel %0d: mean TED_TAU %0.1f from word %0d on, limit %0d",
                 c,
                 mean,
                 settle_word,
                 mean_limit
                 ));
    end
  endfunction
endclass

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
  int                          accepted_words;
  int                          output_words;
  int                          discarded_words;
  int                          mismatches;
  int                          pattern_words;
  int                          pattern_errors;

  // Pilot masks: the intervals of edges in which they must be zero, the
  // spacing that a locked word must show (0 for any), and the run of locked
  // words of each polarization with its last sequence start
  bit                          pilot_allowed;
  longint                      pilot_quiet          [$] [2];
  int                          pilot_spacing_expect;
  int                          pilot_words_checked;
  int                          pilot_locked_words   [2];
  longint                      pilot_first_locked   [2];
  int                          pilot_run_words      [2];
  bit               [SYMS-1:0] pilot_run_mask       [2];
  int                          pilot_run_start_word [2];
  int                          pilot_run_start_bit  [2];
  int                          pilot_starts_seen    [2];
  int                          pilot_mark_errors;
  int                          pilot_dump_fd;

  // Edges at which both polarizations must show a mask on every valid word,
  // after a COMMIT that left every pilot field as it was under a lock
  longint                      pilot_hold           [$] [2];
  int                          pilot_hold_words;

  // Pattern scenario, dump and lock checks
  bmj_tb_scenario              scenario;
  bmj_tb_lock_check            lock;
  bit                          pattern_on;
  int                          dump_fd;
  int                          dump_lines;
  int                          dump_out_of_order;

  function new(int channel, bmj_tb_cfg cfg);
    this.channel         = channel;
    this.cfg             = cfg;
    this.latency         = cfg.latency;
    first_sample         = -1;
    last_reset           = -1;
    dump_fd              = 0;
    pilot_dump_fd        = 0;
    pilot_allowed        = 0;
    pilot_spacing_expect = 0;
    pilot_hold_words     = 0;
    for (int p = 0; p < 2; p++) begin
      pilot_first_locked[p] = -1;
      pilot_run_words[p]    = 0;
    end
  endfunction

  function void open_pilot_dump(string path);
    pilot_dump_fd = $fopen(path, "w");
    if (pilot_dump_fd == 0) tb_error($sformatf("cannot open %s", path));
  endfunction

  function void close_pilot_dump();
    if (pilot_dump_fd != 0) $fclose(pilot_dump_fd);
    pilot_dump_fd = 0;
  endfunction

  // Edge at which the quiet interval holding sample ends, or -1
  function longint quiet_end(longint sample);
    foreach (pilot_quiet[i])
    if (sample >= pilot_quiet[i][0] && sample < pilot_quiet[i][1]) return pilot_quiet[i][1];
    return -1;
  endfunction

  function bit held(longint sample);
    foreach (pilot_hold[i]) if (sample >= pilot_hold[i][0] && sample < pilot_hold[i][1]) return 1;
    return 0;
  endfunction

  function void pilot_error(string message);
    pilot_mark_errors++;
    if (pilot_mark_errors <= 10) tb_error($sformatf("channel %0d: %s", channel, message));
  endfunction

  // Spacing of a pilot mask that holds one pilot every P symbols from its
  // first, 0 when the mask is no such comb
  static function int comb_spacing(bit [SYMS-1:0] mask);
    int first;
    first = -1;
    for (int i = 0; i < SYMS; i++) begin
      if (mask[i]) begin
        first = i;
        break;
      end
    end
    if (first < 0) return 0;
    for (int spacing = 16; spacing <= 64; spacing *= 2) begin
      bit [SYMS-1:0] comb;
      comb = '0;
      if (first >= spacing) continue;
      for (int i = first; i < SYMS; i += spacing) comb[i] = 1'b1;
      if (comb == mask) return spacing;
    end
    return 0;
  endfunction

  // Pilot masks and sequence starts of one clock at the ports
  function void pilot_marks(longint sample, bit in_reset, bit out_valid, bit [1:0][SYMS-1:0] mask,
                            bit [1:0][SYMS-1:0] start);
    if (sample < SETTLE_SAMPLES) return;
    pilot_words_checked++;
    if (out_valid && pilot_dump_fd != 0)
      $fdisplay(pilot_dump_fd, "%h %h %h %h", mask[0], start[0], mask[1], start[1]);
    if (out_valid && !in_reset && held(sample)) begin
      pilot_hold_words++;
      if (mask[0] == 0 || mask[1] == 0)
        pilot_error($sformatf(
                    "pilot masks 0x%h and 0x%h at %0d, both locked before a COMMIT of unchanged pilot settings",
                    mask[0],
                    mask[1],
                    sample
                    ));
    end
    for (int p = 0; p < 2; p++) begin
      string name;
      int    spacing;
      int    starts;
      int    start_bit;
      name = p == 0 ? "X" : "Y";
      if ((start[p] & ~mask[p]) != 0)
        pilot_error($sformatf(
                    "%s sequence start 0x%h outside the pilot mask 0x%h at %0d",
                    name,
                    start[p],
                    mask[p],
                    sample
                    ));
      if (mask[p] == 0) begin
        pilot_run_words[p] = 0;
        continue;
      end
      if (!out_valid || in_reset) begin
        pilot_error($sformatf("%s pilot mask 0x%h without frame-valid at %0d", name, mask[p], sample
                    ));
        continue;
      end
      if (!pilot_allowed) begin
        pilot_error(
            $sformatf(
            "%s pilot mask 0x%h at %0d with pilot mode never committed", name, mask[p], sample));
        continue;
      end
      if (quiet_end(sample) >= 0) begin
        pilot_error($sformatf(
                    "%s pilot mask 0x%h at %0d, before the first possible lock at %0d",
                    name,
                    mask[p],
                    sample,
                    quiet_end(
                        sample
                    )
                    ));
        continue;
      end
      spacing = comb_spacing(mask[p]);
      if (spacing == 0 || (pilot_spacing_expect != 0 && spacing != pilot_spacing_expect)) begin
        pilot_error($sformatf(
                    "%s pilot mask 0x%h at %0d is no comb of spacing %0d",
                    name,
                    mask[p],
                    sample,
                    pilot_spacing_expect
                    ));
        continue;
      end
      pilot_locked_words[p]++;
      if (pilot_first_locked[p] < 0) pilot_first_locked[p] = sample;

      // A lock keeps its position, and its start comes once every 64 pilots
      if (pilot_run_words[p] > 0 && mask[p] != pilot_run_mask[p]) pilot_run_words[p] = 0;
      if (pilot_run_words[p] == 0) begin
        pilot_run_mask[p]       = mask[p];
        pilot_run_start_word[p] = -1;
      end
      starts    = $countones(start[p]);
      start_bit = -1;
      for (int i = 0; i < SYMS; i++) if (start[p][i]) start_bit = i;
      if (starts > 1)
        pilot_error($sformatf("%s has %0d sequence starts in one word at %0d", name, starts, sample
                    ));
      if (starts == 1) begin
        pilot_starts_seen[p]++;
        if (pilot_run_start_word[p] >= 0 &&
            (pilot_run_words[p] - pilot_run_start_word[p] != spacing ||
             start_bit != pilot_run_start_bit[p]))
          pilot_error($sformatf(
                      "%s sequence start at symbol %0d, %0d words after the one at symbol %0d, spacing %0d",
                      name,
                      start_bit,
                      pilot_run_words[p] - pilot_run_start_word[p],
                      pilot_run_start_bit[p],
                      spacing
                      ));
        pilot_run_start_word[p] = pilot_run_words[p];
        pilot_run_start_bit[p]  = start_bit;
      end else begin
        if (pilot_run_start_word[p] >= 0 && pilot_run_words[p] - pilot_run_start_word[p] >= spacing)
          pilot_error($sformatf(
                      "%s no sequence start %0d words after the last, spacing %0d",
                      name,
                      pilot_run_words[p] - pilot_run_start_word[p],
                      spacing
                      ));
        if (pilot_run_start_word[p] < 0 && pilot_run_words[p] >= spacing)
          pilot_error(
              $sformatf(
              "%s no sequence start in the first %0d locked words", name, pilot_run_words[p] + 1));
      end
      pilot_run_words[p]++;
    end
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

    if (out_valid && lock != null) lock.output_word(channel, out_x, out_y);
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
    tb_info($sformatf(
            "channel %0d: pilot marks checked on %0d clocks, locked words X %0d Y %0d, starts X %0d Y %0d, %0d errors",
            channel,
            pilot_words_checked,
            pilot_locked_words[0],
            pilot_locked_words[1],
            pilot_starts_seen[0],
            pilot_starts_seen[1],
            pilot_mark_errors
            ));
    close_pilot_dump();
  endfunction
endclass
