/* =============================================================================
 * mrn_regs.h
 * maroon-scl register map and memory record layouts
 * ============================================================================= */

#ifndef MRN_REGS_H
#define MRN_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------- */
#define MRN_REG_ID                  0x000u
#define MRN_REG_ENG_CTRL            0x004u
#define MRN_REG_ENG_STATUS          0x008u
#define MRN_REG_AGE_LIMIT           0x00Cu
#define MRN_REG_COMB_BASE           0x010u
#define MRN_REG_COMB_INV            0x014u
#define MRN_REG_ECC_INJECT          0x018u
#define MRN_REG_ECC_COUNT           0x01Cu
#define MRN_REG_IRQ_STATUS          0x020u
#define MRN_REG_IRQ_ENABLE          0x024u
#define MRN_REG_LOG_STATUS          0x028u
#define MRN_REG_LOG_INFO            0x02Cu
#define MRN_REG_LOG_ADDR            0x030u
#define MRN_REG_LOG_POP             0x034u
#define MRN_REG_VERSION             0x038u
#define MRN_REG_COAL_COUNT(g)       (0x040u + 8u * (uint32_t)(g))
#define MRN_REG_COAL_TIMER(g)       (0x044u + 8u * (uint32_t)(g))
#define MRN_REG_SCRUB_PERIOD        0x060u
#define MRN_REG_SCRUB_COUNT         0x064u
#define MRN_REG_UPSET_STATUS        0x068u

/* ID */
#define MRN_ID_NQ_SHIFT             0u
#define MRN_ID_NQ_MASK              0x000000FFu
#define MRN_ID_NE_SHIFT             8u
#define MRN_ID_NE_MASK              0x00000F00u
#define MRN_ID_MAX_L_SHIFT          12u
#define MRN_ID_MAX_L_MASK           0x0000F000u
#define MRN_ID_PE_SHIFT             16u
#define MRN_ID_PE_MASK              0x00FF0000u
#define MRN_ID_JOBS_SHIFT           24u
#define MRN_ID_JOBS_MASK            0x3F000000u
#define MRN_ID_SCRUB                (1u << 30)
#define MRN_ID_TRIPLE               (1u << 31)

/* ENG_CTRL and ENG_STATUS */
#define MRN_ENG_CTRL_OFFLINE(e)     (1u << (e))
#define MRN_ENG_STATUS_DECODING(e)  (1u << (e))
#define MRN_ENG_STATUS_OFFLINE(e)   (1u << (8u + (e)))

/* AGE_LIMIT */
#define MRN_AGE_LIMIT_MASK          0x0000FFFFu
#define MRN_AGE_LIMIT_RESET         2048u

/* COMB_BASE and COMB_INV */
#define MRN_COMB_BASE_MASK          0xFFFFFFF0u
#define MRN_COMB_INV_BUF_MASK       0x0000003Fu
#define MRN_COMB_SLOT_BYTES         1024u
#define MRN_COMB_BUF_STRIDE         2048u

/* ECC_INJECT and ECC_COUNT */
#define MRN_ECC_INJECT_DATA_MASK    0x0000FFFFu
#define MRN_ECC_INJECT_CHECK_MASK   0x003F0000u
#define MRN_ECC_COUNT_SINGLE_SHIFT  0u
#define MRN_ECC_COUNT_SINGLE_MASK   0x0000FFFFu
#define MRN_ECC_COUNT_DOUBLE_SHIFT  16u
#define MRN_ECC_COUNT_DOUBLE_MASK   0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define MRN_IRQ_GROUP(g)            (1u << (g))
#define MRN_IRQ_ERR                 (1u << 16)

