// ============================================================================
// bmj_cd_pkg.sv
// Dispersion coefficient formats and bank write port
// ============================================================================

package bmj_cd_pkg;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Generator sizes
  // --------------------------------------------------------------------------
  localparam int GEN_LANES = 8;  // bank entries written per clock
  localparam int PHASE_FRAC = 34;  // accumulator phase, turns scaled by 2**PHASE_FRAC
  localparam int TABLE_BITS = 12;  // phase bits that address the sine/cosine table
  localparam int QUARTER_W = TABLE_BITS - 2;
  localparam int TABLE_W = 15;  // unsigned table magnitude, 2**COEF_FRAC is one
  localparam int COEF_FRAC = 14;  // coefficients are Q1.14 in a cpx_t
  localparam int BANK_MAX = (1 << (LOG2N_MAX - 1)) + 1;
  localparam int STEP_W = $clog2((BANK_MAX + GEN_LANES - 1) / GEN_LANES);

  // Dispersion to phase step. BETA_SCALE is round(K * 2**50) with
  // K = lambda**2 * 1e-3 * (Fs/1024)**2 / (2 * c) turns per ps/nm per bin**2,
  // lambda = 1550 nm, c = 299792458 m/s, Fs = 128e9/3 Hz. A build of N points
  // scales K by (1024/N)**2, which is a shorter right shift of the product.
  localparam int BETA_SCALE_W = 24;
  localparam logic signed [BETA_SCALE_W-1:0] BETA_SCALE = 24'sd7832312;
  localparam int BETA_SHIFT_1024 = 50 - PHASE_FRAC;
  localparam int BETA_PRODUCT_W = DISP_W + BETA_SCALE_W;

  localparam cpx_t COEF_UNITY = '{re: 16'sd16384, im: 16'sd0};

  // Band edge limits in Fs/1024 units; the high limit is the Nyquist bin
  localparam int EDGE_LOW = 128;
  localparam int EDGE_HIGH = 512;
  localparam int ENTRY_W = LOG2N_MAX;  // bank entry, edge entry plus one step

  function automatic int beta_shift(int log2_points);
    return BETA_SHIFT_1024 - 2 * (LOG2N_MAX - log2_points);
  endfunction

  // Bank entry of digit-order position p: min(k, N - k) for bin k
  function automatic int bank_index(int position, int log2_points);
    int bin;
    bin = perm_bin(position, log2_points);
    if (bin > (1 << (log2_points - 1))) begin
      return (1 << log2_points) - bin;
    end
    return bin;
  endfunction

  // --------------------------------------------------------------------------
  // Generator to multiplier
  // --------------------------------------------------------------------------
  // Writes go to the bank that the multiplier is not reading. Entries
  // step * GEN_LANES + g take data[g]; entries past N/2 are dropped.
  typedef struct packed {
    logic                     valid;
    logic [STEP_W-1:0]        step;
    cpx_t [GEN_LANES-1:0]     data;
    logic signed [DISP_W-1:0] disp;   // dispersion of the bank being written
  } bank_wr_t;

endpackage
