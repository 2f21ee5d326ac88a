/* Aquileia-MBIST register map */

#ifndef AQ_REGS_H
#define AQ_REGS_H

#include <stdint.h>

/* Build sizes, large build unless AQ_BUILD_SMALL is defined */
#ifdef AQ_BUILD_SMALL
#define AQ_CHANNELS 4u
#define AQ_BANKS 8u
#define AQ_BANK_BITS 3u
#define AQ_DATA_BITS 32u
#define AQ_CHECK_BITS 7u
#define AQ_CODEWORD_BITS 39u
#define AQ_TC_BIT_BITS 6u
#else
#define AQ_CHANNELS 16u
#define AQ_BANKS 16u
#define AQ_BANK_BITS 4u
#define AQ_DATA_BITS 64u
#define AQ_CHECK_BITS 8u
#define AQ_CODEWORD_BITS 72u
#define AQ_TC_BIT_BITS 7u
#endif

/* Global block */
#define AQ_REG_ID 0x0000u
#define AQ_REG_CTRL 0x0004u
#define AQ_REG_STATUS 0x0008u
#define AQ_REG_ERROR 0x000Cu
#define AQ_REG_IRQ_ENABLE 0x0010u
#define AQ_REG_IRQ_STATUS 0x0014u
#define AQ_REG_CHAN_ENDED 0x0018u
#define AQ_REG_CHAN_ABORT 0x001Cu
#define AQ_REG_PROG_ADDR 0x0020u
#define AQ_REG_PROG_WDATA(k) (0x0024u + 4u * (k))
#define AQ_REG_PROG_RDATA(k) (0x0034u + 4u * (k))
#define AQ_REG_BOUND_LO 0x0044u
#define AQ_REG_BOUND_HI 0x0048u
#define AQ_REG_GFAIL_LO 0x004Cu
#define AQ_REG_GFAIL_HI 0x0050u
#define AQ_REG_VERSION 0x0054u

/* Configuration block, locked while busy */
#define AQ_REG_MODE 0x0080u
#define AQ_REG_CHAN_ENABLE 0x0084u
#define AQ_REG_GEOMETRY 0x0088u
#define AQ_REG_ROW_PERM0 0x008Cu
#define AQ_REG_ROW_PERM1 0x0090u
#define AQ_REG_ROW_PERM2 0x0094u
#define AQ_REG_ROW_XOR 0x0098u
#define AQ_REG_COL_SCRAMBLE 0x009Cu
#define AQ_REG_TC_ROW 0x00A0u
#define AQ_REG_TC_COL 0x00A4u
#define AQ_REG_TIMING0 0x00A8u
#define AQ_REG_TIMING1 0x00ACu
#define AQ_REG_REFRESH 0x00B0u
#define AQ_REG_READ 0x00B4u
#define AQ_REG_HANG 0x00B8u
#define AQ_REG_FUSE_TIMEOUT 0x00BCu

/* Windows */
#define AQ_REG_REPAIR_BASE 0x0100u
#define AQ_REG_CHAN_BASE(ch) (0x1000u + 0x100u * (ch))
#define AQ_REG_ANA_BASE(ch) (0x2000u + 0x100u * (ch))

/* Repair window offsets */
#define AQ_REP_STATUS 0x00u
#define AQ_REP_REC_SEL 0x04u
#define AQ_REP_REC_DATA 0x08u
#define AQ_REP_USED 0x0Cu
#define AQ_REP_FUSE_WORDS 0x10u

