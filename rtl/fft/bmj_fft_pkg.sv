// ============================================================================
// bmj_fft_pkg.sv
// FFT, framer and discard constants and latencies
// ============================================================================

package bmj_fft_pkg;

  import bmj_pkg::*;
  import bmj_fft_twiddle_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int BFLY_W = SAMPLE_W + 1;  // butterfly sum before scaling
  localparam int PROD_W = SAMPLE_W + TW_W;  // one twiddle product
  localparam int DOT_W = PROD_W + 1;  // sum of two products
  localparam int QUARTER = 64;  // framer and discard move 64-sample pieces

  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  // Tag carried with every word through the stages
  typedef struct packed {
    logic                 first;  // first word of a block
    logic                 ovf;    // a stage saturated on the way to this word
    logic [LOG2N_MAX-1:0] shift;  // block's scaling schedule
  } fft_tag_t;

  // First and shift of a tag again, in flops without reset, for the logic
  // that reads them in every lane
  typedef struct packed {
    logic                 first;
    logic [LOG2N_MAX-1:0] shift;
  } fft_select_t;

  typedef struct packed {
    logic signed [TW_W-1:0] re;
    logic signed [TW_W-1:0] im;
  } twiddle_t;

  typedef struct packed {
    cpx_t value;
    logic saturated;
  } scaled_t;

  typedef struct packed {
    cpx_t sum;
    cpx_t diff;
    logic saturated;
  } bfly_t;

  // --------------------------------------------------------------------------
  // Structure
  // --------------------------------------------------------------------------
  function automatic int log2_int(int value);
    int result;
    result = 0;
    while ((1 << result) < value) begin
      result++;
    end
    return result;
  endfunction

  // Distance between the two inputs of a radix-2 stage, in samples. Stage 0
  // is the first in data order in both directions.
  function automatic int stage_span(int points, int stage, bit inverse);
    return inverse ? (1 << stage) : (points >> (stage + 1));
  endfunction

  // Stages that multiply by -j (forward) or +j (inverse) on half their pairs
  function automatic bit stage_rotates(int stage, bit inverse);
    return inverse ? (stage % 2 == 1) : (stage % 2 == 0);
  endfunction

  // A twiddle multiply follows forward stage s (odd, s <= log2(N)-3), or
  // precedes inverse stage s+1. PAIR is the radix-2^2 pair it closes.
  function automatic bit stage_has_twiddle(int points, int stage);
    return (stage % 2 == 1) && (stage <= log2_int(points) - 3);
  endfunction

  function automatic int twiddle_pair(int points, int stage, bit inverse);
    return inverse ? (log2_int(points) - 3 - stage) / 2 : stage / 2;
  endfunction

  // Twiddle exponent of a position after pair m, in steps of 2*pi/TW_TABLE.
  // Within a group of M = N/4^m, position (a, b, r) takes W_M^((a+2b)r).
  function automatic int twiddle_index(int points, int pair, int position);
    int log2_group;
    int bit_a;
    int bit_b;
    int rest;
    log2_group = log2_int(points) - 2 * pair;
    bit_a      = (position >> (log2_group - 1)) & 1;
    bit_b      = (position >> (log2_group - 2)) & 1;
    rest       = position & ((1 << (log2_group - 2)) - 1);
    return ((bit_a + 2 * bit_b) * rest * (1 << (2 * pair)) * (TW_TABLE / points)) % TW_TABLE;
  endfunction

  function automatic twiddle_t twiddle_factor(int points, int pair, bit inverse, int position);
    logic     [log2_int(TW_TABLE)-1:0] index;
    twiddle_t                          factor;
    index     = $bits(index)'(twiddle_index(points, pair, position));
    factor.re = TWIDDLE_RE[index];
    factor.im = inverse ? -TWIDDLE_IM[index] : TWIDDLE_IM[index];
    return factor;
  endfunction

  // --------------------------------------------------------------------------
  // Latencies in clocks
  // --------------------------------------------------------------------------
  // Every stage registers once, a delay commutator of span H >= LANES adds
  // H/LANES clocks and a twiddle multiply takes two.
  // Both directions have the same latency; inverse is kept for the callers.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int fft_latency(int points, int lanes, bit inverse);
    int log2_points;
    int commutator_clocks;
    log2_points       = log2_int(points);
    commutator_clocks = (points > lanes) ? points / lanes - 1 : 0;
    return log2_points + commutator_clocks + 2 * (log2_points / 2 - 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Input word offset of a framer output piece, relative to the block's
  // first input word (floor division by LANES on a signed offset)
  function automatic int framer_word(int points, int phase, int quarter);
    return (-(points / 4) + FFT_LANES * phase + QUARTER * quarter) >>> log2_int(LANES);
  endfunction

  function automatic int framer_latency(int points);
    int clocks;
    int latency;
    clocks  = points / FFT_LANES;
    latency = 0;
    for (int phase = 0; phase < clocks; phase++) begin
      for (int quarter = 0; quarter < FFT_LANES / QUARTER; quarter++) begin
        if (framer_word(points, phase, quarter) + 1 - phase > latency) begin
          latency = framer_word(points, phase, quarter) + 1 - phase;
        end
      end
    end
    return latency;
  endfunction

  // Age of the input word, in clocks, that feeds a framer output piece when
  // the piece is registered, and the piece of that word
  function automatic int framer_age(int points, int phase, int quarter);
    return framer_latency(points) - 1 + phase - framer_word(points, phase, quarter);
  endfunction

  function automatic int framer_source(int points, int phase, int quarter);
    return ((-(points / 4) + FFT_LANES * phase + QUARTER * quarter) & (LANES - 1)) / QUARTER;
  endfunction

  function automatic int framer_age_max(int points);
    int age;
    age = 0;
    for (int phase = 0; phase < points / FFT_LANES; phase++) begin
      for (int quarter = 0; quarter < FFT_LANES / QUARTER; quarter++) begin
        if (framer_age(points, phase, quarter) > age) begin
          age = framer_age(points, phase, quarter);
        end
      end
    end
    return age;
  endfunction

  // Inverse FFT word offset of a discard output piece
  function automatic int discard_word(int points, int phase, int quarter);
    return (points / 4 + LANES * phase + QUARTER * quarter) >>> log2_int(FFT_LANES);
  endfunction

  function automatic int discard_latency(int points);
    int latency;
    latency = 0;
    for (int phase = 0; phase < points / FFT_LANES; phase++) begin
      for (int quarter = 0; quarter < LANES / QUARTER; quarter++) begin
        if (discard_word(points, phase, quarter) + 1 - phase > latency) begin
          latency = discard_word(points, phase, quarter) + 1 - phase;
        end
      end
    end
    return latency;
  endfunction

  function automatic int discard_age(int points, int phase, int quarter);
    return discard_latency(points) - 1 + phase - discard_word(points, phase, quarter);
  endfunction

  function automatic int discard_source(int points, int phase, int quarter);
    return ((points / 4 + LANES * phase + QUARTER * quarter) & (FFT_LANES - 1)) / QUARTER;
  endfunction

  function automatic int discard_age_max(int points);
    int age;
    age = 0;
    for (int phase = 0; phase < points / FFT_LANES; phase++) begin
      for (int quarter = 0; quarter < LANES / QUARTER; quarter++) begin
        if (discard_age(points, phase, quarter) > age) begin
          age = discard_age(points, phase, quarter);
        end
      end
    end
    return age;
  endfunction

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  // Optional right shift by one with round half to even, then saturation
  function automatic logic signed [BFLY_W:0] scale_component(logic signed [BFLY_W-1:0] value,
                                                             logic shift);
    logic signed [BFLY_W-1:0] halved;
    logic signed [BFLY_W-1:0] rounded;
    logic                     saturated;
    halved    = value >>> 1;
    rounded   = shift ? halved + BFLY_W'(value[0] & value[1]) : value;
    saturated = (rounded > BFLY_W'(SAMPLE_MAX)) || (rounded < BFLY_W'(SAMPLE_MIN));
    if (rounded > BFLY_W'(SAMPLE_MAX)) begin
      rounded = BFLY_W'(SAMPLE_MAX);
    end else if (rounded < BFLY_W'(SAMPLE_MIN)) begin
      rounded = BFLY_W'(SAMPLE_MIN);
    end
    return {saturated, rounded};
  endfunction

  function automatic scaled_t scale_cpx(logic signed [BFLY_W-1:0] re, logic signed [BFLY_W-1:0] im,
                                        logic shift);
    logic    [BFLY_W:0] re_scaled;
    logic    [BFLY_W:0] im_scaled;
    scaled_t            result;
    re_scaled        = scale_component(re, shift);
    im_scaled        = scale_component(im, shift);
    result.value.re  = re_scaled[SAMPLE_W-1:0];
    result.value.im  = im_scaled[SAMPLE_W-1:0];
    result.saturated = re_scaled[BFLY_W] | im_scaled[BFLY_W];
    return result;
  endfunction

  // Radix-2 butterfly. Forward: (u+v, u-v), the difference times -j when
  // rotate. Inverse: v times +j first when rotate, then (u+v, u-v).
  function automatic bfly_t butterfly(cpx_t u, cpx_t v, logic rotate, bit inverse, logic shift);
    logic signed [BFLY_W-1:0] sum_re;
    logic signed [BFLY_W-1:0] sum_im;
    logic signed [BFLY_W-1:0] diff_re;
    logic signed [BFLY_W-1:0] diff_im;
    scaled_t                  sum_scaled;
    scaled_t                  diff_scaled;
    bfly_t                    result;

    if (inverse && rotate) begin
      sum_re  = BFLY_W'(u.re) - BFLY_W'(v.im);
      sum_im  = BFLY_W'(u.im) + BFLY_W'(v.re);
      diff_re = BFLY_W'(u.re) + BFLY_W'(v.im);
      diff_im = BFLY_W'(u.im) - BFLY_W'(v.re);
    end else if (rotate) begin
      sum_re  = BFLY_W'(u.re) + BFLY_W'(v.re);
      sum_im  = BFLY_W'(u.im) + BFLY_W'(v.im);
      diff_re = BFLY_W'(u.im) - BFLY_W'(v.im);
      diff_im = BFLY_W'(v.re) - BFLY_W'(u.re);
    end else begin
      sum_re  = BFLY_W'(u.re) + BFLY_W'(v.re);
      sum_im  = BFLY_W'(u.im) + BFLY_W'(v.im);
      diff_re = BFLY_W'(u.re) - BFLY_W'(v.re);
      diff_im = BFLY_W'(u.im) - BFLY_W'(v.im);
    end

    sum_scaled       = scale_cpx(sum_re, sum_im, shift);
    diff_scaled      = scale_cpx(diff_re, diff_im, shift);
    result.sum       = sum_scaled.value;
    result.diff      = diff_scaled.value;
    result.saturated = sum_scaled.saturated | diff_scaled.saturated;
    return result;
  endfunction

  // Twiddle product sum scaled back by TW_FRAC with round half to even,
  // then saturation
  function automatic logic signed [SAMPLE_W:0] twiddle_component(logic signed [DOT_W-1:0] value);
    localparam int ROUND_W = DOT_W - TW_FRAC;
    // The dropped upper bits of the shifted sum only repeat its sign
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [  DOT_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [ROUND_W-1:0] rounded;
    logic                      round_up;
    logic                      saturated;
    shifted   = value >>> TW_FRAC;
    round_up  = value[TW_FRAC-1] & ((|value[TW_FRAC-2:0]) | value[TW_FRAC]);
    rounded   = shifted[ROUND_W-1:0] + ROUND_W'(round_up);
    saturated = (rounded > ROUND_W'(SAMPLE_MAX)) || (rounded < ROUND_W'(SAMPLE_MIN));
    if (rounded > ROUND_W'(SAMPLE_MAX)) begin
      rounded = ROUND_W'(SAMPLE_MAX);
    end else if (rounded < ROUND_W'(SAMPLE_MIN)) begin
      rounded = ROUND_W'(SAMPLE_MIN);
    end
    return {saturated, rounded[SAMPLE_W-1:0]};
  endfunction

  function automatic scaled_t twiddle_scale(logic signed [DOT_W-1:0] re,
                                            logic signed [DOT_W-1:0] im);
    logic    [SAMPLE_W:0] re_scaled;
    logic    [SAMPLE_W:0] im_scaled;
    scaled_t              result;
    re_scaled        = twiddle_component(re);
    im_scaled        = twiddle_component(im);
    result.value.re  = re_scaled[SAMPLE_W-1:0];
    result.value.im  = im_scaled[SAMPLE_W-1:0];
    result.saturated = re_scaled[SAMPLE_W] | im_scaled[SAMPLE_W];
    return result;
  endfunction

endpackage