/* LOG_STATUS, LOG_INFO and LOG_POP */
#define MRN_LOG_STATUS_COUNT_MASK   0x0000000Fu
#define MRN_LOG_STATUS_OVERFLOW     (1u << 8)
#define MRN_LOG_INFO_CODE_SHIFT     0u
#define MRN_LOG_INFO_CODE_MASK      0x0000000Fu
#define MRN_LOG_INFO_QUEUE_SHIFT    4u
#define MRN_LOG_INFO_QUEUE_MASK     0x000000F0u
#define MRN_LOG_INFO_INFO_SHIFT     16u
#define MRN_LOG_INFO_INFO_MASK      0xFFFF0000u
#define MRN_LOG_DEPTH               8u

/* VERSION */
#define MRN_VERSION_MINOR_SHIFT     0u
#define MRN_VERSION_MINOR_MASK      0x000000FFu
#define MRN_VERSION_MAJOR_SHIFT     8u
#define MRN_VERSION_MAJOR_MASK      0x0000FF00u
#define MRN_VERSION_RELEASE         0x00000102u

/* error log codes */
#define MRN_ERR_DOORBELL            1u
#define MRN_ERR_ECC_DOUBLE          2u
#define MRN_ERR_AXI_READ            3u
#define MRN_ERR_AXI_WRITE           4u
#define MRN_ERR_CPL_WRITE           5u
#define MRN_ERR_BAD_DESC            6u
#define MRN_ERR_SCRUB               7u

/* COAL_COUNT and COAL_TIMER, 0 in COAL_COUNT means every completion */
#define MRN_COAL_COUNT_MASK         0x000000FFu
#define MRN_COAL_TIMER_MASK         0x0000FFFFu
#define MRN_COAL_TIMER_OFF          0u

/* SCRUB_PERIOD, SCRUB_COUNT and UPSET_STATUS */
#define MRN_SCRUB_PERIOD_MASK       0x0000FFFFu
#define MRN_SCRUB_PERIOD_OFF        0u
#define MRN_SCRUB_SINGLE_SHIFT      0u
#define MRN_SCRUB_SINGLE_MASK       0x0000FFFFu
#define MRN_SCRUB_DOUBLE_SHIFT      16u
#define MRN_SCRUB_DOUBLE_MASK       0xFFFF0000u
#define MRN_UPSET_STATUS_SEEN       (1u << 0)

/* -----------------------------------------------------------------------------
 * Queue registers
 * ----------------------------------------------------------------------------- */
#define MRN_QREG(q, off)            (0x400u + 0x40u * (uint32_t)(q) + (off))

#define MRN_Q_SQ_BASE               0x00u
#define MRN_Q_CQ_BASE               0x04u
#define MRN_Q_RING_SIZE             0x08u
#define MRN_Q_SQ_PROD               0x0Cu
#define MRN_Q_SQ_CONS               0x10u
#define MRN_Q_CQ_PROD               0x14u
#define MRN_Q_CQ_CONS               0x18u
#define MRN_Q_SHADOW_CTX            0x1Cu
#define MRN_Q_ACTIVE_CTX            0x20u
#define MRN_Q_GEN                   0x24u
#define MRN_Q_CMD                   0x28u
#define MRN_Q_STATUS                0x2Cu

#define MRN_REG_SQ_BASE(q)          MRN_QREG(q, MRN_Q_SQ_BASE)
#define MRN_REG_CQ_BASE(q)          MRN_QREG(q, MRN_Q_CQ_BASE)
#define MRN_REG_RING_SIZE(q)        MRN_QREG(q, MRN_Q_RING_SIZE)
#define MRN_REG_SQ_PROD(q)          MRN_QREG(q, MRN_Q_SQ_PROD)
#define MRN_REG_SQ_CONS(q)          MRN_QREG(q, MRN_Q_SQ_CONS)
#define MRN_REG_CQ_PROD(q)          MRN_QREG(q, MRN_Q_CQ_PROD)
#define MRN_REG_CQ_CONS(q)          MRN_QREG(q, MRN_Q_CQ_CONS)
#define MRN_REG_SHADOW_CTX(q)       MRN_QREG(q, MRN_Q_SHADOW_CTX)
#define MRN_REG_ACTIVE_CTX(q)       MRN_QREG(q, MRN_Q_ACTIVE_CTX)
#define MRN_REG_GEN(q)              MRN_QREG(q, MRN_Q_GEN)
#define MRN_REG_CMD(q)              MRN_QREG(q, MRN_Q_CMD)
#define MRN_REG_STATUS(q)           MRN_QREG(q, MRN_Q_STATUS)