/* Channel window offsets */
#define AQ_CH_STATUS 0x00u
#define AQ_CH_STEPS_LO 0x08u
#define AQ_CH_STEPS_HI 0x0Cu
#define AQ_CH_FAIL_WORDS_LO 0x10u
#define AQ_CH_FAIL_WORDS_HI 0x14u
#define AQ_CH_FAIL_BITS_LO 0x18u
#define AQ_CH_FAIL_BITS_HI 0x1Cu
#define AQ_CH_PARITY_LO 0x20u
#define AQ_CH_PARITY_HI 0x24u
#define AQ_CH_LATE_LO 0x28u
#define AQ_CH_LATE_HI 0x2Cu
#define AQ_CH_SPURIOUS_LO 0x30u
#define AQ_CH_SPURIOUS_HI 0x34u
#define AQ_CH_BROKEN_LO 0x38u
#define AQ_CH_BROKEN_HI 0x3Cu
#define AQ_CH_DROPPED_LO 0x40u
#define AQ_CH_DROPPED_HI 0x44u
#define AQ_CH_INTERMIT_LO 0x48u
#define AQ_CH_INTERMIT_HI 0x4Cu
#define AQ_CH_REREADS_LO 0x50u
#define AQ_CH_REREADS_HI 0x54u
#define AQ_CH_FIFO_STATUS 0x60u
#define AQ_CH_FIFO_POP 0x64u
#define AQ_CH_HEAD0 0x68u
#define AQ_CH_HEAD1 0x6Cu
#define AQ_CH_HEAD2 0x70u
#define AQ_CH_HEAD3 0x74u
#define AQ_CH_HIST_ADDR 0x78u
#define AQ_CH_HIST_DATA 0x7Cu
#define AQ_CH_HIST_DATA_HI 0x80u
#define AQ_CH_DISCARDED 0x84u
#define AQ_CH_CORRECTED_LO 0x88u
#define AQ_CH_CORRECTED_HI 0x8Cu
#define AQ_CH_UNCORR_LO 0x90u
#define AQ_CH_UNCORR_HI 0x94u
#define AQ_CH_SYN_DROPPED_LO 0x98u
#define AQ_CH_SYN_DROPPED_HI 0x9Cu
#define AQ_CH_SYN_STATUS 0xA0u
#define AQ_CH_SYN_POP 0xA4u
#define AQ_CH_SYN_HEAD0 0xA8u
#define AQ_CH_SYN_HEAD1 0xACu
#define AQ_CH_HEAD4 0xB0u

/* Analyzer window offsets */
#define AQ_ANA_STATUS 0x00u
#define AQ_ANA_VERDICT_LO 0x04u
#define AQ_ANA_VERDICT_HI 0x08u
#define AQ_ANA_EARLY 0x0Cu
#define AQ_ANA_ALLOC_BANK 0x10u
#define AQ_ANA_ALLOC_COUNT 0x14u
#define AQ_ANA_ALLOC_ROW(k) (0x20u + 4u * (k))
#define AQ_ANA_ALLOC_COL(k) (0x40u + 4u * (k))
#define AQ_ANA_ANALYZED_LO 0x50u
#define AQ_ANA_DROPPED_LO 0x54u
#define AQ_ANA_NODES 0x58u
#define AQ_ANA_ANALYZED_HI 0x5Cu
#define AQ_ANA_DROPPED_HI 0x60u

/* ID fields */
#define AQ_ID_BUILD(v) ((v) & 0xFFu)
#define AQ_ID_BUILD_LARGE 0x00u
#define AQ_ID_BUILD_SMALL 0x01u
#define AQ_ID_CHANNELS(v) (((v) >> 8) & 0xFFu)
#define AQ_ID_DATA_BITS(v) (((v) >> 16) & 0xFFu)
#define AQ_ID_BANKS(v) (((v) >> 24) & 0xFFu)

/* VERSION fields */
#define AQ_VERSION_MINOR(v) ((v) & 0xFFu)
#define AQ_VERSION_MAJOR(v) (((v) >> 8) & 0xFFu)
#define AQ_VERSION_VALUE 0x00000101u

/* CTRL bits */
#define AQ_CTRL_START (1u << 0)
#define AQ_CTRL_ABORT (1u << 1)
#define AQ_CTRL_ERROR_CLEAR (1u << 2)
#define AQ_CTRL_SOFT_REPAIR (1u << 3)
#define AQ_CTRL_FUSE_PROGRAM (1u << 4)

