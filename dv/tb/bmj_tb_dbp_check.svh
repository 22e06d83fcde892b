// ============================================================================
// bmj_tb_dbp_check.svh
// Backpropagation unit against its formula, per channel
// ============================================================================

// Values of the backpropagation unit document
localparam int DBP_LATENCY = 14;
localparam int DBP_P_SHIFT = 10;
localparam int DBP_Q_SHIFT = 14;
localparam longint DBP_Q_MAX = (longint'(1) << 17) - 1;
localparam longint DBP_Q_MIN = -(longint'(1) << 17);
localparam int DBP_QBAR_SHIFT = 10;
localparam int DBP_QBAR_LAG = 8;
localparam int DBP_TURN = 65536;
localparam real DBP_MIN_SQNR_DB = 50.0;
localparam int DBP_TAP_MOST = 32767;
localparam int DBP_TAP_LEAST = -32768;
localparam int DBP_XI_MOST = 131071;
localparam int DBP_XI_LEAST = -131072;

// A word is in the run's SQNR when its mean |x|^2+|y|^2 per sample is at
// least 2^16 squared codes, 18 dB below the nominal 2^22
localparam real DBP_SQNR_FLOOR = 65536.0;

// Per-component bound of the rotation: 4 codes plus 2^-6 of the input
// magnitude, about 0.9 degrees. A 50 dB rotation stays well inside it.
localparam real DBP_ERROR_CODES = 4.0;
localparam real DBP_ERROR_RELATIVE = 1.0 / 64.0;

// Clocks around a channel reset in which words are not compared
localparam int DBP_RESET_GUARD = 4;

// ----------------------------------------------------------------------------
// One word at the unit input with what the formula makes of it
// ----------------------------------------------------------------------------
class bmj_tb_dbp_word;
  cpx_t     [LANES-1:0] x;
  cpx_t     [LANES-1:0] y;
  side_t                side;
  dbp_cfg_t             cfg;
  bit                   in_reset;
  longint               p          [LANES];
  longint               q          [LANES];
  int                   phi        [LANES];
  bit                   q_high;
  bit                   q_low;
  bit                   wrap_over;
  bit                   wrap_under;
  bit                   q_done;
  longint               qbar_after;
endclass

typedef class bmj_tb_coverage;

class bmj_tb_dbp_check;
  int             channel;
  bmj_tb_coverage coverage;
  bmj_tb_dbp_word words[longint];
  longint         qbar;
  bit             reset_seen;
  longint         last_reset;
  longint         first_sample;

  // Saturation events: the sample at which a block's last word leaves
  longint         sat_events     [$];
  longint         block_last;
  bit             block_open;
  bit             block_en;
  bit             block_sat;

  // Results
  int             words_exact;
  int             words_rotated;
  int             words_judged;
  int             side_checked;
  int             errors;
  real            signal_power;
  real            error_power;
  real            worst_ratio;
  int             enable_changes;
  bit             last_en;
  bit             last_en_known;

  function new(int channel);
    this.channel = channel;
    last_reset   = -1000;
    first_sample = -1;
    worst_ratio  = 0.0;
  endfunction

  // --------------------------------------------------------------------------
  // Exact integer arithmetic of the unit document
  // --------------------------------------------------------------------------
  static function longint intensity(cpx_t x, cpx_t y);
    longint sum;
    sum = square(x.re) + square(x.im) + square(y.re) + square(y.im);
    return sum >>> DBP_P_SHIFT;
  endfunction

  // Packed fields are read through $signed, because an element of a packed
  // array of a signed type reads unsigned in some simulators
  static function longint square(logic signed [SAMPLE_W-1:0] value);
    longint extended;
    extended = longint'($signed(value));
    return extended * extended;
  endfunction

  static function longint tap(dbp_cfg_t cfg, int k);
    return longint'($signed(cfg.taps[k]));
  endfunction

  // p of sample i of word w, zero outside the recorded words
  function longint p_at(longint w, int i);
    while (i < 0) begin
      w--;
      i += LANES;
    end
    while (i >= LANES) begin
      w++;
      i -= LANES;
    end
    if (!words.exists(w)) return 0;
    return words[w].p[i];
  endfunction

  // Filter, saturation and the running mean of word w, once word w + 1 is in
  function void filter_word(longint w);
    bmj_tb_dbp_word word;
    longint         sum_q;
    longint         qbar_used;
    word      = words[w];
    sum_q     = 0;
    qbar_used = words.exists(w - DBP_QBAR_LAG) ? words[w-DBP_QBAR_LAG].qbar_after : 0;
    for (int i = 0; i < LANES; i++) begin
      longint s;
      longint q;
      longint d;
      longint raw;
      s = tap(word.cfg, 0) * p_at(w, i);
      for (int k = 1; k < DBP_TAPS; k++) s += tap(word.cfg, k) * (p_at(w, i - k) + p_at(w, i + k));
      q = s >>> DBP_Q_SHIFT;
      if (q > DBP_Q_MAX) begin
        q = DBP_Q_MAX;
        if (word.side.valid) word.q_high = 1;
      end
      if (q < DBP_Q_MIN) begin
        q = DBP_Q_MIN;
        if (word.side.valid) word.q_low = 1;
      end
      word.q[i] = q;
      sum_q += q;

      d   = 16 * q - (qbar_used >>> 6);
      raw = (longint'($signed(word.cfg.xi)) * d) >>> 16;
      if (raw >= DBP_TURN) word.wrap_over = 1;
      if (raw < -DBP_TURN) word.wrap_under = 1;
      word.phi[i] = int'(raw & (DBP_TURN - 1));
    end

    // Running mean, cleared by the channel reset
    if (word.in_reset) qbar = 0;
    else if (word.side.valid) qbar = qbar + ((8 * sum_q - qbar) >>> DBP_QBAR_SHIFT);
    word.qbar_after = qbar;
    word.q_done     = 1;
    track_block(w, word);
  endfunction

  // A block with the unit enabled and a saturated sample in a valid word
  // makes one event as its last word leaves
  function void track_block(longint w, bmj_tb_dbp_word word);
    if (word.in_reset) begin
      block_open = 0;
      while (sat_events.size() > 0 && sat_events[$] >= w) void'(sat_events.pop_back());
      return;
    end
    if (word.side.first) begin
      if (block_open && block_en && block_sat) sat_events.push_back(block_last + DBP_LATENCY);
      block_open = 1;
      block_en   = word.cfg.en;
      block_sat  = 0;
    end
    if (word.side.valid && (word.q_high || word.q_low)) block_sat = 1;
    block_last = w;
  endfunction

  // --------------------------------------------------------------------------
  // Called by the probe every clock with the values before edge sample
  // --------------------------------------------------------------------------
  function void step(longint sample, bit rst_n, cpx_t [LANES-1:0] in_x, cpx_t [LANES-1:0] in_y,
                     side_t in_side, dbp_cfg_t in_cfg, cpx_t [LANES-1:0] out_x,
                     cpx_t [LANES-1:0] out_y, side_t out_side);
    bmj_tb_dbp_word word;
    if (first_sample < 0) first_sample = sample;
    word          = new();
    word.x        = in_x;
    word.y        = in_y;
    word.side     = in_side;
    word.cfg      = in_cfg;
    word.in_reset = (rst_n !== 1'b1);
    for (int i = 0; i < LANES; i++) word.p[i] = in_side.valid ? intensity(in_x[i], in_y[i]) : 0;
    words[sample] = word;
    if (word.in_reset) begin
      reset_seen = 1;
      last_reset = sample;
    end

    if (words.exists(sample - 1)) filter_word(sample - 1);
    compare(sample, out_x, out_y, out_side);

    // Words no longer needed: the lag of the mean is the longest reach back
    if (words.exists(sample - DBP_LATENCY - DBP_QBAR_LAG - 2))
      words.delete(sample - DBP_LATENCY - DBP_QBAR_LAG - 2);
  endfunction

  // --------------------------------------------------------------------------
  // Output of the word that entered DBP_LATENCY clocks before
  // --------------------------------------------------------------------------
  function void compare(longint sample, cpx_t [LANES-1:0] out_x, cpx_t [LANES-1:0] out_y,
                        side_t out_side);
    bmj_tb_dbp_word word;
    longint         w;
    bit             near_reset;
    w = sample - DBP_LATENCY;
    if (!reset_seen || !words.exists(w) || !words[w].q_done) return;
    if (!words.exists(w - DBP_QBAR_LAG)) return;
    word       = words[w];
    near_reset = last_reset >= w - DBP_QBAR_LAG - DBP_RESET_GUARD;

    // Valid mark and sideband beside the data
    if (!near_reset) begin
      side_checked++;
      if (out_side !== word.side)
        fail($sformatf(
             "sideband at the output %h, expected %h from the unit input at %0d",
             out_side,
             word.side,
             w
             ));
    end else if (out_side.valid === 1'b1 && word.side.valid !== 1'b1) begin
      fail($sformatf("valid output for the invalid word at the unit input at %0d", w));
    end

    // Bit for bit with the unit disabled, valid or not
    if (!word.cfg.en) begin
      if (near_reset && !word.side.valid) return;
      words_exact++;
      if (out_x !== word.x || out_y !== word.y) begin
        for (int i = 0; i < LANES; i++) begin
          if (out_x[i] !== word.x[i] || out_y[i] !== word.y[i]) begin
            fail($sformatf(
                 "disabled unit changed sample %0d of the word at the unit input at %0d: x %h to %h, y %h to %h",
                 i,
                 w,
                 word.x[i],
                 out_x[i],
                 word.y[i],
                 out_y[i]
                 ));
            break;
          end
        end
      end
      note_enable(word);
      return;
    end
    if (!word.side.valid || near_reset) return;
    rotate_check(w, word, out_x, out_y);
    note_enable(word);
  endfunction

  function void note_enable(bmj_tb_dbp_word word);
    if (!word.side.valid) return;
    if (last_en_known && word.cfg.en != last_en) begin
      enable_changes++;
      if (coverage != null) coverage.dbp_enable_cg.sample(word.cfg.en, word.side.first);
    end
    last_en       = word.cfg.en;
    last_en_known = 1;
  endfunction

  // Rotation in floating point, against the per-sample bound and the run
  function void rotate_check(longint w, bmj_tb_dbp_word word, cpx_t [LANES-1:0] out_x,
                             cpx_t [LANES-1:0] out_y);
    real word_signal;
    real word_error;
    real word_power;
    int  bad;
    word_signal = 0.0;
    word_error  = 0.0;
    word_power  = 0.0;
    bad         = 0;
    for (int i = 0; i < LANES; i++) begin
      real angle;
      real c;
      real s;
      real in[4];
      real expected[4];
      real seen[4];
      real magnitude[2];
      angle        = 2.0 * 3.14159265358979323846 * real'(word.phi[i]) / real'(DBP_TURN);
      c            = $cos(angle);
      s            = $sin(angle);
      in[0]        = real'($signed(word.x[i].re));
      in[1]        = real'($signed(word.x[i].im));
      in[2]        = real'($signed(word.y[i].re));
      in[3]        = real'($signed(word.y[i].im));
      expected[0]  = clamp(in[0] * c - in[1] * s);
      expected[1]  = clamp(in[0] * s + in[1] * c);
      expected[2]  = clamp(in[2] * c - in[3] * s);
      expected[3]  = clamp(in[2] * s + in[3] * c);
      seen[0]      = real'($signed(out_x[i].re));
      seen[1]      = real'($signed(out_x[i].im));
      seen[2]      = real'($signed(out_y[i].re));
      seen[3]      = real'($signed(out_y[i].im));
      magnitude[0] = $sqrt(in[0] ** 2 + in[1] ** 2);
      magnitude[1] = $sqrt(in[2] ** 2 + in[3] ** 2);
      word_power += magnitude[0] ** 2 + magnitude[1] ** 2;
      for (int k = 0; k < 4; k++) begin
        real difference;
        real limit;
        difference = seen[k] - expected[k];
        if (difference < 0.0) difference = -difference;
        limit = DBP_ERROR_CODES + DBP_ERROR_RELATIVE * magnitude[k/2];
        if (difference / limit > worst_ratio) worst_ratio = difference / limit;
        if (difference > limit) begin
          bad++;
          if (bad == 1)
            fail($sformatf(
                 "sample %0d of the word at the unit input at %0d, component %0d: %0.1f, formula %0.1f (PHI %0d)",
                 i,
                 w,
                 k,
                 seen[k],
                 expected[k],
                 word.phi[i]
                 ));
        end
        word_signal += expected[k] * expected[k];
        word_error += (seen[k] - expected[k]) ** 2;
      end
    end
    words_rotated++;
    if (word_power / real'(LANES) >= DBP_SQNR_FLOOR) begin
      words_judged++;
      signal_power += word_signal;
      error_power += word_error;
    end
    if (coverage != null) begin
      coverage.dbp_word_cg.sample(word.q_high, word.q_low, word.wrap_over, word.wrap_under);
      for (int k = 0; k < DBP_TAPS; k++) begin
        if (tap(word.cfg, k) == DBP_TAP_MOST) coverage.dbp_limit_cg.sample(k, 1);
        if (tap(word.cfg, k) == DBP_TAP_LEAST) coverage.dbp_limit_cg.sample(k, 0);
      end
      if (longint'($signed(word.cfg.xi)) == DBP_XI_MOST) coverage.dbp_limit_cg.sample(DBP_TAPS, 1);
      if (longint'($signed(word.cfg.xi)) == DBP_XI_LEAST) coverage.dbp_limit_cg.sample(DBP_TAPS, 0);
    end
  endfunction

  static function real clamp(real value);
    if (value > 32767.0) return 32767.0;
    if (value < -32768.0) return -32768.0;
    return value;
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= 5) tb_error($sformatf("channel %0d: backpropagation: %s", channel, message));
  endfunction

  function real sqnr_db();
    if (error_power <= 0.0) return 999.0;
    return 10.0 * $log10(signal_power / error_power);
  endfunction

  // Events from sample first to sample last
  function int events_between(longint first, longint last);
    int count;
    count = 0;
    foreach (sat_events[i]) if (sat_events[i] >= first && sat_events[i] <= last) count++;
    return count;
  endfunction

  function void report();
    tb_info($sformatf(
            "channel %0d: backpropagation probe: %0d words bit for bit, %0d rotated (%0d at level, SQNR %0.1f dB, limit %0.1f), worst error %0.2f of the bound, %0d sidebands, %0d enable changes, %0d saturation events, %0d errors",
            channel,
            words_exact,
            words_rotated,
            words_judged,
            sqnr_db(),
            DBP_MIN_SQNR_DB,
            worst_ratio,
            side_checked,
            enable_changes,
            sat_events.size(),
            errors
            ));
    if (words_judged > 0 && sqnr_db() < DBP_MIN_SQNR_DB)
      tb_error($sformatf(
               "channel %0d: backpropagation SQNR %0.1f dB over %0d words, limit %0.1f dB",
               channel,
               sqnr_db(),
               words_judged,
               DBP_MIN_SQNR_DB
               ));
  endfunction
endclass
