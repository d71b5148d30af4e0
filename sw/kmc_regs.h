#ifndef KMC_REGS_H
#define KMC_REGS_H

#include <stdint.h>

/* FIELD ACCESS */
#define KMC_FIELD(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)
#define KMC_GET(field, reg)     (((uint32_t)(reg) & field##_MASK) >> field##_SHIFT)

/* REGISTER OFFSETS */
#define KMC_ID                0x000u
#define KMC_CTRL              0x004u
#define KMC_STATUS            0x008u
#define KMC_COMMIT            0x00Cu
#define KMC_IRQ_STATUS        0x010u
#define KMC_IRQ_ENABLE        0x014u
#define KMC_MRR_RESULT        0x018u
#define KMC_UC_ENTRY          0x01Cu
#define KMC_TRAIN_TIMEOUT     0x020u
#define KMC_MAP(n)            (0x040u + 4u * (n))
#define KMC_QOS_CTRL(p)       (0x060u + 8u * (p))
#define KMC_QOS_RATE(p)       (0x064u + 8u * (p))
#define KMC_SCHED0            0x080u
#define KMC_SCHED1            0x084u
#define KMC_REF0              0x088u
#define KMC_REF1              0x08Cu
#define KMC_PWR0              0x090u
#define KMC_PWR1              0x094u
#define KMC_SWITCH_CTRL       0x098u
#define KMC_SWITCH_STATUS     0x09Cu
#define KMC_ECC_CTRL          0x0A0u
#define KMC_ECC_ERR_ADDR      0x0A4u
#define KMC_ECC_ERR_INFO      0x0A8u
#define KMC_ECC_SCRUB0        0x0ACu
#define KMC_ECC_SCRUB1        0x0B0u
#define KMC_REF_ERR           0x0B4u
#define KMC_CNT_RD            0x0C0u
#define KMC_CNT_WR            0x0C4u
#define KMC_CNT_REF           0x0C8u
#define KMC_CNT_ECC_CORR      0x0CCu
#define KMC_CNT_ECC_UNCORR    0x0D0u
#define KMC_CNT_DECERR        0x0D4u
#define KMC_CNT(n)            (0x400u + 4u * (n))
#define KMC_TSET(set, w)      (0x100u + 0x40u * (set) + 4u * (w))
#define KMC_UCODE(i)          (0x200u + 4u * (i))
#define KMC_MRWTBL(point, i)  (0x300u + 0x80u * (point) + 4u * (i))

#define KMC_ID_VALUE          0x4B4D4301u
#define KMC_MAP_WORDS         8u
#define KMC_TSET_WORDS        16u
#define KMC_UCODE_WORDS       64u
#define KMC_MRWTBL_ENTRIES    32u

/* CTRL */
#define KMC_CTRL_INIT_START            (1u << 0)
#define KMC_CTRL_ECC_ENABLE            (1u << 1)

/* STATUS */
#define KMC_STATUS_INIT_DONE           (1u << 0)
#define KMC_STATUS_INIT_BUSY           (1u << 1)
#define KMC_STATUS_INIT_ERROR          (1u << 2)
#define KMC_STATUS_TIMING_SEL          (1u << 4)
#define KMC_STATUS_SWITCH_BUSY         (1u << 8)
#define KMC_STATUS_SWITCH_ERROR        (1u << 9)

/* COMMIT */
#define KMC_COMMIT_APPLY               (1u << 0)

/* IRQ_STATUS AND IRQ_ENABLE */
#define KMC_IRQ_INIT_DONE              (1u << 0)
#define KMC_IRQ_TRAIN_TIMEOUT          (1u << 1)
#define KMC_IRQ_ECC_CORRECTED          (1u << 2)
#define KMC_IRQ_ECC_UNCORRECTED        (1u << 3)
#define KMC_IRQ_SWITCH_DONE            (1u << 4)
#define KMC_IRQ_SWITCH_ERROR           (1u << 5)
#define KMC_IRQ_REF_OVERRUN            (1u << 6)
#define KMC_IRQ_ALL                    0x7Fu

/* MRR_RESULT */
#define KMC_MRR_RESULT_CH0_SHIFT       0
#define KMC_MRR_RESULT_CH0_MASK        0x000000FFu
#define KMC_MRR_RESULT_CH1_SHIFT       8
#define KMC_MRR_RESULT_CH1_MASK        0x0000FF00u

