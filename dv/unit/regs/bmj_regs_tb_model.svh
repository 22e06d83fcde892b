// ============================================================================
// bmj_regs_tb_model.svh
// Register map model from the interface specification
// ============================================================================

// ----------------------------------------------------------------------------
// One clock of the DUT as seen at the falling edge
// ----------------------------------------------------------------------------
class tb_sample;
  longint                   cycle;
  bit                       rst_n;
  bit                       psel;
  bit                       penable;
  bit                       pwrite;
  logic        [      11:0] paddr;
  logic        [      31:0] pwdata;
  logic        [       3:0] pstrb;
  logic        [      31:0] prdata;
  bit                       pready;
  bit                       pslverr;
  bit                       irq;
  bit                       in_reset  [NC];
  bit                       boundary  [NC];
  bit                       soft_reset[NC];
  bit                       apply     [NC];
  bit                       reinit    [NC];
  bit                       sweep     [NC];
  ch_cfg_t                  cfg       [NC];
  logic signed [DISP_W-1:0] disp      [NC];
  ch_evt_t                  evt       [NC];
  ch_stat_t                 stat      [NC];
endclass

// ----------------------------------------------------------------------------
// Register map model, written from the interface specification
// ----------------------------------------------------------------------------
class tb_model;
  // Global page
  logic            [31:0] irq_status;
  logic            [31:0] irq_enable;
  logic            [31:0] irq2_status;
  logic            [31:0] irq2_enable;
  logic            [31:0] scratch;
  // Channel pages
  bit                     soft_reset_bit        [          NC];
  logic            [31:0] disp_reg              [          NC];
  logic            [31:0] shadow                [          NC] [ NUM_SHADOWS];
  logic            [31:0] pending               [          NC] [ NUM_SHADOWS];
  logic            [31:0] active                [          NC] [ NUM_SHADOWS];
  bit                     pending_valid         [          NC];
  bit                     apply_out             [          NC];
  bit                     reinit_out            [          NC];
  bit                     sweep_out             [          NC];
  bit                     est_error             [          NC];
  int                     disp_out              [          NC];
  longint unsigned        count                 [          NC] [NUM_COUNTERS];
  longint unsigned        snap                  [          NC] [NUM_COUNTERS];
  // Tables
  logic            [31:0] shadow_offset         [ NUM_SHADOWS];
  logic            [31:0] shadow_reset          [ NUM_SHADOWS];
  logic            [31:0] shadow_wmask          [ NUM_SHADOWS];
  logic            [31:0] counter_offset        [NUM_COUNTERS];
  logic            [31:0] irq_mask;
  logic            [31:0] irq2_mask;
  // Decoded register lookup, filled in new()
  kind_e                  global_kind           [          64];
  logic            [31:0] global_access         [          64];
  kind_e                  channel_kind          [          64];
  logic            [31:0] channel_access        [          64];
  int                     channel_index         [          64];
  // Results
  int                     errors;
  longint                 checks;
  longint                 completions;
  longint                 hold_clocks;
  longint                 error_responses;
  longint                 commits;
  longint                 live_at_boundary;
  longint                 live_at_reset;
  longint                 snapshot_meets_event;
  longint                 clear_meets_event;
  longint                 clear2_meets_event;
  longint                 sweep_starts;
  longint                 est_clear_meets_error;

  function new();
    shadow_offset = '{
        BMJ_CDE_CH_MODE_OFFSET,
        BMJ_CDE_CH_DESKEW_OFFSET,
        BMJ_CDE_CH_ADC_LOOP_OFFSET,
        BMJ_CDE_CH_GAIN_TARGET_OFFSET,
        BMJ_CDE_CH_FFT_SCALE_OFFSET,
        BMJ_CDE_CH_TED_CTRL_OFFSET,
        BMJ_CDE_CH_FARROW_CTRL_OFFSET,
        BMJ_CDE_CH_MIMO_CTRL_OFFSET,
        BMJ_CDE_CH_MIMO_UPDATES_OFFSET,
        BMJ_CDE_CH_FOE_CTRL_OFFSET,
        BMJ_CDE_CH_BPS_CTRL_OFFSET,
        BMJ_CDE_CH_FEC_SCALE_OFFSET,
        BMJ_CDE_CH_CD_BAND_OFFSET,
        BMJ_CDE_CH_DBP_CTRL_OFFSET,
        BMJ_CDE_CH_DBP_XI_OFFSET,
        BMJ_CDE_CH_DBP_TAP01_OFFSET,
        BMJ_CDE_CH_DBP_TAP23_OFFSET,
        BMJ_CDE_CH_DBP_TAP45_OFFSET,
        BMJ_CDE_CH_DBP_TAP67_OFFSET,
        BMJ_CDE_CH_DBP_TAP8_OFFSET,
        BMJ_CDE_CH_PILOT_CTRL_OFFSET,
        BMJ_CDE_CH_CMA_RADIUS_OFFSET,
        BMJ_CDE_CH_PILOT_SEQ_X0_OFFSET,
        BMJ_CDE_CH_PILOT_SEQ_X1_OFFSET,
        BMJ_CDE_CH_PILOT_SEQ_X2_OFFSET,
        BMJ_CDE_CH_PILOT_SEQ_X3_OFFSET,
        BMJ_CDE_CH_PILOT_SEQ_Y0_OFFSET,
        BMJ_CDE_CH_PILOT_SEQ_Y1_OFFSET,
        BMJ_CDE_CH_PILOT_SEQ_Y2_OFFSET,
        BMJ_CDE_CH_PILOT_SEQ_Y3_OFFSET
    };
    shadow_reset = '{
        BMJ_CDE_CH_MODE_RESET,
        BMJ_CDE_CH_DESKEW_RESET,
        BMJ_CDE_CH_ADC_LOOP_RESET,
        BMJ_CDE_CH_GAIN_TARGET_RESET,
        SMALL ? BMJ_CDE_CH_FFT_SCALE_RESET_SMALL : BMJ_CDE_CH_FFT_SCALE_RESET_LARGE,
        BMJ_CDE_CH_TED_CTRL_RESET,
        BMJ_CDE_CH_FARROW_CTRL_RESET,
        BMJ_CDE_CH_MIMO_CTRL_RESET,
        BMJ_CDE_CH_MIMO_UPDATES_RESET,
        BMJ_CDE_CH_FOE_CTRL_RESET,
        BMJ_CDE_CH_BPS_CTRL_RESET,
        BMJ_CDE_CH_FEC_SCALE_RESET,
        BMJ_CDE_CH_CD_BAND_RESET,
        BMJ_CDE_CH_DBP_CTRL_RESET,
        BMJ_CDE_CH_DBP_XI_RESET,
        BMJ_CDE_CH_DBP_TAP01_RESET,
        BMJ_CDE_CH_DBP_TAP23_RESET,
        BMJ_CDE_CH_DBP_TAP45_RESET,
        BMJ_CDE_CH_DBP_TAP67_RESET,
        BMJ_CDE_CH_DBP_TAP8_RESET,
        BMJ_CDE_CH_PILOT_CTRL_RESET,
        BMJ_CDE_CH_CMA_RADIUS_RESET,
        BMJ_CDE_CH_PILOT_SEQ_X0_RESET,
        BMJ_CDE_CH_PILOT_SEQ_X1_RESET,
        BMJ_CDE_CH_PILOT_SEQ_X2_RESET,
        BMJ_CDE_CH_PILOT_SEQ_X3_RESET,
        BMJ_CDE_CH_PILOT_SEQ_Y0_RESET,
        BMJ_CDE_CH_PILOT_SEQ_Y1_RESET,
        BMJ_CDE_CH_PILOT_SEQ_Y2_RESET,
        BMJ_CDE_CH_PILOT_SEQ_Y3_RESET
    };
    shadow_wmask = '{
        BMJ_CDE_CH_MODE_MODULATION_MASK,
        BMJ_CDE_CH_DESKEW_XI_MASK
        |
        BMJ_CDE_CH_DESKEW_XQ_MASK
        |
        BMJ_CDE_CH_DESKEW_YI_MASK
        |
        BMJ_CDE_CH_DESKEW_YQ_MASK,
        BMJ_CDE_CH_ADC_LOOP_DC_SHIFT_MASK
        |
        BMJ_CDE_CH_ADC_LOOP_GAIN_SHIFT_MASK
        |
        BMJ_CDE_CH_ADC_LOOP_IQ_SHIFT_MASK
        |
        BMJ_CDE_CH_ADC_LOOP_DC_EN_MASK
        |
        BMJ_CDE_CH_ADC_LOOP_GAIN_EN_MASK
        |
        BMJ_CDE_CH_ADC_LOOP_IQ_EN_MASK,
        BMJ_CDE_CH_GAIN_TARGET_VALUE_MASK,
        BMJ_CDE_CH_FFT_SCALE_FFT_SHIFT_MASK | BMJ_CDE_CH_FFT_SCALE_IFFT_SHIFT_MASK,
        BMJ_CDE_CH_TED_CTRL_WINDOW_MASK
        |
        BMJ_CDE_CH_TED_CTRL_AVG_LOG2_MASK
        |
        BMJ_CDE_CH_TED_CTRL_KP_SHIFT_MASK
        |
        BMJ_CDE_CH_TED_CTRL_KI_SHIFT_MASK
        |
        BMJ_CDE_CH_TED_CTRL_FF_EN_MASK
        |
        BMJ_CDE_CH_TED_CTRL_LOOP_EN_MASK,
        BMJ_CDE_CH_FARROW_CTRL_FORCE_MU_MASK | BMJ_CDE_CH_FARROW_CTRL_FORCE_EN_MASK,
        BMJ_CDE_CH_MIMO_CTRL_FORCE_MODE_MASK
        |
        BMJ_CDE_CH_MIMO_CTRL_FORCE_EN_MASK
        |
        BMJ_CDE_CH_MIMO_CTRL_FREEZE_MASK
        |
        BMJ_CDE_CH_MIMO_CTRL_MU_CMA_MASK
        |
        BMJ_CDE_CH_MIMO_CTRL_MU_RDE_MASK
        |
        BMJ_CDE_CH_MIMO_CTRL_MU_DD_MASK,
        BMJ_CDE_CH_MIMO_UPDATES_CMA_UPDATES_MASK | BMJ_CDE_CH_MIMO_UPDATES_RDE_UPDATES_MASK,
        BMJ_CDE_CH_FOE_CTRL_AVG_LOG2_MASK
        |
        BMJ_CDE_CH_FOE_CTRL_EN_MASK
        |
        BMJ_CDE_CH_FOE_CTRL_RING_SELECT_MASK,
        BMJ_CDE_CH_BPS_CTRL_HALF_WINDOW_MASK | BMJ_CDE_CH_BPS_CTRL_SLIP_THRESHOLD_MASK,
        BMJ_CDE_CH_FEC_SCALE_VALUE_MASK,
        BMJ_CDE_CH_CD_BAND_EDGE_MASK,
        BMJ_CDE_CH_DBP_CTRL_EN_MASK,
        BMJ_CDE_CH_DBP_XI_XI_MASK,
        BMJ_CDE_CH_DBP_TAP01_TAP0_MASK | BMJ_CDE_CH_DBP_TAP01_TAP1_MASK,
        BMJ_CDE_CH_DBP_TAP23_TAP2_MASK | BMJ_CDE_CH_DBP_TAP23_TAP3_MASK,
        BMJ_CDE_CH_DBP_TAP45_TAP4_MASK | BMJ_CDE_CH_DBP_TAP45_TAP5_MASK,
        BMJ_CDE_CH_DBP_TAP67_TAP6_MASK | BMJ_CDE_CH_DBP_TAP67_TAP7_MASK,
        BMJ_CDE_CH_DBP_TAP8_TAP8_MASK,
        BMJ_CDE_CH_PILOT_CTRL_EN_MASK
        |
        BMJ_CDE_CH_PILOT_CTRL_SPACING_MASK
        |
        BMJ_CDE_CH_PILOT_CTRL_DWELL_MASK
        |
        BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_MASK
        |
        BMJ_CDE_CH_PILOT_CTRL_THRESHOLD_MASK,
        BMJ_CDE_CH_CMA_RADIUS_RADIUS_MASK,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF
    };
    counter_offset = '{
        BMJ_CDE_CH_BANK_SWAPS_OFFSET,
        BMJ_CDE_CH_FFT_OVF_OFFSET,
        BMJ_CDE_CH_IFFT_OVF_OFFSET,
        BMJ_CDE_CH_FARROW_CLAMPS_OFFSET,
        BMJ_CDE_CH_WORDS_INVALID_OFFSET,
        BMJ_CDE_CH_CYCLE_SLIPS_OFFSET,
        BMJ_CDE_CH_FEC_SATS_OFFSET,
        BMJ_CDE_CH_DBP_SATS_OFFSET,
        BMJ_CDE_CH_PILOT_ERRORS_OFFSET,
        BMJ_CDE_CH_LOCK_LOSSES_OFFSET
    };

    irq_mask = '0;
    irq2_mask = '0;
    for (int c = 0; c < NC; c++) begin
      irq2_mask[irq_bit(c, BMJ_CDE_IRQ2_EVT_DBP_SAT)]    = 1'b1;
      irq2_mask[irq_bit(c, IRQ2_EVT_PILOT_LOCK)]         = 1'b1;
      irq2_mask[irq_bit(c, IRQ2_EVT_PILOT_LOSS)]         = 1'b1;
      irq_mask[irq_bit(c, BMJ_CDE_IRQ_EVT_BANK_SWAP)]    = 1'b1;
      irq_mask[irq_bit(c, BMJ_CDE_IRQ_EVT_FFT_OVF)]      = 1'b1;
      irq_mask[irq_bit(c, BMJ_CDE_IRQ_EVT_IFFT_OVF)]     = 1'b1;
      irq_mask[irq_bit(c, BMJ_CDE_IRQ_EVT_FARROW_CLAMP)] = 1'b1;
      irq_mask[irq_bit(c, BMJ_CDE_IRQ_EVT_CYCLE_SLIP)]   = 1'b1;
      irq_mask[irq_bit(c, BMJ_CDE_IRQ_EVT_FEC_SAT)]      = 1'b1;
      irq_mask[irq_bit(c, BMJ_CDE_IRQ_EVT_WORD_INVALID)] = 1'b1;
      irq_mask[irq_bit(c, BMJ_CDE_IRQ_EVT_SWEEP_DONE)]   = 1'b1;
    end

    foreach (global_kind[i]) begin
      global_kind[i]   = K_NONE;
      channel_kind[i]  = K_NONE;
      channel_index[i] = 0;
    end
    add_global(BMJ_CDE_ID_OFFSET, BMJ_CDE_ID_ACCESS, K_ID);
    add_global(BMJ_CDE_VERSION_OFFSET, BMJ_CDE_VERSION_ACCESS, K_VERSION);
    add_global(BMJ_CDE_BUILD_OFFSET, BMJ_CDE_BUILD_ACCESS, K_BUILD);
    add_global(BMJ_CDE_DISP_MAX_OFFSET, BMJ_CDE_DISP_MAX_ACCESS, K_DISP_MAX);
    add_global(BMJ_CDE_LATENCY_OFFSET, BMJ_CDE_LATENCY_ACCESS, K_LATENCY);
    add_global(BMJ_CDE_IRQ_STATUS_OFFSET, BMJ_CDE_IRQ_STATUS_ACCESS, K_IRQ_STATUS);
    add_global(BMJ_CDE_IRQ_ENABLE_OFFSET, BMJ_CDE_IRQ_ENABLE_ACCESS, K_IRQ_ENABLE);
    add_global(BMJ_CDE_SCRATCH_OFFSET, BMJ_CDE_SCRATCH_ACCESS, K_SCRATCH);
    add_global(BMJ_CDE_IRQ2_STATUS_OFFSET, BMJ_CDE_IRQ2_STATUS_ACCESS, K_IRQ2_STATUS);
    add_global(BMJ_CDE_IRQ2_ENABLE_OFFSET, BMJ_CDE_IRQ2_ENABLE_ACCESS, K_IRQ2_ENABLE);

    add_channel(BMJ_CDE_CH_CTRL_OFFSET, BMJ_CDE_CH_CTRL_ACCESS, K_CTRL, 0);
    add_channel(BMJ_CDE_CH_CMD_OFFSET, BMJ_CDE_CH_CMD_ACCESS, K_CMD, 0);
    add_channel(BMJ_CDE_CH_DISP_OFFSET, BMJ_CDE_CH_DISP_ACCESS, K_DISP, 0);
    add_channel(BMJ_CDE_CH_MODE_OFFSET, BMJ_CDE_CH_MODE_ACCESS, K_SHADOW, S_MODE);
    add_channel(BMJ_CDE_CH_DESKEW_OFFSET, BMJ_CDE_CH_DESKEW_ACCESS, K_SHADOW, S_DESKEW);
    add_channel(BMJ_CDE_CH_ADC_LOOP_OFFSET, BMJ_CDE_CH_ADC_LOOP_ACCESS, K_SHADOW, S_ADC_LOOP);
    add_channel(BMJ_CDE_CH_GAIN_TARGET_OFFSET, BMJ_CDE_CH_GAIN_TARGET_ACCESS, K_SHADOW,
                S_GAIN_TARGET);
    add_channel(BMJ_CDE_CH_FFT_SCALE_OFFSET, BMJ_CDE_CH_FFT_SCALE_ACCESS, K_SHADOW, S_FFT_SCALE);
    add_channel(BMJ_CDE_CH_TED_CTRL_OFFSET, BMJ_CDE_CH_TED_CTRL_ACCESS, K_SHADOW, S_TED_CTRL);
    add_channel(BMJ_CDE_CH_FARROW_CTRL_OFFSET, BMJ_CDE_CH_FARROW_CTRL_ACCESS, K_SHADOW,
                S_FARROW_CTRL);
    add_channel(BMJ_CDE_CH_MIMO_CTRL_OFFSET, BMJ_CDE_CH_MIMO_CTRL_ACCESS, K_SHADOW, S_MIMO_CTRL);
    add_channel(BMJ_CDE_CH_MIMO_UPDATES_OFFSET, BMJ_CDE_CH_MIMO_UPDATES_ACCESS, K_SHADOW,
                S_MIMO_UPDATES);
    add_channel(BMJ_CDE_CH_FOE_CTRL_OFFSET, BMJ_CDE_CH_FOE_CTRL_ACCESS, K_SHADOW, S_FOE_CTRL);
    add_channel(BMJ_CDE_CH_BPS_CTRL_OFFSET, BMJ_CDE_CH_BPS_CTRL_ACCESS, K_SHADOW, S_BPS_CTRL);
    add_channel(BMJ_CDE_CH_FEC_SCALE_OFFSET, BMJ_CDE_CH_FEC_SCALE_ACCESS, K_SHADOW, S_FEC_SCALE);
    add_channel(BMJ_CDE_CH_CD_BAND_OFFSET, BMJ_CDE_CH_CD_BAND_ACCESS, K_SHADOW, S_CD_BAND);
    add_channel(BMJ_CDE_CH_DBP_CTRL_OFFSET, BMJ_CDE_CH_DBP_CTRL_ACCESS, K_SHADOW, S_DBP_CTRL);
    add_channel(BMJ_CDE_CH_DBP_XI_OFFSET, BMJ_CDE_CH_DBP_XI_ACCESS, K_SHADOW, S_DBP_XI);
    add_channel(BMJ_CDE_CH_DBP_TAP01_OFFSET, BMJ_CDE_CH_DBP_TAP01_ACCESS, K_SHADOW, S_DBP_TAP01);
    add_channel(BMJ_CDE_CH_DBP_TAP23_OFFSET, BMJ_CDE_CH_DBP_TAP23_ACCESS, K_SHADOW, S_DBP_TAP23);
    add_channel(BMJ_CDE_CH_DBP_TAP45_OFFSET, BMJ_CDE_CH_DBP_TAP45_ACCESS, K_SHADOW, S_DBP_TAP45);
    add_channel(BMJ_CDE_CH_DBP_TAP67_OFFSET, BMJ_CDE_CH_DBP_TAP67_ACCESS, K_SHADOW, S_DBP_TAP67);
    add_channel(BMJ_CDE_CH_DBP_TAP8_OFFSET, BMJ_CDE_CH_DBP_TAP8_ACCESS, K_SHADOW, S_DBP_TAP8);
    add_channel(BMJ_CDE_CH_STATUS_OFFSET, BMJ_CDE_CH_STATUS_ACCESS, K_STATUS, 0);
    add_channel(BMJ_CDE_CH_DISP_ACTIVE_OFFSET, BMJ_CDE_CH_DISP_ACTIVE_ACCESS, K_DISP_ACTIVE, 0);
    add_channel(BMJ_CDE_CH_TED_TAU_OFFSET, BMJ_CDE_CH_TED_TAU_ACCESS, K_TED_TAU, 0);
    add_channel(BMJ_CDE_CH_SYNTH_OFFSET, BMJ_CDE_CH_SYNTH_ACCESS, K_SYNTH, 0);
    add_channel(BMJ_CDE_CH_FOE_STEP_OFFSET, BMJ_CDE_CH_FOE_STEP_ACCESS, K_FOE_STEP, 0);
    add_channel(BMJ_CDE_CH_MIMO_COUNT_OFFSET, BMJ_CDE_CH_MIMO_COUNT_ACCESS, K_MIMO_COUNT, 0);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      add_channel(counter_offset[i], BMJ_CDE_CH_BANK_SWAPS_ACCESS, K_COUNTER, i);
    end
    add_channel(BMJ_CDE_CH_EST_STATUS_OFFSET, BMJ_CDE_CH_EST_STATUS_ACCESS, K_EST_STATUS, 0);
    add_channel(BMJ_CDE_CH_EST_DISP_OFFSET, BMJ_CDE_CH_EST_DISP_ACCESS, K_EST_DISP, 0);
    add_channel(BMJ_CDE_CH_EST_COST_OFFSET, BMJ_CDE_CH_EST_COST_ACCESS, K_EST_COST, 0);
    add_channel(BMJ_CDE_CH_EST_FREQ_OFFSET, BMJ_CDE_CH_EST_FREQ_ACCESS, K_EST_FREQ, 0);
    add_channel(BMJ_CDE_CH_EST_CYCLES_OFFSET, BMJ_CDE_CH_EST_CYCLES_ACCESS, K_EST_CYCLES, 0);
    add_channel(BMJ_CDE_CH_EST_OVF_OFFSET, BMJ_CDE_CH_EST_OVF_ACCESS, K_EST_OVF, 0);
    add_channel(BMJ_CDE_CH_PILOT_CTRL_OFFSET, BMJ_CDE_CH_PILOT_CTRL_ACCESS, K_SHADOW, S_PILOT_CTRL);
    add_channel(BMJ_CDE_CH_CMA_RADIUS_OFFSET, BMJ_CDE_CH_CMA_RADIUS_ACCESS, K_SHADOW, S_CMA_RADIUS);
    for (int r = S_PILOT_CTRL + 2; r < NUM_SHADOWS; r++) begin
      add_channel(shadow_offset[r], BMJ_CDE_CH_PILOT_SEQ_X0_ACCESS, K_SHADOW, r);
    end
    add_channel(BMJ_CDE_CH_PILOT_STATUS_OFFSET, BMJ_CDE_CH_PILOT_STATUS_ACCESS, K_PILOT_STATUS, 0);
    reset();
  endfunction

  // XI is as wide as its field, and its sign bit is the field's top bit
  function int xi_width();
    return $countones(BMJ_CDE_CH_DBP_XI_XI_MASK);
  endfunction

  function int irq_bit(int c, logic [31:0] event_number);
    return int'(BMJ_CDE_IRQ_CH_STRIDE) * c + int'(event_number);
  endfunction

  function void add_global(logic [31:0] offset, logic [31:0] access, kind_e kind);
    global_kind[offset[7:2]]   = kind;
    global_access[offset[7:2]] = access;
  endfunction

  function void add_channel(logic [31:0] offset, logic [31:0] access, kind_e kind, int index);
    channel_kind[offset[7:2]]   = kind;
    channel_access[offset[7:2]] = access;
    channel_index[offset[7:2]]  = index;
  endfunction

  function void reset();
    irq_status  = '0;
    irq_enable  = '0;
    irq2_status = '0;
    irq2_enable = '0;
    scratch     = '0;
    for (int c = 0; c < NC; c++) begin
      soft_reset_bit[c] = 1'b0;
      disp_reg[c]       = '0;
      pending_valid[c]  = 1'b0;
      apply_out[c]      = 1'b0;
      reinit_out[c]     = 1'b0;
      sweep_out[c]      = 1'b0;
      est_error[c]      = 1'b0;
      disp_out[c]       = 0;
      for (int r = 0; r < NUM_SHADOWS; r++) begin
        shadow[c][r]  = shadow_reset[r];
        pending[c][r] = shadow_reset[r];
        active[c][r]  = shadow_reset[r];
      end
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        count[c][i] = 0;
        snap[c][i]  = 0;
      end
    end
  endfunction

  // Configuration fields from the register images of a set
  function ch_cfg_t cfg_of(int c);
    return cfg_of_set(active[c]);
  endfunction

  function ch_cfg_t cfg_of_set(logic [31:0] img[NUM_SHADOWS]);
    ch_cfg_t cfg;
    cfg = '0;
    cfg.modulation = mod_e
        '(field(img[S_MODE], BMJ_CDE_CH_MODE_MODULATION_SHIFT, BMJ_CDE_CH_MODE_MODULATION_MASK));
    cfg.deskew[0] = 7'(field(img[S_DESKEW], BMJ_CDE_CH_DESKEW_XI_SHIFT, BMJ_CDE_CH_DESKEW_XI_MASK));
    cfg.deskew[1] = 7'(field(img[S_DESKEW], BMJ_CDE_CH_DESKEW_XQ_SHIFT, BMJ_CDE_CH_DESKEW_XQ_MASK));
    cfg.deskew[2] = 7'(field(img[S_DESKEW], BMJ_CDE_CH_DESKEW_YI_SHIFT, BMJ_CDE_CH_DESKEW_YI_MASK));
    cfg.deskew[3] = 7'(field(img[S_DESKEW], BMJ_CDE_CH_DESKEW_YQ_SHIFT, BMJ_CDE_CH_DESKEW_YQ_MASK));
    cfg.dc_shift = 4'(field(img[S_ADC_LOOP], BMJ_CDE_CH_ADC_LOOP_DC_SHIFT_SHIFT,
                            BMJ_CDE_CH_ADC_LOOP_DC_SHIFT_MASK));
    cfg.gain_shift = 4'(field(img[S_ADC_LOOP], BMJ_CDE_CH_ADC_LOOP_GAIN_SHIFT_SHIFT,
                              BMJ_CDE_CH_ADC_LOOP_GAIN_SHIFT_MASK));
    cfg.iq_shift = 4'(field(img[S_ADC_LOOP], BMJ_CDE_CH_ADC_LOOP_IQ_SHIFT_SHIFT,
                            BMJ_CDE_CH_ADC_LOOP_IQ_SHIFT_MASK));
    cfg.dc_en =
        1'(field(img[S_ADC_LOOP], BMJ_CDE_CH_ADC_LOOP_DC_EN_SHIFT, BMJ_CDE_CH_ADC_LOOP_DC_EN_MASK));
    cfg.gain_en = 1'(field(img[S_ADC_LOOP], BMJ_CDE_CH_ADC_LOOP_GAIN_EN_SHIFT,
                           BMJ_CDE_CH_ADC_LOOP_GAIN_EN_MASK));
    cfg.iq_en =
        1'(field(img[S_ADC_LOOP], BMJ_CDE_CH_ADC_LOOP_IQ_EN_SHIFT, BMJ_CDE_CH_ADC_LOOP_IQ_EN_MASK));
    cfg.gain_target = 16'(field(img[S_GAIN_TARGET], BMJ_CDE_CH_GAIN_TARGET_VALUE_SHIFT,
                                BMJ_CDE_CH_GAIN_TARGET_VALUE_MASK));
    cfg.fft_shift = 10'(field(img[S_FFT_SCALE], BMJ_CDE_CH_FFT_SCALE_FFT_SHIFT_SHIFT,
                              BMJ_CDE_CH_FFT_SCALE_FFT_SHIFT_MASK));
    cfg.ifft_shift = 10'(field(
        img[S_FFT_SCALE],
        BMJ_CDE_CH_FFT_SCALE_IFFT_SHIFT_SHIFT,
        BMJ_CDE_CH_FFT_SCALE_IFFT_SHIFT_MASK
    ));
    cfg.ted_window = 8'(
        field(img[S_TED_CTRL], BMJ_CDE_CH_TED_CTRL_WINDOW_SHIFT, BMJ_CDE_CH_TED_CTRL_WINDOW_MASK));
    cfg.ted_avg_log2 = 4'(field(img[S_TED_CTRL], BMJ_CDE_CH_TED_CTRL_AVG_LOG2_SHIFT,
                                BMJ_CDE_CH_TED_CTRL_AVG_LOG2_MASK));
    cfg.ted_kp_shift = 4'(field(img[S_TED_CTRL], BMJ_CDE_CH_TED_CTRL_KP_SHIFT_SHIFT,
                                BMJ_CDE_CH_TED_CTRL_KP_SHIFT_MASK));
    cfg.ted_ki_shift = 4'(field(img[S_TED_CTRL], BMJ_CDE_CH_TED_CTRL_KI_SHIFT_SHIFT,
                                BMJ_CDE_CH_TED_CTRL_KI_SHIFT_MASK));
    cfg.ted_ff_en =
        1'(field(img[S_TED_CTRL], BMJ_CDE_CH_TED_CTRL_FF_EN_SHIFT, BMJ_CDE_CH_TED_CTRL_FF_EN_MASK));
    cfg.ted_loop_en = 1'(field(img[S_TED_CTRL], BMJ_CDE_CH_TED_CTRL_LOOP_EN_SHIFT,
                               BMJ_CDE_CH_TED_CTRL_LOOP_EN_MASK));
    cfg.farrow_force_mu = MU_W'(field(
        img[S_FARROW_CTRL],
        BMJ_CDE_CH_FARROW_CTRL_FORCE_MU_SHIFT,
        BMJ_CDE_CH_FARROW_CTRL_FORCE_MU_MASK
    ));
    cfg.farrow_force_en = 1'(field(
        img[S_FARROW_CTRL],
        BMJ_CDE_CH_FARROW_CTRL_FORCE_EN_SHIFT,
        BMJ_CDE_CH_FARROW_CTRL_FORCE_EN_MASK
    ));
    cfg.mimo_force_mode = eq_mode_e'(field(
        img[S_MIMO_CTRL],
        BMJ_CDE_CH_MIMO_CTRL_FORCE_MODE_SHIFT,
        BMJ_CDE_CH_MIMO_CTRL_FORCE_MODE_MASK
    ));
    cfg.mimo_force_en = 1'(field(img[S_MIMO_CTRL], BMJ_CDE_CH_MIMO_CTRL_FORCE_EN_SHIFT,
                                 BMJ_CDE_CH_MIMO_CTRL_FORCE_EN_MASK));
    cfg.mimo_freeze = 1'(field(img[S_MIMO_CTRL], BMJ_CDE_CH_MIMO_CTRL_FREEZE_SHIFT,
                               BMJ_CDE_CH_MIMO_CTRL_FREEZE_MASK));
    cfg.mimo_mu_cma = 4'(field(img[S_MIMO_CTRL], BMJ_CDE_CH_MIMO_CTRL_MU_CMA_SHIFT,
                               BMJ_CDE_CH_MIMO_CTRL_MU_CMA_MASK));
    cfg.mimo_mu_rde = 4'(field(img[S_MIMO_CTRL], BMJ_CDE_CH_MIMO_CTRL_MU_RDE_SHIFT,
                               BMJ_CDE_CH_MIMO_CTRL_MU_RDE_MASK));
    cfg.mimo_mu_dd = 4'(
        field(img[S_MIMO_CTRL], BMJ_CDE_CH_MIMO_CTRL_MU_DD_SHIFT, BMJ_CDE_CH_MIMO_CTRL_MU_DD_MASK));
    cfg.mimo_cma_updates = 16'(field(
        img[S_MIMO_UPDATES],
        BMJ_CDE_CH_MIMO_UPDATES_CMA_UPDATES_SHIFT,
        BMJ_CDE_CH_MIMO_UPDATES_CMA_UPDATES_MASK
    ));
    cfg.mimo_rde_updates = 16'(field(
        img[S_MIMO_UPDATES],
        BMJ_CDE_CH_MIMO_UPDATES_RDE_UPDATES_SHIFT,
        BMJ_CDE_CH_MIMO_UPDATES_RDE_UPDATES_MASK
    ));
    cfg.foe_avg_log2 = 4'(field(img[S_FOE_CTRL], BMJ_CDE_CH_FOE_CTRL_AVG_LOG2_SHIFT,
                                BMJ_CDE_CH_FOE_CTRL_AVG_LOG2_MASK));
    cfg.foe_en =
        1'(field(img[S_FOE_CTRL], BMJ_CDE_CH_FOE_CTRL_EN_SHIFT, BMJ_CDE_CH_FOE_CTRL_EN_MASK));
    cfg.bps_half_window = 4'(field(img[S_BPS_CTRL], BMJ_CDE_CH_BPS_CTRL_HALF_WINDOW_SHIFT,
                                   BMJ_CDE_CH_BPS_CTRL_HALF_WINDOW_MASK));
    cfg.bps_slip_threshold = 8'(field(
        img[S_BPS_CTRL],
        BMJ_CDE_CH_BPS_CTRL_SLIP_THRESHOLD_SHIFT,
        BMJ_CDE_CH_BPS_CTRL_SLIP_THRESHOLD_MASK
    ));
    cfg.fec_scale = 16'(
        field(img[S_FEC_SCALE], BMJ_CDE_CH_FEC_SCALE_VALUE_SHIFT, BMJ_CDE_CH_FEC_SCALE_VALUE_MASK));
    cfg.cd_edge =
        10'(field(img[S_CD_BAND], BMJ_CDE_CH_CD_BAND_EDGE_SHIFT, BMJ_CDE_CH_CD_BAND_EDGE_MASK));
    cfg.dbp.en =
        1'(field(img[S_DBP_CTRL], BMJ_CDE_CH_DBP_CTRL_EN_SHIFT, BMJ_CDE_CH_DBP_CTRL_EN_MASK));
    cfg.dbp.xi = 18'(field(img[S_DBP_XI], BMJ_CDE_CH_DBP_XI_XI_SHIFT, BMJ_CDE_CH_DBP_XI_XI_MASK));
    cfg.dbp.taps[0] = 16
        '(field(img[S_DBP_TAP01], BMJ_CDE_CH_DBP_TAP01_TAP0_SHIFT, BMJ_CDE_CH_DBP_TAP01_TAP0_MASK));
    cfg.dbp.taps[1] = 16
        '(field(img[S_DBP_TAP01], BMJ_CDE_CH_DBP_TAP01_TAP1_SHIFT, BMJ_CDE_CH_DBP_TAP01_TAP1_MASK));
    cfg.dbp.taps[2] = 16
        '(field(img[S_DBP_TAP23], BMJ_CDE_CH_DBP_TAP23_TAP2_SHIFT, BMJ_CDE_CH_DBP_TAP23_TAP2_MASK));
    cfg.dbp.taps[3] = 16
        '(field(img[S_DBP_TAP23], BMJ_CDE_CH_DBP_TAP23_TAP3_SHIFT, BMJ_CDE_CH_DBP_TAP23_TAP3_MASK));
    cfg.dbp.taps[4] = 16
        '(field(img[S_DBP_TAP45], BMJ_CDE_CH_DBP_TAP45_TAP4_SHIFT, BMJ_CDE_CH_DBP_TAP45_TAP4_MASK));
    cfg.dbp.taps[5] = 16
        '(field(img[S_DBP_TAP45], BMJ_CDE_CH_DBP_TAP45_TAP5_SHIFT, BMJ_CDE_CH_DBP_TAP45_TAP5_MASK));
    cfg.dbp.taps[6] = 16
        '(field(img[S_DBP_TAP67], BMJ_CDE_CH_DBP_TAP67_TAP6_SHIFT, BMJ_CDE_CH_DBP_TAP67_TAP6_MASK));
    cfg.dbp.taps[7] = 16
        '(field(img[S_DBP_TAP67], BMJ_CDE_CH_DBP_TAP67_TAP7_SHIFT, BMJ_CDE_CH_DBP_TAP67_TAP7_MASK));
    cfg.dbp.taps[8] =
        16'(field(img[S_DBP_TAP8], BMJ_CDE_CH_DBP_TAP8_TAP8_SHIFT, BMJ_CDE_CH_DBP_TAP8_TAP8_MASK));
    cfg.foe_ring_select = 1'(field(img[S_FOE_CTRL], BMJ_CDE_CH_FOE_CTRL_RING_SELECT_SHIFT,
                                   BMJ_CDE_CH_FOE_CTRL_RING_SELECT_MASK));
    cfg.mimo_cma_radius = 16'(field(img[S_CMA_RADIUS], BMJ_CDE_CH_CMA_RADIUS_RADIUS_SHIFT,
                                    BMJ_CDE_CH_CMA_RADIUS_RADIUS_MASK));
    cfg.pilot.en =
        1'(field(img[S_PILOT_CTRL], BMJ_CDE_CH_PILOT_CTRL_EN_SHIFT, BMJ_CDE_CH_PILOT_CTRL_EN_MASK));
    cfg.pilot.spacing = 2'(field(img[S_PILOT_CTRL], BMJ_CDE_CH_PILOT_CTRL_SPACING_SHIFT,
                                 BMJ_CDE_CH_PILOT_CTRL_SPACING_MASK));
    cfg.pilot.dwell = 3'(field(img[S_PILOT_CTRL], BMJ_CDE_CH_PILOT_CTRL_DWELL_SHIFT,
                               BMJ_CDE_CH_PILOT_CTRL_DWELL_MASK));
    cfg.pilot.half_window = 3'(field(
        img[S_PILOT_CTRL],
        BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_SHIFT,
        BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_MASK
    ));
    cfg.pilot.threshold = 4'(field(
        img[S_PILOT_CTRL],
        BMJ_CDE_CH_PILOT_CTRL_THRESHOLD_SHIFT,
        BMJ_CDE_CH_PILOT_CTRL_THRESHOLD_MASK
    ));
    for (int r = 0; r < PILOT_SEQ_REGS; r++) begin
      cfg.pilot.seq_x[32*r+:32] = img[S_PILOT_SEQ_X0+r];
      cfg.pilot.seq_y[32*r+:32] = img[S_PILOT_SEQ_Y0+r];
    end
    return cfg;
  endfunction

  // PILOT_CTRL write: a SPACING of 3 is stored as 2, and HALF_WINDOW is
  // clamped to 128 / P - 1 for the SPACING that the write leaves
  function logic [31:0] pilot_ctrl_clamp(logic [31:0] word);
    logic [31:0] spacing;
    logic [31:0] half_window;
    logic [31:0] limit;
    spacing = field(word, BMJ_CDE_CH_PILOT_CTRL_SPACING_SHIFT, BMJ_CDE_CH_PILOT_CTRL_SPACING_MASK);
    if (spacing == PILOT_SPACING_CLAMPED) spacing = PILOT_SPACING_MAX;
    limit = (32'd128 >> (4 + spacing)) - 1;
    half_window = field(word, BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_SHIFT,
                        BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_MASK);
    if (half_window > limit) half_window = limit;
    word = word & ~(BMJ_CDE_CH_PILOT_CTRL_SPACING_MASK | BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_MASK);
    return word | (spacing << BMJ_CDE_CH_PILOT_CTRL_SPACING_SHIFT)
        | (half_window << BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_SHIFT);
  endfunction

  function void fail(tb_sample s, string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", s.cycle, message);
  endfunction

  function void expect_bit(tb_sample s, bit have, bit want, string what);
    checks++;
    if (have !== want) fail(s, $sformatf("%s is %0b, expected %0b", what, have, want));
  endfunction

  function void expect_word(tb_sample s, logic [31:0] have, logic [31:0] want, string what);
    checks++;
    if (have !== want) fail(s, $sformatf("%s is %08h, expected %08h", what, have, want));
  endfunction

  // ----------------------------------------------------------------------------
  // Decode of one transfer
  // ----------------------------------------------------------------------------
  function void decode(logic [11:0] addr, output kind_e kind, output logic [31:0] access,
                       output int channel, output int index);
    int page;
    page    = int'(addr[11:8]);
    kind    = K_NONE;
    access  = BMJ_CDE_ACCESS_RO;
    channel = -1;
    index   = 0;
    if (addr[1:0] != 2'b00) return;
    if (page == 0) begin
      kind   = global_kind[addr[7:2]];
      access = global_access[addr[7:2]];
    end else if (page <= NC) begin
      channel = page - 1;
      kind    = channel_kind[addr[7:2]];
      access  = channel_access[addr[7:2]];
      index   = channel_index[addr[7:2]];
    end
  endfunction

  function logic [31:0] read_value(kind_e kind, int c, int index, tb_sample s);
    ch_stat_t st;
    if (c >= 0) st = s.stat[c];
    case (kind)
      K_ID: return BMJ_CDE_ID_RESET;
      K_VERSION: return BMJ_CDE_VERSION_RESET;
      K_BUILD: return SMALL ? BMJ_CDE_BUILD_RESET_SMALL : BMJ_CDE_BUILD_RESET_LARGE;
      K_DISP_MAX: return SMALL ? BMJ_CDE_DISP_MAX_RESET_SMALL : BMJ_CDE_DISP_MAX_RESET_LARGE;
      K_LATENCY: return 32'(TB_LATENCY);
      K_IRQ_STATUS: return irq_status;
      K_IRQ_ENABLE: return irq_enable;
      K_SCRATCH: return scratch;
      K_IRQ2_STATUS: return irq2_status;
      K_IRQ2_ENABLE: return irq2_enable;
      K_CTRL: return 32'(soft_reset_bit[c]) << BMJ_CDE_CH_CTRL_SOFT_RESET_SHIFT;
      K_CMD: return '0;
      K_DISP: return sign_extend(disp_reg[c], DISP_W);
      K_SHADOW: begin
        if (index == S_DBP_XI) return sign_extend(shadow[c][index], xi_width());
        return shadow[c][index];
      end
      K_STATUS:
      return ((32'(st.bank_valid) << BMJ_CDE_CH_STATUS_BANK_VALID_SHIFT)
              | (32'(st.apply_busy) << BMJ_CDE_CH_STATUS_APPLY_BUSY_SHIFT)
              | (32'(pending_valid[c]) << BMJ_CDE_CH_STATUS_COMMIT_PENDING_SHIFT)
              | (32'(st.mimo_mode) << BMJ_CDE_CH_STATUS_MIMO_MODE_SHIFT));
      K_DISP_ACTIVE: return sign_extend(32'(st.disp_active), DISP_W);
      K_TED_TAU: return sign_extend(32'(st.ted_tau), 16);
      K_SYNTH: return 32'(st.synth_word);
      K_FOE_STEP: return sign_extend(32'(st.foe_step), 16);
      K_MIMO_COUNT: return 32'(st.mimo_updates) & BMJ_CDE_CH_MIMO_COUNT_VALUE_MASK;
      K_COUNTER: return snap[c][index][31:0];
      // A START_ERROR reported in the clock of the read already reads one
      K_EST_STATUS:
      return ((32'(st.est_busy) << BMJ_CDE_CH_EST_STATUS_BUSY_SHIFT)
              | (32'(est_error[c] || (s.evt[c].est_start_error && !s.in_reset[c]))
                 << BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT)
              | (32'(st.est_fft_ovf != 0) << BMJ_CDE_CH_EST_STATUS_FFT_OVF_SHIFT)
              | (32'(st.est_ifft_ovf != 0) << BMJ_CDE_CH_EST_STATUS_IFFT_OVF_SHIFT));
      K_EST_DISP: return sign_extend(32'(st.est_disp), DISP_W);
      K_EST_COST: return st.est_cost;
      K_EST_FREQ: return sign_extend(32'(st.est_freq), 16);
      K_EST_CYCLES: return st.est_cycles;
      K_EST_OVF:
      return ((32'(st.est_fft_ovf) << BMJ_CDE_CH_EST_OVF_FFT_SHIFT)
              | (32'(st.est_ifft_ovf) << BMJ_CDE_CH_EST_OVF_IFFT_SHIFT));
      K_PILOT_STATUS: return st.pilot;
      default: return '0;
    endcase
  endfunction

  // Error rules of the register map and of a channel in reset
  function bit error_of(kind_e kind, logic [31:0] access, int c, bit write, tb_sample s);
    if (kind == K_NONE) return 1'b1;
    if (write && access == BMJ_CDE_ACCESS_RO) return 1'b1;
    if (c >= 0 && s.in_reset[c]) begin
      if (access == BMJ_CDE_ACCESS_RO) return 1'b1;
      if (access == BMJ_CDE_ACCESS_W1C) return 1'b1;
      if (write && access == BMJ_CDE_ACCESS_WO) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ----------------------------------------------------------------------------
  // One clock
  // ----------------------------------------------------------------------------
  function void check_outputs(tb_sample s);
    for (int c = 0; c < NC; c++) begin
      ch_cfg_t want;
      want = cfg_of(c);
      checks++;
      if (s.cfg[c] !== want) begin
        fail(s, $sformatf("ch%0d cfg is %h, expected %h", c, s.cfg[c], want));
      end
      expect_word(s, 32'(s.disp[c]), 32'(disp_out[c]), $sformatf("ch%0d disp", c));
      expect_bit(s, s.apply[c], apply_out[c], $sformatf("ch%0d apply", c));
      expect_bit(s, s.reinit[c], reinit_out[c], $sformatf("ch%0d mimo_reinit", c));
      expect_bit(s, s.sweep[c], sweep_out[c], $sformatf("ch%0d sweep_start", c));
      expect_bit(s, s.soft_reset[c], soft_reset_bit[c], $sformatf("ch%0d soft_reset", c));
    end
    expect_bit(s, s.irq, (|(irq_status & irq_enable)) || (|(irq2_status & irq2_enable)), "irq");
  endfunction

  function void step(tb_sample s);
    kind_e             kind;
    logic  [     31:0] access;
    logic  [     31:0] want_data;
    logic  [     31:0] bytes;
    logic  [     31:0] irq_clear;
    logic  [     31:0] irq_set;
    logic  [     31:0] irq2_clear;
    logic  [     31:0] irq2_set;
    logic  [CMD_W-1:0] cmd        [NC];
    bit                est_clear  [NC];
    bit                hold;
    bit                want_error;
    int                c;
    int                index;

    if (!s.rst_n) begin
      reset();
      expect_bit(s, s.pready, 1'b0, "pready in reset");
      check_outputs(s);
      return;
    end
    check_outputs(s);

    irq_clear  = '0;
    irq2_clear = '0;
    foreach (cmd[i]) cmd[i] = '0;
    foreach (est_clear[i]) est_clear[i] = 1'b0;

    // Transfer
    if (s.psel && s.penable) begin
      decode(s.paddr, kind, access, c, index);
      hold = (kind == K_CMD) && s.pwrite && s.pstrb[0]
          && s.pwdata[BMJ_CDE_CH_CMD_COMMIT_SHIFT] && pending_valid[c]
          && !s.boundary[c] && !s.in_reset[c];
      expect_bit(s, s.pready, !hold, $sformatf("pready at %03h", s.paddr));
      if (hold) hold_clocks++;
      if (s.pready && !hold) begin
        completions++;
        want_error = error_of(kind, access, c, s.pwrite, s);
        if (want_error) error_responses++;
        expect_bit(s, s.pslverr, want_error, $sformatf(
                   "pslverr at %03h write %0b", s.paddr, s.pwrite));
        if (!s.pwrite && !want_error) begin
          want_data = read_value(kind, c, index, s);
          expect_word(s, s.prdata, want_data, $sformatf("prdata at %03h", s.paddr));
        end
        if (s.pwrite && !want_error) begin
          bytes = strobe_mask(s.pstrb);
          case (kind)
            K_IRQ_STATUS: irq_clear = s.pwdata & bytes;
            K_IRQ_ENABLE: irq_enable = ((irq_enable & ~bytes) | (s.pwdata & bytes)) & irq_mask;
            K_IRQ2_STATUS: irq2_clear = s.pwdata & bytes;
            K_IRQ2_ENABLE:
            irq2_enable = ((irq2_enable & ~bytes) | (s.pwdata & bytes)) & irq2_mask;
            K_SCRATCH:    scratch = (scratch & ~bytes) | (s.pwdata & bytes);
            K_CTRL: begin
              if (s.pstrb[0]) soft_reset_bit[c] = s.pwdata[BMJ_CDE_CH_CTRL_SOFT_RESET_SHIFT];
            end
            K_CMD: cmd[c] = CMD_W'(s.pwdata & bytes);
            K_EST_STATUS: begin
              est_clear[c] = s.pstrb[0] && s.pwdata[BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT];
            end
            K_DISP: begin
              disp_reg[c] = ((disp_reg[c] & ~bytes) | (s.pwdata & bytes))
                  & BMJ_CDE_CH_DISP_VALUE_MASK;
            end
            K_SHADOW: begin
              shadow[c][index] = ((shadow[c][index] & ~bytes) | (s.pwdata & bytes))
                  & shadow_wmask[index];
              if (index == S_PILOT_CTRL) shadow[c][index] = pilot_ctrl_clamp(shadow[c][index]);
            end
            default: ;
          endcase
        end
      end else begin
        expect_bit(s, s.pslverr, 1'b0, "pslverr while waiting");
      end
    end else begin
      expect_bit(s, s.pslverr, 1'b0, "pslverr outside an access");
    end

    // Channels
    irq_set  = '0;
    irq2_set = '0;
    for (int ch = 0; ch < NC; ch++) begin
      bit              commit;
      bit              snapshot;
      bit              clear;
      bit              go_live;
      longint unsigned increment[NUM_COUNTERS];
      ch_evt_t         evt;

      evt = s.evt[ch];
      commit = cmd[ch][BMJ_CDE_CH_CMD_COMMIT_SHIFT];
      snapshot = cmd[ch][BMJ_CDE_CH_CMD_SNAPSHOT_SHIFT];
      clear = cmd[ch][BMJ_CDE_CH_CMD_CLEAR_SHIFT];

      apply_out[ch] = cmd[ch][BMJ_CDE_CH_CMD_APPLY_SHIFT];
      reinit_out[ch] = cmd[ch][BMJ_CDE_CH_CMD_MIMO_REINIT_SHIFT];
      sweep_out[ch] = cmd[ch][BMJ_CDE_CH_CMD_SWEEP_START_SHIFT];
      if (sweep_out[ch]) sweep_starts++;

      // START_ERROR: a new error wins over a clear, errors in reset are ignored
      if (evt.est_start_error && !s.in_reset[ch]) begin
        if (est_clear[ch]) est_clear_meets_error++;
        est_error[ch] = 1'b1;
      end else if (est_clear[ch]) begin
        est_error[ch] = 1'b0;
      end
      if (apply_out[ch]) begin
        int value;
        value = int'(signed'(sign_extend(disp_reg[ch], DISP_W)));
        if (value > DISP_MAX) value = DISP_MAX;
        if (value < -DISP_MAX) value = -DISP_MAX;
        disp_out[ch] = value;
      end

      // Pending set goes live at the boundary or as the channel enters reset
      go_live = pending_valid[ch] && (s.boundary[ch] || s.in_reset[ch]);
      if (go_live && s.in_reset[ch]) live_at_reset++;
      else if (go_live) live_at_boundary++;
      if (commit) commits++;
      if (snapshot && (evt != '0)) snapshot_meets_event++;
      if (go_live) active[ch] = pending[ch];
      if (commit) begin
        pending[ch] = shadow[ch];
        pending_valid[ch] = 1'b1;
      end else if (go_live) begin
        pending_valid[ch] = 1'b0;
      end

      increment[C_BANK_SWAPS] = longint'(evt.bank_swap);
      increment[C_FFT_OVF] = longint'(evt.fft_ovf);
      increment[C_IFFT_OVF] = longint'(evt.ifft_ovf);
      increment[C_FARROW_CLAMPS] = longint'(evt.farrow_clamp);
      increment[C_WORDS_INVALID] = longint'(evt.word_invalid);
      increment[C_CYCLE_SLIPS] = longint'(evt.slips);
      increment[C_FEC_SATS] = longint'(evt.fec_sats);
      increment[C_DBP_SATS] = longint'(evt.dbp_sat);
      increment[C_PILOT_ERRORS] = longint'(evt.pilot_errors);
      increment[C_LOCK_LOSSES] = longint'(evt.pilot_losses);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (s.in_reset[ch]) begin
          count[ch][i] = 0;
          snap[ch][i]  = 0;
        end else begin
          if (snapshot) snap[ch][i] = count[ch][i];
          if (clear) count[ch][i] = 0;
          count[ch][i] = count[ch][i] + increment[i];
          if (count[ch][i] > COUNT_MAX) count[ch][i] = COUNT_MAX;
        end
      end

      if (!s.in_reset[ch]) begin
        if (evt.bank_swap) irq_set[irq_bit(ch, BMJ_CDE_IRQ_EVT_BANK_SWAP)] = 1'b1;
        if (evt.fft_ovf) irq_set[irq_bit(ch, BMJ_CDE_IRQ_EVT_FFT_OVF)] = 1'b1;
        if (evt.ifft_ovf) irq_set[irq_bit(ch, BMJ_CDE_IRQ_EVT_IFFT_OVF)] = 1'b1;
        if (evt.farrow_clamp) irq_set[irq_bit(ch, BMJ_CDE_IRQ_EVT_FARROW_CLAMP)] = 1'b1;
        if (evt.slips != 0) irq_set[irq_bit(ch, BMJ_CDE_IRQ_EVT_CYCLE_SLIP)] = 1'b1;
        if (evt.fec_sats != 0) irq_set[irq_bit(ch, BMJ_CDE_IRQ_EVT_FEC_SAT)] = 1'b1;
        if (evt.word_invalid) irq_set[irq_bit(ch, BMJ_CDE_IRQ_EVT_WORD_INVALID)] = 1'b1;
        if (evt.est_done) irq_set[irq_bit(ch, BMJ_CDE_IRQ_EVT_SWEEP_DONE)] = 1'b1;
        if (evt.dbp_sat) irq2_set[irq_bit(ch, BMJ_CDE_IRQ2_EVT_DBP_SAT)] = 1'b1;
        if (evt.pilot_lock) irq2_set[irq_bit(ch, IRQ2_EVT_PILOT_LOCK)] = 1'b1;
        if (evt.pilot_losses != 0) irq2_set[irq_bit(ch, IRQ2_EVT_PILOT_LOSS)] = 1'b1;
      end
    end
    if ((irq_clear & irq_set & irq_mask) != 0) clear_meets_event++;
    if ((irq2_clear & irq2_set & irq2_mask) != 0) clear2_meets_event++;
    irq_status  = ((irq_status & ~irq_clear) | irq_set) & irq_mask;
    irq2_status = ((irq2_status & ~irq2_clear) | irq2_set) & irq2_mask;
  endfunction

  // Bulk advance of counters over clocks with a constant event and no transfer
  function void add_events(int c, ch_evt_t evt, longint clocks);
    longint unsigned increment[NUM_COUNTERS];
    increment[C_BANK_SWAPS] = longint'(evt.bank_swap);
    increment[C_FFT_OVF] = longint'(evt.fft_ovf);
    increment[C_IFFT_OVF] = longint'(evt.ifft_ovf);
    increment[C_FARROW_CLAMPS] = longint'(evt.farrow_clamp);
    increment[C_WORDS_INVALID] = longint'(evt.word_invalid);
    increment[C_CYCLE_SLIPS] = longint'(evt.slips);
    increment[C_FEC_SATS] = longint'(evt.fec_sats);
    increment[C_DBP_SATS] = longint'(evt.dbp_sat);
    increment[C_PILOT_ERRORS] = longint'(evt.pilot_errors);
    increment[C_LOCK_LOSSES] = longint'(evt.pilot_losses);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count[c][i] = count[c][i] + increment[i] * longint'(clocks);
      if (count[c][i] > COUNT_MAX) count[c][i] = COUNT_MAX;
    end
  endfunction
endclass