/* ring registers */
#define MRN_SQ_BASE_MASK            0xFFFFFFE0u
#define MRN_CQ_BASE_MASK            0xFFFFFFF0u
#define MRN_RING_SIZE_MASK          0x00000007u
#define MRN_RING_SIZE_MIN           1u
#define MRN_RING_SIZE_MAX           6u
#define MRN_RING_INDEX_MASK         0x0000007Fu
#define MRN_RING_INDEX_WRAP         128u

/* CMD */
#define MRN_CMD_COMMIT              (1u << 0)
#define MRN_CMD_PAUSE               (1u << 1)
#define MRN_CMD_RESUME              (1u << 2)
#define MRN_CMD_ABORT               (1u << 3)
#define MRN_CMD_CLEAR_DB_REFUSED    (1u << 4)

/* STATUS */
#define MRN_STATUS_PAUSED           (1u << 0)
#define MRN_STATUS_FETCH_STOPPED    (1u << 1)
#define MRN_STATUS_ABORTING         (1u << 2)
#define MRN_STATUS_CPL_STOPPED      (1u << 3)
#define MRN_STATUS_DB_REFUSED       (1u << 4)
#define MRN_STATUS_IN_FLIGHT_SHIFT  8u
#define MRN_STATUS_IN_FLIGHT_MASK   0x0000FF00u

/* GEN */
#define MRN_GEN_MASK                0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Context word (SHADOW_CTX, ACTIVE_CTX)
 * ----------------------------------------------------------------------------- */
#define MRN_CTX_IS_DECODE           (1u << 0)
#define MRN_CTX_LIST_LOG2_SHIFT     1u
#define MRN_CTX_LIST_LOG2_MASK      0x00000006u
#define MRN_CTX_LLR_SHIFT_SHIFT     3u
#define MRN_CTX_LLR_SHIFT_MASK      0x00000038u
#define MRN_CTX_COMB_EN             (1u << 6)
#define MRN_CTX_PRIO_SHIFT          7u
#define MRN_CTX_PRIO_MASK           0x00000180u
#define MRN_CTX_IRQ_GROUP_SHIFT     9u
#define MRN_CTX_IRQ_GROUP_MASK      0x00000600u
#define MRN_CTX_MASK                0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Statistics
 * ----------------------------------------------------------------------------- */
#define MRN_REG_STAT_CPL(q, s)      (0x800u + 0x20u * (uint32_t)(q) + 4u * (uint32_t)(s))
#define MRN_REG_STAT_BUSY_LO(e)     (0xC00u + 8u * (uint32_t)(e))
#define MRN_REG_STAT_BUSY_HI(e)     (0xC04u + 8u * (uint32_t)(e))
#define MRN_REG_STAT_AXI_RD         0xC40u
#define MRN_REG_STAT_AXI_WR         0xC44u
#define MRN_REG_STAT_AXI_CPL        0xC48u
#define MRN_REG_STAT_UPSET          0xC4Cu
#define MRN_REG_STAT_CLEAR          0xC80u

/* STAT_BUSY_HI holds bits 47:32 captured by the last STAT_BUSY_LO read */
#define MRN_STAT_BUSY_HI_MASK       0x0000FFFFu
#define MRN_STAT_BUSY_BITS          48u

/* STAT_CLEAR */
#define MRN_STAT_CLEAR_CPL          (1u << 0)
#define MRN_STAT_CLEAR_BUSY         (1u << 1)
#define MRN_STAT_CLEAR_AXI          (1u << 2)
#define MRN_STAT_CLEAR_UPSET        (1u << 3)