/* UC_ENTRY */
#define KMC_UC_ENTRY_INIT_SHIFT        0
#define KMC_UC_ENTRY_INIT_MASK         0x0000003Fu
#define KMC_UC_ENTRY_SWITCH_PRE_SHIFT  8
#define KMC_UC_ENTRY_SWITCH_PRE_MASK   0x00003F00u
#define KMC_UC_ENTRY_SWITCH_POST_SHIFT 16
#define KMC_UC_ENTRY_SWITCH_POST_MASK  0x003F0000u
#define KMC_UC_ENTRY_TRAIN_SHIFT       24
#define KMC_UC_ENTRY_TRAIN_MASK        0x3F000000u

/* TRAIN_TIMEOUT */
#define KMC_TRAIN_TIMEOUT_CYCLES_SHIFT 0
#define KMC_TRAIN_TIMEOUT_CYCLES_MASK  0x00FFFFFFu

/* MAP0 TO MAP2, BIT POSITIONS 6 TO 39 */
#define KMC_MAP0_CH_SHIFT              0
#define KMC_MAP0_CH_MASK               0x0000003Fu
#define KMC_MAP0_RANK_SHIFT            8
#define KMC_MAP0_RANK_MASK             0x00003F00u
#define KMC_MAP0_BG0_SHIFT             16
#define KMC_MAP0_BG0_MASK              0x003F0000u
#define KMC_MAP0_BG1_SHIFT             24
#define KMC_MAP0_BG1_MASK              0x3F000000u
#define KMC_MAP1_BA0_SHIFT             0
#define KMC_MAP1_BA0_MASK              0x0000003Fu
#define KMC_MAP1_BA1_SHIFT             8
#define KMC_MAP1_BA1_MASK              0x00003F00u
#define KMC_MAP1_ROW_SHIFT             16
#define KMC_MAP1_ROW_MASK              0x003F0000u
#define KMC_MAP1_LCOL_SHIFT            24
#define KMC_MAP1_LCOL_MASK             0x3F000000u
#define KMC_MAP2_ROW_BITS_SHIFT        0
#define KMC_MAP2_ROW_BITS_MASK         0x0000001Fu
#define KMC_MAP2_CAP_LOG2_SHIFT        8
#define KMC_MAP2_CAP_LOG2_MASK         0x00003F00u

/* MAP3 TO MAP7, HASH MASKS OVER ADDRESS BITS 39:8 */
#define KMC_MAP_HASH_CH                3u
#define KMC_MAP_HASH_BG0               4u
#define KMC_MAP_HASH_BG1               5u
#define KMC_MAP_HASH_BA0               6u
#define KMC_MAP_HASH_BA1               7u

/* QOS_CTRL AND QOS_RATE */
#define KMC_QOS_CTRL_HI_MIN_SHIFT      0
#define KMC_QOS_CTRL_HI_MIN_MASK       0x0000000Fu
#define KMC_QOS_CTRL_MID_MIN_SHIFT     4
#define KMC_QOS_CTRL_MID_MIN_MASK      0x000000F0u
#define KMC_QOS_CTRL_AGE_LIMIT_SHIFT   8
#define KMC_QOS_CTRL_AGE_LIMIT_MASK    0x0000FF00u
#define KMC_QOS_CTRL_MODE_SHIFT        16
#define KMC_QOS_CTRL_MODE_MASK         0x00030000u
#define KMC_QOS_CTRL_URGENT_EN         (1u << 20)
#define KMC_QOS_MODE_OFF               0u
#define KMC_QOS_MODE_DEMOTE            1u
#define KMC_QOS_MODE_THROTTLE          2u
#define KMC_QOS_RATE_RATE_SHIFT        0
#define KMC_QOS_RATE_RATE_MASK         0x00000FFFu
#define KMC_QOS_RATE_BURST_SHIFT       16
#define KMC_QOS_RATE_BURST_MASK        0x0FFF0000u

