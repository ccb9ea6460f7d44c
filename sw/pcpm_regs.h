/* ============================================================================
 * pcpm_regs.h : Phecda-CPM register addresses, fields and reset values
 * ============================================================================
 */

#ifndef PCPM_REGS_H
#define PCPM_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Control and status
 * ----------------------------------------------------------------------------
 */
#define PCPM_A_ID                 0x000u
#define PCPM_A_VERSION            0x004u
#define PCPM_A_CTRL               0x008u
#define PCPM_A_COMMIT             0x00Cu
#define PCPM_A_STATUS             0x010u
#define PCPM_A_IRQ_STATUS         0x014u
#define PCPM_A_IRQ_ENABLE         0x018u
#define PCPM_A_COMMIT_TIMEOUT     0x01Cu

/* ----------------------------------------------------------------------------
 * Shadowed configuration, loaded by COMMIT
 * ----------------------------------------------------------------------------
 */
#define PCPM_A_RATE               0x040u
#define PCPM_A_FARROW_STEP        0x044u
#define PCPM_A_INDEX              0x048u
#define PCPM_A_BIT_MAP            0x04Cu
#define PCPM_A_SYNC_PAT_LO        0x050u
#define PCPM_A_SYNC_PAT_HI        0x054u
#define PCPM_A_SYNC_CFG           0x058u
#define PCPM_A_FRAME_LEN          0x05Cu
#define PCPM_A_TRELLIS            0x060u

/* ----------------------------------------------------------------------------
 * Direct configuration
 * ----------------------------------------------------------------------------
 */
#define PCPM_A_IN_DC              0x080u
#define PCPM_A_IN_AGC             0x084u
#define PCPM_A_IN_IMP             0x088u
#define PCPM_A_IN_LOCKOUT         0x08Cu
#define PCPM_A_NCO_FLL            0x090u
#define PCPM_A_PLL_ACQ            0x094u
#define PCPM_A_PLL_TRK            0x098u
#define PCPM_A_TIM_ACQ            0x09Cu
#define PCPM_A_TIM_TRK            0x0A0u
#define PCPM_A_ACQ_DWELL1         0x0A4u
#define PCPM_A_ACQ_DWELL2         0x0A8u
#define PCPM_A_ACQ_LOST           0x0ACu
#define PCPM_A_LOCK_WIN           0x0B0u
#define PCPM_A_LOCK_CAR           0x0B4u
#define PCPM_A_LOCK_TIM           0x0B8u
#define PCPM_A_LOCK_TRL           0x0BCu
#define PCPM_A_RESOLVER           0x0C0u
#define PCPM_A_FLL_SETTLE         0x0C4u
#define PCPM_A_ACQ_GRID           0x0C8u
#define PCPM_A_ACQ_SIDE           0x0CCu
#define PCPM_A_ACQ_VERIFY0        0x0D0u  /* pair {4/16, 5/16} */
#define PCPM_A_ACQ_VERIFY1        0x0D4u  /* pair {5/16, 6/16} */
#define PCPM_A_ACQ_VERIFY2        0x0D8u  /* pair {9/16, 10/16} */
#define PCPM_A_ACQ_HOLD           0x0DCu
#define PCPM_A_IN_CLIP            0x0E0u
#define PCPM_A_TIM_INFO           0x0F0u

/* ----------------------------------------------------------------------------
 * Measurements, read only
 * ----------------------------------------------------------------------------
 */
#define PCPM_A_NCO_FREQ           0x100u
#define PCPM_A_AGC_GAIN           0x104u
#define PCPM_A_TIMING_INT         0x108u
#define PCPM_A_RES_MARGIN         0x10Cu
#define PCPM_A_DC_EST             0x110u

/* ----------------------------------------------------------------------------
 * Event counters, read through snapshots
 * ----------------------------------------------------------------------------
 */
