#ifndef FLY_TRN_REGS_H
#define FLY_TRN_REGS_H

#include <stdint.h>

/* register offsets */
#define FLY_TRN_CMD                 0x000u
#define FLY_TRN_TRAIN               0x004u
#define FLY_TRN_DEV                 0x008u
#define FLY_TRN_TRK_CTRL            0x00cu
#define FLY_TRN_TRN_DEADLINE        0x010u
#define FLY_TRN_TRK_DEADLINE        0x014u
#define FLY_TRN_OSC_LIMIT           0x018u
#define FLY_TRN_VOTE                0x01cu
#define FLY_TRN_MR_A                0x020u
#define FLY_TRN_MR_B                0x024u
#define FLY_TRN_LFSR_SEED           0x028u
#define FLY_TRN_DEF0                0x030u
#define FLY_TRN_DEF1                0x034u
#define FLY_TRN_DEF2                0x038u
#define FLY_TRN_STATUS              0x040u
#define FLY_TRN_IRQ_STATUS          0x044u
#define FLY_TRN_IRQ_ENABLE          0x048u
#define FLY_TRN_LANE_ERR            0x04cu
#define FLY_TRN_EYE_WIDTH           0x050u
#define FLY_TRN_EYE_VREF            0x054u
#define FLY_TRN_ID                  0x05cu
#define FLY_TRN_OSC_COUNT(ch, rank) (0x060u + 8u * (uint32_t)(ch) + 4u * (uint32_t)(rank))
#define FLY_TRN_WIN_ADDR            0x080u
#define FLY_TRN_WIN_CMD             0x084u
#define FLY_TRN_WIN_DATA_LO         0x088u
#define FLY_TRN_WIN_DATA_HI         0x08cu
#define FLY_TRN_SWEEP(step)         (0x100u + 0x10u * (uint32_t)(step))
#define FLY_TRN_SP(sp)              (0x200u + 0x20u * (uint32_t)(sp))

#define FLY_TRN_ID_VALUE            0x464c5401u
#define FLY_TRN_NUM_SP              3u
#define FLY_TRN_NUM_STEPS           6u
#define FLY_TRN_SWEEP_STEPS         5u

/* field helpers */
#define FLY_TRN_MASK(width)              ((uint32_t)(((uint64_t)1 << (width)) - 1u))
#define FLY_TRN_FIELD(value, lsb, width) (((uint32_t)(value) & FLY_TRN_MASK(width)) << (lsb))
#define FLY_TRN_GET(reg, lsb, width)     (((uint32_t)(reg) >> (lsb)) & FLY_TRN_MASK(width))

/* training steps, bit n of TRAIN.STEPS and index of FLY_TRN_SWEEP */
#define FLY_TRN_STEP_CBT            0u
#define FLY_TRN_STEP_WL             1u
#define FLY_TRN_STEP_GATE           2u
#define FLY_TRN_STEP_RDEYE          3u
#define FLY_TRN_STEP_WREYE          4u
#define FLY_TRN_STEP_BASE           5u

/* CMD, write only, one bit per command */
#define FLY_TRN_CMD_START           (1u << 0)
#define FLY_TRN_CMD_ABORT           (1u << 1)
#define FLY_TRN_CMD_FILL            (1u << 2)
#define FLY_TRN_CMD_RECENTER        (1u << 3)
#define FLY_TRN_CMD_OSC_NOW         (1u << 4)

/* TRAIN */
#define FLY_TRN_TRAIN_STEPS_SHIFT   0u
#define FLY_TRN_TRAIN_STEPS_MASK    (0x3fu << FLY_TRN_TRAIN_STEPS_SHIFT)
#define FLY_TRN_TRAIN_SP_SHIFT      8u
#define FLY_TRN_TRAIN_SP_MASK       (0x3u << FLY_TRN_TRAIN_SP_SHIFT)
#define FLY_TRN_TRAIN_RANKS_SHIFT   12u
#define FLY_TRN_TRAIN_RANKS_MASK    (0x3u << FLY_TRN_TRAIN_RANKS_SHIFT)
#define FLY_TRN_TRAIN_CHS_SHIFT     16u
#define FLY_TRN_TRAIN_CHS_MASK      (0x3u << FLY_TRN_TRAIN_CHS_SHIFT)
#define FLY_TRN_TRAIN_WIN_PER_STEP  (1u << 20)

