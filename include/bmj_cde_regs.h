// ============================================================================
// bmj_cde_regs.h
// Bermejo-CDE register map for software
// ============================================================================

#ifndef BMJ_CDE_REGS_H
#define BMJ_CDE_REGS_H

// ----------------------------------------------------------------------------
// Pages
// ----------------------------------------------------------------------------
#define BMJ_CDE_GLOBAL_BASE                   0x000u
#define BMJ_CDE_CH_STRIDE                     0x100u
#define BMJ_CDE_CH_BASE(c)                    (BMJ_CDE_CH_STRIDE * ((c) + 1u))

// Access types
#define BMJ_CDE_ACCESS_RW                     0u
#define BMJ_CDE_ACCESS_RO                     1u
#define BMJ_CDE_ACCESS_WO                     2u
#define BMJ_CDE_ACCESS_W1C                    3u

// ----------------------------------------------------------------------------
// Global page
// ----------------------------------------------------------------------------
#define BMJ_CDE_ID_OFFSET                     0x000u
#define BMJ_CDE_ID_ACCESS                     BMJ_CDE_ACCESS_RO
#define BMJ_CDE_ID_RESET                      0x424D4A43u

#define BMJ_CDE_VERSION_OFFSET                0x004u
#define BMJ_CDE_VERSION_ACCESS                BMJ_CDE_ACCESS_RO
#define BMJ_CDE_VERSION_RESET                 0x00010002u
#define BMJ_CDE_VERSION_MINOR_SHIFT           0u
#define BMJ_CDE_VERSION_MINOR_MASK            0x0000FFFFu
#define BMJ_CDE_VERSION_MAJOR_SHIFT           16u
#define BMJ_CDE_VERSION_MAJOR_MASK            0xFFFF0000u

#define BMJ_CDE_BUILD_OFFSET                  0x008u
#define BMJ_CDE_BUILD_ACCESS                  BMJ_CDE_ACCESS_RO
#define BMJ_CDE_BUILD_RESET_LARGE             0x00000A04u
#define BMJ_CDE_BUILD_RESET_SMALL             0x00000802u
#define BMJ_CDE_BUILD_NUM_CHANNELS_SHIFT      0u
#define BMJ_CDE_BUILD_NUM_CHANNELS_MASK       0x0000000Fu
#define BMJ_CDE_BUILD_LOG2_FFT_POINTS_SHIFT   8u
#define BMJ_CDE_BUILD_LOG2_FFT_POINTS_MASK    0x00000F00u

#define BMJ_CDE_DISP_MAX_OFFSET               0x00Cu
#define BMJ_CDE_DISP_MAX_ACCESS               BMJ_CDE_ACCESS_RO
#define BMJ_CDE_DISP_MAX_RESET_LARGE          0x0000C350u
#define BMJ_CDE_DISP_MAX_RESET_SMALL          0x00002EE0u

// Value depends on the build's achieved latency
#define BMJ_CDE_LATENCY_OFFSET                0x010u
#define BMJ_CDE_LATENCY_ACCESS                BMJ_CDE_ACCESS_RO

#define BMJ_CDE_IRQ_STATUS_OFFSET             0x014u
#define BMJ_CDE_IRQ_STATUS_ACCESS             BMJ_CDE_ACCESS_W1C
#define BMJ_CDE_IRQ_STATUS_RESET              0x00000000u

#define BMJ_CDE_IRQ_ENABLE_OFFSET             0x018u
#define BMJ_CDE_IRQ_ENABLE_ACCESS             BMJ_CDE_ACCESS_RW
#define BMJ_CDE_IRQ_ENABLE_RESET              0x00000000u

#define BMJ_CDE_SCRATCH_OFFSET                0x01Cu
#define BMJ_CDE_SCRATCH_ACCESS                BMJ_CDE_ACCESS_RW
#define BMJ_CDE_SCRATCH_RESET                 0x00000000u

// Second interrupt pair, same bit layout
#define BMJ_CDE_IRQ2_STATUS_OFFSET            0x020u
#define BMJ_CDE_IRQ2_STATUS_ACCESS            BMJ_CDE_ACCESS_W1C
#define BMJ_CDE_IRQ2_STATUS_RESET             0x00000000u

#define BMJ_CDE_IRQ2_ENABLE_OFFSET            0x024u
#define BMJ_CDE_IRQ2_ENABLE_ACCESS            BMJ_CDE_ACCESS_RW
#define BMJ_CDE_IRQ2_ENABLE_RESET             0x00000000u