/* -----------------------------------------------------------------------------
 * Descriptor, 32 bytes, 32-byte aligned slots, little-endian words
 * ----------------------------------------------------------------------------- */
struct mrn_desc {
  uint32_t ctrl;      /* word 0 */
  uint32_t tag_rnti;  /* word 1 */
  uint32_t size;      /* word 2 */
  uint32_t rsvd3;
  uint32_t in_addr;   /* payload (encode) or LLRs (decode), any byte address */
  uint32_t out_addr;  /* codeword (encode) or payload (decode), 16-byte aligned */
  uint32_t rsvd6;
  uint32_t rsvd7;
};

#define MRN_DESC_BYTES              32u

/* word 0 */
#define MRN_DESC_OP_SHIFT           0u
#define MRN_DESC_OP_MASK            0x0000000Fu
#define MRN_DESC_COMB_FIRST         (1u << 8)
#define MRN_DESC_COMB_LAST          (1u << 9)
#define MRN_DESC_COMB_BUF_SHIFT     16u
#define MRN_DESC_COMB_BUF_MASK      0x003F0000u

/* word 1 */
#define MRN_DESC_TAG_SHIFT          0u
#define MRN_DESC_TAG_MASK           0x0000FFFFu
#define MRN_DESC_RNTI_SHIFT         16u
#define MRN_DESC_RNTI_MASK          0xFFFF0000u

/* word 2 */
#define MRN_DESC_A_SHIFT            0u
#define MRN_DESC_A_MASK             0x000007FFu
#define MRN_DESC_E_SHIFT            16u
#define MRN_DESC_E_MASK             0x3FFF0000u

/* operations */
#define MRN_OP_ENC_DCI              1u
#define MRN_OP_ENC_BCH              2u
#define MRN_OP_ENC_UCI              3u
#define MRN_OP_DEC_UCI              9u
#define MRN_OP_DEC_DCI              10u

/* -----------------------------------------------------------------------------
 * Completion record, 16 bytes, little-endian words
 * ----------------------------------------------------------------------------- */
struct mrn_cpl_rec {
  uint32_t info;        /* word 0 */
  uint32_t gen_metric;  /* word 1 */
  uint32_t cycles;      /* word 2 */
  uint32_t rsvd3;       /* word 3, written as 0 */
};

#define MRN_CPL_BYTES               16u

/* word 0 */
#define MRN_CPL_TAG_SHIFT           0u
#define MRN_CPL_TAG_MASK            0x0000FFFFu
#define MRN_CPL_STATUS_SHIFT        16u
#define MRN_CPL_STATUS_MASK         0x00070000u
#define MRN_CPL_COMB_VALID          (1u << 19)
#define MRN_CPL_QUEUE_SHIFT         20u
#define MRN_CPL_QUEUE_MASK          0x00F00000u
#define MRN_CPL_INDEX_SHIFT         24u
#define MRN_CPL_INDEX_MASK          0x7F000000u

/* word 1 */
#define MRN_CPL_GEN_SHIFT           0u
#define MRN_CPL_GEN_MASK            0x0000FFFFu
#define MRN_CPL_METRIC_SHIFT        16u
#define MRN_CPL_METRIC_MASK         0xFFFF0000u

/* status */
#define MRN_ST_OK                   0u
#define MRN_ST_CRC_FAIL             1u
#define MRN_ST_ABORTED              2u
#define MRN_ST_BAD_DESC             3u
#define MRN_ST_AXI_ERR              4u

/* -----------------------------------------------------------------------------
 * Field access
 * ----------------------------------------------------------------------------- */
#define MRN_GET(word, name)         (((uint32_t)(word) & name##_MASK) >> name##_SHIFT)
#define MRN_SET(name, value)        (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

#if defined(__STDC_VERSION__) && (__STDC_VERSION__ >= 201112L)
_Static_assert(sizeof(struct mrn_desc) == MRN_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct mrn_cpl_rec) == MRN_CPL_BYTES, "completion record size");
#endif

#endif /* MRN_REGS_H */