/* STATUS fields */
#define AQ_STATUS_STATE(v) ((v) & 0x3u)
#define AQ_STATE_IDLE 0u
#define AQ_STATE_CHECKING 1u
#define AQ_STATE_RUNNING 2u
#define AQ_STATE_REPAIRING 3u
#define AQ_STATUS_BUSY (1u << 2)
#define AQ_STATUS_TEST_DONE (1u << 3)
#define AQ_STATUS_CHECK_FAIL (1u << 4)
#define AQ_STATUS_REPAIR_DONE (1u << 5)
#define AQ_STATUS_REP_ERR(v) (((v) >> 8) & 0xFu)

/* ERROR fields */
#define AQ_ERROR_CHK_ERR(v) (((v) & 0xFu) | (((v) >> 9) & 0x10u))
#define AQ_ERROR_CHK_PC(v) (((v) >> 4) & 0x1FFu)
#define AQ_ERROR_CHECK_FAIL (1u << 16)
#define AQ_ERROR_START_REFUSED (1u << 17)
#define AQ_ERROR_WRITE_REFUSED (1u << 18)
#define AQ_ERROR_PROG_REFUSED (1u << 19)
#define AQ_ERROR_CHAN_ERROR (1u << 20)
#define AQ_ERROR_REPAIR_ERROR (1u << 21)

/* IRQ_ENABLE and IRQ_STATUS bits */
#define AQ_IRQ_TEST_DONE (1u << 0)
#define AQ_IRQ_CHECK_FAIL (1u << 1)
#define AQ_IRQ_REPAIR_DONE (1u << 2)
#define AQ_IRQ_ERROR (1u << 3)

/* CHAN_ENDED, CHAN_ABORT and CHAN_ENABLE bits */
#define AQ_CHAN(ch) (1u << (ch))

/* Program window and wide counters */
#define AQ_PROG_ADDR(pc) ((uint32_t)(pc) & 0x1FFu)
#define AQ_BOUND_HI(v) ((v) & 0xFFFFu)

/* Configuration fields */
#define AQ_MODE_LOCKSTEP (1u << 0)
#define AQ_MODE_FOLDED (1u << 1)
#define AQ_MODE_ECC_MODE (1u << 2)
#define AQ_MODE_REREAD(r) (((uint32_t)(r) & 0xFu) << 4)
#define AQ_MODE_ROW_BIN_SHIFT(s) (((uint32_t)(s) & 0xFu) << 8)
#define AQ_GEOMETRY(row_bits, col_bits, banks_m1)                         \
  (((uint32_t)(row_bits) & 0x1Fu) | (((uint32_t)(col_bits) & 0x7u) << 8) | \
   (((uint32_t)(banks_m1) & ((1u << AQ_BANK_BITS) - 1u)) << 16))
#define AQ_PERM_ENTRY(i, v) (((uint32_t)(v) & 0x1Fu) << (5u * (i)))
#define AQ_COL_PERM_ENTRY(i, v) (((uint32_t)(v) & 0x7u) << (3u * (i)))
#define AQ_ROW_XOR(mask) ((uint32_t)(mask) & 0x1FFFFu)
#define AQ_COL_XOR(v) (((uint32_t)(v) & 0x3Fu) << 24)
#define AQ_TC_ROW(row_mask) ((uint32_t)(row_mask) & 0x1FFFFu)
#define AQ_TC_COL(col_mask, bit_mask, invert)                      \
  (((uint32_t)(col_mask) & 0x3Fu) |                                \
   (((uint32_t)(bit_mask) & ((1u << AQ_TC_BIT_BITS) - 1u)) << 8) | \
   (((uint32_t)(invert) & 0x1u) << 16))
#define AQ_TIMING0(t_rcd, t_rp, t_ras, t_wr)                                 \
  (((uint32_t)(t_rcd) & 0x3Fu) | (((uint32_t)(t_rp) & 0x3Fu) << 8) |        \
   (((uint32_t)(t_ras) & 0x3Fu) << 16) | (((uint32_t)(t_wr) & 0x3Fu) << 24))