// Interrupt bits, event e of channel c
#define BMJ_CDE_IRQ_CH_STRIDE                 8u
#define BMJ_CDE_IRQ_BIT(c, e)                 (BMJ_CDE_IRQ_CH_STRIDE * (c) + (e))
#define BMJ_CDE_IRQ_EVT_BANK_SWAP             0u
#define BMJ_CDE_IRQ_EVT_FFT_OVF               1u
#define BMJ_CDE_IRQ_EVT_IFFT_OVF              2u
#define BMJ_CDE_IRQ_EVT_FARROW_CLAMP          3u
#define BMJ_CDE_IRQ_EVT_CYCLE_SLIP            4u
#define BMJ_CDE_IRQ_EVT_FEC_SAT               5u
#define BMJ_CDE_IRQ_EVT_WORD_INVALID          6u
#define BMJ_CDE_IRQ_EVT_SWEEP_DONE            7u

// Events of the second pair, at BMJ_CDE_IRQ_BIT(c, e)
#define BMJ_CDE_IRQ2_EVT_DBP_SAT              0u
#define BMJ_CDE_IRQ2_EVT_PILOT_LOCK           1u
#define BMJ_CDE_IRQ2_EVT_PILOT_LOSS           2u

// ----------------------------------------------------------------------------
// Channel page, offsets from BMJ_CDE_CH_BASE(c)
// ----------------------------------------------------------------------------
#define BMJ_CDE_CH_CTRL_OFFSET                0x00u
#define BMJ_CDE_CH_CTRL_ACCESS                BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_CTRL_RESET                 0x00000000u
#define BMJ_CDE_CH_CTRL_SOFT_RESET_SHIFT      0u
#define BMJ_CDE_CH_CTRL_SOFT_RESET_MASK       0x00000001u

#define BMJ_CDE_CH_CMD_OFFSET                 0x04u
#define BMJ_CDE_CH_CMD_ACCESS                 BMJ_CDE_ACCESS_WO
#define BMJ_CDE_CH_CMD_RESET                  0x00000000u
#define BMJ_CDE_CH_CMD_APPLY_SHIFT            0u
#define BMJ_CDE_CH_CMD_APPLY_MASK             0x00000001u
#define BMJ_CDE_CH_CMD_COMMIT_SHIFT           1u
#define BMJ_CDE_CH_CMD_COMMIT_MASK            0x00000002u
#define BMJ_CDE_CH_CMD_SNAPSHOT_SHIFT         2u
#define BMJ_CDE_CH_CMD_SNAPSHOT_MASK          0x00000004u
#define BMJ_CDE_CH_CMD_CLEAR_SHIFT            3u
#define BMJ_CDE_CH_CMD_CLEAR_MASK             0x00000008u
#define BMJ_CDE_CH_CMD_MIMO_REINIT_SHIFT      4u
#define BMJ_CDE_CH_CMD_MIMO_REINIT_MASK       0x00000010u
#define BMJ_CDE_CH_CMD_SWEEP_START_SHIFT      5u
#define BMJ_CDE_CH_CMD_SWEEP_START_MASK       0x00000020u

// Signed, reads sign-extended
#define BMJ_CDE_CH_DISP_OFFSET                0x08u
#define BMJ_CDE_CH_DISP_ACCESS                BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DISP_RESET                 0x00000000u
#define BMJ_CDE_CH_DISP_VALUE_SHIFT           0u
#define BMJ_CDE_CH_DISP_VALUE_MASK            0x0003FFFFu

#define BMJ_CDE_CH_MODE_OFFSET                0x0Cu
#define BMJ_CDE_CH_MODE_ACCESS                BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_MODE_RESET                 0x00000000u
#define BMJ_CDE_CH_MODE_MODULATION_SHIFT      0u
#define BMJ_CDE_CH_MODE_MODULATION_MASK       0x00000001u
#define BMJ_CDE_CH_MODE_MODULATION_QPSK       0u
#define BMJ_CDE_CH_MODE_MODULATION_16QAM      1u

#define BMJ_CDE_CH_DESKEW_OFFSET              0x10u
#define BMJ_CDE_CH_DESKEW_ACCESS              BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DESKEW_RESET               0x00000000u
#define BMJ_CDE_CH_DESKEW_XI_SHIFT            0u
#define BMJ_CDE_CH_DESKEW_XI_MASK             0x0000007Fu
#define BMJ_CDE_CH_DESKEW_XQ_SHIFT            8u
#define BMJ_CDE_CH_DESKEW_XQ_MASK             0x00007F00u
#define BMJ_CDE_CH_DESKEW_YI_SHIFT            16u
#define BMJ_CDE_CH_DESKEW_YI_MASK             0x007F0000u
#define BMJ_CDE_CH_DESKEW_YQ_SHIFT            24u
#define BMJ_CDE_CH_DESKEW_YQ_MASK             0x7F000000u