/* DEV */
#define FLY_TRN_DEV_RANKS_SHIFT     0u
#define FLY_TRN_DEV_RANKS_MASK      (0x3u << FLY_TRN_DEV_RANKS_SHIFT)
#define FLY_TRN_DEV_BYTE_MODE       (1u << 4)

/* TRK_CTRL */
#define FLY_TRN_TRK_OSC_EN          (1u << 0)
#define FLY_TRN_TRK_OSC_TIMER       (1u << 1)
#define FLY_TRN_TRK_RD_EN           (1u << 2)
#define FLY_TRN_TRK_GATE_EN         (1u << 3)
#define FLY_TRN_TRK_AFTER_SWITCH    (1u << 4)
#define FLY_TRN_TRK_RECENTER_AFTER  (1u << 5)
#define FLY_TRN_TRK_SPAN_SHIFT      8u
#define FLY_TRN_TRK_SPAN_MASK       (0xffu << FLY_TRN_TRK_SPAN_SHIFT)

/* TRK_DEADLINE */
#define FLY_TRN_TRK_DEADLINE_SHIFT  0u
#define FLY_TRN_TRK_DEADLINE_MASK   (0xffffu << FLY_TRN_TRK_DEADLINE_SHIFT)
#define FLY_TRN_TIMEOUT_SHIFT       16u
#define FLY_TRN_TIMEOUT_MASK        (0xffu << FLY_TRN_TIMEOUT_SHIFT)

/* OSC_LIMIT: threshold in codes, limit in whole picoseconds */
#define FLY_TRN_OSC_THRESHOLD_SHIFT 0u
#define FLY_TRN_OSC_THRESHOLD_MASK  (0xfffu << FLY_TRN_OSC_THRESHOLD_SHIFT)
#define FLY_TRN_OSC_LIMIT_SHIFT     16u
#define FLY_TRN_OSC_LIMIT_MASK      (0xfffu << FLY_TRN_OSC_LIMIT_SHIFT)

/* VOTE */
#define FLY_TRN_VOTE_THRESHOLD_SHIFT 0u
#define FLY_TRN_VOTE_THRESHOLD_MASK  (0xffu << FLY_TRN_VOTE_THRESHOLD_SHIFT)
#define FLY_TRN_GATE_THRESHOLD_SHIFT 8u
#define FLY_TRN_GATE_THRESHOLD_MASK  (0xffu << FLY_TRN_GATE_THRESHOLD_SHIFT)
#define FLY_TRN_GAP_TIMEOUT_SHIFT    16u
#define FLY_TRN_GAP_TIMEOUT_MASK     (0xffffu << FLY_TRN_GAP_TIMEOUT_SHIFT)

/* MR_A, MR_B */
#define FLY_TRN_MR13_SHIFT          0u
#define FLY_TRN_MR15_SHIFT          8u
#define FLY_TRN_MR20_SHIFT          16u
#define FLY_TRN_MR32_SHIFT          24u
#define FLY_TRN_MR40_SHIFT          0u
#define FLY_TRN_CBT_PAT0_SHIFT      8u
#define FLY_TRN_CBT_PAT1_SHIFT      16u
#define FLY_TRN_MR_MASK             0xffu
#define FLY_TRN_CBT_PAT_MASK        0x3fu

/* DEF0, DEF1, DEF2: default fill codes */
#define FLY_TRN_DEF_CA_SHIFT        0u
#define FLY_TRN_DEF_CS_SHIFT        8u
#define FLY_TRN_DEF_WR_DQS_SHIFT    16u
#define FLY_TRN_DEF_GATE_SHIFT      24u
#define FLY_TRN_DEF_RD_DQS_SHIFT    0u
#define FLY_TRN_DEF_DQ_SHIFT        8u
#define FLY_TRN_DEF_RD_VREF_SHIFT   16u
#define FLY_TRN_DEF_VREF_DQ_SHIFT   24u
#define FLY_TRN_DEF_VREF_CA_SHIFT   0u
#define FLY_TRN_CODE_MASK           0xffu