#define PCPM_A_CNT_CTRL           0x140u
#define PCPM_A_CNT_IMPULSE        0x144u
#define PCPM_A_CNT_BLANKED        0x148u
#define PCPM_A_CNT_DROP_BYTES     0x14Cu
#define PCPM_A_CNT_TRUNC          0x150u
#define PCPM_A_CNT_FRAMES         0x154u
#define PCPM_A_CNT_LOSS           0x158u
#define PCPM_A_CNT_MF_OVERRUN     0x15Cu
#define PCPM_A_CNT_SYNC_ERR       0x160u
#define PCPM_NUM_COUNTERS         8

/* ----------------------------------------------------------------------------
 * Quality monitor
 * ----------------------------------------------------------------------------
 */
#define PCPM_A_QM_CFG             0x200u
#define PCPM_A_QM_EBN0            0x204u
#define PCPM_A_PN_CFG             0x210u
#define PCPM_A_PN_TAPS            0x214u
#define PCPM_A_PN_LOSS            0x218u
#define PCPM_A_PN_CTRL            0x21Cu  /* write only */
#define PCPM_A_PN_STATUS          0x220u
#define PCPM_A_PN_BITS_LO         0x224u  /* a read takes the PN snapshot */
#define PCPM_A_PN_BITS_HI         0x228u
#define PCPM_A_PN_ERRS_LO         0x22Cu
#define PCPM_A_PN_ERRS_HI         0x230u
#define PCPM_A_PN_SYNC_LOSS       0x234u

/* ----------------------------------------------------------------------------
 * Capture memory
 * ----------------------------------------------------------------------------
 */
#define PCPM_A_CAP_CFG            0x240u
#define PCPM_A_CAP_CTRL           0x244u  /* write only */
#define PCPM_A_CAP_STATUS         0x248u
#define PCPM_A_CAP_TRIG_ADDR      0x24Cu
#define PCPM_A_CAP_ADDR           0x250u
#define PCPM_A_CAP_DATA           0x254u  /* two wait states */

/* ----------------------------------------------------------------------------
 * Single-bit fields, as bit positions
 * ----------------------------------------------------------------------------
 */
/* CTRL */
#define PCPM_CTRL_ENABLE          0
#define PCPM_CTRL_SOFT_RST        1
#define PCPM_CTRL_ACQ_RESTART     2

/* STATUS */
#define PCPM_ST_ACQ_LSB           0
#define PCPM_ST_CAR_LOCK          3
#define PCPM_ST_TIM_LOCK          4
#define PCPM_ST_TRL_LOCK          5
#define PCPM_ST_FRM_LSB           6
#define PCPM_ST_HYP_SEL           8
#define PCPM_ST_COMMIT_PEND       9
#define PCPM_ST_SOFT_RST          10
#define PCPM_ST_OVERFLOW          11
#define PCPM_ST_BLANKING          12
#define PCPM_ST_PN_SYNC           13
#define PCPM_ST_CAP_LSB           14
#define PCPM_ST_EBN0_VALID        16
#define PCPM_ST_DC_SEL            17
#define PCPM_ST_FRM_HELD          19

/* IRQ_STATUS and IRQ_ENABLE */
#define PCPM_IRQ_LOCK             0
#define PCPM_IRQ_LOST             1
#define PCPM_IRQ_FRAME_LOCK       2
#define PCPM_IRQ_FRAME_LOSS       3
#define PCPM_IRQ_OVERFLOW         4
#define PCPM_IRQ_IMPULSE          5
#define PCPM_IRQ_MF_OVERRUN       6
#define PCPM_IRQ_COMMIT_DONE      7
#define PCPM_IRQ_PN_SYNC          8
#define PCPM_IRQ_PN_LOSS          9
#define PCPM_IRQ_CAP_DONE         10
#define PCPM_IRQ_EBN0             11
#define PCPM_NUM_IRQ              12

/* CNT_CTRL */
#define PCPM_CNT_SNAPSHOT         0
#define PCPM_CNT_CLEAR            1

/* NCO_FLL */
#define PCPM_FLL_SHIFT_LSB        0
#define PCPM_FLL_ENABLE           8