#define BMJ_CDE_CH_ADC_LOOP_OFFSET            0x14u
#define BMJ_CDE_CH_ADC_LOOP_ACCESS            BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_ADC_LOOP_RESET             0x00070AAAu
#define BMJ_CDE_CH_ADC_LOOP_DC_SHIFT_SHIFT    0u
#define BMJ_CDE_CH_ADC_LOOP_DC_SHIFT_MASK     0x0000000Fu
#define BMJ_CDE_CH_ADC_LOOP_GAIN_SHIFT_SHIFT  4u
#define BMJ_CDE_CH_ADC_LOOP_GAIN_SHIFT_MASK   0x000000F0u
#define BMJ_CDE_CH_ADC_LOOP_IQ_SHIFT_SHIFT    8u
#define BMJ_CDE_CH_ADC_LOOP_IQ_SHIFT_MASK     0x00000F00u
#define BMJ_CDE_CH_ADC_LOOP_DC_EN_SHIFT       16u
#define BMJ_CDE_CH_ADC_LOOP_DC_EN_MASK        0x00010000u
#define BMJ_CDE_CH_ADC_LOOP_GAIN_EN_SHIFT     17u
#define BMJ_CDE_CH_ADC_LOOP_GAIN_EN_MASK      0x00020000u
#define BMJ_CDE_CH_ADC_LOOP_IQ_EN_SHIFT       18u
#define BMJ_CDE_CH_ADC_LOOP_IQ_EN_MASK        0x00040000u

#define BMJ_CDE_CH_GAIN_TARGET_OFFSET         0x18u
#define BMJ_CDE_CH_GAIN_TARGET_ACCESS         BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_GAIN_TARGET_RESET          0x00000800u
#define BMJ_CDE_CH_GAIN_TARGET_VALUE_SHIFT    0u
#define BMJ_CDE_CH_GAIN_TARGET_VALUE_MASK     0x0000FFFFu

#define BMJ_CDE_CH_FFT_SCALE_OFFSET           0x1Cu
#define BMJ_CDE_CH_FFT_SCALE_ACCESS           BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_FFT_SCALE_RESET_LARGE      0x02AA0155u
#define BMJ_CDE_CH_FFT_SCALE_RESET_SMALL      0x00AA0055u
#define BMJ_CDE_CH_FFT_SCALE_FFT_SHIFT_SHIFT  0u
#define BMJ_CDE_CH_FFT_SCALE_FFT_SHIFT_MASK   0x000003FFu
#define BMJ_CDE_CH_FFT_SCALE_IFFT_SHIFT_SHIFT 16u
#define BMJ_CDE_CH_FFT_SCALE_IFFT_SHIFT_MASK  0x03FF0000u

#define BMJ_CDE_CH_TED_CTRL_OFFSET            0x20u
#define BMJ_CDE_CH_TED_CTRL_ACCESS            BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_TED_CTRL_RESET             0x030A4410u
#define BMJ_CDE_CH_TED_CTRL_WINDOW_SHIFT      0u
#define BMJ_CDE_CH_TED_CTRL_WINDOW_MASK       0x000000FFu
#define BMJ_CDE_CH_TED_CTRL_AVG_LOG2_SHIFT    8u
#define BMJ_CDE_CH_TED_CTRL_AVG_LOG2_MASK     0x00000F00u
#define BMJ_CDE_CH_TED_CTRL_KP_SHIFT_SHIFT    12u
#define BMJ_CDE_CH_TED_CTRL_KP_SHIFT_MASK     0x0000F000u
#define BMJ_CDE_CH_TED_CTRL_KI_SHIFT_SHIFT    16u
#define BMJ_CDE_CH_TED_CTRL_KI_SHIFT_MASK     0x000F0000u
#define BMJ_CDE_CH_TED_CTRL_FF_EN_SHIFT       24u
#define BMJ_CDE_CH_TED_CTRL_FF_EN_MASK        0x01000000u
#define BMJ_CDE_CH_TED_CTRL_LOOP_EN_SHIFT     25u
#define BMJ_CDE_CH_TED_CTRL_LOOP_EN_MASK      0x02000000u

#define BMJ_CDE_CH_FARROW_CTRL_OFFSET         0x24u
#define BMJ_CDE_CH_FARROW_CTRL_ACCESS         BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_FARROW_CTRL_RESET          0x00000000u
#define BMJ_CDE_CH_FARROW_CTRL_FORCE_MU_SHIFT 0u
#define BMJ_CDE_CH_FARROW_CTRL_FORCE_MU_MASK  0x00000FFFu
#define BMJ_CDE_CH_FARROW_CTRL_FORCE_EN_SHIFT 16u
#define BMJ_CDE_CH_FARROW_CTRL_FORCE_EN_MASK  0x00010000u

