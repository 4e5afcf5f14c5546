/* ========================================================================== */
/* lx_dmc_regs.h : Largs-DMC register offsets and fields                      */
/* ========================================================================== */

#ifndef LX_DMC_REGS_H
#define LX_DMC_REGS_H

/* -------------------------------------------------------------------------- */
/* Global register offsets                                                    */
/* -------------------------------------------------------------------------- */
#define LX_REG_ID                   0x000u
#define LX_REG_INIT                 0x004u
#define LX_REG_STATE                0x008u
#define LX_REG_ADDRMAP              0x00Cu
#define LX_REG_QUEUE                0x010u
#define LX_REG_QOS                  0x014u
#define LX_REG_PAGE                 0x018u
#define LX_REG_REFCTL               0x01Cu
#define LX_REG_PDCTL                0x020u
#define LX_REG_SRCTL                0x024u
#define LX_REG_INIT_T1              0x028u
#define LX_REG_INIT_T3              0x02Cu
#define LX_REG_INIT_T5              0x030u
#define LX_REG_SPDESC               0x034u
#define LX_REG_MRCMD                0x038u
#define LX_REG_MRRDATA              0x03Cu
#define LX_REG_DLYCMD               0x040u
#define LX_REG_DLYDATA              0x044u
#define LX_REG_TO_DRAIN             0x048u
#define LX_REG_TO_HS                0x04Cu
#define LX_REG_TO_PEER              0x050u
#define LX_REG_DVFS                 0x054u
#define LX_REG_IRQ_STATUS           0x058u
#define LX_REG_IRQ_EVENT_MASK       0x05Cu
#define LX_REG_IRQ_ERROR_MASK       0x060u
#define LX_REG_CNT_CHANGE           0x064u
#define LX_REG_CNT_ABORT            0x068u
#define LX_REG_CNT_REFRESH          0x06Cu
#define LX_REG_CNT_RDERR            0x070u
#define LX_REG_TRNCTL               0x074u
#define LX_REG_TRN_LONGEST          0x078u
#define LX_REG_TRN_RELEASE          0x07Cu

#define LX_ID_VALUE                 0x4C580100u

/* -------------------------------------------------------------------------- */
/* Operating point tables                                                     */
/* -------------------------------------------------------------------------- */
#define LX_NUM_POINTS               4u
#define LX_TAB_BASE                 0x400u
#define LX_TAB_STRIDE               0x100u
#define LX_TAB(n)                   (LX_TAB_BASE + (unsigned)(n) * LX_TAB_STRIDE)

#define LX_TAB_T_RCD                0x00u
#define LX_TAB_T_RP_PB              0x04u
#define LX_TAB_T_RP_AB              0x08u
#define LX_TAB_T_RAS                0x0Cu
#define LX_TAB_T_RRD                0x10u
#define LX_TAB_T_FAW                0x14u
#define LX_TAB_T_PPD                0x18u
#define LX_TAB_T_CCD                0x1Cu
#define LX_TAB_T_CCDMW              0x20u
#define LX_TAB_T_WTR                0x24u
#define LX_TAB_T_RTW                0x28u
#define LX_TAB_T_RTP                0x2Cu
#define LX_TAB_T_WR                 0x30u
#define LX_TAB_T_RFC_PB             0x34u
#define LX_TAB_T_RFC_AB             0x38u
#define LX_TAB_T_PBR2PBR            0x3Cu
#define LX_TAB_T_MRW                0x40u
#define LX_TAB_T_MRR                0x44u
#define LX_TAB_T_XP                 0x48u
#define LX_TAB_T_CKE                0x4Cu
#define LX_TAB_T_SR                 0x50u
#define LX_TAB_T_XSR                0x54u
#define LX_TAB_T_FC                 0x58u
#define LX_TAB_RL                   0x5Cu
#define LX_TAB_WL                   0x60u
#define LX_TAB_PHY_RL               0x64u
#define LX_TAB_T_REFI               0x68u
#define LX_TAB_TCK_PS               0x6Cu
#define LX_TAB_PMIC_CODE            0x70u
#define LX_TAB_CLK_SEL              0x74u
#define LX_TAB_MR_COUNT             0x78u
#define LX_TAB_T_CKELCK             0x7Cu
#define LX_TAB_T_CKCKEH             0xD0u
#define LX_TAB_PRE_MR(i)            (0x80u + 4u * (unsigned)(i))
#define LX_TAB_SW_MR(i)             (0xC0u + 4u * (unsigned)(i))
#define LX_TAB_DLY(i)               (0xE0u + 4u * (unsigned)(i))

