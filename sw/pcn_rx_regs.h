/* =============================================================================
 * pcn_rx_regs.h : Pecan-RX register offsets, fields and reset values
 * ============================================================================= */

#ifndef PCN_RX_REGS_H
#define PCN_RX_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Offsets
 * ----------------------------------------------------------------------------- */
#define PCN_ID                    0x000u
#define PCN_RX_CTRL               0x004u
#define PCN_RX_CFG                0x008u
#define PCN_JOB_START             0x00Cu
#define PCN_RX_JOB                0x010u
#define PCN_QUEUE_STATUS          0x014u
#define PCN_IRQ_STATUS            0x018u
#define PCN_IRQ_ENABLE            0x01Cu
#define PCN_ERR_STATUS            0x020u
#define PCN_SAMPLE_COUNT          0x024u
#define PCN_GAIN_STATUS           0x028u
#define PCN_STEP_INDEX            0x02Cu
#define PCN_JOB_DONE_INFO         0x030u
#define PCN_SYNC_TIMING           0x040u
#define PCN_SYNC_FREQ             0x044u
#define PCN_SYNC_METRIC           0x048u
#define PCN_SYNC_POWER01          0x04Cu
#define PCN_SYNC_POWER23          0x050u
#define PCN_SYNC_APPLIED          0x054u
#define PCN_SYNC_GAIN             0x05Cu
#define PCN_LISTEN_CFG            0x080u
#define PCN_FINE_CFG              0x084u
#define PCN_AGC_CFG               0x088u
#define PCN_AGC_LIMITS            0x08Cu
#define PCN_FAULT_CFG             0x090u
#define PCN_RX_TUNE               0x094u
#define PCN_ACQ_TUNE              0x098u
#define PCN_TRACK_CFG             0x09Cu
#define PCN_IQ_CORR(a)            (0x0A0u + 4u * (unsigned)(a))
#define PCN_IQ_CORR0              0x0A0u
#define PCN_IQ_CORR1              0x0A4u
#define PCN_IQ_CORR2              0x0A8u
#define PCN_IQ_CORR3              0x0ACu
#define PCN_CNT_FALSE_ALARM       0x0C0u
#define PCN_CNT_JOB_DONE          0x0C4u
#define PCN_CNT_TIMEOUT           0x0C8u
#define PCN_CNT_LOST_SYMBOL       0x0CCu
#define PCN_CNT_FFT_SAT           0x0D0u
#define PCN_CNT_EXCLUDED          0x0D4u

/* -----------------------------------------------------------------------------
 * Field access
 * ----------------------------------------------------------------------------- */