#define BMJ_CDE_CH_MIMO_CTRL_OFFSET           0x28u
#define BMJ_CDE_CH_MIMO_CTRL_ACCESS           BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_MIMO_CTRL_RESET            0x000AAA00u
#define BMJ_CDE_CH_MIMO_CTRL_FORCE_MODE_SHIFT 0u
#define BMJ_CDE_CH_MIMO_CTRL_FORCE_MODE_MASK  0x00000003u
#define BMJ_CDE_CH_MIMO_CTRL_FORCE_EN_SHIFT   4u
#define BMJ_CDE_CH_MIMO_CTRL_FORCE_EN_MASK    0x00000010u
#define BMJ_CDE_CH_MIMO_CTRL_FREEZE_SHIFT     5u
#define BMJ_CDE_CH_MIMO_CTRL_FREEZE_MASK      0x00000020u
#define BMJ_CDE_CH_MIMO_CTRL_MU_CMA_SHIFT     8u
#define BMJ_CDE_CH_MIMO_CTRL_MU_CMA_MASK      0x00000F00u
#define BMJ_CDE_CH_MIMO_CTRL_MU_RDE_SHIFT     12u
#define BMJ_CDE_CH_MIMO_CTRL_MU_RDE_MASK      0x0000F000u
#define BMJ_CDE_CH_MIMO_CTRL_MU_DD_SHIFT      16u
#define BMJ_CDE_CH_MIMO_CTRL_MU_DD_MASK       0x000F0000u

#define BMJ_CDE_CH_MIMO_UPDATES_OFFSET        0x2Cu
#define BMJ_CDE_CH_MIMO_UPDATES_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_MIMO_UPDATES_RESET         0x01000100u
#define BMJ_CDE_CH_MIMO_UPDATES_CMA_UPDATES_SHIFT 0u
#define BMJ_CDE_CH_MIMO_UPDATES_CMA_UPDATES_MASK  0x0000FFFFu
#define BMJ_CDE_CH_MIMO_UPDATES_RDE_UPDATES_SHIFT 16u
#define BMJ_CDE_CH_MIMO_UPDATES_RDE_UPDATES_MASK  0xFFFF0000u

#define BMJ_CDE_CH_FOE_CTRL_OFFSET            0x30u
#define BMJ_CDE_CH_FOE_CTRL_ACCESS            BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_FOE_CTRL_RESET             0x00000106u
#define BMJ_CDE_CH_FOE_CTRL_AVG_LOG2_SHIFT    0u
#define BMJ_CDE_CH_FOE_CTRL_AVG_LOG2_MASK     0x0000000Fu
#define BMJ_CDE_CH_FOE_CTRL_EN_SHIFT          8u
#define BMJ_CDE_CH_FOE_CTRL_EN_MASK           0x00000100u
#define BMJ_CDE_CH_FOE_CTRL_RING_SELECT_SHIFT 12u
#define BMJ_CDE_CH_FOE_CTRL_RING_SELECT_MASK  0x00001000u

#define BMJ_CDE_CH_BPS_CTRL_OFFSET            0x34u
#define BMJ_CDE_CH_BPS_CTRL_ACCESS            BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_BPS_CTRL_RESET             0x00001C07u
#define BMJ_CDE_CH_BPS_CTRL_HALF_WINDOW_SHIFT 0u
#define BMJ_CDE_CH_BPS_CTRL_HALF_WINDOW_MASK  0x0000000Fu
#define BMJ_CDE_CH_BPS_CTRL_SLIP_THRESHOLD_SHIFT 8u
#define BMJ_CDE_CH_BPS_CTRL_SLIP_THRESHOLD_MASK  0x0000FF00u

#define BMJ_CDE_CH_FEC_SCALE_OFFSET           0x38u
#define BMJ_CDE_CH_FEC_SCALE_ACCESS           BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_FEC_SCALE_RESET            0x00000060u
#define BMJ_CDE_CH_FEC_SCALE_VALUE_SHIFT      0u
#define BMJ_CDE_CH_FEC_SCALE_VALUE_MASK       0x0000FFFFu

#define BMJ_CDE_CH_CD_BAND_OFFSET             0x3Cu
#define BMJ_CDE_CH_CD_BAND_ACCESS             BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_CD_BAND_RESET              0x00000134u
#define BMJ_CDE_CH_CD_BAND_EDGE_SHIFT         0u
#define BMJ_CDE_CH_CD_BAND_EDGE_MASK          0x000003FFu