/* STATUS */
#define FLY_TRN_STATUS_BUSY         (1u << 0)
#define FLY_TRN_STATUS_TRK_BUSY     (1u << 1)
#define FLY_TRN_STATUS_WINDOW       (1u << 2)
#define FLY_TRN_STATUS_FC_BUSY      (1u << 3)
#define FLY_TRN_STATUS_FILL_BUSY    (1u << 4)
#define FLY_TRN_STATUS_WIN_BUSY     (1u << 5)
#define FLY_TRN_STATUS_SP_SHIFT     8u
#define FLY_TRN_STATUS_SP_MASK      (0x3u << FLY_TRN_STATUS_SP_SHIFT)
#define FLY_TRN_STATUS_STEP_SHIFT   12u
#define FLY_TRN_STATUS_STEP_MASK    (0x7u << FLY_TRN_STATUS_STEP_SHIFT)
#define FLY_TRN_STATUS_RANK         (1u << 16)
#define FLY_TRN_STATUS_SR(ch, rank) (1u << (20u + 2u * (ch) + (rank)))

/* IRQ_STATUS, IRQ_ENABLE: errors at [9:0], events at [18:16] */
#define FLY_TRN_IRQ_EYE             (1u << 0)
#define FLY_TRN_IRQ_EDGE            (1u << 1)
#define FLY_TRN_IRQ_TIMEOUT         (1u << 2)
#define FLY_TRN_IRQ_DEADLINE        (1u << 3)
#define FLY_TRN_IRQ_WITHDRAW        (1u << 4)
#define FLY_TRN_IRQ_START           (1u << 5)
#define FLY_TRN_IRQ_OSC_LIMIT       (1u << 6)
#define FLY_TRN_IRQ_OSC_COUNT       (1u << 7)
#define FLY_TRN_IRQ_CLAMP           (1u << 8)
#define FLY_TRN_IRQ_SR_SKIP         (1u << 9)
#define FLY_TRN_IRQ_DONE            (1u << 16)
#define FLY_TRN_IRQ_ROUND           (1u << 17)
#define FLY_TRN_IRQ_SWITCH          (1u << 18)
#define FLY_TRN_IRQ_ERRORS          0x000003ffu
#define FLY_TRN_IRQ_EVENTS          0x00070000u

/* LANE_ERR, EYE_WIDTH, EYE_VREF: per channel and lane */
#define FLY_TRN_LANE_ERR_EYE(ch, lane)  (1u << (2u * (ch) + (lane)))
#define FLY_TRN_LANE_ERR_EDGE(ch, lane) (1u << (8u + 2u * (ch) + (lane)))
#define FLY_TRN_EYE_SHIFT(ch, lane)     (16u * (ch) + 8u * (lane))

/* OSC_COUNT(ch, rank): last count of each lane */
#define FLY_TRN_OSC_COUNT_SHIFT(lane)   (16u * (lane))
#define FLY_TRN_OSC_COUNT_MASK          0xffffu

/* WIN_ADDR: code store word {sp, ch, rank, word} */
#define FLY_TRN_WIN_WORD_SHIFT      0u
#define FLY_TRN_WIN_RANK_SHIFT      3u
#define FLY_TRN_WIN_CH_SHIFT        4u
#define FLY_TRN_WIN_SP_SHIFT        5u
#define FLY_TRN_WIN_ADDR_MASK       0x7fu
#define FLY_TRN_WIN_ADDRESS(sp, ch, rank, word) \
  (FLY_TRN_FIELD(sp, FLY_TRN_WIN_SP_SHIFT, 2) | FLY_TRN_FIELD(ch, FLY_TRN_WIN_CH_SHIFT, 1) | \
   FLY_TRN_FIELD(rank, FLY_TRN_WIN_RANK_SHIFT, 1) | FLY_TRN_FIELD(word, FLY_TRN_WIN_WORD_SHIFT, 3))

/* WIN_CMD, write only */
#define FLY_TRN_WIN_READ            (1u << 0)
#define FLY_TRN_WIN_WRITE           (1u << 1)

/* code store words */
#define FLY_TRN_WORD_RD_DQ0         0u
#define FLY_TRN_WORD_RD_DQ1         1u
#define FLY_TRN_WORD_WR_DQ0         2u
#define FLY_TRN_WORD_WR_DQ1         3u
#define FLY_TRN_WORD_DMI_DQS        4u
#define FLY_TRN_WORD_READ           5u
#define FLY_TRN_WORD_REF            6u
#define FLY_TRN_WORD_CA             7u

