/* ========================================================================== */
/* lx_trn_regs.h : training engine register offsets and fields                */
/* ========================================================================== */

#ifndef LX_TRN_REGS_H
#define LX_TRN_REGS_H

/* -------------------------------------------------------------------------- */
/* Register offsets                                                           */
/* -------------------------------------------------------------------------- */
#define LX_TRN_REG_ID               0x000u
#define LX_TRN_REG_CTRL             0x004u
#define LX_TRN_REG_STATUS           0x008u
#define LX_TRN_REG_FAIL             0x00Cu
#define LX_TRN_REG_SWEEP(k)         (0x010u + 4u * (unsigned)(k))
#define LX_TRN_REG_REPEAT           0x020u
#define LX_TRN_REG_INTERVAL         0x024u
#define LX_TRN_REG_SPAN             0x028u
#define LX_TRN_REG_OSC              0x02Cu
#define LX_TRN_REG_MPC              0x030u
#define LX_TRN_REG_MODE             0x034u
#define LX_TRN_REG_MR_COUNT         0x038u
#define LX_TRN_REG_SEED             0x03Cu
#define LX_TRN_REG_MR(i)            (0x040u + 4u * (unsigned)(i))
#define LX_TRN_REG_CBT_PAT          0x060u
#define LX_TRN_REG_RDC_PAT          0x064u
#define LX_TRN_REG_RDC_INV          0x068u
#define LX_TRN_REG_IRQ_STATUS       0x070u
#define LX_TRN_REG_IRQ_MASK         0x074u
#define LX_TRN_REG_CNT_WINDOW       0x080u
#define LX_TRN_REG_CNT_TRACK        0x084u
#define LX_TRN_REG_CNT_TAKEN        0x088u
#define LX_TRN_REG_CNT_RDMISS       0x08Cu
#define LX_TRN_REG_RUN_CYCLES       0x090u
#define LX_TRN_REG_SUM(l)           (0x0A0u + 4u * (unsigned)(l))
#define LX_TRN_REG_RESULT(n)        (0x100u + 4u * (unsigned)(n))
#define LX_TRN_REG_BASE(p, l)       (0x120u + 8u * (unsigned)(p) + 4u * (unsigned)(l))
#define LX_TRN_REG_OSC_LAST(l)      (0x140u + 4u * (unsigned)(l))

#define LX_TRN_ID_VALUE             0x4C540100u
#define LX_TRN_NUM_LANES            2u
#define LX_TRN_MR_MAX               8u

/* -------------------------------------------------------------------------- */
/* Engine tables                                                              */
/* -------------------------------------------------------------------------- */
#define LX_TRN_TAB_BASE             0x400u
#define LX_TRN_TAB_STRIDE           0x040u
#define LX_TRN_TAB(n)               (LX_TRN_TAB_BASE + (unsigned)(n) * LX_TRN_TAB_STRIDE)

#define LX_TRN_TAB_RL               0x00u
#define LX_TRN_TAB_WL               0x04u
#define LX_TRN_TAB_PHY_RL           0x08u
#define LX_TRN_TAB_T_CCD            0x0Cu
#define LX_TRN_TAB_T_WTR            0x10u
#define LX_TRN_TAB_T_RTW            0x14u
#define LX_TRN_TAB_T_MRW            0x18u
#define LX_TRN_TAB_T_MRR            0x1Cu
#define LX_TRN_TAB_T_MPC            0x20u
#define LX_TRN_TAB_T_CBT            0x24u
#define LX_TRN_TAB_T_OSC            0x28u

#define LX_TRN_TAB_TIMING_MASK      0x00000FFFu
#define LX_TRN_TAB_PHY_RL_MASK      0x0000000Fu
#define LX_TRN_TAB_T_OSC_MASK       0x0000FFFFu

/* -------------------------------------------------------------------------- */
/* Register fields, masks in place                                            */
/* -------------------------------------------------------------------------- */
#define LX_TRN_CTRL_START_SHIFT     0u
#define LX_TRN_CTRL_START_MASK      0x00000001u
#define LX_TRN_CTRL_STOP_SHIFT      1u
#define LX_TRN_CTRL_STOP_MASK       0x00000002u
#define LX_TRN_CTRL_TRACK_EN_SHIFT  4u
#define LX_TRN_CTRL_TRACK_EN_MASK   0x00000010u
#define LX_TRN_CTRL_PROC_EN_SHIFT   8u
#define LX_TRN_CTRL_PROC_EN_MASK    0x00001F00u
#define LX_TRN_CTRL_PROC_EN_RESET   0x1Fu