/* PN_CFG */
#define PCPM_PN_LEN_LSB           0
#define PCPM_PN_INVERT            8
#define PCPM_PN_ENABLE            9
#define PCPM_PN_ACQ_LSB           16

/* PN_CTRL */
#define PCPM_PN_CLEAR             0
#define PCPM_PN_RESYNC            1

/* CAP_CFG */
#define PCPM_CAP_TAP_LSB          0
#define PCPM_CAP_TRIG_LSB         8
#define PCPM_CAP_POST_LSB         16

/* CAP_CTRL */
#define PCPM_CAP_ARM              0
#define PCPM_CAP_TRIGGER          1
#define PCPM_CAP_STOP             2

/* Capture taps, CAP_CFG.TAP */
#define PCPM_TAP_INPUT            0
#define PCPM_TAP_RSMP             1
#define PCPM_TAP_DEROT            2
#define PCPM_TAP_YON              3
#define PCPM_TAP_LOOP_ERR         4
#define PCPM_TAP_NCO_FREQ         5
#define PCPM_TAP_SYMBOLS          6

/* Capture triggers, CAP_CFG.TRIG */
#define PCPM_TRIG_SOFTWARE        0
#define PCPM_TRIG_LOCK            1
#define PCPM_TRIG_LOSS            2
#define PCPM_TRIG_FRAME_LOCK      3
#define PCPM_TRIG_IMPULSE         4

/* Capture states, CAP_STATUS and STATUS.CAP_STATE */
#define PCPM_CAP_IDLE             0
#define PCPM_CAP_ARMED            1
#define PCPM_CAP_TRIGGERED        2
#define PCPM_CAP_DONE             3

/* ----------------------------------------------------------------------------
 * Multi-bit fields, as shift and width
 * ----------------------------------------------------------------------------
 */