/* words REF and CA, bit offsets in the 64-bit word */
#define FLY_TRN_REF_D0_SHIFT(lane)      (16u * (uint32_t)(lane))
#define FLY_TRN_REF_E0_RD_SHIFT(lane)   (32u + 16u * (uint32_t)(lane))
#define FLY_TRN_CA_CODE_SHIFT           0u
#define FLY_TRN_CA_CS_SHIFT             8u
#define FLY_TRN_CA_VREF_SHIFT           16u
#define FLY_TRN_CA_E0_GATE_SHIFT(lane)  (24u + 16u * (uint32_t)(lane))

/* d0, e0_rd and e0_gate in 1/16 ps, e0 signed, d0 of 0 not tracked */
#define FLY_TRN_REF_MASK                0xffffu
#define FLY_TRN_PS_FRAC                 4u

/* sweep words, offsets from FLY_TRN_SWEEP(step) */
#define FLY_TRN_SW_CODE             0x0u
#define FLY_TRN_SW_VREF             0x4u
#define FLY_TRN_SW_RULE             0x8u
#define FLY_TRN_SW_CODE_START_SHIFT 0u
#define FLY_TRN_SW_CODE_END_SHIFT   8u
#define FLY_TRN_SW_CODE_STEP_SHIFT  16u
#define FLY_TRN_SW_REPEATS_SHIFT    24u
#define FLY_TRN_SW_REPEATS_MASK     (0xfu << FLY_TRN_SW_REPEATS_SHIFT)
#define FLY_TRN_SW_VREF_START_SHIFT 0u
#define FLY_TRN_SW_VREF_END_SHIFT   8u
#define FLY_TRN_SW_VREF_STEP_SHIFT  16u
#define FLY_TRN_SW_VREF_EN          (1u << 31)
#define FLY_TRN_SW_MIN_WIDTH_SHIFT  0u
#define FLY_TRN_SW_EDGE_ZEROS_SHIFT 8u
#define FLY_TRN_SW_EDGE_OFFSET_SHIFT 16u
#define FLY_TRN_SW_BYTE_MASK        0xffu

/* set-point words, offsets from FLY_TRN_SP(sp) */
#define FLY_TRN_SP_LAT              0x00u
#define FLY_TRN_SP_GAP0             0x04u
#define FLY_TRN_SP_GAP1             0x08u
#define FLY_TRN_SP_GUARD            0x0cu
#define FLY_TRN_SP_OSC              0x10u
#define FLY_TRN_SP_OSC_PS           0x14u
#define FLY_TRN_SP_SCALE            0x18u
#define FLY_TRN_SP_WRLAT_SHIFT      0u
#define FLY_TRN_SP_RDDATA_EN_SHIFT  8u
#define FLY_TRN_SP_RDLAT_SHIFT      16u
#define FLY_TRN_SP_MR2_SHIFT        24u
#define FLY_TRN_SP_T_MRW_SHIFT      0u
#define FLY_TRN_SP_T_MRR_SHIFT      8u
#define FLY_TRN_SP_T_CMD_SHIFT      16u
#define FLY_TRN_SP_T_WR_RD_SHIFT    24u
#define FLY_TRN_SP_T_VREF_SHIFT     0u
#define FLY_TRN_SP_T_CBT_SHIFT      8u
#define FLY_TRN_SP_T_WL_SHIFT       16u
#define FLY_TRN_SP_T_OSCO_SHIFT     24u
#define FLY_TRN_SP_GUARD_SHIFT      0u
#define FLY_TRN_SP_OSC_RUN_SHIFT    16u
#define FLY_TRN_SP_INTERVAL_SHIFT   0u
#define FLY_TRN_SP_FSP              (1u << 16)
#define FLY_TRN_SP_OSC_PS_SHIFT     0u
#define FLY_TRN_SP_OSC_PS_MASK      (0xffffffu << FLY_TRN_SP_OSC_PS_SHIFT)
#define FLY_TRN_SP_CODE_SCALE_SHIFT 0u
#define FLY_TRN_SP_CODE_PS_SHIFT    16u
#define FLY_TRN_SP_BYTE_MASK        0xffu
#define FLY_TRN_SP_HALF_MASK        0xffffu

/* CODE_SCALE in codes per ps, CODE_PS in ps per code */
#define FLY_TRN_CODE_SCALE_FRAC     12u
#define FLY_TRN_CODE_PS_FRAC        4u

#endif