/* SCHED0 AND SCHED1 */
#define KMC_SCHED0_WM_HIGH_SHIFT       0
#define KMC_SCHED0_WM_HIGH_MASK        0x0000003Fu
#define KMC_SCHED0_WM_LOW_SHIFT        8
#define KMC_SCHED0_WM_LOW_MASK         0x00003F00u
#define KMC_SCHED0_IDLE_CLOSE_SHIFT    16
#define KMC_SCHED0_IDLE_CLOSE_MASK     0xFFFF0000u
#define KMC_SCHED1_RD_AGE_CAP_SHIFT    0
#define KMC_SCHED1_RD_AGE_CAP_MASK     0x0000FFFFu
#define KMC_SCHED1_WR_AGE_CAP_SHIFT    16
#define KMC_SCHED1_WR_AGE_CAP_MASK     0xFFFF0000u

/* REF0 AND REF1 */
#define KMC_REF0_ENABLE                (1u << 0)
#define KMC_REF0_POSTPONE_SHIFT        4
#define KMC_REF0_POSTPONE_MASK         0x000000F0u
#define KMC_REF0_PULLIN_SHIFT          8
#define KMC_REF0_PULLIN_MASK           0x00000F00u
#define KMC_REF0_MR4_ENABLE            (1u << 12)
#define KMC_REF1_POLL_SHIFT            0
#define KMC_REF1_POLL_MASK             0xFFFFFFFFu

/* PWR0 AND PWR1 */
#define KMC_PWR0_PD_IDLE_SHIFT         0
#define KMC_PWR0_PD_IDLE_MASK          0x0000FFFFu
#define KMC_PWR0_SR_IDLE_SHIFT         16
#define KMC_PWR0_SR_IDLE_MASK          0xFFFF0000u
#define KMC_PWR1_PD_ENABLE             (1u << 0)
#define KMC_PWR1_SR_ENABLE             (1u << 1)
#define KMC_PWR1_SW_SR_REQUEST         (1u << 2)

/* SWITCH_CTRL AND SWITCH_STATUS */
#define KMC_SWITCH_CTRL_START          (1u << 0)
#define KMC_SWITCH_STATUS_BUSY         (1u << 0)
#define KMC_SWITCH_STATUS_ERROR        (1u << 1)
#define KMC_SWITCH_STATUS_COST_SHIFT   16
#define KMC_SWITCH_STATUS_COST_MASK    0xFFFF0000u

/* ECC_CTRL, ECC_SCRUB0 AND ECC_SCRUB1 */
#define KMC_ECC_CTRL_SCRUB_ENABLE      (1u << 0)
#define KMC_ECC_CTRL_SCRUB_INTERVAL_SHIFT 8
#define KMC_ECC_CTRL_SCRUB_INTERVAL_MASK  0xFFFFFF00u
#define KMC_ECC_SCRUB0_ROW_FIRST_SHIFT 0
#define KMC_ECC_SCRUB0_ROW_FIRST_MASK  0x0003FFFFu
#define KMC_ECC_SCRUB1_ROW_LAST_SHIFT  0
#define KMC_ECC_SCRUB1_ROW_LAST_MASK   0x0003FFFFu

/* ECC_ERR_ADDR AND ECC_ERR_INFO */
#define KMC_ECC_ERR_ADDR_LCOL_SHIFT    0
#define KMC_ECC_ERR_ADDR_LCOL_MASK     0x0000001Fu
#define KMC_ECC_ERR_ADDR_ROW_SHIFT     5
#define KMC_ECC_ERR_ADDR_ROW_MASK      0x007FFFE0u
#define KMC_ECC_ERR_ADDR_BANK_SHIFT    23
#define KMC_ECC_ERR_ADDR_BANK_MASK     0x07800000u
#define KMC_ECC_ERR_ADDR_RANK          (1u << 27)
#define KMC_ECC_ERR_INFO_VALID         (1u << 31)
#define KMC_ECC_ERR_INFO_OVERFLOW      (1u << 30)
#define KMC_ECC_ERR_INFO_KIND_SHIFT    8
#define KMC_ECC_ERR_INFO_KIND_MASK     0x00000300u
#define KMC_ECC_ERR_INFO_WORD_SHIFT    4
#define KMC_ECC_ERR_INFO_WORD_MASK     0x00000070u
#define KMC_ECC_ERR_INFO_CHANNEL_SHIFT 0
#define KMC_ECC_ERR_INFO_CHANNEL_MASK  0x00000003u
#define KMC_ECC_KIND_READ              0u
#define KMC_ECC_KIND_RMW               1u
#define KMC_ECC_KIND_SCRUB             2u