#define BMJ_CDE_CH_STATUS_OFFSET              0x40u
#define BMJ_CDE_CH_STATUS_ACCESS              BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_STATUS_RESET               0x00000000u
#define BMJ_CDE_CH_STATUS_BANK_VALID_SHIFT    0u
#define BMJ_CDE_CH_STATUS_BANK_VALID_MASK     0x00000001u
#define BMJ_CDE_CH_STATUS_APPLY_BUSY_SHIFT    1u
#define BMJ_CDE_CH_STATUS_APPLY_BUSY_MASK     0x00000002u
#define BMJ_CDE_CH_STATUS_COMMIT_PENDING_SHIFT 2u
#define BMJ_CDE_CH_STATUS_COMMIT_PENDING_MASK  0x00000004u
#define BMJ_CDE_CH_STATUS_MIMO_MODE_SHIFT     4u
#define BMJ_CDE_CH_STATUS_MIMO_MODE_MASK      0x00000030u

// Signed, sign-extended
#define BMJ_CDE_CH_DISP_ACTIVE_OFFSET         0x44u
#define BMJ_CDE_CH_DISP_ACTIVE_ACCESS         BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_DISP_ACTIVE_RESET          0x00000000u

// Signed 16 bits, sign-extended
#define BMJ_CDE_CH_TED_TAU_OFFSET             0x48u
#define BMJ_CDE_CH_TED_TAU_ACCESS             BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_TED_TAU_RESET              0x00000000u

#define BMJ_CDE_CH_SYNTH_OFFSET               0x4Cu
#define BMJ_CDE_CH_SYNTH_ACCESS               BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_SYNTH_RESET                0x00008000u

// Signed 16 bits, sign-extended
#define BMJ_CDE_CH_FOE_STEP_OFFSET            0x50u
#define BMJ_CDE_CH_FOE_STEP_ACCESS            BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_FOE_STEP_RESET             0x00000000u

#define BMJ_CDE_CH_MIMO_COUNT_OFFSET          0x54u
#define BMJ_CDE_CH_MIMO_COUNT_ACCESS          BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_MIMO_COUNT_RESET           0x00000000u
#define BMJ_CDE_CH_MIMO_COUNT_VALUE_SHIFT     0u
#define BMJ_CDE_CH_MIMO_COUNT_VALUE_MASK      0x0000FFFFu

// Statistics snapshots, 32 bits, saturating
#define BMJ_CDE_CH_BANK_SWAPS_OFFSET          0x60u
#define BMJ_CDE_CH_BANK_SWAPS_ACCESS          BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_BANK_SWAPS_RESET           0x00000000u

#define BMJ_CDE_CH_FFT_OVF_OFFSET             0x64u
#define BMJ_CDE_CH_FFT_OVF_ACCESS             BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_FFT_OVF_RESET              0x00000000u

#define BMJ_CDE_CH_IFFT_OVF_OFFSET            0x68u
#define BMJ_CDE_CH_IFFT_OVF_ACCESS            BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_IFFT_OVF_RESET             0x00000000u

#define BMJ_CDE_CH_FARROW_CLAMPS_OFFSET       0x6Cu
#define BMJ_CDE_CH_FARROW_CLAMPS_ACCESS       BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_FARROW_CLAMPS_RESET        0x00000000u

#define BMJ_CDE_CH_WORDS_INVALID_OFFSET       0x70u
#define BMJ_CDE_CH_WORDS_INVALID_ACCESS       BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_WORDS_INVALID_RESET        0x00000000u

#define BMJ_CDE_CH_CYCLE_SLIPS_OFFSET         0x74u
#define BMJ_CDE_CH_CYCLE_SLIPS_ACCESS         BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_CYCLE_SLIPS_RESET          0x00000000u

#define BMJ_CDE_CH_FEC_SATS_OFFSET            0x78u
#define BMJ_CDE_CH_FEC_SATS_ACCESS            BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_FEC_SATS_RESET             0x00000000u

#define BMJ_CDE_CH_DBP_SATS_OFFSET            0x7Cu
#define BMJ_CDE_CH_DBP_SATS_ACCESS            BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_DBP_SATS_RESET             0x00000000u

