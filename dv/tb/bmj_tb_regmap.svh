// ============================================================================
// bmj_tb_regmap.svh
// Register map of the interface specification
// ============================================================================

// ----------------------------------------------------------------------------
// Global page
// ----------------------------------------------------------------------------
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_VERSION = 12'h004;
localparam bit [11:0] REG_BUILD = 12'h008;
localparam bit [11:0] REG_DISP_MAX = 12'h00C;
localparam bit [11:0] REG_LATENCY = 12'h010;
localparam bit [11:0] REG_IRQ_STATUS = 12'h014;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h018;
localparam bit [11:0] REG_SCRATCH = 12'h01C;
localparam bit [11:0] REG_IRQ2_STATUS = 12'h020;
localparam bit [11:0] REG_IRQ2_ENABLE = 12'h024;

localparam bit [31:0] ID_VALUE = 32'h424D_4A43;
localparam bit [31:0] VERSION_VALUE = 32'h0001_0002;

// ----------------------------------------------------------------------------
// Channel page offsets
// ----------------------------------------------------------------------------
localparam bit [7:0] CH_CTRL = 8'h00;
localparam bit [7:0] CH_CMD = 8'h04;
localparam bit [7:0] CH_DISP = 8'h08;
localparam bit [7:0] CH_MODE = 8'h0C;
localparam bit [7:0] CH_DESKEW = 8'h10;
localparam bit [7:0] CH_ADC_LOOP = 8'h14;
localparam bit [7:0] CH_GAIN_TARGET = 8'h18;
localparam bit [7:0] CH_FFT_SCALE = 8'h1C;
localparam bit [7:0] CH_TED_CTRL = 8'h20;
localparam bit [7:0] CH_FARROW_CTRL = 8'h24;
localparam bit [7:0] CH_MIMO_CTRL = 8'h28;
localparam bit [7:0] CH_MIMO_UPDATES = 8'h2C;
localparam bit [7:0] CH_FOE_CTRL = 8'h30;
localparam bit [7:0] CH_BPS_CTRL = 8'h34;
localparam bit [7:0] CH_FEC_SCALE = 8'h38;
localparam bit [7:0] CH_CD_BAND = 8'h3C;
localparam bit [7:0] CH_STATUS = 8'h40;
localparam bit [7:0] CH_DISP_ACTIVE = 8'h44;
localparam bit [7:0] CH_TED_TAU = 8'h48;
localparam bit [7:0] CH_SYNTH = 8'h4C;
localparam bit [7:0] CH_FOE_STEP = 8'h50;
localparam bit [7:0] CH_MIMO_COUNT = 8'h54;
localparam bit [7:0] CH_BANK_SWAPS = 8'h60;
localparam bit [7:0] CH_FFT_OVF = 8'h64;
localparam bit [7:0] CH_IFFT_OVF = 8'h68;
localparam bit [7:0] CH_FARROW_CLAMPS = 8'h6C;
localparam bit [7:0] CH_WORDS_INVALID = 8'h70;
localparam bit [7:0] CH_CYCLE_SLIPS = 8'h74;
localparam bit [7:0] CH_FEC_SATS = 8'h78;
localparam bit [7:0] CH_EST_STATUS = 8'h80;
localparam bit [7:0] CH_EST_DISP = 8'h84;
localparam bit [7:0] CH_EST_COST = 8'h88;
localparam bit [7:0] CH_EST_FREQ = 8'h8C;
localparam bit [7:0] CH_EST_CYCLES = 8'h90;
localparam bit [7:0] CH_EST_OVF = 8'h94;
localparam bit [7:0] CH_DBP_SATS = 8'h7C;
localparam bit [7:0] CH_DBP_CTRL = 8'h98;
localparam bit [7:0] CH_DBP_XI = 8'h9C;
localparam bit [7:0] CH_DBP_TAP01 = 8'hA0;
localparam bit [7:0] CH_DBP_TAP23 = 8'hA4;
localparam bit [7:0] CH_DBP_TAP45 = 8'hA8;
localparam bit [7:0] CH_DBP_TAP67 = 8'hAC;
localparam bit [7:0] CH_DBP_TAP8 = 8'hB0;
localparam bit [7:0] CH_PILOT_CTRL = 8'hB4;
localparam bit [7:0] CH_CMA_RADIUS = 8'hB8;
localparam bit [7:0] CH_PILOT_STATUS = 8'hBC;
localparam bit [7:0] CH_PILOT_ERRORS = 8'hC0;
localparam bit [7:0] CH_LOCK_LOSSES = 8'hC4;
localparam bit [7:0] CH_PILOT_SEQ_X0 = 8'hC8;
localparam bit [7:0] CH_PILOT_SEQ_X1 = 8'hCC;
localparam bit [7:0] CH_PILOT_SEQ_X2 = 8'hD0;
localparam bit [7:0] CH_PILOT_SEQ_X3 = 8'hD4;
localparam bit [7:0] CH_PILOT_SEQ_Y0 = 8'hD8;
localparam bit [7:0] CH_PILOT_SEQ_Y1 = 8'hDC;
localparam bit [7:0] CH_PILOT_SEQ_Y2 = 8'hE0;
localparam bit [7:0] CH_PILOT_SEQ_Y3 = 8'hE4;