#define LX_TRN_STATUS_RUN_BUSY_SHIFT 0u
#define LX_TRN_STATUS_RUN_BUSY_MASK 0x00000001u
#define LX_TRN_STATUS_REQ_SHIFT     1u
#define LX_TRN_STATUS_REQ_MASK      0x00000002u
#define LX_TRN_STATUS_GRANT_SHIFT   2u
#define LX_TRN_STATUS_GRANT_MASK    0x00000004u
#define LX_TRN_STATUS_CBT_SHIFT     3u
#define LX_TRN_STATUS_CBT_MASK      0x00000008u
#define LX_TRN_STATUS_PROC_SHIFT    4u
#define LX_TRN_STATUS_PROC_MASK     0x00000070u
#define LX_TRN_STATUS_POINT_SHIFT   8u
#define LX_TRN_STATUS_POINT_MASK    0x00000300u
#define LX_TRN_STATUS_RESULT_SHIFT  12u
#define LX_TRN_STATUS_RESULT_MASK   0x00007000u
#define LX_TRN_STATUS_CODE_SHIFT    16u
#define LX_TRN_STATUS_CODE_MASK     0x00FF0000u

#define LX_TRN_FAIL_RUN_SHIFT       0u
#define LX_TRN_FAIL_RUN_MASK        0x000000FFu
#define LX_TRN_FAIL_TRACK_SHIFT     8u
#define LX_TRN_FAIL_TRACK_MASK      0x0000FF00u

#define LX_TRN_SWEEP_FIRST_SHIFT    0u
#define LX_TRN_SWEEP_FIRST_MASK     0x000000FFu
#define LX_TRN_SWEEP_LAST_SHIFT     8u
#define LX_TRN_SWEEP_LAST_MASK      0x0000FF00u
#define LX_TRN_SWEEP_LAST_RESET     255u
#define LX_TRN_SWEEP_STEP_SHIFT     16u
#define LX_TRN_SWEEP_STEP_MASK      0x000F0000u
#define LX_TRN_SWEEP_STEP_RESET     1u

#define LX_TRN_REPEAT_REPEATS_SHIFT 0u
#define LX_TRN_REPEAT_REPEATS_MASK  0x0000000Fu
#define LX_TRN_REPEAT_REPEATS_RESET 4u
#define LX_TRN_REPEAT_PASSES_SHIFT  8u
#define LX_TRN_REPEAT_PASSES_MASK   0x00000F00u
#define LX_TRN_REPEAT_PASSES_RESET  4u

#define LX_TRN_INTERVAL_SHIFT       0u
#define LX_TRN_INTERVAL_MASK        0x00FFFFFFu
#define LX_TRN_INTERVAL_RESET       65536u

#define LX_TRN_SPAN_SHIFT           0u
#define LX_TRN_SPAN_MASK            0x000000FFu
#define LX_TRN_SPAN_RESET           4u

#define LX_TRN_OSC_GAIN_SHIFT       0u
#define LX_TRN_OSC_GAIN_MASK        0x0000FFFFu
#define LX_TRN_OSC_SHIFT_SHIFT      16u
#define LX_TRN_OSC_SHIFT_MASK       0x001F0000u
#define LX_TRN_OSC_CLAMP_SHIFT      24u
#define LX_TRN_OSC_CLAMP_MASK       0x7F000000u

#define LX_TRN_MPC_RDC_SHIFT        0u
#define LX_TRN_MPC_RDC_MASK         0x000000FFu
#define LX_TRN_MPC_WFF_SHIFT        8u
#define LX_TRN_MPC_WFF_MASK         0x0000FF00u
#define LX_TRN_MPC_RFF_SHIFT        16u
#define LX_TRN_MPC_RFF_MASK         0x00FF0000u
#define LX_TRN_MPC_OSC_SHIFT        24u
#define LX_TRN_MPC_OSC_MASK         0xFF000000u

#define LX_TRN_MODE_CBT_SET_SHIFT   0u
#define LX_TRN_MODE_CBT_SET_MASK    0x000000FFu
#define LX_TRN_MODE_OSC_LSB_SHIFT   8u
#define LX_TRN_MODE_OSC_LSB_MASK    0x0000FF00u
#define LX_TRN_MODE_OSC_MSB_SHIFT   16u
#define LX_TRN_MODE_OSC_MSB_MASK    0x00FF0000u