// ----------------------------------------------------------------------------
// Dispersion estimator
// ----------------------------------------------------------------------------
// START_ERROR is cleared by writing one, the other bits are read only
#define BMJ_CDE_CH_EST_STATUS_OFFSET          0x80u
#define BMJ_CDE_CH_EST_STATUS_ACCESS          BMJ_CDE_ACCESS_W1C
#define BMJ_CDE_CH_EST_STATUS_RESET           0x00000000u
#define BMJ_CDE_CH_EST_STATUS_BUSY_SHIFT      0u
#define BMJ_CDE_CH_EST_STATUS_BUSY_MASK       0x00000001u
#define BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT 1u
#define BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK  0x00000002u
#define BMJ_CDE_CH_EST_STATUS_FFT_OVF_SHIFT   2u
#define BMJ_CDE_CH_EST_STATUS_FFT_OVF_MASK    0x00000004u
#define BMJ_CDE_CH_EST_STATUS_IFFT_OVF_SHIFT  3u
#define BMJ_CDE_CH_EST_STATUS_IFFT_OVF_MASK   0x00000008u

// Signed ps/nm, sign-extended
#define BMJ_CDE_CH_EST_DISP_OFFSET            0x84u
#define BMJ_CDE_CH_EST_DISP_ACCESS            BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_EST_DISP_RESET             0x00000000u

#define BMJ_CDE_CH_EST_COST_OFFSET            0x88u
#define BMJ_CDE_CH_EST_COST_ACCESS            BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_EST_COST_RESET             0x00000000u

// Signed 16 bits, turns of the sample rate times 2^16, sign-extended
#define BMJ_CDE_CH_EST_FREQ_OFFSET            0x8Cu
#define BMJ_CDE_CH_EST_FREQ_ACCESS            BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_EST_FREQ_RESET             0x00000000u

#define BMJ_CDE_CH_EST_CYCLES_OFFSET          0x90u
#define BMJ_CDE_CH_EST_CYCLES_ACCESS          BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_EST_CYCLES_RESET           0x00000000u

// Saturated transform blocks of the last sweep
#define BMJ_CDE_CH_EST_OVF_OFFSET             0x94u
#define BMJ_CDE_CH_EST_OVF_ACCESS             BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_EST_OVF_RESET              0x00000000u
#define BMJ_CDE_CH_EST_OVF_FFT_SHIFT          0u
#define BMJ_CDE_CH_EST_OVF_FFT_MASK           0x0000FFFFu
#define BMJ_CDE_CH_EST_OVF_IFFT_SHIFT         16u
#define BMJ_CDE_CH_EST_OVF_IFFT_MASK          0xFFFF0000u

// ----------------------------------------------------------------------------
// Backpropagation, shadows taken by COMMIT
// ----------------------------------------------------------------------------
#define BMJ_CDE_CH_DBP_CTRL_OFFSET            0x98u
#define BMJ_CDE_CH_DBP_CTRL_ACCESS            BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DBP_CTRL_RESET             0x00000000u
#define BMJ_CDE_CH_DBP_CTRL_EN_SHIFT          0u
#define BMJ_CDE_CH_DBP_CTRL_EN_MASK           0x00000001u

// Signed, turns per squared code times 2^38, reads sign-extended
#define BMJ_CDE_CH_DBP_XI_OFFSET              0x9Cu
#define BMJ_CDE_CH_DBP_XI_ACCESS              BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DBP_XI_RESET               0x00000000u
#define BMJ_CDE_CH_DBP_XI_XI_SHIFT            0u
#define BMJ_CDE_CH_DBP_XI_XI_MASK             0x0003FFFFu

// Filter taps h[k] = h[-k], signed, times 2^14
#define BMJ_CDE_CH_DBP_TAP01_OFFSET           0xA0u
#define BMJ_CDE_CH_DBP_TAP01_ACCESS           BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DBP_TAP01_RESET            0x00004000u
#define BMJ_CDE_CH_DBP_TAP01_TAP0_SHIFT       0u
#define BMJ_CDE_CH_DBP_TAP01_TAP0_MASK        0x0000FFFFu
#define BMJ_CDE_CH_DBP_TAP01_TAP1_SHIFT       16u
#define BMJ_CDE_CH_DBP_TAP01_TAP1_MASK        0xFFFF0000u

#define BMJ_CDE_CH_DBP_TAP23_OFFSET           0xA4u
#define BMJ_CDE_CH_DBP_TAP23_ACCESS           BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DBP_TAP23_RESET            0x00000000u
#define BMJ_CDE_CH_DBP_TAP23_TAP2_SHIFT       0u
#define BMJ_CDE_CH_DBP_TAP23_TAP2_MASK        0x0000FFFFu
#define BMJ_CDE_CH_DBP_TAP23_TAP3_SHIFT       16u
#define BMJ_CDE_CH_DBP_TAP23_TAP3_MASK        0xFFFF0000u

