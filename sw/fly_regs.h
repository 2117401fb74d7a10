#ifndef FLY_REGS_H
#define FLY_REGS_H

#include <stdint.h>

/* register offsets */
#define FLY_CTRL            0x000u
#define FLY_DEV             0x004u
#define FLY_CAPACITY        0x008u
#define FLY_MAP0            0x010u
#define FLY_MAP1            0x014u
#define FLY_MAP2            0x018u
#define FLY_MAP3            0x01cu
#define FLY_MAP4            0x020u
#define FLY_BANK_XOR        0x024u
#define FLY_SCHED0          0x030u
#define FLY_SCHED1          0x034u
#define FLY_REF             0x040u
#define FLY_PWR             0x044u
#define FLY_PWR_CTRL        0x048u
#define FLY_MR4_TABLE       0x04cu
#define FLY_SEQ_CTRL        0x060u
#define FLY_SEQ_START       0x064u
#define FLY_SEQ_ENTRY01     0x068u
#define FLY_SEQ_ENTRY2U     0x06cu
#define FLY_UC_ADDR         0x070u
#define FLY_UC_DATA         0x074u
#define FLY_STATUS          0x080u
#define FLY_REF_STATUS      0x084u
#define FLY_SEQ_RESULT      0x088u
#define FLY_IRQ_STATUS      0x090u
#define FLY_IRQ_ENABLE      0x094u
#define FLY_Q_STATUS        0x098u
#define FLY_ID              0x09cu
#define FLY_TBANK(n)        (0x100u + 0x40u * (uint32_t)(n))
#define FLY_TBANK_WORDS     10u

#define FLY_ID_VALUE        0x464c0100u
#define FLY_NUM_SP          3u
#define FLY_UC_DEPTH        1024u

/* field helpers */
#define FLY_MASK(width)             ((uint32_t)(((uint64_t)1 << (width)) - 1u))
#define FLY_FIELD(value, lsb, width) (((uint32_t)(value) & FLY_MASK(width)) << (lsb))
#define FLY_GET(reg, lsb, width)     (((uint32_t)(reg) >> (lsb)) & FLY_MASK(width))

/* CTRL */
#define FLY_CTRL_TRAFFIC_EN         (1u << 0)
#define FLY_CTRL_CFG_HOLD           (1u << 1)

/* DEV */
#define FLY_DEV_TWO_RANKS           (1u << 0)
#define FLY_DEV_BYTE_MODE           (1u << 1)
#define FLY_DEV_REF_PER_BANK        (1u << 2)
#define FLY_DEV_ROW_BITS_SHIFT      8u
#define FLY_DEV_ROW_BITS_MASK       (0x1fu << FLY_DEV_ROW_BITS_SHIFT)

/* CAPACITY, in MiB */
#define FLY_CAPACITY_MASK           0x7fffu

/* MAP0..MAP4: six 5-bit source selects per word, field k in word k / 6 */
#define FLY_MAP_FIELD_W             5u
#define FLY_MAP_PER_WORD            6u
#define FLY_MAP_COL(i)              (i)
#define FLY_MAP_ROW(i)              (6u + (i))
#define FLY_MAP_BANK(i)             (24u + (i))
#define FLY_MAP_RANK                27u
#define FLY_MAP_CH                  28u
#define FLY_MAP_REG(field)          (FLY_MAP0 + 4u * ((field) / FLY_MAP_PER_WORD))
#define FLY_MAP_SHIFT(field)        (FLY_MAP_FIELD_W * ((field) % FLY_MAP_PER_WORD))

/* BANK_XOR, per bank bit b */
#define FLY_BANK_XOR_ROW_SHIFT(b)   (8u * (b))
#define FLY_BANK_XOR_ROW_MASK(b)    (0x1fu << FLY_BANK_XOR_ROW_SHIFT(b))
#define FLY_BANK_XOR_EN(b)          (1u << (8u * (b) + 7u))