#define AQ_TIMING1(t_rfc) ((uint32_t)(t_rfc) & 0x3FFu)
#define AQ_REFRESH(t_refi) ((uint32_t)(t_refi))
#define AQ_READ(latency, timeout) \
  (((uint32_t)(latency) & 0x3Fu) | (((uint32_t)(timeout) & 0xFFFu) << 16))
#define AQ_HANG(limit) ((uint32_t)(limit) & 0xFFFFFu)
#define AQ_FUSE_TIMEOUT(cycles) ((uint32_t)(cycles) & 0xFFFFu)

/* Repair window fields */
#define AQ_REP_STATUS_ERR(v) ((v) & 0xFu)
#define AQ_REP_STATUS_BUSY (1u << 4)
#define AQ_REP_STATUS_DONE (1u << 5)
#define AQ_REP_STATUS_LAST_FUSE (1u << 6)
#define AQ_REP_STATUS_MERGED (1u << 7)
#define AQ_REP_STATUS_ERR_CHANNEL(v) (((v) >> 8) & 0xFFu)
#define AQ_REP_STATUS_ERR_BANK(v) (((v) >> 16) & 0xFFu)
#define AQ_REP_STATUS_ERR_SPARE(v) (((v) >> 24) & 0xFu)
#define AQ_REP_STATUS_LOADING (1u << 28)
#define AQ_REP_STATUS_LOAD_FAIL (1u << 29)
#define AQ_REP_SELECT(ch, bank, spare)                                \
  ((((uint32_t)(ch) & 0xFu) << 16) | (((uint32_t)(bank) & 0xFu) << 8) | \
   ((uint32_t)(spare) & 0xFu))
#define AQ_REP_REC_ADDR(v) ((v) & 0x1FFFFu)
#define AQ_REP_REC_RETIRED (1u << 17)
#define AQ_REP_REC_VALID (1u << 18)
#define AQ_REP_REC_DAMAGED (1u << 19)
#define AQ_REP_USED_ROWS(v) ((v) & 0xFu)
#define AQ_REP_USED_COLS(v) (((v) >> 8) & 0x7u)
#define AQ_REP_FUSE_WORDS_COUNT(v) ((v) & 0xFFFFu)

/* Channel window CH_STATUS fields */
#define AQ_CH_STATUS_STATE(v) ((v) & 0x7u)
#define AQ_CH_STATUS_ERR(v) (((v) >> 4) & 0x7u)
#define AQ_CH_STATUS_ISOLATED (1u << 8)
#define AQ_CH_STATUS_FIFO_NOT_EMPTY (1u << 16)
#define AQ_CH_STATUS_FIFO_FULL (1u << 17)
#define AQ_CH_STATUS_FIFO_OVERFLOW (1u << 18)

/* Channel window FIFO, head record and histogram fields */
#define AQ_CH_FIFO_LEVEL(v) ((v) & 0x7Fu)
#define AQ_CH_FIFO_FULL (1u << 8)
#define AQ_CH_FIFO_OVERFLOW (1u << 9)
#define AQ_CH_HEAD0_ROW(v) ((v) & 0x1FFFFu)
#define AQ_CH_HEAD0_COL(v) (((v) >> 17) & 0x3Fu)
#define AQ_CH_HEAD0_BANK(v) (((v) >> 23) & 0xFu)
#define AQ_CH_HEAD0_VALID (1u << 31)
#define AQ_CH_HEAD2_POPCOUNT(v) ((v) & 0x7Fu)
#define AQ_CH_HEAD2_PATTERN(v) (((v) >> 8) & 0xFFu)
#define AQ_CH_HEAD2_PC(v) (((v) >> 16) & 0x1FFu)
#define AQ_CH_HEAD2_CLASS(v) (((v) >> 25) & 0x3u)
#define AQ_CH_HEAD2_PARITY (1u << 27)
#define AQ_CH_HEAD4_MASK(v) ((v) & ((1u << AQ_CHECK_BITS) - 1u))
#define AQ_CH_HIST_INDEX(i) ((uint32_t)(i) & 0x3FFu)
#define AQ_CH_HIST_COLUMN 0u
#define AQ_CH_HIST_ROW (1u << 16)

