// ============================================================================
// bmj_est_pkg.sv
// Dispersion estimator sizes, formats and tags
// ============================================================================

package bmj_est_pkg;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Snapshot
  // --------------------------------------------------------------------------
  localparam int CAPTURE_WORDS = 64;  // clock words per snapshot
  localparam int CAPTURE_ADDR_W = 6;
  localparam int CAPTURE_SAMPLES = CAPTURE_WORDS * LANES;  // per polarization
  localparam int NARROW_W = 8;  // captured I or Q
  localparam int CAPTURE_SHIFT = 5;  // tap sample to capture: round(s / 32)
  localparam int NARROW_MAX = (1 << (NARROW_W - 1)) - 1;
  localparam int NARROW_MIN = -(1 << (NARROW_W - 1));

  typedef struct packed {
    logic signed [NARROW_W-1:0] re;
    logic signed [NARROW_W-1:0] im;
  } narrow_t;

  // Capture word: polarization 0 is X, sample 0 earliest
  typedef narrow_t [1:0][LANES-1:0] capture_word_t;
  localparam int CAPTURE_WORD_W = $bits(capture_word_t);

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------
  localparam int EST_LANES = 32;  // points per clock of the shipped builds
  localparam int FREQ_W = 16;  // k-hat, turns of the sample rate scaled by 2**16
  localparam int BLOCK_W = 6;
  localparam int CLOCK_W = 5;  // clock within a block, up to 32 clocks
  localparam int CHANNEL_W = 2;

  // Trial phase. beta is D * BETA_SCALE / 2**16 with 46 fraction bits of a
  // turn per squared offset unit, where the offset unit is 2**-16 turn of the
  // sample rate, so the phase of a bin is beta * u**2 whatever the build.
  localparam int BETA_W = 25;
  localparam int BETA_DROP = 16;
  localparam int PHASE_PRODUCT_W = 46;
  localparam int OFFSET_SQ_W = 31;
  localparam int TABLE_PHASE_W = 12;

  localparam int COEF_LATENCY = 6;  // coefficient request to coefficient word

  // Saturated transform blocks of one sweep, forward or inverse
  localparam int OVF_COUNT_W = 16;

  // Sweep steps in ps/nm
  localparam int COARSE_STEP = 500;
  localparam int FINE_STEP = 20;
  localparam int FINE_SPAN = 500;

  // Cost arithmetic
  localparam int OUT_W = 12;  // inverse FFT output rounded for the cost
  localparam int OUT_SHIFT = 4;
  localparam int POWER_W = 2 * OUT_W;  // |x|^2, one polarization
  localparam int P_W = POWER_W + 1;  // |x|^2 + |y|^2
  localparam int P_SQ_W = 2 * P_W;
  localparam int SUM_P_W = P_W + 13;  // up to 4096 samples per parity
  localparam int SUM_P_SQ_W = P_SQ_W + 13;
  localparam int COST_W = SUM_P_SQ_W + 13;
  localparam int COST_SHIFT = 24;  // cost reported as cost / 2**24, saturated

  // Centroid arithmetic
  localparam int BIN_POWER_SHIFT = 10;
  localparam int BIN_POWER_W = 2 * SAMPLE_W + 1 - BIN_POWER_SHIFT;
  localparam int CENTROID_W = 56;
  localparam int CORDIC_LOW = 14;  // centroid bits that reach the CORDIC
  localparam int CORDIC_IN_W = 36;

  // --------------------------------------------------------------------------
  // Build figures
  // --------------------------------------------------------------------------
  function automatic int log2_of(int value);
    int result;
    result = 0;
    while ((1 << result) < value) begin
      result++;
    end
    return result;
  endfunction

  // Overlapping N-point blocks whose middle halves tile the snapshot
  function automatic int snapshot_blocks(int points);
    return 2 * CAPTURE_SAMPLES / points - 1;
  endfunction

  function automatic int engine_clocks(int points, int lanes);
    return points / lanes;
  endfunction

  // Spectrum rows: blocks times two polarizations times clocks per block
  function automatic int spectrum_rows(int points, int lanes);
    return 2 * snapshot_blocks(points) * engine_clocks(points, lanes);
  endfunction

  // Samples of one parity that reach the cost in a trial
  function automatic int cost_samples(int points);
    return snapshot_blocks(points) * points / 4;
  endfunction

  // Capture words per block hop of N/2 samples
  function automatic int hop_words(int points);
    return points / (2 * LANES);
  endfunction

  // Bin of lane l at clock c of a digit-order block
  function automatic int lane_bin(int points, int lanes, int clock, int lane);
    return perm_bin(clock * lanes + lane, log2_of(points));
  endfunction

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_W-1:0]     channel;
    logic                     pol;          // 0 X, 1 Y
    logic [CLOCK_W-1:0]       clock;        // clock within the block
    logic                     trial_first;  // first row of a pass over the spectra
    logic                     trial_last;   // last row of that pass
    logic                     fine;         // fine trial
    logic                     pass_last;    // last trial of the coarse or fine pass
    logic signed [DISP_W-1:0] disp;
  } row_tag_t;

endpackage