#define LX_TAB_PRE_MR_MAX           16u
#define LX_TAB_SW_MR_MAX            4u
#define LX_TAB_NUM_DLY              8u

/* Table fields */
#define LX_TAB_TIMING_MASK          0x00000FFFu
#define LX_TAB_PHY_RL_MASK          0x0000000Fu
#define LX_TAB_T_REFI_MASK          0x0000FFFFu
#define LX_TAB_TCK_PS_MASK          0x0000FFFFu
#define LX_TAB_PMIC_CODE_MASK       0x000000FFu
#define LX_TAB_CLK_SEL_MASK         0x000000FFu
#define LX_MR_COUNT_PRE_SHIFT       0u
#define LX_MR_COUNT_PRE_MASK        0x0000001Fu
#define LX_MR_COUNT_SW_SHIFT        8u
#define LX_MR_COUNT_SW_MASK         0x00000700u
#define LX_MR_PAIR_ADDR_SHIFT       0u
#define LX_MR_PAIR_ADDR_MASK        0x000000FFu
#define LX_MR_PAIR_VALUE_SHIFT      8u
#define LX_MR_PAIR_VALUE_MASK       0x0000FF00u
#define LX_TAB_DLY_MASK             0x000000FFu

/* Delay code index is lane * 4 + kind */
#define LX_DLY_KIND_CA              0u
#define LX_DLY_KIND_WDQ             1u
#define LX_DLY_KIND_RDQ             2u
#define LX_DLY_KIND_RGATE           3u
#define LX_DLY_INDEX(lane, kind)    ((unsigned)(lane) * 4u + (unsigned)(kind))

/* -------------------------------------------------------------------------- */
/* Global register fields, masks in place                                     */
/* -------------------------------------------------------------------------- */
#define LX_INIT_BOOT_POINT_SHIFT    0u
#define LX_INIT_BOOT_POINT_MASK     0x00000003u
#define LX_INIT_START_SHIFT         8u
#define LX_INIT_START_MASK          0x00000100u

#define LX_STATE_INIT_DONE_SHIFT    0u
#define LX_STATE_INIT_DONE_MASK     0x00000001u
#define LX_STATE_CHANGE_BUSY_SHIFT  1u
#define LX_STATE_CHANGE_BUSY_MASK   0x00000002u
#define LX_STATE_POINT_SHIFT        2u
#define LX_STATE_POINT_MASK         0x0000000Cu
#define LX_STATE_FSP_OP_SHIFT       4u
#define LX_STATE_FSP_OP_MASK        0x00000010u
#define LX_STATE_FSP_WR_SHIFT       5u
#define LX_STATE_FSP_WR_MASK        0x00000020u
#define LX_STATE_POWER_SHIFT        6u
#define LX_STATE_POWER_MASK         0x000000C0u
#define LX_STATE_FATAL_SHIFT        8u
#define LX_STATE_FATAL_MASK         0x00000100u
#define LX_STATE_MR_BUSY_SHIFT      9u
#define LX_STATE_MR_BUSY_MASK       0x00000200u
#define LX_STATE_INIT_BUSY_SHIFT    10u
#define LX_STATE_INIT_BUSY_MASK     0x00000400u
#define LX_STATE_ROLE_SHIFT         11u
#define LX_STATE_ROLE_MASK          0x00001800u
#define LX_STATE_TRN_GRANT_SHIFT    13u
#define LX_STATE_TRN_GRANT_MASK     0x00002000u

#define LX_POWER_ACTIVE             0u
#define LX_POWER_PD                 1u
#define LX_POWER_SR                 2u
#define LX_POWER_SRPD               3u

#define LX_ROLE_STANDALONE          0u
#define LX_ROLE_LEADER              1u
#define LX_ROLE_FOLLOWER            2u