/* Channel window syndrome FIFO fields */
#define AQ_CH_SYN_LEVEL(v) ((v) & 0x7Fu)
#define AQ_CH_SYN_FULL (1u << 8)
#define AQ_CH_SYN_OVERFLOW (1u << 9)
#define AQ_CH_SYN_HEAD0_ROW(v) ((v) & 0x1FFFFu)
#define AQ_CH_SYN_HEAD0_COL(v) (((v) >> 17) & 0x3Fu)
#define AQ_CH_SYN_HEAD0_BANK(v) (((v) >> 23) & 0xFu)
#define AQ_CH_SYN_HEAD0_VALID (1u << 31)
#define AQ_CH_SYN_HEAD1_SYNDROME(v) ((v) & ((1u << AQ_CHECK_BITS) - 1u))
#define AQ_CH_SYN_HEAD1_SEVERITY(v) (((v) >> 8) & 0x3u)
#define AQ_CH_SYN_HEAD1_PARITY (1u << 10)
#define AQ_CH_SYN_HEAD1_PATTERN(v) (((v) >> 12) & 0xFFu)
#define AQ_CH_SYN_HEAD1_PC(v) (((v) >> 20) & 0x1FFu)

/* Severities (CH_SYN_HEAD1 severity, array port i_rd_sev) */
enum aq_severity {
  AQ_SEV_NONE = 0,
  AQ_SEV_CORRECTED = 1,
  AQ_SEV_UNCORRECTABLE = 2,
  AQ_SEV_RESERVED = 3
};

/* Fail record classes (CH_HEAD2 class) */
enum aq_fail_class {
  AQ_CLS_NONE = 0,
  AQ_CLS_STABLE = 1,
  AQ_CLS_INTERMITTENT = 2,
  AQ_CLS_UNCLASSED = 3
};

/* Analyzer window fields */
#define AQ_ANA_STATUS_FINAL_DONE (1u << 0)
#define AQ_ANA_STATUS_IN_PROGRESS (1u << 1)
#define AQ_ANA_STATUS_COMPLETE (1u << 2)
#define AQ_ANA_STATUS_IDLE (1u << 3)
#define AQ_ANA_STATUS_LEVEL(v) (((v) >> 8) & 0xFFu)
#define AQ_ANA_VERDICT(v, bank) (((v) >> (4u * ((bank) & 7u))) & 0x3u)
#define AQ_ANA_VERDICT_COMPLETE(v, bank) \
  (((v) >> (4u * ((bank) & 7u) + 2u)) & 0x1u)
#define AQ_ANA_ALLOC_ROWS(v) ((v) & 0xFu)
#define AQ_ANA_ALLOC_COLS(v) (((v) >> 8) & 0x7u)

/* Bank verdicts (VERDICT_LO and VERDICT_HI) */
enum aq_verdict {
  AQ_VERDICT_NOT_ANALYZED = 0,
  AQ_VERDICT_ANALYZING = 1,
  AQ_VERDICT_REPAIRABLE = 2,
  AQ_VERDICT_UNREPAIRABLE = 3
};

/* Channel states (CH_STATUS.STATE) */
enum aq_ch_state {
  AQ_CH_STATE_IDLE = 0,
  AQ_CH_STATE_RUNNING = 1,
  AQ_CH_STATE_DONE = 2,
  AQ_CH_STATE_ABORTED = 3,
  AQ_CH_STATE_ERROR = 4,
  AQ_CH_STATE_HUNG = 5,
  AQ_CH_STATE_DISABLED = 6
};