/* SCHED0, SCHED1 */
#define FLY_SCHED0_AGE_CAP_SHIFT    0u
#define FLY_SCHED0_AGE_CAP_MASK     (0x3ffu << FLY_SCHED0_AGE_CAP_SHIFT)
#define FLY_SCHED0_WR_HI_SHIFT      16u
#define FLY_SCHED0_WR_HI_MASK       (0x1fu << FLY_SCHED0_WR_HI_SHIFT)
#define FLY_SCHED0_WR_LO_SHIFT      24u
#define FLY_SCHED0_WR_LO_MASK       (0x1fu << FLY_SCHED0_WR_LO_SHIFT)
#define FLY_SCHED1_IDLE_CLOSE_SHIFT 0u
#define FLY_SCHED1_IDLE_CLOSE_MASK  (0x3ffu << FLY_SCHED1_IDLE_CLOSE_SHIFT)
#define FLY_SCHED1_QOS_THR_SHIFT    16u
#define FLY_SCHED1_QOS_THR_MASK     (0xfu << FLY_SCHED1_QOS_THR_SHIFT)

/* REF */
#define FLY_REF_POSTPONE_MAX_SHIFT  0u
#define FLY_REF_POSTPONE_MAX_MASK   (0xfu << FLY_REF_POSTPONE_MAX_SHIFT)
#define FLY_REF_PULLIN_MAX_SHIFT    4u
#define FLY_REF_PULLIN_MAX_MASK     (0xfu << FLY_REF_PULLIN_MAX_SHIFT)
#define FLY_REF_MR4_INTERVAL_SHIFT  16u
#define FLY_REF_MR4_INTERVAL_MASK   (0xffffu << FLY_REF_MR4_INTERVAL_SHIFT)

/* PWR, PWR_CTRL */
#define FLY_PWR_PD_IDLE_SHIFT       0u
#define FLY_PWR_PD_IDLE_MASK        (0x3ffu << FLY_PWR_PD_IDLE_SHIFT)
#define FLY_PWR_SR_IDLE_SHIFT       16u
#define FLY_PWR_SR_IDLE_MASK        (0xffffu << FLY_PWR_SR_IDLE_SHIFT)
#define FLY_PWR_CTRL_SR_REQ(rank)   (1u << (rank))

/* MR4_TABLE, entry c at [4c+3:4c] */
#define FLY_MR4_SHIFT(code)         (4u * (code))
#define FLY_MR4_SCALE_MASK          0x3u
#define FLY_MR4_SCALE_QUARTER       0u
#define FLY_MR4_SCALE_HALF          1u
#define FLY_MR4_SCALE_ONE           2u
#define FLY_MR4_SCALE_DOUBLE        3u
#define FLY_MR4_DERATE              (1u << 2)
#define FLY_MR4_OVERTEMP            (1u << 3)

/* SEQ_CTRL, write only */
#define FLY_SEQ_CTRL_START          (1u << 0)
#define FLY_SEQ_CTRL_FC_REQ         (1u << 1)
#define FLY_SEQ_CTRL_FC_SP_SHIFT    2u
#define FLY_SEQ_CTRL_FC_SP_MASK     (0x3u << FLY_SEQ_CTRL_FC_SP_SHIFT)

/* SEQ_START, SEQ_ENTRY01, SEQ_ENTRY2U, UC_ADDR */
#define FLY_UC_ADDR_MASK            0x3ffu
#define FLY_SEQ_ENTRY_LO_SHIFT      0u
#define FLY_SEQ_ENTRY_HI_SHIFT      16u

/* STATUS */
#define FLY_STATUS_ACTIVE_SP_SHIFT  0u
#define FLY_STATUS_ACTIVE_SP_MASK   (0x3u << FLY_STATUS_ACTIVE_SP_SHIFT)
#define FLY_STATUS_SEQ_IDLE         (1u << 2)
#define FLY_STATUS_SEQ_HALTED       (1u << 3)
#define FLY_STATUS_SEQ_OWNS_BUS     (1u << 4)
#define FLY_STATUS_SEQ_PC_SHIFT     16u
#define FLY_STATUS_SEQ_PC_MASK      (0x3ffu << FLY_STATUS_SEQ_PC_SHIFT)