#define LX_ADDRMAP_BRC_SHIFT        0u
#define LX_ADDRMAP_BRC_MASK         0x00000001u
#define LX_ADDRMAP_BANK_XOR_SHIFT   1u
#define LX_ADDRMAP_BANK_XOR_MASK    0x00000002u

#define LX_QUEUE_WM_HIGH_SHIFT      0u
#define LX_QUEUE_WM_HIGH_MASK       0x0000003Fu
#define LX_QUEUE_WM_HIGH_RESET      24u
#define LX_QUEUE_WM_LOW_SHIFT       8u
#define LX_QUEUE_WM_LOW_MASK        0x00003F00u
#define LX_QUEUE_WM_LOW_RESET       8u
#define LX_QUEUE_AGE_CAP_SHIFT      16u
#define LX_QUEUE_AGE_CAP_MASK       0x03FF0000u
#define LX_QUEUE_AGE_CAP_RESET      256u

#define LX_QOS_PORT_SHIFT(n)        (2u * (unsigned)(n))
#define LX_QOS_PORT_MASK(n)         (0x3u << LX_QOS_PORT_SHIFT(n))

#define LX_PAGE_IDLE_CLOSE_SHIFT    0u
#define LX_PAGE_IDLE_CLOSE_MASK     0x0000FFFFu
#define LX_PAGE_IDLE_CLOSE_RESET    64u

#define LX_REFCTL_ALL_BANK_SHIFT    0u
#define LX_REFCTL_ALL_BANK_MASK     0x00000001u
#define LX_REFCTL_RATE_SHIFT        1u
#define LX_REFCTL_RATE_MASK         0x0000000Eu
#define LX_REFCTL_RATE_RESET        2u
#define LX_REFCTL_POSTPONE_SHIFT    8u
#define LX_REFCTL_POSTPONE_MASK     0x00007F00u
#define LX_REFCTL_POSTPONE_RESET    64u
#define LX_REFCTL_PULLIN_SHIFT      16u
#define LX_REFCTL_PULLIN_MASK       0x007F0000u
#define LX_REFCTL_PULLIN_RESET      64u

#define LX_RATE_QUARTER             0u
#define LX_RATE_HALF                1u
#define LX_RATE_ONE                 2u
#define LX_RATE_TWO                 3u
#define LX_RATE_FOUR                4u

#define LX_PDCTL_PD_IDLE_SHIFT      0u
#define LX_PDCTL_PD_IDLE_MASK       0x0000FFFFu

#define LX_SRCTL_SR_IDLE_SHIFT      0u
#define LX_SRCTL_SR_IDLE_MASK       0x00FFFFFFu
#define LX_SRCTL_SR_EN_SHIFT        31u
#define LX_SRCTL_SR_EN_MASK         0x80000000u

#define LX_INIT_T_SHIFT             0u
#define LX_INIT_T_MASK              0x0000FFFFu

#define LX_SPDESC_ADDR_SHIFT        0u
#define LX_SPDESC_ADDR_MASK         0x000000FFu
#define LX_SPDESC_ADDR_RESET        13u
#define LX_SPDESC_WR_BIT_SHIFT      8u
#define LX_SPDESC_WR_BIT_MASK       0x00000700u
#define LX_SPDESC_WR_BIT_RESET      6u
#define LX_SPDESC_OP_BIT_SHIFT      12u
#define LX_SPDESC_OP_BIT_MASK       0x00007000u
#define LX_SPDESC_OP_BIT_RESET      7u

#define LX_MRCMD_ADDR_SHIFT         0u
#define LX_MRCMD_ADDR_MASK          0x000000FFu
#define LX_MRCMD_VALUE_SHIFT        8u
#define LX_MRCMD_VALUE_MASK         0x0000FF00u
#define LX_MRCMD_READ_SHIFT         16u
#define LX_MRCMD_READ_MASK          0x00010000u
#define LX_MRCMD_GO_SHIFT           31u
#define LX_MRCMD_GO_MASK            0x80000000u

#define LX_MRRDATA_VALUE_SHIFT      0u
#define LX_MRRDATA_VALUE_MASK       0x000000FFu

