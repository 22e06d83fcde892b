// ============================================================================
// bmj_tb_probe_hub.svh
// Probe-point data from bmj_channel to the checks
// ============================================================================

typedef enum int {
  PROBE_ADCIF,
  PROBE_FFT_IN,
  PROBE_FFT_OUT,
  PROBE_IFFT_IN,
  PROBE_IFFT_OUT,
  PROBE_FARROW,
  PROBE_ROUNDTRIP
} probe_point_e;

// ----------------------------------------------------------------------------
// One FFT block gathered over its clocks
// ----------------------------------------------------------------------------
class bmj_tb_block;
  cpx_t   x      [];
  cpx_t   y      [];
  side_t  side;
  int     filled;
  longint sample;

  function new(int points);
    x = new[points];
    y = new[points];
    filled = 0;
  endfunction
endclass

class bmj_tb_block_builder;
  int          points;
  int          lanes;
  bmj_tb_block current;
  bmj_tb_block done    [$];

  function new(int points, int lanes);
    this.points = points;
    this.lanes  = lanes;
  endfunction

  // A block starts on a valid first word and takes points/lanes clocks
  function void add(longint sample, cpx_t x[], cpx_t y[], side_t side);
    if (side.first && side.valid) begin
      current        = new(points);
      current.side   = side;
      current.sample = sample;
    end
    if (current == null) return;
    for (int l = 0; l < lanes; l++) begin
      current.x[current.filled+l] = x[l];
      current.y[current.filled+l] = y[l];
    end
    current.filled += lanes;
    if (current.filled == points) begin
      done.push_back(current);
      current = null;
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// One word at the ADC interface output, as the estimator's capture sees it
// ----------------------------------------------------------------------------
class bmj_tb_tap_word;
  cpx_t [LANES-1:0] x;
  cpx_t [LANES-1:0] y;
  bit               valid;
endclass