/* REF_ERR */
#define KMC_REF_ERR_VALID              (1u << 31)
#define KMC_REF_ERR_OVERFLOW           (1u << 30)
#define KMC_REF_ERR_RANK               (1u << 4)
#define KMC_REF_ERR_CHANNEL_SHIFT      0
#define KMC_REF_ERR_CHANNEL_MASK       0x00000003u

/* COUNTER BLOCK, INDEX n AT KMC_CNT(n); THE FIRST SIX ALSO AT CNT_RD TO CNT_DECERR */
#define KMC_CNT_IDX_RD                 0u
#define KMC_CNT_IDX_WR                 1u
#define KMC_CNT_IDX_REF                2u
#define KMC_CNT_IDX_ECC_CORR           3u
#define KMC_CNT_IDX_ECC_UNCORR         4u
#define KMC_CNT_IDX_DECERR             5u
#define KMC_CNT_IDX_REFAB              6u
#define KMC_CNT_IDX_REFPB              7u
#define KMC_CNT_IDX_REFP2B             8u
#define KMC_CNT_IDX_REF_POSTPONED      9u
#define KMC_CNT_IDX_REF_PULLIN         10u
#define KMC_CNT_IDX_PDE                11u
#define KMC_CNT_IDX_SRE                12u
#define KMC_CNT_IDX_SWITCH_DONE        13u
#define KMC_CNT_IDX_SWITCH_REFUSED     14u
#define KMC_CNT_IDX_TRAIN_TIMEOUT      15u
#define KMC_CNT_IDX_ECC_POISON         16u
#define KMC_CNT_IDX_SCRUB_CORR         17u
#define KMC_CNT_IDX_SCRUB_DROP         18u
#define KMC_CNT_IDX_REF_OVERRUN        19u
#define KMC_CNT_IDX_PORT_RD(p)         (24u + 2u * (p))
#define KMC_CNT_IDX_PORT_WR(p)         (25u + 2u * (p))