#define PCN_FIELD_GET(reg, field, value) \
  (((value) & reg##_##field##_MASK) >> reg##_##field##_SHIFT)
#define PCN_FIELD_SET(reg, field, value) \
  (((uint32_t)(value) << reg##_##field##_SHIFT) & reg##_##field##_MASK)

/* -----------------------------------------------------------------------------
 * ID (RO)
 * ----------------------------------------------------------------------------- */
#define PCN_ID_VALUE                          0x50434E01u
#define PCN_ID_RESET                          0x50434E01u

/* -----------------------------------------------------------------------------
 * RX_CTRL (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_RX_CTRL_ARM_SHIFT                 0u
#define PCN_RX_CTRL_ARM_MASK                  0x00000001u
#define PCN_RX_CTRL_CNT_CLEAR_SHIFT           1u
#define PCN_RX_CTRL_CNT_CLEAR_MASK            0x00000002u
#define PCN_RX_CTRL_RESET                     0x00000000u

/* -----------------------------------------------------------------------------
 * RX_CFG (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_RX_CFG_ANT_MASK_SHIFT             0u
#define PCN_RX_CFG_ANT_MASK_MASK              0x0000000Fu
#define PCN_RX_CFG_LISTEN_ANT_SHIFT           4u
#define PCN_RX_CFG_LISTEN_ANT_MASK            0x00000030u
#define PCN_RX_CFG_FAILOVER_SHIFT             6u
#define PCN_RX_CFG_FAILOVER_MASK              0x00000040u
#define PCN_RX_CFG_SEARCH_WIN_SHIFT           8u
#define PCN_RX_CFG_SEARCH_WIN_MASK            0x00007F00u
#define PCN_RX_CFG_IFO_RANGE_SHIFT            16u
#define PCN_RX_CFG_IFO_RANGE_MASK             0x03FF0000u
#define PCN_RX_CFG_RESET                      0x0010400Fu

/* -----------------------------------------------------------------------------
 * JOB_START (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_JOB_START_WINDOW_START_SHIFT      0u
#define PCN_JOB_START_WINDOW_START_MASK       0xFFFFFFFFu
#define PCN_JOB_START_RESET                   0x00000000u

/* -----------------------------------------------------------------------------
 * RX_JOB (RW, a write pushes a job)
 * ----------------------------------------------------------------------------- */
#define PCN_RX_JOB_WINDOW_LEN_SHIFT           0u
#define PCN_RX_JOB_WINDOW_LEN_MASK            0x0000FFFFu
#define PCN_RX_JOB_MCS_SHIFT                  16u
#define PCN_RX_JOB_MCS_MASK                   0x00030000u
#define PCN_RX_JOB_NSYM_SHIFT                 18u
#define PCN_RX_JOB_NSYM_MASK                  0x0FFC0000u
#define PCN_RX_JOB_RESET                      0x00000000u

#define PCN_MCS_QPSK                          0u
#define PCN_MCS_QAM16                         1u
#define PCN_MCS_QAM64                         2u
#define PCN_MCS_QAM256                        3u

/* -----------------------------------------------------------------------------
 * QUEUE_STATUS (RO)
 * ----------------------------------------------------------------------------- */
#define PCN_QUEUE_STATUS_COUNT_SHIFT          0u
#define PCN_QUEUE_STATUS_COUNT_MASK           0x0000000Fu
#define PCN_QUEUE_STATUS_NEXT_TAG_SHIFT       4u
#define PCN_QUEUE_STATUS_NEXT_TAG_MASK        0x00000070u
#define PCN_QUEUE_STATUS_ACQ_STATE_SHIFT      8u
#define PCN_QUEUE_STATUS_ACQ_STATE_MASK       0x00000700u
#define PCN_QUEUE_STATUS_RX_STATE_SHIFT       12u
#define PCN_QUEUE_STATUS_RX_STATE_MASK        0x00003000u
#define PCN_QUEUE_STATUS_ACQ_TAG_SHIFT        16u
#define PCN_QUEUE_STATUS_ACQ_TAG_MASK         0x00070000u
#define PCN_QUEUE_STATUS_RX_TAG_SHIFT         20u
#define PCN_QUEUE_STATUS_RX_TAG_MASK          0x00700000u
#define PCN_QUEUE_STATUS_LISTEN_ANT_SHIFT     24u
#define PCN_QUEUE_STATUS_LISTEN_ANT_MASK      0x03000000u
#define PCN_QUEUE_STATUS_SYNC_PENDING_SHIFT   28u
#define PCN_QUEUE_STATUS_SYNC_PENDING_MASK    0x10000000u
#define PCN_QUEUE_STATUS_RESET                0x00000000u

#define PCN_ACQ_IDLE                          0u
#define PCN_ACQ_PREROLL                       1u
#define PCN_ACQ_LISTEN                        2u
#define PCN_ACQ_SEARCH                        3u
#define PCN_ACQ_HANDOVER                      4u

#define PCN_RX_IDLE                           0u
#define PCN_RX_RECEIVE                        1u
#define PCN_RX_FLUSH                          2u

/* -----------------------------------------------------------------------------
 * IRQ_STATUS (W1C) and IRQ_ENABLE (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_IRQ_SYNC_DONE_SHIFT               0u
#define PCN_IRQ_SYNC_DONE_MASK                0x00000001u
#define PCN_IRQ_JOB_DONE_SHIFT                1u
#define PCN_IRQ_JOB_DONE_MASK                 0x00000002u
#define PCN_IRQ_JOB_TIMEOUT_SHIFT             2u
#define PCN_IRQ_JOB_TIMEOUT_MASK              0x00000004u
#define PCN_IRQ_LISTEN_ANT_FAULT_SHIFT        3u
#define PCN_IRQ_LISTEN_ANT_FAULT_MASK         0x00000008u
#define PCN_IRQ_ERROR_SHIFT                   4u
#define PCN_IRQ_ERROR_MASK                    0x00000010u
#define PCN_IRQ_ALL_MASK                      0x0000001Fu
#define PCN_IRQ_STATUS_RESET                  0x00000000u
#define PCN_IRQ_ENABLE_RESET                  0x00000000u

/* -----------------------------------------------------------------------------
 * ERR_STATUS (W1C)
 * ----------------------------------------------------------------------------- */
#define PCN_ERR_QUEUE_FULL_SHIFT              0u
#define PCN_ERR_QUEUE_FULL_MASK               0x00000001u
#define PCN_ERR_BAD_JOB_SHIFT                 1u
#define PCN_ERR_BAD_JOB_MASK                  0x00000002u
#define PCN_ERR_OVERRUN_SHIFT                 2u
#define PCN_ERR_OVERRUN_MASK                  0x00000004u
#define PCN_ERR_STATUS_OVERWRITTEN_SHIFT      3u
#define PCN_ERR_STATUS_OVERWRITTEN_MASK       0x00000008u
#define PCN_ERR_ALL_EXCLUDED_SHIFT            4u
#define PCN_ERR_ALL_EXCLUDED_MASK             0x00000010u
#define PCN_ERR_FFT_SAT_SHIFT                 5u
#define PCN_ERR_FFT_SAT_MASK                  0x00000020u
#define PCN_ERR_ALL_MASK                      0x0000003Fu
#define PCN_ERR_STATUS_RESET                  0x00000000u

/* -----------------------------------------------------------------------------
 * SAMPLE_COUNT, GAIN_STATUS, STEP_INDEX, JOB_DONE_INFO (RO)
 * ----------------------------------------------------------------------------- */
#define PCN_SAMPLE_COUNT_RESET                0x00000000u

#define PCN_GAIN_STATUS_GAIN_SHIFT            0u
#define PCN_GAIN_STATUS_GAIN_MASK             0x0000007Fu
#define PCN_GAIN_STATUS_STEP_DB_SHIFT         8u
#define PCN_GAIN_STATUS_STEP_DB_MASK          0x00003F00u
#define PCN_GAIN_STATUS_RESET                 0x00000040u

#define PCN_STEP_INDEX_STEP_INDEX_SHIFT       0u
#define PCN_STEP_INDEX_STEP_INDEX_MASK        0xFFFFFFFFu
#define PCN_STEP_INDEX_RESET                  0x00000000u

#define PCN_JOB_DONE_INFO_TAG_SHIFT           0u
#define PCN_JOB_DONE_INFO_TAG_MASK            0x00000007u
#define PCN_JOB_DONE_INFO_LOST_SHIFT          3u
#define PCN_JOB_DONE_INFO_LOST_MASK           0x00000008u
#define PCN_JOB_DONE_INFO_RESET               0x00000000u

/* -----------------------------------------------------------------------------
 * SYNC_* (RO); reading SYNC_TIMING consumes the status and takes the snapshot
 * ----------------------------------------------------------------------------- */
#define PCN_SYNC_TIMING_TIMING_INDEX_SHIFT    0u
#define PCN_SYNC_TIMING_TIMING_INDEX_MASK     0xFFFFFFFFu
#define PCN_SYNC_TIMING_RESET                 0x00000000u

#define PCN_SYNC_FREQ_EPS_FRAC_SHIFT          0u
#define PCN_SYNC_FREQ_EPS_FRAC_MASK           0x0000FFFFu
#define PCN_SYNC_FREQ_EPS_INT_SHIFT           16u
#define PCN_SYNC_FREQ_EPS_INT_MASK            0x07FF0000u
#define PCN_SYNC_FREQ_EPS_INT_VALID_SHIFT     27u
#define PCN_SYNC_FREQ_EPS_INT_VALID_MASK      0x08000000u
#define PCN_SYNC_FREQ_TAG_SHIFT               29u
#define PCN_SYNC_FREQ_TAG_MASK                0xE0000000u
#define PCN_SYNC_FREQ_RESET                   0x00000000u

#define PCN_SYNC_METRIC_METRIC_PEAK_SHIFT     0u
#define PCN_SYNC_METRIC_METRIC_PEAK_MASK      0x0000FFFFu
#define PCN_SYNC_METRIC_BURST_MASK_SHIFT      16u
#define PCN_SYNC_METRIC_BURST_MASK_MASK       0x000F0000u
#define PCN_SYNC_METRIC_START_SC_SHIFT        20u
#define PCN_SYNC_METRIC_START_SC_MASK         0x3FF00000u
#define PCN_SYNC_METRIC_RESET                 0x00000000u

#define PCN_SYNC_POWER01_POWER0_SHIFT         0u
#define PCN_SYNC_POWER01_POWER0_MASK          0x0000FFFFu
#define PCN_SYNC_POWER01_POWER1_SHIFT         16u
#define PCN_SYNC_POWER01_POWER1_MASK          0xFFFF0000u
#define PCN_SYNC_POWER01_RESET                0x00000000u

#define PCN_SYNC_POWER23_POWER2_SHIFT         0u
#define PCN_SYNC_POWER23_POWER2_MASK          0x0000FFFFu
#define PCN_SYNC_POWER23_POWER3_SHIFT         16u
#define PCN_SYNC_POWER23_POWER3_MASK          0xFFFF0000u
#define PCN_SYNC_POWER23_RESET                0x00000000u

#define PCN_SYNC_APPLIED_EPS_APPLIED_SHIFT    0u
#define PCN_SYNC_APPLIED_EPS_APPLIED_MASK     0x0003FFFFu
#define PCN_SYNC_APPLIED_CP_USED_SHIFT        24u
#define PCN_SYNC_APPLIED_CP_USED_MASK         0x01000000u
#define PCN_SYNC_APPLIED_TAG_SHIFT            29u
#define PCN_SYNC_APPLIED_TAG_MASK             0xE0000000u
#define PCN_SYNC_APPLIED_RESET                0x00000000u

#define PCN_SYNC_GAIN_STEPS_SHIFT             0u
#define PCN_SYNC_GAIN_STEPS_MASK              0x0000001Fu
#define PCN_SYNC_GAIN_LOG_FULL_SHIFT          8u
#define PCN_SYNC_GAIN_LOG_FULL_MASK           0x00000100u
#define PCN_SYNC_GAIN_TAG_SHIFT               29u
#define PCN_SYNC_GAIN_TAG_MASK                0xE0000000u
#define PCN_SYNC_GAIN_RESET                   0x00000000u

/* -----------------------------------------------------------------------------
 * LISTEN_CFG (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_LISTEN_CFG_THRESH_SHIFT           0u
#define PCN_LISTEN_CFG_THRESH_MASK            0x0000FFFFu
#define PCN_LISTEN_CFG_HOLDOFF_SHIFT          16u
#define PCN_LISTEN_CFG_HOLDOFF_MASK           0x00FF0000u
#define PCN_LISTEN_CFG_RESET                  0x00208000u

/* -----------------------------------------------------------------------------
 * FINE_CFG (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_FINE_CFG_THRESH_SHIFT             0u
#define PCN_FINE_CFG_THRESH_MASK              0x0000FFFFu
#define PCN_FINE_CFG_DEAD_SHIFT_SHIFT         16u
#define PCN_FINE_CFG_DEAD_SHIFT_MASK          0x000F0000u
#define PCN_FINE_CFG_SAT_LIMIT_SHIFT          20u
#define PCN_FINE_CFG_SAT_LIMIT_MASK           0x3FF00000u
#define PCN_FINE_CFG_RESET                    0x01044000u

/* -----------------------------------------------------------------------------
 * AGC_CFG (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_AGC_CFG_EN_SHIFT                  0u
#define PCN_AGC_CFG_EN_MASK                   0x00000001u
#define PCN_AGC_CFG_DC_SCALED_SHIFT           1u
#define PCN_AGC_CFG_DC_SCALED_MASK            0x00000002u
#define PCN_AGC_CFG_INIT_GAIN_SHIFT           8u
#define PCN_AGC_CFG_INIT_GAIN_MASK            0x00007F00u
#define PCN_AGC_CFG_TARGET_SHIFT              16u
#define PCN_AGC_CFG_TARGET_MASK               0x00FF0000u
#define PCN_AGC_CFG_MAX_STEP_SHIFT            24u
#define PCN_AGC_CFG_MAX_STEP_MASK             0x0F000000u
#define PCN_AGC_CFG_DEADBAND_SHIFT            28u
#define PCN_AGC_CFG_DEADBAND_MASK             0xF0000000u
#define PCN_AGC_CFG_RESET                     0x28904001u

/* -----------------------------------------------------------------------------
 * AGC_LIMITS (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_AGC_LIMITS_MIN_GAIN_SHIFT         0u
#define PCN_AGC_LIMITS_MIN_GAIN_MASK          0x0000007Fu
#define PCN_AGC_LIMITS_MAX_GAIN_SHIFT         8u
#define PCN_AGC_LIMITS_MAX_GAIN_MASK          0x00007F00u
#define PCN_AGC_LIMITS_SETTLE_SHIFT           16u
#define PCN_AGC_LIMITS_SETTLE_MASK            0x00FF0000u
#define PCN_AGC_LIMITS_LATENCY_SHIFT          24u
#define PCN_AGC_LIMITS_LATENCY_MASK           0x0F000000u
#define PCN_AGC_LIMITS_RESET                  0x04107F00u

/* -----------------------------------------------------------------------------
 * FAULT_CFG (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_FAULT_CFG_FLOOR_SHIFT             0u
#define PCN_FAULT_CFG_FLOOR_MASK              0x000000FFu
#define PCN_FAULT_CFG_CLIP_LIMIT_SHIFT        8u
#define PCN_FAULT_CFG_CLIP_LIMIT_MASK         0x0000FF00u
#define PCN_FAULT_CFG_RESET                   0x00002030u

/* -----------------------------------------------------------------------------
 * RX_TUNE (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_RX_TUNE_BACKOFF_SHIFT             0u
#define PCN_RX_TUNE_BACKOFF_MASK              0x000000FFu
#define PCN_RX_TUNE_KP_SHIFT_SHIFT            8u
#define PCN_RX_TUNE_KP_SHIFT_MASK             0x00000F00u
#define PCN_RX_TUNE_KI_SHIFT_SHIFT            12u
#define PCN_RX_TUNE_KI_SHIFT_MASK             0x0000F000u
#define PCN_RX_TUNE_LLR_SCALE_SHIFT           16u
#define PCN_RX_TUNE_LLR_SCALE_MASK            0x00FF0000u
#define PCN_RX_TUNE_RESET                     0x00402108u

/* -----------------------------------------------------------------------------
 * ACQ_TUNE (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_ACQ_TUNE_CONTRAST_SHIFT           0u
#define PCN_ACQ_TUNE_CONTRAST_MASK            0x0000000Fu
#define PCN_ACQ_TUNE_IFO_CHARGE_SHIFT         8u
#define PCN_ACQ_TUNE_IFO_CHARGE_MASK          0x00000F00u
#define PCN_ACQ_TUNE_RESET                    0x00000408u

/* -----------------------------------------------------------------------------
 * TRACK_CFG (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_TRACK_CFG_CP_WEIGHT_SHIFT         0u
#define PCN_TRACK_CFG_CP_WEIGHT_MASK          0x0000001Fu
#define PCN_TRACK_CFG_CP_WEIGHT_MAX           16u
#define PCN_TRACK_CFG_CP_LIMIT_SHIFT          8u
#define PCN_TRACK_CFG_CP_LIMIT_MASK           0x0000FF00u
#define PCN_TRACK_CFG_RUN_LEAK_SHIFT          16u
#define PCN_TRACK_CFG_RUN_LEAK_MASK           0x00030000u
#define PCN_TRACK_CFG_PRED_WEIGHT_SHIFT       20u
#define PCN_TRACK_CFG_PRED_WEIGHT_MASK        0x00F00000u
#define PCN_TRACK_CFG_RESET                   0x00025010u

/* -----------------------------------------------------------------------------
 * IQ_CORR0 .. IQ_CORR3 (RW)
 * ----------------------------------------------------------------------------- */
#define PCN_IQ_CORR_GAIN_SHIFT                0u
#define PCN_IQ_CORR_GAIN_MASK                 0x0000FFFFu
#define PCN_IQ_CORR_PHASE_SHIFT               16u
#define PCN_IQ_CORR_PHASE_MASK                0xFFFF0000u
#define PCN_IQ_CORR_RESET                     0x00004000u

/* -----------------------------------------------------------------------------
 * Counters (RO, saturating, cleared by RX_CTRL.CNT_CLEAR)
 * ----------------------------------------------------------------------------- */
#define PCN_CNT_MAX                           0xFFFFFFFFu
#define PCN_CNT_RESET                         0x00000000u

/* -----------------------------------------------------------------------------
 * TUSER of the LLR stream
 * ----------------------------------------------------------------------------- */
#define PCN_TUSER_TAG_SHIFT                   0u
#define PCN_TUSER_TAG_MASK                    0x00000007u
#define PCN_TUSER_JOB_FIRST_SHIFT             3u
#define PCN_TUSER_JOB_FIRST_MASK              0x00000008u
#define PCN_TUSER_SYM_FIRST_SHIFT             4u
#define PCN_TUSER_SYM_FIRST_MASK              0x00000010u
#define PCN_TUSER_LOST_SHIFT                  5u
#define PCN_TUSER_LOST_MASK                   0x00000020u
#define PCN_TUSER_START_SC_SHIFT              6u
#define PCN_TUSER_START_SC_MASK               0x0000FFC0u

/* START_SC of SYNC_METRIC and TUSER is a 10-bit signed subcarrier */
static inline int32_t pcn_start_sc(uint32_t field)
{
    return (int32_t)(field & 0x3FFu) - (int32_t)((field & 0x200u) << 1);
}

#endif /* PCN_RX_REGS_H */
