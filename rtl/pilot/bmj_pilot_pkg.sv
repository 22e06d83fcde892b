// ============================================================================
// bmj_pilot_pkg.sv
// Pilot unit constants and widths
// ============================================================================

package bmj_pilot_pkg;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Decision timing
  // --------------------------------------------------------------------------
  localparam int PILOT_GAP         = 24;  // words from a scan or frame end to its effect
  localparam int PILOT_PEAK_FACTOR = 5;   // 128 * mag > 5 * S
  localparam int PILOT_CORRELATORS = 2 * PILOT_SEQ_LEN;

  // Result of the scan, 13 clocks after its last word at stage 1
  localparam int SCAN_RESULT_STAGE = 14;

  // --------------------------------------------------------------------------
  // Scan widths
  // --------------------------------------------------------------------------
  localparam int DIFF_PRODUCT_W = 33;
  localparam int DIFF_W         = 16;
  localparam int TERM_W         = 17;
  localparam int WORD_TERM_W    = 19;
  localparam int CORR_W         = 26;
  localparam int MAG_W          = 25;
  localparam int DWELL_SUM_W    = 32;
  localparam int PEAK_W         = 35;

  // --------------------------------------------------------------------------
  // Tracking widths
  // --------------------------------------------------------------------------
  localparam int PILOT_PRODUCT_W = 18;
  localparam int WINDOW_W        = 22;
  localparam int WINDOW_COUNT_W  = 4;
  localparam int QUAD_PRODUCT_W  = 40;
  localparam int QUAD_SUM_W      = 41;
  localparam int INTERP_W        = 22;
  localparam int FRAME_ERRORS_W  = 7;
  localparam int TABLE_ANGLE_W   = 12;

endpackage