localparam bit [31:0] CMD_APPLY = 32'h01;
localparam bit [31:0] CMD_COMMIT = 32'h02;
localparam bit [31:0] CMD_SNAPSHOT = 32'h04;
localparam bit [31:0] CMD_CLEAR = 32'h08;
localparam bit [31:0] CMD_MIMO_REINIT = 32'h10;
localparam bit [31:0] CMD_SWEEP_START = 32'h20;

localparam bit [31:0] STATUS_BANK_VALID = 32'h01;
localparam bit [31:0] STATUS_APPLY_BUSY = 32'h02;
localparam bit [31:0] STATUS_COMMIT_PENDING = 32'h04;

// Pilot fields
localparam bit [31:0] PILOT_CTRL_RESET = 32'h0008_1110;
localparam bit [31:0] CMA_RADIUS_RESET = 32'h0000_151F;
localparam bit [31:0] FOE_RING_SELECT = 32'h0000_1000;
localparam int PILOT_STATE_OFF = 0;
localparam int PILOT_STATE_SEARCH = 1;
localparam int PILOT_STATE_VERIFY = 2;
localparam int PILOT_STATE_LOCKED = 3;
localparam int PILOT_EVENT_LOCK = 1;
localparam int PILOT_EVENT_LOSS = 2;
localparam bit [31:0] PILOT_SEQ_X_RESET[4] = '{
    32'h8E88_9CE8,
    32'h7AE6_0C8B,
    32'h5DF5_A324,
    32'hCB5A_A493
};
localparam bit [31:0] PILOT_SEQ_Y_RESET[4] = '{
    32'h846E_45A8,
    32'h71FD_DEB8,
    32'h2604_4573,
    32'hEAF5_58AC
};

typedef enum int {
  ACC_NONE,
  ACC_RW,
  ACC_RO,
  ACC_WO,
  ACC_W1C
} acc_e;

// Configuration shadows, in map order, for random writes. The first 14 are
// those of the scenario format's first register keys. The pilot registers
// come last, so that the random tests that draw from the first 13 leave pilot
// mode off.
localparam int CH_CFG_BASE = 14;
localparam int CH_CFG_PILOT_FIRST = 21;
localparam bit [7:0] CH_CFG_OFFSETS[31] = '{
    CH_DISP,
    CH_MODE,
    CH_DESKEW,
    CH_ADC_LOOP,
    CH_GAIN_TARGET,
    CH_FFT_SCALE,
    CH_TED_CTRL,
    CH_FARROW_CTRL,
    CH_MIMO_CTRL,
    CH_MIMO_UPDATES,
    CH_FOE_CTRL,
    CH_BPS_CTRL,
    CH_FEC_SCALE,
    CH_CD_BAND,
    CH_DBP_CTRL,
    CH_DBP_XI,
    CH_DBP_TAP01,
    CH_DBP_TAP23,
    CH_DBP_TAP45,
    CH_DBP_TAP67,
    CH_DBP_TAP8,
    CH_PILOT_CTRL,
    CH_CMA_RADIUS,
    CH_PILOT_SEQ_X0,
    CH_PILOT_SEQ_X1,
    CH_PILOT_SEQ_X2,
    CH_PILOT_SEQ_X3,
    CH_PILOT_SEQ_Y0,
    CH_PILOT_SEQ_Y1,
    CH_PILOT_SEQ_Y2,
    CH_PILOT_SEQ_Y3
};