/* TIMING SET, WORD INDEX AND FIELD IN THAT WORD */
#define KMC_T_RCD_WORD       0u
#define KMC_T_RCD_SHIFT      0
#define KMC_T_RCD_MASK       0x000000FFu
#define KMC_T_RPPB_WORD      0u
#define KMC_T_RPPB_SHIFT     8
#define KMC_T_RPPB_MASK      0x0000FF00u
#define KMC_T_RPAB_WORD      0u
#define KMC_T_RPAB_SHIFT     16
#define KMC_T_RPAB_MASK      0x00FF0000u
#define KMC_T_RAS_WORD       0u
#define KMC_T_RAS_SHIFT      24
#define KMC_T_RAS_MASK       0xFF000000u
#define KMC_T_RC_WORD        1u
#define KMC_T_RC_SHIFT       0
#define KMC_T_RC_MASK        0x000000FFu
#define KMC_T_RRD_WORD       1u
#define KMC_T_RRD_SHIFT      8
#define KMC_T_RRD_MASK       0x0000FF00u
#define KMC_T_FAW_WORD       1u
#define KMC_T_FAW_SHIFT      16
#define KMC_T_FAW_MASK       0x00FF0000u
#define KMC_T_RTP_WORD       1u
#define KMC_T_RTP_SHIFT      24
#define KMC_T_RTP_MASK       0xFF000000u
#define KMC_T_CCDS_WORD      2u
#define KMC_T_CCDS_SHIFT     0
#define KMC_T_CCDS_MASK      0x000000FFu
#define KMC_T_CCDL_WORD      2u
#define KMC_T_CCDL_SHIFT     8
#define KMC_T_CCDL_MASK      0x0000FF00u
#define KMC_T_WTRS_WORD      2u
#define KMC_T_WTRS_SHIFT     16
#define KMC_T_WTRS_MASK      0x00FF0000u
#define KMC_T_WTRL_WORD      2u
#define KMC_T_WTRL_SHIFT     24
#define KMC_T_WTRL_MASK      0xFF000000u
#define KMC_T_WR_WORD        3u
#define KMC_T_WR_SHIFT       0
#define KMC_T_WR_MASK        0x000000FFu
#define KMC_T_RTW_WORD       3u
#define KMC_T_RTW_SHIFT      8
#define KMC_T_RTW_MASK       0x0000FF00u
#define KMC_T_CCDR_WORD      3u
#define KMC_T_CCDR_SHIFT     16
#define KMC_T_CCDR_MASK      0x00FF0000u
#define KMC_T_MRD_WORD       3u
#define KMC_T_MRD_SHIFT      24
#define KMC_T_MRD_MASK       0xFF000000u
#define KMC_T_MRW_WORD       4u
#define KMC_T_MRW_SHIFT      0
#define KMC_T_MRW_MASK       0x000000FFu
#define KMC_T_MRR_WORD       4u
#define KMC_T_MRR_SHIFT      8
#define KMC_T_MRR_MASK       0x0000FF00u
#define KMC_T_XP_WORD        4u
#define KMC_T_XP_SHIFT       16
#define KMC_T_XP_MASK        0x00FF0000u
#define KMC_T_CKE_WORD       4u
#define KMC_T_CKE_SHIFT      24
#define KMC_T_CKE_MASK       0xFF000000u
#define KMC_T_RFCAB_WORD     5u
#define KMC_T_RFCAB_SHIFT    0
#define KMC_T_RFCAB_MASK     0x00000FFFu
#define KMC_T_RFCPB_WORD     5u
#define KMC_T_RFCPB_SHIFT    16
#define KMC_T_RFCPB_MASK     0x0FFF0000u
#define KMC_T_XSR_WORD       6u
#define KMC_T_XSR_SHIFT      0
#define KMC_T_XSR_MASK       0x00000FFFu
#define KMC_T_SR_WORD        6u
#define KMC_T_SR_SHIFT       16
#define KMC_T_SR_MASK        0x0FFF0000u
#define KMC_T_PBR2PBR_WORD   7u
#define KMC_T_PBR2PBR_SHIFT  0
#define KMC_T_PBR2PBR_MASK   0x000000FFu
#define KMC_T_PBR2ACT_WORD   7u
#define KMC_T_PBR2ACT_SHIFT  8
#define KMC_T_PBR2ACT_MASK   0x0000FF00u
#define KMC_T_WL_WORD        7u
#define KMC_T_WL_SHIFT       16
#define KMC_T_WL_MASK        0x00FF0000u
#define KMC_T_RL_WORD        7u
#define KMC_T_RL_SHIFT       24
#define KMC_T_RL_MASK        0xFF000000u
#define KMC_T_REFI_WORD      8u
#define KMC_T_REFI_SHIFT     0
#define KMC_T_REFI_MASK      0x0000FFFFu
#define KMC_T_REFIPB_WORD    8u
#define KMC_T_REFIPB_SHIFT   16
#define KMC_T_REFIPB_MASK    0xFFFF0000u
#define KMC_T_REFIP2B_WORD   9u
#define KMC_T_REFIP2B_SHIFT  0
#define KMC_T_REFIP2B_MASK   0x0000FFFFu
#define KMC_T_REFGRAN_WORD   9u
#define KMC_T_REFGRAN_SHIFT  16
#define KMC_T_REFGRAN_MASK   0x00030000u
#define KMC_T_POINT_WORD     10u
#define KMC_T_POINT_SHIFT    0
#define KMC_T_POINT_MASK     0x00000003u

#define KMC_REFGRAN_AB       0u
#define KMC_REFGRAN_PB       1u
#define KMC_REFGRAN_P2B      2u

/* COMMAND CODES FOR THE MICROCODE CMD INSTRUCTION */
#define KMC_CMD_PREA         5u
#define KMC_CMD_REFAB        6u
#define KMC_CMD_PDE          9u
#define KMC_CMD_PDX          10u
#define KMC_CMD_SRE          11u
#define KMC_CMD_SRX          12u

/* MICROCODE */
#define KMC_UC_OP_SHIFT      28
#define KMC_UC_OP_MASK       0xF0000000u
#define KMC_UC_RANKS_SHIFT   24
#define KMC_UC_RANKS_MASK    0x03000000u
#define KMC_UC_WAIT_SHIFT    0
#define KMC_UC_WAIT_MASK     0x00FFFFFFu
#define KMC_UC_MRA_SHIFT     8
#define KMC_UC_MRA_MASK      0x0000FF00u
#define KMC_UC_MRD_SHIFT     0
#define KMC_UC_MRD_MASK      0x000000FFu
#define KMC_UC_FIRST_SHIFT   0
#define KMC_UC_FIRST_MASK    0x0000001Fu
#define KMC_UC_COUNT_SHIFT   8
#define KMC_UC_COUNT_MASK    0x00003F00u
#define KMC_UC_STEP_SHIFT    0
#define KMC_UC_STEP_MASK     0x0000000Fu
#define KMC_UC_TARGET_SHIFT  0
#define KMC_UC_TARGET_MASK   0x0000003Fu
#define KMC_UC_CMD_SHIFT     0
#define KMC_UC_CMD_MASK      0x0000000Fu

