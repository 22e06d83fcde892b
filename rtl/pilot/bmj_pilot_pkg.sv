// ============================================================================
// bmj_pilot_pkg.sv
// Pilot unit constants and widths
// ============================================================================

package bmj_pilot_pkg;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Decision timing
  // --------------------------------------------------------------------------
  localparam int PILOT_GAP = 24;  // words from a scan or frame end to its effect
  localparam int PILOT_PEAK_FACTOR = 5;  // 128 * mag > 5 * S
  localparam int PILOT_CORRELATORS = 2 * PILOT_SEQ_LEN;

  // Result of the scan, 13 clocks after its last word at stage 1
  localparam int SCAN_RESULT_STAGE = 14;

  // --------------------------------------------------------------------------
  // Scan widths
  // --------------------------------------------------------------------------
  localparam int DIFF_PRODUCT_W = 33;
  localparam int DIFF_W = 16;
  localparam int TERM_W = 17;
  localparam int WORD_TERM_W = 19;
  localparam int CORR_W = 26;
  localparam int MAG_W = 25;
  localparam int DWELL_SUM_W = 32;
  localparam int PEAK_W = 35;

  // --------------------------------------------------------------------------
  // Tracking widths
  // --------------------------------------------------------------------------
  localparam int PILOT_PRODUCT_W = 18;
  localparam int WINDOW_W = 22;
  localparam int WINDOW_COUNT_W = 4;
  localparam int QUAD_SUM_W = 41;
  localparam int INTERP_W = 22;
  localparam int FRAME_ERRORS_W = 7;
  localparam int TABLE_ANGLE_W = 12;

  // --------------------------------------------------------------------------
  // Tracking lanes and lines
  // --------------------------------------------------------------------------
  localparam int PILOT_LANES = SYMS / 16;  // pilots of a word at P = 16
  localparam int HALF_WINDOW_MAX = 2 * PILOT_LANES - 1;
  localparam int SUM_LINE_LEN = PILOT_LANES + 2 * HALF_WINDOW_MAX + 1;
  localparam int PILOT_LINE_LEN = PILOT_LANES + HALF_WINDOW_MAX;
  localparam int CENTER_LINE_LEN = 3 * PILOT_LANES + 1;
  localparam int WORD_THETAS = PILOT_LANES + 2;  // pilots bracketing a word
  localparam int WORD_DELTAS = PILOT_LANES + 1;
  localparam int CORDIC_LATENCY = 7;
  localparam int WORD_ERRORS_W = 3;
  localparam int SCAN_SLOT_W = 9;  // words of a dwell, up to 8 * 64

  // Pilot test limits, in turns times 2**16
  localparam logic [PHASE_W-1:0] QUADRANT_LIMIT = PHASE_W'(1 << 13);
  localparam logic [PHASE_W-1:0] STEP_LIMIT = PHASE_W'(24576);

  // --------------------------------------------------------------------------
  // Controller timing, in clocks from the word at stage 1
  // --------------------------------------------------------------------------
  localparam int STATE_STAGE = 16;  // state of word w decided while word w + 16 is at stage 1
  localparam int RESTART_LOAD = PILOT_GAP - 1;
  localparam int DONE_LOAD = PILOT_GAP - SCAN_RESULT_STAGE;
  localparam int FAIL_LOAD = PILOT_GAP - STATE_STAGE - 2;
  localparam int FAIL_AGE = STATE_STAGE + 1;
  localparam int PENDING_LOAD = PILOT_GAP + STATE_STAGE - SCAN_RESULT_STAGE;
  localparam int START_WAIT_W = 5;

  // --------------------------------------------------------------------------
  // Phase sources
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SOURCE_ZERO  = 2'd0,
    SOURCE_HELD  = 2'd1,
    SOURCE_PILOT = 2'd2
  } phase_source_e;

  typedef logic [TABLE_ANGLE_W-1:0] table_angle_t;

  // Candidate of a scan, as the controller keeps it
  typedef struct packed {
    logic                   sequence_id;
    logic [PILOT_IDX_W-1:0] position;
    logic [PILOT_IDX_W-1:0] shift;
  } pilot_cand_t;

  // Spacing code of 3 acts as 2
  function automatic logic [1:0] spacing_rule(logic [1:0] spacing);
    return (spacing == 2'd3) ? 2'd2 : spacing;
  endfunction

  // Half-window clamped to 128 / P - 1
  function automatic logic [2:0] half_window_rule(logic [1:0] spacing, logic [2:0] half_window);
    logic [2:0] limit;
    limit = 3'((8 >> spacing_rule(spacing)) - 1);
    return (half_window > limit) ? limit : half_window;
  endfunction

endpackage