// Pilot sequence shadows, X0 to X3 then Y0 to Y3
localparam bit [7:0] CH_PILOT_SEQ_OFFSETS[8] = '{
    CH_PILOT_SEQ_X0,
    CH_PILOT_SEQ_X1,
    CH_PILOT_SEQ_X2,
    CH_PILOT_SEQ_X3,
    CH_PILOT_SEQ_Y0,
    CH_PILOT_SEQ_Y1,
    CH_PILOT_SEQ_Y2,
    CH_PILOT_SEQ_Y3
};

// Backpropagation shadows
localparam bit [7:0] CH_DBP_OFFSETS[7] = '{
    CH_DBP_CTRL,
    CH_DBP_XI,
    CH_DBP_TAP01,
    CH_DBP_TAP23,
    CH_DBP_TAP45,
    CH_DBP_TAP67,
    CH_DBP_TAP8
};

// Read-only registers of a channel page
localparam bit [7:0] CH_STATUS_OFFSETS[22] = '{
    CH_STATUS,
    CH_DISP_ACTIVE,
    CH_TED_TAU,
    CH_SYNTH,
    CH_FOE_STEP,
    CH_MIMO_COUNT,
    CH_BANK_SWAPS,
    CH_FFT_OVF,
    CH_IFFT_OVF,
    CH_FARROW_CLAMPS,
    CH_WORDS_INVALID,
    CH_CYCLE_SLIPS,
    CH_FEC_SATS,
    CH_DBP_SATS,
    CH_EST_DISP,
    CH_EST_COST,
    CH_EST_FREQ,
    CH_EST_CYCLES,
    CH_EST_OVF,
    CH_PILOT_STATUS,
    CH_PILOT_ERRORS,
    CH_LOCK_LOSSES
};

function automatic acc_e ch_access(bit [7:0] offset);
  case (offset)
    CH_CTRL, CH_DISP, CH_MODE, CH_DESKEW, CH_ADC_LOOP, CH_GAIN_TARGET, CH_FFT_SCALE, CH_TED_CTRL,
    CH_FARROW_CTRL, CH_MIMO_CTRL, CH_MIMO_UPDATES, CH_FOE_CTRL, CH_BPS_CTRL, CH_FEC_SCALE,
    CH_CD_BAND, CH_DBP_CTRL, CH_DBP_XI, CH_DBP_TAP01, CH_DBP_TAP23, CH_DBP_TAP45, CH_DBP_TAP67,
    CH_DBP_TAP8, CH_PILOT_CTRL, CH_CMA_RADIUS, CH_PILOT_SEQ_X0, CH_PILOT_SEQ_X1, CH_PILOT_SEQ_X2,
    CH_PILOT_SEQ_X3, CH_PILOT_SEQ_Y0, CH_PILOT_SEQ_Y1, CH_PILOT_SEQ_Y2, CH_PILOT_SEQ_Y3:
    return ACC_RW;
    CH_CMD: return ACC_WO;
    CH_STATUS, CH_DISP_ACTIVE, CH_TED_TAU, CH_SYNTH, CH_FOE_STEP, CH_MIMO_COUNT, CH_BANK_SWAPS,
    CH_FFT_OVF, CH_IFFT_OVF, CH_FARROW_CLAMPS, CH_WORDS_INVALID, CH_CYCLE_SLIPS, CH_FEC_SATS,
    CH_DBP_SATS, CH_EST_DISP, CH_EST_COST, CH_EST_FREQ, CH_EST_CYCLES, CH_EST_OVF, CH_PILOT_STATUS,
    CH_PILOT_ERRORS, CH_LOCK_LOSSES:
    return ACC_RO;
    CH_EST_STATUS: return ACC_W1C;
    default: return ACC_NONE;
  endcase
endfunction

// Defined bits of a channel register (DISP and DBP_XI are stored as 18 bits)
function automatic bit [31:0] ch_mask(bit [7:0] offset);
  case (offset)
    CH_CTRL:         return 32'h0000_0001;
    CH_CMD:          return 32'h0000_003F;
    CH_DISP:         return 32'h0003_FFFF;
    CH_MODE:         return 32'h0000_0001;
    CH_DESKEW:       return 32'h7F7F_7F7F;
    CH_ADC_LOOP:     return 32'h0007_0FFF;
    CH_GAIN_TARGET:  return 32'h0000_FFFF;
    CH_FFT_SCALE:    return 32'h03FF_03FF;
    CH_TED_CTRL:     return 32'h030F_FFFF;
    CH_FARROW_CTRL:  return 32'h0001_0FFF;
    CH_MIMO_CTRL:    return 32'h000F_FF33;
    CH_MIMO_UPDATES: return 32'hFFFF_FFFF;
    CH_FOE_CTRL:     return 32'h0000_110F;
    CH_BPS_CTRL:     return 32'h0000_FF0F;
    CH_FEC_SCALE:    return 32'h0000_FFFF;
    CH_CD_BAND:      return 32'h0000_03FF;
    CH_DBP_CTRL:     return 32'h0000_0001;
    CH_DBP_XI:       return 32'h0003_FFFF;
    CH_DBP_TAP8:     return 32'h0000_FFFF;
    CH_PILOT_CTRL:   return 32'h000F_7731;
    CH_CMA_RADIUS:   return 32'h0000_FFFF;
    default:         return 32'hFFFF_FFFF;
  endcase