/* REF_STATUS: signed debt per rank, then per-channel derate, power-down and self-refresh */
#define FLY_REF_STATUS_DEBT_SHIFT(ch, rank) (8u * (ch) + 4u * (rank))
#define FLY_REF_STATUS_DEBT_MASK(ch, rank)  (0xfu << FLY_REF_STATUS_DEBT_SHIFT(ch, rank))
#define FLY_REF_STATUS_DERATE(ch)           (1u << (16u + (ch)))
#define FLY_REF_STATUS_PD(ch, rank)         (1u << (18u + 2u * (ch) + (rank)))
#define FLY_REF_STATUS_SR(ch, rank)         (1u << (22u + 2u * (ch) + (rank)))

/* SEQ_RESULT: last MRR result taken by a script, per channel */
#define FLY_SEQ_RESULT_SHIFT(ch)    (16u * (ch))
#define FLY_SEQ_RESULT_MASK(ch)     (0xffffu << FLY_SEQ_RESULT_SHIFT(ch))

/* IRQ_STATUS, IRQ_ENABLE */
#define FLY_IRQ_FC_DONE             (1u << 0)
#define FLY_IRQ_FC_ABORT            (1u << 1)
#define FLY_IRQ_SEQ_FAULT           (1u << 2)
#define FLY_IRQ_OVERTEMP            (1u << 3)
#define FLY_IRQ_REF_OVERDUE         (1u << 4)

/* Q_STATUS */
#define FLY_Q_STATUS_RDQ_SHIFT(ch)  (8u * (ch))
#define FLY_Q_STATUS_RDQ_MASK(ch)   (0x3fu << FLY_Q_STATUS_RDQ_SHIFT(ch))
#define FLY_Q_STATUS_WRQ_SHIFT(ch)  (16u + 8u * (ch))
#define FLY_Q_STATUS_WRQ_MASK(ch)   (0x1fu << FLY_Q_STATUS_WRQ_SHIFT(ch))

/* timing bank words, offsets from FLY_TBANK(n) */
#define FLY_TB_W0                   0x00u /* rcd rp_pb rp_ab ras */
#define FLY_TB_W1                   0x04u /* rc rrd faw rtp */
#define FLY_TB_W2                   0x08u /* wtp wtr rtw ccd */
#define FLY_TB_W3                   0x0cu /* ccdmw rtrs pbr2pbr pbr2act */
#define FLY_TB_W4                   0x10u /* xp cke mrr mrw */
#define FLY_TB_W5                   0x14u /* rfc_ab rfc_pb */
#define FLY_TB_W6                   0x18u /* xsr zqcal */
#define FLY_TB_W7                   0x1cu /* zqlat rddata_en wrlat rdlat */
#define FLY_TB_W8                   0x20u /* refi refi_pb */
#define FLY_TB_W9                   0x24u /* derate adders */

#define FLY_TB_RCD_SHIFT            0u
#define FLY_TB_RP_PB_SHIFT          8u
#define FLY_TB_RP_AB_SHIFT          16u
#define FLY_TB_RAS_SHIFT            24u
#define FLY_TB_RC_SHIFT             0u
#define FLY_TB_RRD_SHIFT            8u
#define FLY_TB_FAW_SHIFT            16u
#define FLY_TB_RTP_SHIFT            24u
#define FLY_TB_WTP_SHIFT            0u
#define FLY_TB_WTR_SHIFT            8u
#define FLY_TB_RTW_SHIFT            16u
#define FLY_TB_CCD_SHIFT            24u
#define FLY_TB_CCDMW_SHIFT          0u
#define FLY_TB_RTRS_SHIFT           8u
#define FLY_TB_PBR2PBR_SHIFT        16u
#define FLY_TB_PBR2ACT_SHIFT        24u
#define FLY_TB_XP_SHIFT             0u
#define FLY_TB_CKE_SHIFT            8u
#define FLY_TB_MRR_SHIFT            16u
#define FLY_TB_MRW_SHIFT            24u
#define FLY_TB_RFC_AB_SHIFT         0u
#define FLY_TB_RFC_PB_SHIFT         16u
#define FLY_TB_XSR_SHIFT            0u
#define FLY_TB_ZQCAL_SHIFT          16u
#define FLY_TB_ZQLAT_SHIFT          0u
#define FLY_TB_RDDATA_EN_SHIFT      8u
#define FLY_TB_WRLAT_SHIFT          16u
#define FLY_TB_RDLAT_SHIFT          24u
#define FLY_TB_REFI_SHIFT           0u
#define FLY_TB_REFI_PB_SHIFT        16u
#define FLY_TB_D_RCD_SHIFT          0u
#define FLY_TB_D_RAS_SHIFT          4u
#define FLY_TB_D_RP_SHIFT           8u
#define FLY_TB_D_RC_SHIFT           12u
#define FLY_TB_D_RRD_SHIFT          16u
#define FLY_TB_BYTE_MASK            0xffu
#define FLY_TB_WIDE_MASK            0x3ffu
#define FLY_TB_REFI_MASK            0xffffu
#define FLY_TB_DERATE_MASK          0xfu

