// ============================================================================
// bmj_regs_tb_pkg.sv
// Register block model, APB driver, agents and tests
// ============================================================================

`timescale 1ns / 100ps

package bmj_regs_tb_pkg;

  import bmj_pkg::ch_cfg_t;
  import bmj_pkg::ch_evt_t;
  import bmj_pkg::ch_stat_t;
  import bmj_pkg::mod_e;
  import bmj_pkg::eq_mode_e;
  import bmj_pkg::DISP_W;
  import bmj_pkg::MU_W;

  // ----------------------------------------------------------------------------
  // Build
  // ----------------------------------------------------------------------------
`ifdef BMJ_REGS_SMALL
  localparam int NC = bmj_pkg::SMALL_NUM_CHANNELS;
  localparam int FFT_POINTS = bmj_pkg::SMALL_FFT_POINTS;
  localparam int DISP_MAX = bmj_pkg::SMALL_DISP_MAX;
  localparam bit SMALL = 1'b1;
`else
  localparam int NC = bmj_pkg::LARGE_NUM_CHANNELS;
  localparam int FFT_POINTS = bmj_pkg::LARGE_FFT_POINTS;
  localparam int DISP_MAX = bmj_pkg::LARGE_DISP_MAX;
  localparam bit SMALL = 1'b0;
`endif
  localparam int BLOCK_CLOCKS = FFT_POINTS / 256;
  localparam int TB_LATENCY = 137;
  localparam int HALF_PERIOD = 5;
  localparam int PERIOD = 2 * HALF_PERIOD;

  // Register header constants, generated from include/bmj_cde_regs.h
  `include "bmj_cde_regs.svh"

  localparam int NUM_SHADOWS = 30;
  localparam int NUM_COUNTERS = 10;
  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;

  typedef enum int {
    K_NONE,
    K_ID,
    K_VERSION,
    K_BUILD,
    K_DISP_MAX,
    K_LATENCY,
    K_IRQ_STATUS,
    K_IRQ_ENABLE,
    K_SCRATCH,
    K_IRQ2_STATUS,
    K_IRQ2_ENABLE,
    K_CTRL,
    K_CMD,
    K_DISP,
    K_SHADOW,
    K_STATUS,
    K_DISP_ACTIVE,
    K_TED_TAU,
    K_SYNTH,
    K_FOE_STEP,
    K_MIMO_COUNT,
    K_COUNTER,
    K_EST_STATUS,
    K_EST_DISP,
    K_EST_COST,
    K_EST_FREQ,
    K_EST_CYCLES,
    K_EST_OVF,
    K_PILOT_STATUS
  } kind_e;

  // Shadow register order
  localparam int S_MODE = 0;
  localparam int S_DESKEW = 1;
  localparam int S_ADC_LOOP = 2;
  localparam int S_GAIN_TARGET = 3;
  localparam int S_FFT_SCALE = 4;
  localparam int S_TED_CTRL = 5;
  localparam int S_FARROW_CTRL = 6;
  localparam int S_MIMO_CTRL = 7;
  localparam int S_MIMO_UPDATES = 8;
  localparam int S_FOE_CTRL = 9;
  localparam int S_BPS_CTRL = 10;
  localparam int S_FEC_SCALE = 11;
  localparam int S_CD_BAND = 12;
  localparam int S_DBP_CTRL = 13;
  localparam int S_DBP_XI = 14;
  localparam int S_DBP_TAP01 = 15;
  localparam int S_DBP_TAP23 = 16;
  localparam int S_DBP_TAP45 = 17;
  localparam int S_DBP_TAP67 = 18;
  localparam int S_DBP_TAP8 = 19;
  localparam int S_PILOT_CTRL = 20;
  localparam int S_CMA_RADIUS = 21;
  localparam int S_PILOT_SEQ_X0 = 22;
  localparam int S_PILOT_SEQ_Y0 = 26;
  localparam int PILOT_SEQ_REGS = 4;

  // Counter order
  localparam int C_BANK_SWAPS = 0;
  localparam int C_FFT_OVF = 1;
  localparam int C_IFFT_OVF = 2;
  localparam int C_FARROW_CLAMPS = 3;
  localparam int C_WORDS_INVALID = 4;
  localparam int C_CYCLE_SLIPS = 5;
  localparam int C_FEC_SATS = 6;
  localparam int C_DBP_SATS = 7;
  localparam int C_PILOT_ERRORS = 8;
  localparam int C_LOCK_LOSSES = 9;

  // Events of the second interrupt pair
  localparam int IRQ2_EVT_PILOT_LOCK = 1;
  localparam int IRQ2_EVT_PILOT_LOSS = 2;

  // Pilot settings
  localparam int PILOT_SPACING_MAX = 2;
  localparam int PILOT_SPACING_CLAMPED = 3;

  localparam int CMD_W = 6;

  function automatic logic [31:0] field(logic [31:0] word, logic [31:0] shift, logic [31:0] mask);
    return (word & mask) >> shift;
  endfunction

  function automatic logic [31:0] sign_extend(logic [31:0] word, int width);
    logic [31:0] low;
    low  = (32'h1 << width) - 1;
    word = word & low;
    if (word[width-1]) word = word | ~low;
    return word;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    mask = '0;
    for (int b = 0; b < 4; b++) if (strb[b]) mask[8*b+:8] = 8'hFF;
    return mask;
  endfunction

  // ----------------------------------------------------------------------------
  // Random numbers, own generator so every simulator gives the same sequence
  // ----------------------------------------------------------------------------
  class tb_rand;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function logic [31:0] word();
      longint unsigned value;
      value = next();
      return value[63:32];
    endfunction

    function int below(int n);
      return int'(word() % 32'(n));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  `include "bmj_regs_tb_model.svh"
  `include "bmj_regs_tb_env.svh"
  `include "bmj_regs_tb_tests.svh"
  `include "bmj_regs_tb_tests_meet.svh"
  `include "bmj_regs_tb_tests_dbp.svh"
  `include "bmj_regs_tb_tests_pilot.svh"

endpackage
