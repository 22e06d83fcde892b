// ============================================================================
// bmj_apb_regs_pkg.sv
// Channel page register offsets
// ============================================================================

package bmj_apb_regs_pkg;

  localparam int OFFSET_W = 8;

  localparam logic [OFFSET_W-1:0] OFS_CTRL = 8'h00;
  localparam logic [OFFSET_W-1:0] OFS_CMD = 8'h04;
  localparam logic [OFFSET_W-1:0] OFS_DISP = 8'h08;
  localparam logic [OFFSET_W-1:0] OFS_MODE = 8'h0C;
  localparam logic [OFFSET_W-1:0] OFS_DESKEW = 8'h10;
  localparam logic [OFFSET_W-1:0] OFS_ADC_LOOP = 8'h14;
  localparam logic [OFFSET_W-1:0] OFS_GAIN_TARGET = 8'h18;
  localparam logic [OFFSET_W-1:0] OFS_FFT_SCALE = 8'h1C;
  localparam logic [OFFSET_W-1:0] OFS_TED_CTRL = 8'h20;
  localparam logic [OFFSET_W-1:0] OFS_FARROW_CTRL = 8'h24;
  localparam logic [OFFSET_W-1:0] OFS_MIMO_CTRL = 8'h28;
  localparam logic [OFFSET_W-1:0] OFS_MIMO_UPDATES = 8'h2C;
  localparam logic [OFFSET_W-1:0] OFS_FOE_CTRL = 8'h30;
  localparam logic [OFFSET_W-1:0] OFS_BPS_CTRL = 8'h34;
  localparam logic [OFFSET_W-1:0] OFS_FEC_SCALE = 8'h38;
  localparam logic [OFFSET_W-1:0] OFS_CD_BAND = 8'h3C;
  localparam logic [OFFSET_W-1:0] OFS_STATUS = 8'h40;
  localparam logic [OFFSET_W-1:0] OFS_DISP_ACTIVE = 8'h44;
  localparam logic [OFFSET_W-1:0] OFS_TED_TAU = 8'h48;
  localparam logic [OFFSET_W-1:0] OFS_SYNTH = 8'h4C;
  localparam logic [OFFSET_W-1:0] OFS_FOE_STEP = 8'h50;
  localparam logic [OFFSET_W-1:0] OFS_MIMO_COUNT = 8'h54;
  localparam logic [OFFSET_W-1:0] OFS_BANK_SWAPS = 8'h60;
  localparam logic [OFFSET_W-1:0] OFS_FFT_OVF = 8'h64;
  localparam logic [OFFSET_W-1:0] OFS_IFFT_OVF = 8'h68;
  localparam logic [OFFSET_W-1:0] OFS_FARROW_CLAMPS = 8'h6C;
  localparam logic [OFFSET_W-1:0] OFS_WORDS_INVALID = 8'h70;
  localparam logic [OFFSET_W-1:0] OFS_CYCLE_SLIPS = 8'h74;
  localparam logic [OFFSET_W-1:0] OFS_FEC_SATS = 8'h78;
  localparam logic [OFFSET_W-1:0] OFS_DBP_SATS = 8'h7C;
  localparam logic [OFFSET_W-1:0] OFS_EST_STATUS = 8'h80;
  localparam logic [OFFSET_W-1:0] OFS_EST_DISP = 8'h84;
  localparam logic [OFFSET_W-1:0] OFS_EST_COST = 8'h88;
  localparam logic [OFFSET_W-1:0] OFS_EST_FREQ = 8'h8C;
  localparam logic [OFFSET_W-1:0] OFS_EST_CYCLES = 8'h90;
  localparam logic [OFFSET_W-1:0] OFS_EST_OVF = 8'h94;
  localparam logic [OFFSET_W-1:0] OFS_DBP_CTRL = 8'h98;
  localparam logic [OFFSET_W-1:0] OFS_DBP_XI = 8'h9C;
  localparam logic [OFFSET_W-1:0] OFS_DBP_TAP01 = 8'hA0;
  localparam logic [OFFSET_W-1:0] OFS_DBP_TAP23 = 8'hA4;
  localparam logic [OFFSET_W-1:0] OFS_DBP_TAP45 = 8'hA8;
  localparam logic [OFFSET_W-1:0] OFS_DBP_TAP67 = 8'hAC;
  localparam logic [OFFSET_W-1:0] OFS_DBP_TAP8 = 8'hB0;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_CTRL = 8'hB4;
  localparam logic [OFFSET_W-1:0] OFS_CMA_RADIUS = 8'hB8;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_STATUS = 8'hBC;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_ERRORS = 8'hC0;
  localparam logic [OFFSET_W-1:0] OFS_LOCK_LOSSES = 8'hC4;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_SEQ_X0 = 8'hC8;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_SEQ_X1 = 8'hCC;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_SEQ_X2 = 8'hD0;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_SEQ_X3 = 8'hD4;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_SEQ_Y0 = 8'hD8;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_SEQ_Y1 = 8'hDC;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_SEQ_Y2 = 8'hE0;
  localparam logic [OFFSET_W-1:0] OFS_PILOT_SEQ_Y3 = 8'hE4;

endpackage