/* microcode opcodes */
#define FLY_OP_END                  0u
#define FLY_OP_CMD                  1u
#define FLY_OP_WAIT                 2u
#define FLY_OP_POLL                 3u
#define FLY_OP_PHY                  4u
#define FLY_OP_WREG                 5u
#define FLY_OP_BR                   6u
#define FLY_OP_CALL                 7u
#define FLY_OP_RET                  8u
#define FLY_OP_QUIESCE              9u
#define FLY_OP_RELEASE              10u
#define FLY_OP_DJNZ                 11u

/* dram command codes of CMD */
#define FLY_DRAM_ACT                1u
#define FLY_DRAM_RD                 2u
#define FLY_DRAM_WR                 3u
#define FLY_DRAM_MWR                4u
#define FLY_DRAM_PRE                5u
#define FLY_DRAM_PREAB              6u
#define FLY_DRAM_REFAB              7u
#define FLY_DRAM_REFPB              8u
#define FLY_DRAM_MRW                9u
#define FLY_DRAM_MRR                10u
#define FLY_DRAM_PDE                11u
#define FLY_DRAM_PDX                12u
#define FLY_DRAM_SRE                13u
#define FLY_DRAM_SRX                14u
#define FLY_DRAM_MPC                15u
#define FLY_MPC_ZQCAL_START         0x4fu
#define FLY_MPC_ZQCAL_LATCH         0x51u

/* swap marks, PHY handshakes and set point selects */
#define FLY_SWAP_NONE               0u
#define FLY_SWAP_TARGET             1u
#define FLY_SWAP_ORIGIN             2u
#define FLY_PHY_FREQ                0u
#define FLY_PHY_CTRLUPD             1u
#define FLY_PHY_PHYUPD              2u
#define FLY_SEL_TARGET              0u
#define FLY_SEL_ORIGIN              1u

/* POLL sources; PHY status is {phyupd_req, ctrlupd_ack, init_complete} */
#define FLY_POLL_MRR0               0u
#define FLY_POLL_MRR1               1u
#define FLY_POLL_PHY                2u
#define FLY_POLL_FLAGS              3u
#define FLY_PHY_INIT_COMPLETE       (1u << 0)
#define FLY_PHY_CTRLUPD_ACK         (1u << 1)
#define FLY_PHY_PHYUPD_REQ          (1u << 2)

/* WREG registers */
#define FLY_WREG_DRAM_RESET         0u
#define FLY_WREG_PHY_SP             1u
#define FLY_WREG_TIMEOUT            2u
#define FLY_WREG_SCRATCH0           3u
#define FLY_WREG_SCRATCH1           4u

/* branch conditions, also bit n of the POLL flags */
#define FLY_COND_ALWAYS             0u
#define FLY_COND_DEBT               1u
#define FLY_COND_SELF_REF           2u
#define FLY_COND_POLL_MATCH         3u
#define FLY_COND_TARGET_SP0         4u
#define FLY_COND_TARGET_SP1         5u
#define FLY_COND_TARGET_SP2         6u
#define FLY_COND_DERATE             7u

/* instruction fields */
#define FLY_UC_OP_SHIFT             28u
#define FLY_UC_SUB_SHIFT            24u
#define FLY_UC_CH_SHIFT             22u
#define FLY_UC_RANK_SHIFT           20u
#define FLY_UC_SWAP_SHIFT           18u
#define FLY_UC_BANK_SHIFT           15u
#define FLY_UC_MA_SHIFT             9u
#define FLY_UC_OPND_SHIFT           0u
#define FLY_UC_POLL_SRC_SHIFT       26u
#define FLY_UC_POLL_MASK_SHIFT      18u
#define FLY_UC_POLL_VALUE_SHIFT     10u
#define FLY_UC_PHY_OP_SHIFT         26u
#define FLY_UC_PHY_SEL_SHIFT        24u
#define FLY_UC_NEGATE               (1u << 23)
#define FLY_UC_ABORT                (1u << 0)
#define FLY_UC_TARGET_MASK          0x3ffu
#define FLY_UC_VALUE_MASK           0xffffffu

