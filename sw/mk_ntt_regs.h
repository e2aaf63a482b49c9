/* Makiling-NTT register map, descriptor and completion record */
#ifndef MK_NTT_REGS_H
#define MK_NTT_REGS_H

#include <stdint.h>

/* Global registers */
#define MK_REG_ID 0x000u
#define MK_REG_VERSION 0x004u
#define MK_REG_CAPABILITY 0x008u
#define MK_REG_ECC_COUNT 0x00Cu

#define MK_ID_VALUE 0x4D4B4E54u
#define MK_CAP_DATAPATHS(v) ((v) & 0x3u)
#define MK_CAP_CARRY(v) (((v) >> 4) & 0x1u)
#define MK_CAP_MAX_LOG_N(v) (((v) >> 8) & 0x1Fu)
#define MK_CAP_QUEUES(v) (((v) >> 16) & 0x7u)

/* Queue registers */
#define MK_NUM_QUEUES 4u
#define MK_QUEUE_BASE(q) (0x100u + 0x40u * (q))
#define MK_Q_SQ_BASE_LO 0x00u
#define MK_Q_SQ_BASE_HI 0x04u
#define MK_Q_SQ_SIZE 0x08u
#define MK_Q_SQ_TAIL 0x0Cu
#define MK_Q_SQ_HEAD 0x10u
#define MK_Q_CQ_BASE_LO 0x14u
#define MK_Q_CQ_BASE_HI 0x18u
#define MK_Q_CQ_SIZE 0x1Cu
#define MK_Q_CQ_HEAD 0x20u
#define MK_Q_CQ_TAIL 0x24u
#define MK_Q_CONTROL 0x28u
#define MK_Q_STATUS 0x2Cu
#define MK_Q_IRQ_STATUS 0x30u
#define MK_Q_IRQ_ENABLE 0x34u
#define MK_Q_CPL_ERROR 0x38u
#define MK_Q_ABORT 0x3Cu
#define MK_QREG(q, off) (MK_QUEUE_BASE(q) + (off))

#define MK_CQ_TAIL_INDEX(v) ((v) & 0xFFFFu)
#define MK_CQ_TAIL_PHASE(v) (((v) >> 16) & 0x1u)

#define MK_CONTROL_ENABLE 0x1u
#define MK_CONTROL_WEIGHT(w) ((((uint32_t)(w) - 1u) & 0xFu) << 8)

#define MK_STATUS_STATE(v) ((v) & 0x3u)
#define MK_STATUS_INFLIGHT(v) (((v) >> 8) & 0x7u)
#define MK_STATE_IDLE 0u
#define MK_STATE_RUNNING 1u
#define MK_STATE_STOPPED 2u
#define MK_STATE_ERROR 3u

#define MK_IRQ_COMPLETION 0x1u
#define MK_IRQ_STOPPED 0x2u
#define MK_IRQ_ERROR 0x4u

#define MK_CPL_ERROR_INDEX(v) ((v) & 0xFFFFu)
#define MK_CPL_ERROR_STATUS(v) (((v) >> 16) & 0xFFu)
#define MK_CPL_ERROR_RETIRED(v) (((v) >> 24) & 0xFFu)

/* Job types */
#define MK_OP_INT_MUL 1u
#define MK_OP_POLY_CYCLIC 2u
#define MK_OP_POLY_NEGACYCLIC 3u
#define MK_OP_NTT_FWD 4u
#define MK_OP_NTT_INV 5u

/* Status codes */
#define MK_ST_OK 0u
#define MK_ST_BAD_OPCODE 1u
#define MK_ST_BAD_SIZE 2u
#define MK_ST_BAD_DIGIT 3u
#define MK_ST_BAD_LENGTH 4u
#define MK_ST_BAD_ALIGN 5u
#define MK_ST_BAD_RESERVED 6u
#define MK_ST_UNSUPPORTED 7u
#define MK_ST_DESC_ERROR 8u
#define MK_ST_NONCANONICAL 9u
#define MK_ST_READ_ERROR 10u
#define MK_ST_ECC_ERROR 11u
#define MK_ST_WRITE_ERROR 12u
#define MK_ST_ABORTED 13u

#define MK_DESC_FLAG_IRQ 0x1u

/* 64-byte descriptor, little-endian */
struct mk_desc {
  uint8_t opcode;
  uint8_t flags;
  uint8_t log_n;
  uint8_t digit_bits;
  uint32_t tag;
  uint64_t a_addr;
  uint64_t b_addr;
  uint64_t r_addr;
  uint32_t a_len;
  uint32_t b_len;
  uint64_t scratch_addr;
  uint8_t reserved[16];
};

/* 16-byte completion record, little-endian */
struct mk_cpl {
  uint32_t tag;
  uint16_t sq_index;
  uint8_t status;
  uint8_t flags; /* bit 0: phase */
  uint32_t ecc_count;
  uint32_t reserved;
};

#ifdef __cplusplus
static_assert(sizeof(struct mk_desc) == 64, "descriptor size");
static_assert(sizeof(struct mk_cpl) == 16, "completion record size");
#else
_Static_assert(sizeof(struct mk_desc) == 64, "descriptor size");
_Static_assert(sizeof(struct mk_cpl) == 16, "completion record size");
#endif

#endif /* MK_NTT_REGS_H */
