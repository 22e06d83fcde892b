// ============================================================================
// bmj_dbp_pkg.sv
// Backpropagation unit widths and stage numbers
// ============================================================================

package bmj_dbp_pkg;

  import bmj_pkg::*;

  // verilog_format: off
  // --------------------------------------------------------------------------
  // Intensity and filter
  // --------------------------------------------------------------------------
  localparam int REACH         = DBP_TAPS - 1;        // samples each side of the center
  localparam int SQUARE_W      = 2 * SAMPLE_W - 1;    // unsigned, (-2**15)**2 is the largest
  localparam int POWER_W       = SQUARE_W + 2;        // four squares
  localparam int P_SHIFT       = 10;
  localparam int P_W           = POWER_W - P_SHIFT;
  localparam int PAIR_W        = P_W + 1;             // p[n-k] + p[n+k]
  localparam int TAP_PRODUCT_W = DBP_TAP_W + PAIR_W;
  localparam int FILTER_W      = TAP_PRODUCT_W + 3;   // nine products
  localparam int Q_W           = 18;
  localparam int Q_SHIFT       = DBP_TAP_FRAC;

  // --------------------------------------------------------------------------
  // Running mean and phase
  // --------------------------------------------------------------------------
  localparam int QBAR_W        = 28;                  // 10 fractional bits
  localparam int QBAR_FRAC     = 10;
  localparam int QBAR_DROP     = 6;                   // d uses floor(QBAR / 2**6)
  localparam int QBAR_REF_W    = QBAR_W - QBAR_DROP;
  localparam int MEAN_LAG      = 8;                   // words between a word and its mean
  localparam int Q_SCALE       = 4;                   // d uses 16 * q
  localparam int PHI_SHIFT     = 16;                  // PHI = floor(XI * d / 2**16)
  localparam int ANGLE_W       = 12;                  // phase rounded for the table
  localparam int TURN_W        = PHI_SHIFT + PHASE_W; // bits of XI * d kept
  localparam int XI_Q_W        = TURN_W - Q_SCALE;    // bits of XI * q kept

  // --------------------------------------------------------------------------
  // Stages, in clocks from the input port
  // --------------------------------------------------------------------------
  localparam int STAGE_Q       = 8;                   // filter output
  localparam int STAGE_ANGLE   = 10;                  // table address
  localparam int STAGE_TABLE   = 11;                  // cosine and sine
  localparam int STAGE_OUT     = 14;                  // rotated and saturated

  // --------------------------------------------------------------------------
  // Register copies
  // --------------------------------------------------------------------------
  localparam int COPY_SAMPLES  = 16;                  // most samples read by one copy of taps or xi
  // verilog_format: on

  typedef logic signed [DBP_XI_W-1:0] dbp_xi_t;

endpackage