#define BMJ_CDE_CH_DBP_TAP45_OFFSET           0xA8u
#define BMJ_CDE_CH_DBP_TAP45_ACCESS           BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DBP_TAP45_RESET            0x00000000u
#define BMJ_CDE_CH_DBP_TAP45_TAP4_SHIFT       0u
#define BMJ_CDE_CH_DBP_TAP45_TAP4_MASK        0x0000FFFFu
#define BMJ_CDE_CH_DBP_TAP45_TAP5_SHIFT       16u
#define BMJ_CDE_CH_DBP_TAP45_TAP5_MASK        0xFFFF0000u

#define BMJ_CDE_CH_DBP_TAP67_OFFSET           0xACu
#define BMJ_CDE_CH_DBP_TAP67_ACCESS           BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DBP_TAP67_RESET            0x00000000u
#define BMJ_CDE_CH_DBP_TAP67_TAP6_SHIFT       0u
#define BMJ_CDE_CH_DBP_TAP67_TAP6_MASK        0x0000FFFFu
#define BMJ_CDE_CH_DBP_TAP67_TAP7_SHIFT       16u
#define BMJ_CDE_CH_DBP_TAP67_TAP7_MASK        0xFFFF0000u

#define BMJ_CDE_CH_DBP_TAP8_OFFSET            0xB0u
#define BMJ_CDE_CH_DBP_TAP8_ACCESS            BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_DBP_TAP8_RESET             0x00000000u
#define BMJ_CDE_CH_DBP_TAP8_TAP8_SHIFT        0u
#define BMJ_CDE_CH_DBP_TAP8_TAP8_MASK         0x0000FFFFu

// ----------------------------------------------------------------------------
// Pilot-aided carrier recovery
// ----------------------------------------------------------------------------
// Shadow taken by COMMIT. HALF_WINDOW is stored clamped to 128 / P - 1 for the
// SPACING that the write leaves, and a SPACING of 3 is stored as 2.
#define BMJ_CDE_CH_PILOT_CTRL_OFFSET          0xB4u
#define BMJ_CDE_CH_PILOT_CTRL_ACCESS          BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_CTRL_RESET           0x00081110u
#define BMJ_CDE_CH_PILOT_CTRL_EN_SHIFT        0u
#define BMJ_CDE_CH_PILOT_CTRL_EN_MASK         0x00000001u
#define BMJ_CDE_CH_PILOT_CTRL_SPACING_SHIFT   4u
#define BMJ_CDE_CH_PILOT_CTRL_SPACING_MASK    0x00000030u
#define BMJ_CDE_CH_PILOT_CTRL_SPACING_P16     0u
#define BMJ_CDE_CH_PILOT_CTRL_SPACING_P32     1u
#define BMJ_CDE_CH_PILOT_CTRL_SPACING_P64     2u
#define BMJ_CDE_CH_PILOT_CTRL_DWELL_SHIFT     8u
#define BMJ_CDE_CH_PILOT_CTRL_DWELL_MASK      0x00000700u
#define BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_SHIFT 12u
#define BMJ_CDE_CH_PILOT_CTRL_HALF_WINDOW_MASK  0x00007000u
#define BMJ_CDE_CH_PILOT_CTRL_THRESHOLD_SHIFT 16u
#define BMJ_CDE_CH_PILOT_CTRL_THRESHOLD_MASK  0x000F0000u

// Q.12, used for 16QAM words only
#define BMJ_CDE_CH_CMA_RADIUS_OFFSET          0xB8u
#define BMJ_CDE_CH_CMA_RADIUS_ACCESS          BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_CMA_RADIUS_RESET           0x0000151Fu
#define BMJ_CDE_CH_CMA_RADIUS_RADIUS_SHIFT    0u
#define BMJ_CDE_CH_CMA_RADIUS_RADIUS_MASK     0x0000FFFFu

