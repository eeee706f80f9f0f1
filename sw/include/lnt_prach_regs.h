// ============================================================================
// lnt_prach_regs.h : register map and report record layout
// ============================================================================

#ifndef LNT_PRACH_REGS_H
#define LNT_PRACH_REGS_H

#include <stdint.h>

// ----------------------------------------------------------------------------
// Field access
// ----------------------------------------------------------------------------

#define LNT_FIELD_GET(value, field) \
  (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define LNT_FIELD_SET(value, field) \
  (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

// ----------------------------------------------------------------------------
// Block constants
// ----------------------------------------------------------------------------

#define LNT_ID_VALUE              0x4C4E5450u
#define LNT_VERSION               5u
#define LNT_QUEUE_DEPTH           16u
#define LNT_MAX_ROOTS             64u
#define LNT_MAX_PREAMBLES         64u
#define LNT_ROOT_MIN              1u
#define LNT_ROOT_MAX              838u
#define LNT_RECORD_BYTES          16u
#define LNT_RECORD_WORDS          4u
#define LNT_MAX_REPORT_RECORDS    65u
#define LNT_RING_MIN_RECORDS      66u
#define LNT_NUM_DOMAINS           13u
#define LNT_FREE_BINS_LRA139      5u
#define LNT_FREE_BINS_LRA839      25u
#define LNT_RESTRICTED_NCS_MIN    15u
#define LNT_RESTRICTED_NCS_MAX    839u
#define LNT_MAX_PORTS             64u
#define LNT_MAX_PORTS_LOG2        6u
#define LNT_WEIGHT_SETS           2u
#define LNT_MAX_CONTEXTS          4u
#define LNT_QUOTA_TOTAL           16u

// ----------------------------------------------------------------------------
// Pages
// ----------------------------------------------------------------------------

// Page 0 is the global page and context c has page c + 1. Offsets below are
// added to the page base.
#define LNT_PAGE_BYTES            0x1000u
#define LNT_GLOBAL_BASE           0x0000u
#define LNT_CTX_BASE(c)           (LNT_PAGE_BYTES * ((uint32_t)(c) + 1u))

// ----------------------------------------------------------------------------
// Global page offsets
// ----------------------------------------------------------------------------

#define LNT_GREG_ID               0x000u
#define LNT_GREG_CAPS             0x004u
#define LNT_GREG_CTRL             0x008u
#define LNT_GREG_STATUS           0x010u
#define LNT_GREG_IRQ_STATUS       0x014u
#define LNT_GREG_IRQ_ENABLE       0x018u
#define LNT_GREG_IRQ_SUMMARY      0x01Cu
#define LNT_GREG_QUOTA(c)         (0x020u + 4u * (uint32_t)(c))
#define LNT_GREG_DISCARDS         0x060u
#define LNT_GREG_GATED(n)         (0x080u + 4u * (uint32_t)(n))

// ----------------------------------------------------------------------------
// Context page offsets
// ----------------------------------------------------------------------------

#define LNT_REG_ID                0x000u
#define LNT_REG_CAPS              0x004u
#define LNT_REG_CTRL              0x008u
#define LNT_REG_CMD               0x00Cu
#define LNT_REG_STATUS            0x010u
#define LNT_REG_IRQ_STATUS        0x014u
#define LNT_REG_IRQ_ENABLE        0x018u
#define LNT_REG_PUSH_RESULT       0x01Cu
#define LNT_REG_DESC0             0x020u
#define LNT_REG_DESC1             0x024u
#define LNT_REG_DESC2             0x028u
#define LNT_REG_DESC3             0x02Cu
#define LNT_REG_CFG               0x030u
#define LNT_REG_TIMEOUT           0x034u
#define LNT_REG_RING_BASE_LO      0x040u
#define LNT_REG_RING_BASE_HI      0x044u
#define LNT_REG_RING_SIZE         0x048u
#define LNT_REG_RING_PROD         0x04Cu
#define LNT_REG_RING_CONS         0x050u
#define LNT_REG_DISCARDS          0x060u
#define LNT_REG_WADDR             0x070u
#define LNT_REG_WDATA             0x074u
#define LNT_REG_WCMD              0x078u
#define LNT_REG_WSTATUS           0x07Cu
#define LNT_REG_WWRITTEN(s, h) \
  (0x0C0u + 4u * (2u * (uint32_t)(s) + (uint32_t)(h)))
#define LNT_REG_ROOT(n)           (0x100u + 4u * (uint32_t)(n))

// ----------------------------------------------------------------------------
// CAPS
// ----------------------------------------------------------------------------

#define LNT_CAPS_VERSION_SHIFT    0u
#define LNT_CAPS_VERSION_MASK     0x000000FFu
#define LNT_CAPS_STREAMS_SHIFT    8u
#define LNT_CAPS_STREAMS_MASK     0x00001F00u
#define LNT_CAPS_DEPTH_SHIFT      16u
#define LNT_CAPS_DEPTH_MASK       0x001F0000u
#define LNT_CAPS_CONTEXTS_SHIFT   21u
#define LNT_CAPS_CONTEXTS_MASK    0x00E00000u
#define LNT_CAPS_PORTS_SHIFT      24u
#define LNT_CAPS_PORTS_MASK       0xFF000000u

// ----------------------------------------------------------------------------
// CTRL and CMD
// ----------------------------------------------------------------------------

#define LNT_CTRL_ENABLE           0x00000001u
#define LNT_CTRL_RING_ENABLE      0x00000002u

#define LNT_CMD_PUSH              0x00000001u
#define LNT_CMD_ABORT             0x00000002u
#define LNT_CMD_RESUME            0x00000004u
#define LNT_CMD_RESET             0x00000008u
#define LNT_CMD_ABORT_TAG_SHIFT   8u
#define LNT_CMD_ABORT_TAG_MASK    0x0000FF00u

// ----------------------------------------------------------------------------
// STATUS
// ----------------------------------------------------------------------------

#define LNT_STATUS_IDLE           0x00000001u
#define LNT_STATUS_RING_FULL      0x00000002u
#define LNT_STATUS_HALTED         0x00000004u
#define LNT_STATUS_QUEUE_FULL     0x00000008u
#define LNT_STATUS_QUEUE_COUNT_SHIFT 4u
#define LNT_STATUS_QUEUE_COUNT_MASK  0x000001F0u
#define LNT_STATUS_WRITER_BUSY    0x00000200u
#define LNT_STATUS_RESETTING      0x00000400u

// The global STATUS has IDLE, QUEUE_COUNT of all contexts and WRITER_BUSY

// ----------------------------------------------------------------------------
// IRQ_STATUS and IRQ_ENABLE
// ----------------------------------------------------------------------------

#define LNT_IRQ_REPORT            0x00000001u
#define LNT_IRQ_PUSH_REJECT       0x00000002u
#define LNT_IRQ_OCC_ERROR         0x00000004u
#define LNT_IRQ_DISCARD           0x00000008u
#define LNT_IRQ_ABORT_MISS        0x00000010u
#define LNT_IRQ_BUS_ERROR         0x00000020u
#define LNT_IRQ_RING_FULL         0x00000040u
#define LNT_IRQ_RING_CFG          0x00000080u
#define LNT_IRQ_ALL               0x000000FFu

// The global IRQ_STATUS has DISCARD alone, for unknown context numbers
#define LNT_GIRQ_ALL              LNT_IRQ_DISCARD

#define LNT_IRQ_SUMMARY_CTX(c)    (0x00000001u << (uint32_t)(c))
#define LNT_IRQ_SUMMARY_GLOBAL    0x00000100u

#define LNT_QUOTA_SHIFT           0u
#define LNT_QUOTA_MASK            0x0000001Fu

// ----------------------------------------------------------------------------
// PUSH_RESULT and reject reasons
// ----------------------------------------------------------------------------

#define LNT_PUSH_RESULT_ACCEPTED      0x00000001u
#define LNT_PUSH_RESULT_REASON_SHIFT  4u
#define LNT_PUSH_RESULT_REASON_MASK   0x000000F0u
#define LNT_PUSH_RESULT_TAG_SHIFT     8u
#define LNT_PUSH_RESULT_TAG_MASK      0x0000FF00u

#define LNT_REASON_ACCEPTED       0u
#define LNT_REASON_QUEUE_FULL     1u
#define LNT_REASON_DISABLED       2u
#define LNT_REASON_KBAR           3u
#define LNT_REASON_STREAMS        4u
#define LNT_REASON_SYMBOLS        5u
#define LNT_REASON_FIT            6u
#define LNT_REASON_ROOTS          7u
#define LNT_REASON_SHIFTS         8u
#define LNT_REASON_PREAMBLES      9u
#define LNT_REASON_LOAD           10u
#define LNT_REASON_TAG            11u
#define LNT_REASON_FREE_COUNT     12u
#define LNT_REASON_CS_SET         13u
#define LNT_REASON_BEAM           14u

// ----------------------------------------------------------------------------
// Descriptor staging registers
// ----------------------------------------------------------------------------

#define LNT_DESC0_TAG_SHIFT           0u
#define LNT_DESC0_TAG_MASK            0x000000FFu
#define LNT_DESC0_LRA_SHIFT           8u
#define LNT_DESC0_LRA_MASK            0x00000100u
#define LNT_DESC0_KBAR_SHIFT          9u
#define LNT_DESC0_KBAR_MASK           0x00003E00u
#define LNT_DESC0_STREAMS_LOG2_SHIFT  14u
#define LNT_DESC0_STREAMS_LOG2_MASK   0x0001C000u
#define LNT_DESC0_SYMBOLS_SHIFT       17u
#define LNT_DESC0_SYMBOLS_MASK        0x001E0000u
#define LNT_DESC0_NCOH_SHIFT          21u
#define LNT_DESC0_NCOH_MASK           0x01E00000u
#define LNT_DESC0_GROUPS_SHIFT        25u
#define LNT_DESC0_GROUPS_MASK         0x1E000000u
#define LNT_DESC0_COV_SRC_SHIFT       29u
#define LNT_DESC0_COV_SRC_MASK        0x20000000u
#define LNT_DESC0_CS_SET_SHIFT        30u
#define LNT_DESC0_CS_SET_MASK         0xC0000000u

#define LNT_DESC1_ROOTS_SHIFT         0u
#define LNT_DESC1_ROOTS_MASK          0x0000007Fu
#define LNT_DESC1_NCS_SHIFT           7u
#define LNT_DESC1_NCS_MASK            0x0001FF80u
#define LNT_DESC1_SHIFTS_SHIFT        17u
#define LNT_DESC1_SHIFTS_MASK         0x00FE0000u
#define LNT_DESC1_PREAMBLES_SHIFT     24u
#define LNT_DESC1_PREAMBLES_MASK      0x7F000000u

#define LNT_DESC2_THRESHOLD_SHIFT     0u
#define LNT_DESC2_THRESHOLD_MASK      0x0000FFFFu
#define LNT_DESC2_WINDOW_SHIFT        16u
#define LNT_DESC2_WINDOW_MASK         0x000F0000u
#define LNT_DESC2_PORTS_LOG2_SHIFT    20u
#define LNT_DESC2_PORTS_LOG2_MASK     0x00700000u
#define LNT_DESC2_WSET_SHIFT          23u
#define LNT_DESC2_WSET_MASK           0x00800000u

#define LNT_DESC3_LOAD_SHIFT          0u
#define LNT_DESC3_LOAD_MASK           0x00007FFFu
#define LNT_DESC3_RETRY_LOAD_SHIFT    16u
#define LNT_DESC3_RETRY_LOAD_MASK     0x7FFF0000u

#define LNT_LRA_139                   0u
#define LNT_LRA_839                   1u

#define LNT_COV_SRC_SEQUENCE          0u
#define LNT_COV_SRC_FREE              1u

#define LNT_CS_SET_UNRESTRICTED       0u
#define LNT_CS_SET_TYPE_A             1u
#define LNT_CS_SET_TYPE_B             2u

#define LNT_CFG_IRC_BYPASS            0x00000001u

#define LNT_TIMEOUT_CYCLES_SHIFT      0u
#define LNT_TIMEOUT_CYCLES_MASK       0x000FFFFFu

// ----------------------------------------------------------------------------
// Report ring
// ----------------------------------------------------------------------------

#define LNT_RING_BASE_LO_SHIFT        4u
#define LNT_RING_BASE_LO_MASK         0xFFFFFFF0u
#define LNT_RING_INDEX_SHIFT          0u
#define LNT_RING_INDEX_MASK           0x000FFFFFu
#define LNT_DISCARDS_COUNT_SHIFT      0u
#define LNT_DISCARDS_COUNT_MASK       0x0000FFFFu
#define LNT_ROOT_VALUE_SHIFT          0u
#define LNT_ROOT_VALUE_MASK           0x000003FFu

// ----------------------------------------------------------------------------
// Weight sets
// ----------------------------------------------------------------------------

// The BEAM field has log2(NUM_STREAMS) bits, and its upper bits are reserved
#define LNT_WADDR_BEAM_SHIFT          0u
#define LNT_WADDR_BEAM_MASK           0x0000000Fu
#define LNT_WADDR_PORT_SHIFT          4u
#define LNT_WADDR_PORT_MASK           0x000003F0u
#define LNT_WADDR_SET_SHIFT           10u
#define LNT_WADDR_SET_MASK            0x00000400u

#define LNT_WDATA_I_SHIFT             0u
#define LNT_WDATA_I_MASK              0x0000FFFFu
#define LNT_WDATA_Q_SHIFT             16u
#define LNT_WDATA_Q_MASK              0xFFFF0000u

#define LNT_WCMD_READY(s)             (0x00000001u << (uint32_t)(s))
#define LNT_WCMD_READY0               0x00000001u
#define LNT_WCMD_READY1               0x00000002u

#define LNT_WSTATUS_READY(s)          (0x00000001u << (uint32_t)(s))
#define LNT_WSTATUS_LOCK(s)           (0x00000004u << (uint32_t)(s))
#define LNT_WSTATUS_READY0            0x00000001u
#define LNT_WSTATUS_READY1            0x00000002u
#define LNT_WSTATUS_LOCK0             0x00000004u
#define LNT_WSTATUS_LOCK1             0x00000008u

// ----------------------------------------------------------------------------
// Power domains (GATED index)
// ----------------------------------------------------------------------------

#define LNT_DOMAIN_REGS               0u
#define LNT_DOMAIN_DESC               1u
#define LNT_DOMAIN_INGRESS            2u
#define LNT_DOMAIN_BUFFER             3u
#define LNT_DOMAIN_COV                4u
#define LNT_DOMAIN_CHOL               5u
#define LNT_DOMAIN_WHITE              6u
#define LNT_DOMAIN_CORR               7u
#define LNT_DOMAIN_IFFT               8u
#define LNT_DOMAIN_DET                9u
#define LNT_DOMAIN_RPT                10u
#define LNT_DOMAIN_BEAM               11u
#define LNT_DOMAIN_WEIGHT             12u

// ----------------------------------------------------------------------------
// Report status codes
// ----------------------------------------------------------------------------

#define LNT_ST_OK                     0u
#define LNT_ST_MISSING_DATA           1u
#define LNT_ST_ROW_LENGTH             2u
#define LNT_ST_ROW_RANGE              3u
#define LNT_ST_ROW_DUP                4u
#define LNT_ST_ROWS_MISSING           5u
#define LNT_ST_OVERRUN                6u
#define LNT_ST_TRUNCATED              7u
#define LNT_ST_TIMEOUT                8u
#define LNT_ST_ABORTED                9u

// ----------------------------------------------------------------------------
// Report records
// ----------------------------------------------------------------------------

// A record is read as four little-endian 32-bit words, w[0] holding bits
// 31:0. The macros take a pointer to the first word.
#define LNT_REC_WORD(rec, n)          ((uint32_t)((const uint32_t *)(rec))[(n)])
#define LNT_REC_BITS(rec, n, shift, width) \
  ((LNT_REC_WORD(rec, n) >> (shift)) & ((1u << (width)) - 1u))

#define LNT_REC_KIND_HEADER           1u
#define LNT_REC_KIND_DETECTION        2u

#define LNT_REC_KIND(rec)             LNT_REC_BITS(rec, 0, 0, 4)

// Header record
#define LNT_HDR_STATUS(rec)           LNT_REC_BITS(rec, 0, 4, 4)
#define LNT_HDR_TAG(rec)              LNT_REC_BITS(rec, 0, 8, 8)
#define LNT_HDR_SEQ(rec)              LNT_REC_BITS(rec, 0, 16, 16)
#define LNT_HDR_COUNT(rec)            LNT_REC_BITS(rec, 1, 0, 7)
#define LNT_HDR_WSET(rec)             LNT_REC_BITS(rec, 1, 7, 1)
#define LNT_HDR_FLAGS(rec)            LNT_REC_BITS(rec, 1, 8, 6)
#define LNT_HDR_SAT_COUNT(rec)        LNT_REC_BITS(rec, 1, 16, 13)
#define LNT_HDR_COV_EXP(rec)          ((int32_t)(int8_t)LNT_REC_BITS(rec, 2, 0, 8))
#define LNT_HDR_WHITE_EXP(rec)        LNT_REC_BITS(rec, 2, 8, 5)
#define LNT_HDR_COV_SRC(rec)          LNT_REC_BITS(rec, 2, 13, 1)
#define LNT_HDR_NOISE_MANT(rec) \
  (LNT_REC_BITS(rec, 2, 16, 16) | (LNT_REC_BITS(rec, 3, 0, 8) << 16))
#define LNT_HDR_NOISE_EXP(rec)        LNT_REC_BITS(rec, 3, 8, 6)
#define LNT_HDR_CS_SET(rec)           LNT_REC_BITS(rec, 3, 14, 2)
#define LNT_HDR_NOISE_BINS(rec)       LNT_REC_BITS(rec, 3, 16, 16)
#define LNT_HDR_RECORDS(rec)          (LNT_HDR_COUNT(rec) + 1u)

#define LNT_FLAG_INPUT_SAT            0x01u
#define LNT_FLAG_IRC_BYPASS           0x02u
#define LNT_FLAG_RETRY                0x04u
#define LNT_FLAG_FALLBACK             0x08u
#define LNT_FLAG_ROOTS_SHORT          0x10u
#define LNT_FLAG_WHITE_SAT            0x20u

// Preambles searched, split over bits 47:46 (count bits 1:0), 63:61
// (bits 4:2) and 79:78 (bits 6:5)
#define LNT_HDR_SEARCHED_LOW(rec)     LNT_REC_BITS(rec, 1, 14, 2)
#define LNT_HDR_SEARCHED_MID(rec)     LNT_REC_BITS(rec, 1, 29, 3)
#define LNT_HDR_SEARCHED_HIGH(rec)    LNT_REC_BITS(rec, 2, 14, 2)
#define LNT_HDR_SEARCHED(rec) \
  (LNT_HDR_SEARCHED_LOW(rec) | (LNT_HDR_SEARCHED_MID(rec) << 2) | \
   (LNT_HDR_SEARCHED_HIGH(rec) << 5))

// Detection record
#define LNT_DET_GHOST(rec)            ((int32_t)(LNT_REC_BITS(rec, 0, 4, 3) ^ 4u) - 4)
#define LNT_DET_PREAMBLE(rec)         LNT_REC_BITS(rec, 0, 8, 8)
#define LNT_DET_ROOT_ENTRY(rec)       LNT_REC_BITS(rec, 0, 16, 7)
#define LNT_DET_SHIFT(rec)            LNT_REC_BITS(rec, 0, 24, 7)
#define LNT_DET_TIMING(rec)           LNT_REC_BITS(rec, 1, 0, 20)
#define LNT_DET_NOISE_BINS(rec)       LNT_REC_BITS(rec, 1, 20, 11)
#define LNT_DET_PEAK_MANT(rec)        LNT_REC_BITS(rec, 2, 0, 24)
#define LNT_DET_PEAK_EXP(rec)         LNT_REC_BITS(rec, 2, 24, 6)
#define LNT_DET_NOISE_MANT(rec)       LNT_REC_BITS(rec, 3, 0, 24)
#define LNT_DET_NOISE_EXP(rec)        LNT_REC_BITS(rec, 3, 24, 6)

#endif  // LNT_PRACH_REGS_H