#define LX_TRN_MR_COUNT_SHIFT       0u
#define LX_TRN_MR_COUNT_MASK        0x0000000Fu

#define LX_TRN_SEED_RESET           1u

#define LX_TRN_MR_ADDR_SHIFT        0u
#define LX_TRN_MR_ADDR_MASK         0x000000FFu
#define LX_TRN_MR_VALUE_SHIFT       8u
#define LX_TRN_MR_VALUE_MASK        0x0000FF00u

#define LX_TRN_CBT_PAT_SHIFT(i)     (8u * (unsigned)(i))
#define LX_TRN_CBT_PAT_MASK(i)      (0x3Fu << LX_TRN_CBT_PAT_SHIFT(i))

#define LX_TRN_RDC_PAT_MASK         0x0000FFFFu
#define LX_TRN_RDC_INV_SHIFT(l)     (8u * (unsigned)(l))
#define LX_TRN_RDC_INV_MASK(l)      (0xFFu << LX_TRN_RDC_INV_SHIFT(l))

#define LX_TRN_SUM_RDQ_SHIFT        0u
#define LX_TRN_SUM_RDQ_MASK         0x000003FFu
#define LX_TRN_SUM_RGATE_SHIFT      16u
#define LX_TRN_SUM_RGATE_MASK       0x03FF0000u

#define LX_TRN_RESULT_FIRST_SHIFT   0u
#define LX_TRN_RESULT_FIRST_MASK    0x000000FFu
#define LX_TRN_RESULT_LAST_SHIFT    8u
#define LX_TRN_RESULT_LAST_MASK     0x0000FF00u
#define LX_TRN_RESULT_CENTRE_SHIFT  16u
#define LX_TRN_RESULT_CENTRE_MASK   0x00FF0000u
#define LX_TRN_RESULT_WIDTH_SHIFT   24u
#define LX_TRN_RESULT_WIDTH_MASK    0xFF000000u

#define LX_TRN_BASE_COUNT_SHIFT     0u
#define LX_TRN_BASE_COUNT_MASK      0x0000FFFFu
#define LX_TRN_BASE_CODE_SHIFT      16u
#define LX_TRN_BASE_CODE_MASK       0x00FF0000u
#define LX_TRN_BASE_VALID_SHIFT     31u
#define LX_TRN_BASE_VALID_MASK      0x80000000u

#define LX_TRN_OSC_LAST_COUNT_SHIFT 0u
#define LX_TRN_OSC_LAST_COUNT_MASK  0x0000FFFFu
#define LX_TRN_OSC_LAST_STEP_SHIFT  24u
#define LX_TRN_OSC_LAST_STEP_MASK   0xFF000000u

/* -------------------------------------------------------------------------- */
/* Procedures in STATUS.PROC and run results in STATUS.RESULT                 */
/* -------------------------------------------------------------------------- */
#define LX_TRN_PROC_CA              0u
#define LX_TRN_PROC_RGATE           1u
#define LX_TRN_PROC_RDQ             2u
#define LX_TRN_PROC_WDQ             3u
#define LX_TRN_PROC_OSC             4u
#define LX_TRN_PROC_TRACK           5u
#define LX_TRN_PROC_IDLE            7u

#define LX_TRN_RESULT_NONE          0u
#define LX_TRN_RESULT_DONE          1u
#define LX_TRN_RESULT_FAILED        2u
#define LX_TRN_RESULT_CHANGED       3u
#define LX_TRN_RESULT_STOPPED       4u
#define LX_TRN_RESULT_TAKEN         5u

/* -------------------------------------------------------------------------- */
/* IRQ_STATUS bits, also the bits of IRQ_MASK                                 */
/* -------------------------------------------------------------------------- */
#define LX_TRN_IRQ_RUN_DONE         (1u << 0)
#define LX_TRN_IRQ_TRACK_DONE       (1u << 1)
#define LX_TRN_IRQ_RUN_FAIL         (1u << 8)
#define LX_TRN_IRQ_TRACK_FAIL       (1u << 9)
#define LX_TRN_IRQ_TAKEN            (1u << 10)
#define LX_TRN_IRQ_TAKEN_CBT        (1u << 11)
#define LX_TRN_IRQ_CHANGED          (1u << 12)
#define LX_TRN_IRQ_APB_ERR          (1u << 13)

#define LX_TRN_IRQ_BITS             0x00003F03u

#endif /* LX_TRN_REGS_H */