// State of the word at the soft-symbol ports
#define BMJ_CDE_CH_PILOT_STATUS_OFFSET        0xBCu
#define BMJ_CDE_CH_PILOT_STATUS_ACCESS        BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_PILOT_STATUS_RESET         0x00000000u
#define BMJ_CDE_CH_PILOT_STATUS_X_STATE_SHIFT 0u
#define BMJ_CDE_CH_PILOT_STATUS_X_STATE_MASK  0x00000003u
#define BMJ_CDE_CH_PILOT_STATUS_X_STATE_OFF   0u
#define BMJ_CDE_CH_PILOT_STATUS_X_STATE_SEARCH 1u
#define BMJ_CDE_CH_PILOT_STATUS_X_STATE_VERIFY 2u
#define BMJ_CDE_CH_PILOT_STATUS_X_STATE_LOCKED 3u
#define BMJ_CDE_CH_PILOT_STATUS_X_SEQUENCE_SHIFT 2u
#define BMJ_CDE_CH_PILOT_STATUS_X_SEQUENCE_MASK  0x00000004u
#define BMJ_CDE_CH_PILOT_STATUS_X_EXCHANGED_SHIFT 3u
#define BMJ_CDE_CH_PILOT_STATUS_X_EXCHANGED_MASK  0x00000008u
#define BMJ_CDE_CH_PILOT_STATUS_X_POSITION_SHIFT 4u
#define BMJ_CDE_CH_PILOT_STATUS_X_POSITION_MASK  0x000003F0u
#define BMJ_CDE_CH_PILOT_STATUS_X_SHIFT_SHIFT 10u
#define BMJ_CDE_CH_PILOT_STATUS_X_SHIFT_MASK  0x0000FC00u
#define BMJ_CDE_CH_PILOT_STATUS_Y_STATE_SHIFT 16u
#define BMJ_CDE_CH_PILOT_STATUS_Y_STATE_MASK  0x00030000u
#define BMJ_CDE_CH_PILOT_STATUS_Y_SEQUENCE_SHIFT 18u
#define BMJ_CDE_CH_PILOT_STATUS_Y_SEQUENCE_MASK  0x00040000u
#define BMJ_CDE_CH_PILOT_STATUS_Y_EXCHANGED_SHIFT 19u
#define BMJ_CDE_CH_PILOT_STATUS_Y_EXCHANGED_MASK  0x00080000u
#define BMJ_CDE_CH_PILOT_STATUS_Y_POSITION_SHIFT 20u
#define BMJ_CDE_CH_PILOT_STATUS_Y_POSITION_MASK  0x03F00000u
#define BMJ_CDE_CH_PILOT_STATUS_Y_SHIFT_SHIFT 26u
#define BMJ_CDE_CH_PILOT_STATUS_Y_SHIFT_MASK  0xFC000000u

// Statistics snapshots, 32 bits, saturating
#define BMJ_CDE_CH_PILOT_ERRORS_OFFSET        0xC0u
#define BMJ_CDE_CH_PILOT_ERRORS_ACCESS        BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_PILOT_ERRORS_RESET         0x00000000u

#define BMJ_CDE_CH_LOCK_LOSSES_OFFSET         0xC4u
#define BMJ_CDE_CH_LOCK_LOSSES_ACCESS         BMJ_CDE_ACCESS_RO
#define BMJ_CDE_CH_LOCK_LOSSES_RESET          0x00000000u

// Pilot sequences, symbol 16r + k in bits 2k + 1 (imaginary sign) and 2k
#define BMJ_CDE_CH_PILOT_SEQ_X0_OFFSET        0xC8u
#define BMJ_CDE_CH_PILOT_SEQ_X0_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_SEQ_X0_RESET         0x8E889CE8u

#define BMJ_CDE_CH_PILOT_SEQ_X1_OFFSET        0xCCu
#define BMJ_CDE_CH_PILOT_SEQ_X1_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_SEQ_X1_RESET         0x7AE60C8Bu

#define BMJ_CDE_CH_PILOT_SEQ_X2_OFFSET        0xD0u
#define BMJ_CDE_CH_PILOT_SEQ_X2_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_SEQ_X2_RESET         0x5DF5A324u

#define BMJ_CDE_CH_PILOT_SEQ_X3_OFFSET        0xD4u
#define BMJ_CDE_CH_PILOT_SEQ_X3_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_SEQ_X3_RESET         0xCB5AA493u

#define BMJ_CDE_CH_PILOT_SEQ_Y0_OFFSET        0xD8u
#define BMJ_CDE_CH_PILOT_SEQ_Y0_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_SEQ_Y0_RESET         0x846E45A8u

#define BMJ_CDE_CH_PILOT_SEQ_Y1_OFFSET        0xDCu
#define BMJ_CDE_CH_PILOT_SEQ_Y1_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_SEQ_Y1_RESET         0x71FDDEB8u

#define BMJ_CDE_CH_PILOT_SEQ_Y2_OFFSET        0xE0u
#define BMJ_CDE_CH_PILOT_SEQ_Y2_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_SEQ_Y2_RESET         0x26044573u

#define BMJ_CDE_CH_PILOT_SEQ_Y3_OFFSET        0xE4u
#define BMJ_CDE_CH_PILOT_SEQ_Y3_ACCESS        BMJ_CDE_ACCESS_RW
#define BMJ_CDE_CH_PILOT_SEQ_Y3_RESET         0xEAF558ACu

#endif  // BMJ_CDE_REGS_H