/* Channel errors (CH_STATUS.ERR) */
enum aq_ch_err {
  AQ_CH_ERR_NONE = 0,
  AQ_CH_ERR_BOUND = 1,
  AQ_CH_ERR_READ_TIMEOUT = 2,
  AQ_CH_ERR_TAG = 3,
  AQ_CH_ERR_HANG = 4
};

/* Checker error codes (ERROR.CHK_ERR) */
enum aq_chk_err {
  AQ_CHK_OK = 0,
  AQ_CHK_ILLEGAL_OPCODE = 1,
  AQ_CHK_LOOP_UNBALANCED = 2,
  AQ_CHK_LOOP_DEPTH = 3,
  AQ_CHK_COUNT_RANGE = 4,
  AQ_CHK_BOUND_OVERFLOW = 5,
  AQ_CHK_ADDR_RANGE = 6,
  AQ_CHK_GEOMETRY = 7,
  AQ_CHK_SCRAMBLE = 8,
  AQ_CHK_BRANCH_TARGET = 9,
  AQ_CHK_PAIR_LINK = 10,
  AQ_CHK_NO_END = 11,
  AQ_CHK_ELEM_FORMAT = 12,
  AQ_CHK_PATTERN = 13,
  AQ_CHK_EMPTY_SWEEP = 14,
  AQ_CHK_REFRESH = 15,
  AQ_CHK_REGION = 16
};

/* Repair results (STATUS.REP_ERR, REP_STATUS.ERR) */
enum aq_rep_err {
  AQ_REP_OK = 0,
  AQ_REP_BUSY = 1,
  AQ_REP_NOT_COMPLETE = 2,
  AQ_REP_UNREPAIRABLE = 3,
  AQ_REP_NO_SPARE = 4,
  AQ_REP_CHAIN_MISMATCH = 5,
  AQ_REP_FUSE_MISMATCH = 6,
  AQ_REP_FUSE_TIMEOUT = 7
};

/* TAP instructions and REG_ACCESS fields */
#define AQ_TAP_IR_IDCODE 0x1u
#define AQ_TAP_IR_REG_ACCESS 0x8u
#define AQ_TAP_IR_STATUS 0x9u
#define AQ_TAP_IR_BYPASS 0xFu
#define AQ_TAP_ACCESS_BITS 50u
#define AQ_TAP_OP_NONE 0u
#define AQ_TAP_OP_READ 1u
#define AQ_TAP_OP_WRITE 2u
#define AQ_TAP_OP_CLEAR 3u
#define AQ_TAP_ST_DONE 0u
#define AQ_TAP_ST_ERROR 1u
#define AQ_TAP_ST_NOT_READY 2u
#define AQ_TAP_ST_BUSY 3u
#define AQ_TAP_IDCODE_DEFAULT 0x0A91C0DFu
#define AQ_TAP_ACCESS(op, addr, wdata)                                 \
  (((uint64_t)(op) & 0x3u) | (((uint64_t)(wdata) & 0xFFFFFFFFu) << 2) | \
   (((uint64_t)(addr) & 0xFFFFu) << 34))
#define AQ_TAP_ACCESS_STATUS(v) ((uint32_t)(v) & 0x3u)
#define AQ_TAP_ACCESS_RDATA(v) ((uint32_t)((v) >> 2))
#define AQ_TAP_ACCESS_ADDR(v) ((uint32_t)((v) >> 34) & 0xFFFFu)

/* TAP STATUS instruction fields */
#define AQ_TAP_STATUS_ACCESS(v) ((v) & 0x3u)
#define AQ_TAP_STATUS_IN_FLIGHT (1u << 2)
#define AQ_TAP_STATUS_OVERRUN (1u << 3)
#define AQ_TAP_STATUS_CLK_READY (1u << 4)
#define AQ_TAP_STATUS_BUSY (1u << 5)
#define AQ_TAP_STATUS_IRQ (1u << 6)
#define AQ_TAP_STATUS_TEST_DONE (1u << 7)
#define AQ_TAP_STATUS_BUILD(v) (((v) >> 8) & 0xFFu)

#endif
