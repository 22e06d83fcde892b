// ============================================================================
// bmj_mimo_pkg.sv
// Equalizer constants, tap and gradient types
// ============================================================================

package bmj_mimo_pkg;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Filter geometry
  // --------------------------------------------------------------------------
  localparam int TAPS = 15;
  localparam int TAP_CENTER = 7;
  localparam int POLS = 2;  // X, Y
  localparam int PATHS = 4;  // xx, xy, yx, yy (output, input)
  localparam int SLICE_SYMS = 4;  // output symbols of a filter slice

  // --------------------------------------------------------------------------
  // Tap formats
  // --------------------------------------------------------------------------
  localparam int TAP_W = 16;  // filter tap, Q4.12
  localparam int TAP_FRAC = 12;
  localparam int TAP_ACC_W = 29;  // tap register, Q4.25
  localparam int TAP_EXTRA = TAP_ACC_W - TAP_W;
  localparam int TAP_INIT = 11585;  // 4096 / 1448, the nominal gain, Q4.12

  // --------------------------------------------------------------------------
  // Datapath widths
  // --------------------------------------------------------------------------
  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int FILT_SUM_W = PROD_W + 6;  // 60 real terms per output
  localparam int GRAD_ACC_W = 40;  // 8 terms per word, 16 words
  localparam int COEF_FRAC = 14;  // sine and cosine, Q1.14
  localparam int PHASE_BITS = 12;  // table phase resolution
  localparam int RADIUS_FRAC = 12;  // squared radius, Q.12
  localparam int RADIUS_IN_W = 16;  // CMA radius setting, Q.12
  localparam int MAG_W = 16;  // clamped |y|^2, Q4.12
  localparam int MAG_CLAMP = 32768;  // |y|^2 clamp, 8.0 in Q.12

  // --------------------------------------------------------------------------
  // Update schedule
  // --------------------------------------------------------------------------
  localparam int UPD_WORDS = 16;  // U, valid words per update
  localparam int GUARD_UPDATES = 32;  // CMA update that rebuilds Y from X
  localparam int DELAY_TO_ERROR = LAT_GRAD_RET - 2;  // output to error stage 1
  localparam int WIN_STAGES = LAT_GRAD_RET + 8;  // window capture to gradient
  // Output word of the last update symbol to the first output word built
  // with the new taps
  localparam int D_UPD = LAT_GRAD_RET + 16;

  // --------------------------------------------------------------------------
  // Radii, squared and in Q.12
  // --------------------------------------------------------------------------
  localparam int R2_QPSK = 4096;  // QPSK modulus and every QPSK ring
  localparam int R2_RING_INNER = 819;  // 0.2
  localparam int R2_RING_MIDDLE = 4096;  // 1.0
  localparam int R2_RING_OUTER = 7373;  // 1.8
  localparam int R2_EDGE_LOW = 2145;  // ((sqrt(0.2) + 1) / 2)^2
  localparam int R2_EDGE_HIGH = 5615;  // ((1 + sqrt(1.8)) / 2)^2

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_t;

  typedef struct packed {
    logic signed [TAP_ACC_W-1:0] re;
    logic signed [TAP_ACC_W-1:0] im;
  } tap_acc_t;

  typedef struct packed {
    logic signed [GRAD_ACC_W-1:0] re;
    logic signed [GRAD_ACC_W-1:0] im;
  } grad_sum_t;

  typedef tap_t [PATHS-1:0][TAPS-1:0] tap_bank_t;
  typedef tap_acc_t [PATHS-1:0][TAPS-1:0] tap_acc_bank_t;
  typedef grad_sum_t [PATHS-1:0][TAPS-1:0] grad_bank_t;
  typedef cpx_t [GRAD_SYMS-1:0][TAPS-1:0] grad_window_t;

  // Tag of every output word on its way to the tap update
  typedef struct packed {
    logic       valid;       // word counts toward its period
    logic       last;        // last word of a period
    eq_mode_e   mode;        // error mode of the period
    mod_e       modulation;
    logic       apply;       // period update is written (not frozen)
    logic       guard;       // period update rebuilds Y from X
    logic [3:0] step;        // step shift of the period
  } grad_tag_t;

endpackage