#define KMC_UC_OP_END        0u
#define KMC_UC_OP_WAIT       1u
#define KMC_UC_OP_RESET      2u
#define KMC_UC_OP_MRWTBL     3u
#define KMC_UC_OP_MRWIMM     4u
#define KMC_UC_OP_MRR        5u
#define KMC_UC_OP_TRAIN      6u
#define KMC_UC_OP_WAITPHY    7u
#define KMC_UC_OP_CALL       8u
#define KMC_UC_OP_RET        9u
#define KMC_UC_OP_CMD        10u

/* Rank masks: bit 0 is rank 0, bit 1 is rank 1 */
#define KMC_UC_END()                 KMC_FIELD(KMC_UC_OP, KMC_UC_OP_END)
#define KMC_UC_WAIT(cycles) \
    (KMC_FIELD(KMC_UC_OP, KMC_UC_OP_WAIT) | KMC_FIELD(KMC_UC_WAIT, cycles))
#define KMC_UC_RESET(level) \
    (KMC_FIELD(KMC_UC_OP, KMC_UC_OP_RESET) | ((uint32_t)(level) & 1u))
#define KMC_UC_MRWTBL(first, count) \
    (KMC_FIELD(KMC_UC_OP, KMC_UC_OP_MRWTBL) | KMC_FIELD(KMC_UC_FIRST, first) | \
     KMC_FIELD(KMC_UC_COUNT, count))
#define KMC_UC_MRWIMM(ranks, mra, mrd) \
    (KMC_FIELD(KMC_UC_OP, KMC_UC_OP_MRWIMM) | KMC_FIELD(KMC_UC_RANKS, ranks) | \
     KMC_FIELD(KMC_UC_MRA, mra) | KMC_FIELD(KMC_UC_MRD, mrd))
#define KMC_UC_MRR(ranks, mra) \
    (KMC_FIELD(KMC_UC_OP, KMC_UC_OP_MRR) | KMC_FIELD(KMC_UC_RANKS, ranks) | \
     KMC_FIELD(KMC_UC_MRA, mra))
#define KMC_UC_TRAIN(step) \
    (KMC_FIELD(KMC_UC_OP, KMC_UC_OP_TRAIN) | KMC_FIELD(KMC_UC_STEP, step))
#define KMC_UC_WAITPHY()             KMC_FIELD(KMC_UC_OP, KMC_UC_OP_WAITPHY)
#define KMC_UC_CALL(target) \
    (KMC_FIELD(KMC_UC_OP, KMC_UC_OP_CALL) | KMC_FIELD(KMC_UC_TARGET, target))
#define KMC_UC_RET()                 KMC_FIELD(KMC_UC_OP, KMC_UC_OP_RET)
#define KMC_UC_CMD(ranks, command) \
    (KMC_FIELD(KMC_UC_OP, KMC_UC_OP_CMD) | KMC_FIELD(KMC_UC_RANKS, ranks) | \
     KMC_FIELD(KMC_UC_CMD, command))

/* MRW TABLE ENTRY */
#define KMC_MRW_VALID        (1u << 31)
#define KMC_MRW_RANKS_SHIFT  24
#define KMC_MRW_RANKS_MASK   0x03000000u
#define KMC_MRW_MRA_SHIFT    8
#define KMC_MRW_MRA_MASK     0x0000FF00u
#define KMC_MRW_MRD_SHIFT    0
#define KMC_MRW_MRD_MASK     0x000000FFu

#define KMC_MRW_ENTRY(ranks, mra, mrd) \
    (KMC_MRW_VALID | KMC_FIELD(KMC_MRW_RANKS, ranks) | KMC_FIELD(KMC_MRW_MRA, mra) | \
     KMC_FIELD(KMC_MRW_MRD, mrd))

#endif