#define LX_DLYCMD_INDEX_SHIFT       0u
#define LX_DLYCMD_INDEX_MASK        0x00000007u
#define LX_DLYCMD_VALUE_SHIFT       8u
#define LX_DLYCMD_VALUE_MASK        0x0000FF00u
#define LX_DLYCMD_WRITE_SHIFT       16u
#define LX_DLYCMD_WRITE_MASK        0x00010000u
#define LX_DLYCMD_GO_SHIFT          31u
#define LX_DLYCMD_GO_MASK           0x80000000u

#define LX_DLYDATA_VALUE_SHIFT      0u
#define LX_DLYDATA_VALUE_MASK       0x000000FFu

#define LX_TIMEOUT_SHIFT            0u
#define LX_TIMEOUT_MASK             0x000FFFFFu

#define LX_DVFS_TARGET_SHIFT        0u
#define LX_DVFS_TARGET_MASK         0x00000003u
#define LX_DVFS_RESULT_SHIFT        2u
#define LX_DVFS_RESULT_MASK         0x0000000Cu
#define LX_DVFS_CAUSE_SHIFT         4u
#define LX_DVFS_CAUSE_MASK          0x000000F0u

#define LX_TRNCTL_WIN_EN_SHIFT      0u
#define LX_TRNCTL_WIN_EN_MASK       0x00000001u
#define LX_TRNCTL_POST_EN_SHIFT     1u
#define LX_TRNCTL_POST_EN_MASK      0x00000002u

#define LX_TRN_LONGEST_SHIFT        0u
#define LX_TRN_LONGEST_MASK         0x0000FFFFu
#define LX_TRN_LONGEST_RESET        256u
#define LX_TRN_RELEASE_SHIFT        0u
#define LX_TRN_RELEASE_MASK         0x0000FFFFu
#define LX_TRN_RELEASE_RESET        64u

/* -------------------------------------------------------------------------- */
/* Change results and causes, as in DVFS and the request status               */
/* -------------------------------------------------------------------------- */
#define LX_RESULT_NONE              0u
#define LX_RESULT_DONE              1u
#define LX_RESULT_ABORTED           2u
#define LX_RESULT_REJECTED          3u

#define LX_CAUSE_NONE               0u
#define LX_CAUSE_PMIC_NACK          1u
#define LX_CAUSE_PMIC_TIMEOUT       2u
#define LX_CAUSE_CLK_NACK           3u
#define LX_CAUSE_CLK_TIMEOUT        4u
#define LX_CAUSE_DRAIN_TIMEOUT      5u
#define LX_CAUSE_PEER_TIMEOUT       6u
#define LX_CAUSE_UNINIT             7u
#define LX_CAUSE_FOLLOWER           8u
#define LX_CAUSE_LEADER_ABORT       9u
#define LX_CAUSE_FATAL              10u

/* -------------------------------------------------------------------------- */
/* IRQ_STATUS bits, also the bits of the two mask registers                   */
/* -------------------------------------------------------------------------- */
#define LX_IRQ_INIT_DONE            (1u << 0)
#define LX_IRQ_MR_DONE              (1u << 1)
#define LX_IRQ_CHG_DONE             (1u << 2)
#define LX_IRQ_CHG_ABORT            (1u << 3)
#define LX_IRQ_DECERR               (1u << 8)
#define LX_IRQ_RD_MISSING           (1u << 9)
#define LX_IRQ_RD_UNEXPECTED        (1u << 10)
#define LX_IRQ_APB_ERR              (1u << 11)
#define LX_IRQ_DVFS_REJECT          (1u << 12)
#define LX_IRQ_PMIC_NACK            (1u << 13)
#define LX_IRQ_PMIC_TIMEOUT         (1u << 14)
#define LX_IRQ_CLK_NACK             (1u << 15)
#define LX_IRQ_CLK_TIMEOUT          (1u << 16)
#define LX_IRQ_DRAIN_TIMEOUT        (1u << 17)
#define LX_IRQ_PEER_TIMEOUT         (1u << 18)
#define LX_IRQ_FATAL                (1u << 19)
#define LX_IRQ_DONE_LATE            (1u << 20)
#define LX_IRQ_TRN_TIMEOUT          (1u << 21)

#define LX_IRQ_EVENT_BITS           0x000000FFu
#define LX_IRQ_ERROR_BITS           0xFFFFFF00u

#endif /* LX_DMC_REGS_H */