/* instruction words */
#define FLY_UC_END(abort) \
  (FLY_FIELD(FLY_OP_END, FLY_UC_OP_SHIFT, 4) | ((abort) ? FLY_UC_ABORT : 0u))
#define FLY_UC_CMD(cmd, ch_mask, rank_mask, swap, bank, ma, op) \
  (FLY_FIELD(FLY_OP_CMD, FLY_UC_OP_SHIFT, 4) | FLY_FIELD(cmd, FLY_UC_SUB_SHIFT, 4) | \
   FLY_FIELD(ch_mask, FLY_UC_CH_SHIFT, 2) | FLY_FIELD(rank_mask, FLY_UC_RANK_SHIFT, 2) | \
   FLY_FIELD(swap, FLY_UC_SWAP_SHIFT, 2) | FLY_FIELD(bank, FLY_UC_BANK_SHIFT, 3) | \
   FLY_FIELD(ma, FLY_UC_MA_SHIFT, 6) | FLY_FIELD(op, FLY_UC_OPND_SHIFT, 8))
#define FLY_UC_WAIT(cycles) \
  (FLY_FIELD(FLY_OP_WAIT, FLY_UC_OP_SHIFT, 4) | FLY_FIELD(cycles, 0, 24))
#define FLY_UC_POLL(src, mask, value, handler) \
  (FLY_FIELD(FLY_OP_POLL, FLY_UC_OP_SHIFT, 4) | FLY_FIELD(src, FLY_UC_POLL_SRC_SHIFT, 2) | \
   FLY_FIELD(mask, FLY_UC_POLL_MASK_SHIFT, 8) | FLY_FIELD(value, FLY_UC_POLL_VALUE_SHIFT, 8) | \
   FLY_FIELD(handler, 0, 10))
#define FLY_UC_PHY(handshake, sel, handler) \
  (FLY_FIELD(FLY_OP_PHY, FLY_UC_OP_SHIFT, 4) | FLY_FIELD(handshake, FLY_UC_PHY_OP_SHIFT, 2) | \
   FLY_FIELD(sel, FLY_UC_PHY_SEL_SHIFT, 2) | FLY_FIELD(handler, 0, 10))
#define FLY_UC_WREG(reg, value) \
  (FLY_FIELD(FLY_OP_WREG, FLY_UC_OP_SHIFT, 4) | FLY_FIELD(reg, FLY_UC_SUB_SHIFT, 4) | \
   FLY_FIELD(value, 0, 24))
#define FLY_UC_BR(cond, negate, target) \
  (FLY_FIELD(FLY_OP_BR, FLY_UC_OP_SHIFT, 4) | FLY_FIELD(cond, FLY_UC_SUB_SHIFT, 4) | \
   ((negate) ? FLY_UC_NEGATE : 0u) | FLY_FIELD(target, 0, 10))
#define FLY_UC_CALL(target) \
  (FLY_FIELD(FLY_OP_CALL, FLY_UC_OP_SHIFT, 4) | FLY_FIELD(target, 0, 10))
#define FLY_UC_RET() FLY_FIELD(FLY_OP_RET, FLY_UC_OP_SHIFT, 4)
#define FLY_UC_QUIESCE() FLY_FIELD(FLY_OP_QUIESCE, FLY_UC_OP_SHIFT, 4)
#define FLY_UC_RELEASE() FLY_FIELD(FLY_OP_RELEASE, FLY_UC_OP_SHIFT, 4)
#define FLY_UC_DJNZ(reg, target) \
  (FLY_FIELD(FLY_OP_DJNZ, FLY_UC_OP_SHIFT, 4) | FLY_FIELD(reg, FLY_UC_SUB_SHIFT, 4) | \
   FLY_FIELD(target, 0, 10))

#endif