class bmj_tb_probe_hub;
  static bit                  enabled;
  static bit                  roundtrip_on;
  static bit                  dump_on;
  static int                  dump_fd;
  static int                  dump_limit                                       = 48;
  static int                  dumped          [NUM_CHANNELS_MAX];
  static int                  fft_points;
  static string               paths           [               $];

  // Sideband seen at the ADC interface and Farrow outputs, by sample
  static side_t               adcif_side      [NUM_CHANNELS_MAX][longint];
  static side_t               farrow_side     [NUM_CHANNELS_MAX][longint];
  static longint              probe_samples   [NUM_CHANNELS_MAX];

  // Words at the ADC interface output while a test records them
  static bit                  tap_on          [NUM_CHANNELS_MAX];
  static longint              tap_from        [NUM_CHANNELS_MAX];
  static longint              tap_until       [NUM_CHANNELS_MAX];
  static bmj_tb_tap_word      taps            [NUM_CHANNELS_MAX][longint];

  // Block builders per channel and point
  static bmj_tb_block_builder builders        [NUM_CHANNELS_MAX]          [7];

  // Backpropagation unit per channel, and its input sideband and settings
  // by sample for the committed-set check
  static bmj_tb_dbp_check     dbp             [NUM_CHANNELS_MAX];
  static side_t               dbp_side        [NUM_CHANNELS_MAX][longint];
  static dbp_cfg_t            dbp_cfg         [NUM_CHANNELS_MAX][longint];

  // Unity round trip sums
  static real                 signal_power    [NUM_CHANNELS_MAX];
  static real                 error_power     [NUM_CHANNELS_MAX];
  static real                 p_signal        [NUM_CHANNELS_MAX];
  static real                 p_error         [NUM_CHANNELS_MAX];
  static int                  roundtrip_blocks[NUM_CHANNELS_MAX];

  // Channel number from the instance path: the last index in brackets
  static function int register_path(string path);
    int channel;
    int digits;
    channel = -1;
    for (int i = path.len() - 1; i > 0; i--) begin
      if (path[i] == "]") begin
        int j;
        j = i - 1;
        while (j > 0 && path[j] != "[") j--;
        channel = path.substr(j + 1, i - 1).atoi();
        break;
      end
    end
    paths.push_back(path);
    if (channel < 0) channel = paths.size() - 1;
    return channel;
  endfunction

  static function void start(int fft_points);
    bmj_tb_probe_hub::fft_points = fft_points;
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      builders[c][PROBE_ADCIF]    = new(fft_points / 2, LANES);
      builders[c][PROBE_FFT_IN]   = new(fft_points, FFT_LANES);
      builders[c][PROBE_FFT_OUT]  = new(fft_points, FFT_LANES);
      builders[c][PROBE_IFFT_IN]  = new(fft_points, FFT_LANES);
      builders[c][PROBE_IFFT_OUT] = new(fft_points, FFT_LANES);
      builders[c][PROBE_FARROW]   = new(fft_points / 2, LANES);
      builders[c][PROBE_ROUNDTRIP] = new(fft_points, FFT_LANES);
      dbp[c] = new(c);
    end
    enabled = 1;
  endfunction

  static function string block_hex(const ref cpx_t values[]);
    string text;
    text = "";
    for (int p = values.size() - 1; p >= 0; p--) text = {text, $sformatf("%08h", values[p])};
    return text;
  endfunction

  static function void write_pair(string kind, bmj_tb_block block_in, bmj_tb_block block_out);
    logic [LOG2N_MAX-1:0] shift;
    shift = (kind == "F") ? block_in.side.fft_shift : block_in.side.ifft_shift;
    $fdisplay(dump_fd, "%s %0d %s %s", kind, shift, block_hex(block_in.x), block_hex(block_out.x));
    $fdisplay(dump_fd, "%s %0d %s %s", kind, shift, block_hex(block_in.y), block_hex(block_out.y));
  endfunction

  // --------------------------------------------------------------------------
  // Called by the bound probe every clock
  // --------------------------------------------------------------------------
  static function void record_side(int channel, longint sample, side_t adcif, side_t farrow);
    adcif_side[channel][sample]  = adcif;
    farrow_side[channel][sample] = farrow;
    probe_samples[channel]++;
  endfunction

  static function void record_dbp(int channel, longint sample, bit rst_n, cpx_t [LANES-1:0] in_x,
                                  cpx_t [LANES-1:0] in_y, side_t in_side, dbp_cfg_t in_cfg,
                                  cpx_t [LANES-1:0] out_x, cpx_t [LANES-1:0] out_y,
                                  side_t out_side);
    dbp_side[channel][sample] = in_side;
    dbp_cfg[channel][sample]  = in_cfg;
    dbp[channel].step(sample, rst_n, in_x, in_y, in_side, in_cfg, out_x, out_y, out_side);
  endfunction

  static function void record_tap(int channel, longint sample, cpx_t [LANES-1:0] x,
                                  cpx_t [LANES-1:0] y, bit valid);
    bmj_tb_tap_word word;
    if (sample < tap_from[channel] || sample > tap_until[channel]) return;
    word                  = new();
    word.x                = x;
    word.y                = y;
    word.valid            = valid;
    taps[channel][sample] = word;
  endfunction

  static function bit wants_data();
    return enabled && (roundtrip_on || dump_on);
  endfunction

  static function void sample (int channel, probe_point_e point, longint sample, cpx_t x[],
                               cpx_t y[], side_t side);
    if (!wants_data()) return;
    builders[channel][point].add(sample, x, y, side);
    if (roundtrip_on && point == PROBE_IFFT_OUT)
      builders[channel][PROBE_ROUNDTRIP].add(sample, x, y, side);

    // Forward and inverse transform pairs, in block order
    if (dump_on && (point == PROBE_FFT_OUT || point == PROBE_IFFT_OUT)) begin
      probe_point_e source;
      source = (point == PROBE_FFT_OUT) ? PROBE_FFT_IN : PROBE_IFFT_IN;
      while (builders[channel][point].done.size() > 0 && builders[channel][source].done.size() > 0) begin
        bmj_tb_block block_in;
        bmj_tb_block block_out;
        block_in  = builders[channel][source].done.pop_front();
        block_out = builders[channel][point].done.pop_front();
        if (dumped[channel] < 2 * dump_limit) begin
          write_pair(point == PROBE_FFT_OUT ? "F" : "I", block_in, block_out);
          dumped[channel]++;
        end
      end
    end

    // Unity filter: middle half of the inverse output against the input block
    if (roundtrip_on && point == PROBE_IFFT_OUT) begin
      while (builders[channel][PROBE_ROUNDTRIP].done.size() > 0 && builders[channel][PROBE_ADCIF].done.size() > 0) begin
        bmj_tb_block block_in;
        bmj_tb_block block_out;
        block_in  = builders[channel][PROBE_ADCIF].done.pop_front();
        block_out = builders[channel][PROBE_ROUNDTRIP].done.pop_front();
        compare_roundtrip(channel, block_in, block_out);
      end
    end
    if (!dump_on) begin
      builders[channel][PROBE_FFT_IN].done.delete();
      builders[channel][PROBE_FFT_OUT].done.delete();
      builders[channel][PROBE_IFFT_IN].done.delete();
      builders[channel][PROBE_IFFT_OUT].done.delete();
    end
    if (!roundtrip_on) builders[channel][PROBE_ADCIF].done.delete();
    builders[channel][PROBE_FARROW].done.delete();
  endfunction

  static function void compare_roundtrip(int channel, bmj_tb_block block_in,
                                         bmj_tb_block block_out);
    int quarter;
    quarter = fft_points / 4;
    for (int i = 0; i < fft_points / 2; i++) begin
      real xr, xi, yr, yi, ox, oxi, oy, oyi, p_in, p_out;
      xr  = real'(block_in.x[i].re);
      xi  = real'(block_in.x[i].im);
      yr  = real'(block_in.y[i].re);
      yi  = real'(block_in.y[i].im);
      ox  = real'(block_out.x[quarter+i].re);
      oxi = real'(block_out.x[quarter+i].im);
      oy  = real'(block_out.y[quarter+i].re);
      oyi = real'(block_out.y[quarter+i].im);
      signal_power[channel] += xr * xr + xi * xi + yr * yr + yi * yi;
      error_power[channel] += (ox - xr) ** 2 + (oxi - xi) ** 2 + (oy - yr) ** 2 + (oyi - yi) ** 2;
      p_in  = xr * xr + xi * xi + yr * yr + yi * yi;
      p_out = ox * ox + oxi * oxi + oy * oy + oyi * oyi;
      p_signal[channel] += p_in * p_in;
      p_error[channel] += (p_out - p_in) ** 2;
    end
    roundtrip_blocks[channel]++;
  endfunction

  static function real db(real signal, real noise);
    if (noise <= 0.0) return 999.0;
    return 10.0 * $log10(signal / noise);
  endfunction
endclass