#define PCPM_FIELD_GET(value, field) \
  (((value) >> field##_SHIFT) & ((1u << field##_WIDTH) - 1u))
#define PCPM_FIELD_PUT(value, field) \
  (((uint32_t)(value) & ((1u << field##_WIDTH) - 1u)) << field##_SHIFT)

#define PCPM_ST_ACQ_SHIFT         0
#define PCPM_ST_ACQ_WIDTH         3
#define PCPM_ST_FRM_SHIFT         6
#define PCPM_ST_FRM_WIDTH         2
#define PCPM_ST_CAP_SHIFT         14
#define PCPM_ST_CAP_WIDTH         2

#define PCPM_RATE_CIC_SHIFT       0
#define PCPM_RATE_CIC_WIDTH       7
#define PCPM_RATE_HB_SHIFT        8
#define PCPM_RATE_HB_WIDTH        2
#define PCPM_INDEX_PAIR_SHIFT     0
#define PCPM_INDEX_PAIR_WIDTH     2
#define PCPM_SYNC_LEN_SHIFT       0
#define PCPM_SYNC_LEN_WIDTH       7
#define PCPM_SYNC_TOL_SHIFT       8
#define PCPM_SYNC_TOL_WIDTH       6
#define PCPM_SYNC_CHECKS_SHIFT    16
#define PCPM_SYNC_CHECKS_WIDTH    4
#define PCPM_SYNC_FLYWHEEL_SHIFT  24
#define PCPM_SYNC_FLYWHEEL_WIDTH  4
#define PCPM_FRAME_LEN_SHIFT      0
#define PCPM_FRAME_LEN_WIDTH      16
#define PCPM_FRAME_MARGIN         40u  /* FRAME_LEN >= sync length + 40 */
#define PCPM_TRELLIS_TB_SHIFT     0
#define PCPM_TRELLIS_TB_WIDTH     7
#define PCPM_TRELLIS_TENT_SHIFT   8
#define PCPM_TRELLIS_TENT_WIDTH   3

#define PCPM_IN_DC_SHIFT_SHIFT    0
#define PCPM_IN_DC_SHIFT_WIDTH    5
#define PCPM_IN_DC_EN_SHIFT       8
#define PCPM_IN_DC_EN_WIDTH       1
#define PCPM_IN_AGC_REF_SHIFT     0
#define PCPM_IN_AGC_REF_WIDTH     16
#define PCPM_IN_AGC_ATTACK_SHIFT  16
#define PCPM_IN_AGC_ATTACK_WIDTH  4
#define PCPM_IN_AGC_DECAY_SHIFT   20
#define PCPM_IN_AGC_DECAY_WIDTH   4
#define PCPM_IN_AGC_EN_SHIFT      24
#define PCPM_IN_AGC_EN_WIDTH      1
#define PCPM_IN_IMP_MULT_SHIFT    0
#define PCPM_IN_IMP_MULT_WIDTH    8
#define PCPM_IN_IMP_HOLD_SHIFT    8
#define PCPM_IN_IMP_HOLD_WIDTH    8
#define PCPM_IN_IMP_RUN_SHIFT     16
#define PCPM_IN_IMP_RUN_WIDTH     8
#define PCPM_IN_IMP_EN_SHIFT      24
#define PCPM_IN_IMP_EN_WIDTH      1
#define PCPM_IN_CLIP_RUN_SHIFT    0
#define PCPM_IN_CLIP_RUN_WIDTH    8
#define PCPM_IN_CLIP_EN_SHIFT     8
#define PCPM_IN_CLIP_EN_WIDTH     1
#define PCPM_TIM_INFO_EN_SHIFT    0
#define PCPM_TIM_INFO_EN_WIDTH    1
#define PCPM_TIM_INFO_RUN_SHIFT   4
#define PCPM_TIM_INFO_RUN_WIDTH   3
#define PCPM_TIM_INFO_REF_SHIFT   8
#define PCPM_TIM_INFO_REF_WIDTH   3
#define PCPM_TIM_INFO_STEP_SHIFT  12
#define PCPM_TIM_INFO_STEP_WIDTH  1
#define PCPM_LOOP_KP_SHIFT        0
#define PCPM_LOOP_KP_WIDTH        5
#define PCPM_LOOP_KI_SHIFT        8
#define PCPM_LOOP_KI_WIDTH        5
#define PCPM_LOW_HALF_SHIFT       0
#define PCPM_LOW_HALF_WIDTH       16
#define PCPM_HIGH_HALF_SHIFT      16
#define PCPM_HIGH_HALF_WIDTH      16
#define PCPM_LOCK_WIN_CAR_SHIFT   0
#define PCPM_LOCK_WIN_CAR_WIDTH   4
#define PCPM_LOCK_WIN_TIM_SHIFT   4
#define PCPM_LOCK_WIN_TIM_WIDTH   4
#define PCPM_LOCK_WIN_TRL_SHIFT   8
#define PCPM_LOCK_WIN_TRL_WIDTH   4
#define PCPM_RES_MARGIN_SHIFT     0
#define PCPM_RES_MARGIN_WIDTH     24
#define PCPM_RES_WINNER_SHIFT     31
#define PCPM_RES_WINNER_WIDTH     1
#define PCPM_FLL_SHIFT_SHIFT      0
#define PCPM_FLL_SHIFT_WIDTH      5

#define PCPM_QM_WINDOW_SHIFT      0
#define PCPM_QM_WINDOW_WIDTH      5
#define PCPM_QM_EBN0_SHIFT        0
#define PCPM_QM_EBN0_WIDTH        16
#define PCPM_QM_EBN0_VALID_SHIFT  31
#define PCPM_QM_EBN0_VALID_WIDTH  1
#define PCPM_PN_LEN_SHIFT         0
#define PCPM_PN_LEN_WIDTH         5
#define PCPM_PN_ACQ_SHIFT         16
#define PCPM_PN_ACQ_WIDTH         8
#define PCPM_PN_TAPS_SHIFT        0
#define PCPM_PN_TAPS_WIDTH        31
#define PCPM_PN_WINDOW_SHIFT      0
#define PCPM_PN_WINDOW_WIDTH      16
#define PCPM_PN_THRESHOLD_SHIFT   16
#define PCPM_PN_THRESHOLD_WIDTH   16
#define PCPM_PN_HIGH_SHIFT        0
#define PCPM_PN_HIGH_WIDTH        16

#define PCPM_CAP_TAP_SHIFT        0
#define PCPM_CAP_TAP_WIDTH        4
#define PCPM_CAP_TRIG_SHIFT       8
#define PCPM_CAP_TRIG_WIDTH       3
#define PCPM_CAP_POST_SHIFT       16
#define PCPM_CAP_POST_WIDTH       13
#define PCPM_CAP_STATE_SHIFT      0
#define PCPM_CAP_STATE_WIDTH      2
#define PCPM_CAP_WRAPPED_SHIFT    4
#define PCPM_CAP_WRAPPED_WIDTH    1
#define PCPM_CAP_OLDEST_SHIFT     16
#define PCPM_CAP_OLDEST_WIDTH     12
#define PCPM_CAP_ADDR_SHIFT       0
#define PCPM_CAP_ADDR_WIDTH       12

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define PCPM_ID_VALUE             0x50434D31u
#define PCPM_VERSION_VALUE        0x00010000u
#define PCPM_R_CTRL               0x00000000u
#define PCPM_R_IRQ_ENABLE         0x00000000u
#define PCPM_R_COMMIT_TIMEOUT     0x00010000u
#define PCPM_R_RATE               0x00000001u
#define PCPM_R_FARROW_STEP        0x50000000u
#define PCPM_R_INDEX              0x00000000u
#define PCPM_R_BIT_MAP            0x000000E4u
#define PCPM_R_SYNC_PAT_LO        0xFE6B2840u
#define PCPM_R_SYNC_PAT_HI        0x00000000u
#define PCPM_R_SYNC_CFG           0x03020220u
#define PCPM_R_FRAME_LEN          0x00000400u
#define PCPM_R_TRELLIS            0x00000240u
#define PCPM_R_IN_DC              0x0000010Cu
#define PCPM_R_IN_AGC             0x01662000u
#define PCPM_R_IN_IMP             0x01400430u
#define PCPM_R_IN_LOCKOUT         0x00000400u
#define PCPM_R_NCO_FLL            0x0000000Cu
#define PCPM_R_PLL_ACQ            0x00000902u
#define PCPM_R_PLL_TRK            0x00001006u
#define PCPM_R_TIM_ACQ            0x00000B03u
#define PCPM_R_TIM_TRK            0x00000D05u
#define PCPM_R_ACQ_DWELL1         0x008000A0u
#define PCPM_R_ACQ_DWELL2         0x01000100u
#define PCPM_R_ACQ_LOST           0x004005DCu
#define PCPM_R_LOCK_WIN           0x00000666u
#define PCPM_R_LOCK_CAR           0x10002000u
#define PCPM_R_LOCK_TIM           0x40003000u
#define PCPM_R_LOCK_TRL           0x10002000u
#define PCPM_R_RESOLVER           0x40000040u
#define PCPM_R_FLL_SETTLE         0x00000020u
#define PCPM_R_ACQ_GRID           0x00420189u
#define PCPM_R_ACQ_SIDE           0x00000106u
#define PCPM_R_ACQ_VERIFY0        0x01400140u
#define PCPM_R_ACQ_VERIFY1        0x01800200u
#define PCPM_R_ACQ_VERIFY2        0x03000300u
#define PCPM_R_ACQ_HOLD           0x0000010Au
#define PCPM_R_IN_CLIP            0x00000103u
#define PCPM_R_TIM_INFO           0x00001321u
#define PCPM_R_QM_CFG             0x0000000Cu
#define PCPM_R_PN_CFG             0x0020000Fu
#define PCPM_R_PN_TAPS            0x00006000u
#define PCPM_R_PN_LOSS            0x00400400u
#define PCPM_R_CAP_CFG            0x08000000u

#endif /* PCPM_REGS_H */