endfunction

function automatic bit [31:0] ch_reset_value(bit [7:0] offset, int fft_points);
  case (offset)
    CH_ADC_LOOP:     return 32'h0007_0AAA;
    CH_GAIN_TARGET:  return 32'h0000_0800;
    CH_FFT_SCALE:    return (fft_points == LARGE_FFT_POINTS) ? 32'h02AA_0155 : 32'h00AA_0055;
    CH_TED_CTRL:     return 32'h030A_4410;
    CH_MIMO_CTRL:    return 32'h000A_AA00;
    CH_MIMO_UPDATES: return 32'h0100_0100;
    CH_FOE_CTRL:     return 32'h0000_0106;
    CH_BPS_CTRL:     return 32'h0000_1C07;
    CH_FEC_SCALE:    return 32'h0000_0060;
    CH_CD_BAND:      return 32'h0000_0134;
    CH_SYNTH:        return 32'h0000_8000;
    CH_DBP_TAP01:    return 32'h0000_4000;
    CH_PILOT_CTRL:   return PILOT_CTRL_RESET;
    CH_CMA_RADIUS:   return CMA_RADIUS_RESET;
    CH_PILOT_SEQ_X0: return PILOT_SEQ_X_RESET[0];
    CH_PILOT_SEQ_X1: return PILOT_SEQ_X_RESET[1];
    CH_PILOT_SEQ_X2: return PILOT_SEQ_X_RESET[2];
    CH_PILOT_SEQ_X3: return PILOT_SEQ_X_RESET[3];
    CH_PILOT_SEQ_Y0: return PILOT_SEQ_Y_RESET[0];
    CH_PILOT_SEQ_Y1: return PILOT_SEQ_Y_RESET[1];
    CH_PILOT_SEQ_Y2: return PILOT_SEQ_Y_RESET[2];
    CH_PILOT_SEQ_Y3: return PILOT_SEQ_Y_RESET[3];
    default:         return 32'h0;
  endcase
endfunction

// Shadow write of PILOT_CTRL: a SPACING of 3 is stored as 2, and HALF_WINDOW
// is clamped to 128 / P - 1 for the SPACING that the write leaves
function automatic bit [31:0] pilot_ctrl_store(bit [31:0] value);
  bit [31:0] result;
  int        spacing;
  int        limit;
  result  = value & 32'h000F_7731;
  spacing = int'(result[5:4]);
  if (spacing == 3) spacing = 2;
  result[5:4] = 2'(spacing);
  limit = (128 >> (spacing + 4)) - 1;
  if (int'(result[14:12]) > limit) result[14:12] = 3'(limit);
  return result;
endfunction

// Spacing P of a PILOT_CTRL value
function automatic int pilot_spacing(bit [31:0] value);
  int code;
  code = int'(value[5:4]);
  return 16 << (code == 3 ? 2 : code);
endfunction

function automatic acc_e global_access(bit [7:0] offset);
  case (offset)
    REG_ID[7:0], REG_VERSION[7:0], REG_BUILD[7:0], REG_DISP_MAX[7:0], REG_LATENCY[7:0]:
    return ACC_RO;
    REG_IRQ_STATUS[7:0], REG_IRQ2_STATUS[7:0]: return ACC_W1C;
    REG_IRQ_ENABLE[7:0], REG_SCRATCH[7:0], REG_IRQ2_ENABLE[7:0]: return ACC_RW;
    default: return ACC_NONE;
  endcase
endfunction

function automatic bit [11:0] ch_addr(int channel, bit [7:0] offset);
  return 12'(256 * (channel + 1)) + 12'(offset);
endfunction

function automatic int log2_int(int value);
  int result;
  result = 0;
  while ((1 << result) < value) result++;
  return result;
endfunction
