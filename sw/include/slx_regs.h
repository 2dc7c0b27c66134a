/* Salamanca-XGCD register map, descriptor, record and status codes. */
#ifndef SLX_REGS_H
#define SLX_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define SLX_ID                0x000u
#define SLX_CONFIG            0x004u
#define SLX_CTRL              0x008u
#define SLX_STATUS            0x00Cu
#define SLX_IRQ_STATUS        0x010u
#define SLX_IRQ_MASK          0x014u
#define SLX_COAL_COUNT        0x018u
#define SLX_COAL_TIMEOUT      0x01Cu
#define SLX_KEY_TIMEOUT       0x020u
#define SLX_KEY_DROPPED       0x024u
#define SLX_KEY_ABANDONED     0x028u
#define SLX_JOBS_DONE         0x030u
#define SLX_JOBS_ERROR        0x034u
#define SLX_FAULTS            0x038u
#define SLX_RERUNS            0x03Cu
#define SLX_CYCLES            0x040u
#define SLX_BUSY(core)        (0x044u + 4u * (core))

#define SLX_ID_VALUE          0x534C5847u
#define SLX_CONFIG_W(v)       ((v) & 0xFFFu)
#define SLX_CONFIG_CORES(v)   ((((v) >> 12) & 0x7u) + 1u)
#define SLX_CONFIG_CTX(v)     (((v) >> 15) & 0x1Fu)
#define SLX_CONFIG_CREDITS(v) (((v) >> 20) & 0x7Fu)
#define SLX_CONFIG_RELEASE(v) (((v) >> 28) & 0xFu)
#define SLX_RELEASE           1u
#define SLX_CTRL_LOCK         (1u << 0)
#define SLX_STATUS_READY      (1u << 0)
#define SLX_STATUS_DEBUG      (1u << 1)
#define SLX_STATUS_STRAP      (1u << 2)
#define SLX_STATUS_LOCK       (1u << 3)
#define SLX_IRQ_DONE(ctx)     (1u << (ctx))
#define SLX_IRQ_ERROR(ctx)    (1u << (16u + (ctx)))

/* CONTEXT REGISTERS */
#define SLX_CTX_BASE(ctx)     (0x100u + 0x40u * (ctx))
#define SLX_SQ_BASE_LO        0x00u
#define SLX_SQ_BASE_HI        0x04u
#define SLX_CQ_BASE_LO        0x08u
#define SLX_CQ_BASE_HI        0x0Cu
#define SLX_RING_SIZE         0x10u
#define SLX_SQ_TAIL           0x14u
#define SLX_SQ_HEAD           0x18u
#define SLX_CQ_HEAD           0x1Cu
#define SLX_CQ_TAIL           0x20u
#define SLX_CTX_CTRL          0x24u
#define SLX_CTX_STATUS        0x28u

#define SLX_RING_SIZE_VALUE(sq_log2, cq_log2) (((sq_log2) & 0xFu) | (((cq_log2) & 0xFu) << 8))
#define SLX_CTX_ENABLE        (1u << 0)
#define SLX_CTX_ABORT         (1u << 1)
#define SLX_CTX_DRAIN         (1u << 2)
#define SLX_CTX_WEIGHT(w)     (((w) & 0xFu) << 8)
#define SLX_CTX_STATE(v)      ((v) & 0x3u)
#define SLX_CTX_IDLE          (1u << 2)
#define SLX_CTX_INFLIGHT(v)   ((v) >> 16)

enum slx_ctx_state {
  SLX_STATE_DISABLED = 0,
  SLX_STATE_ACTIVE = 1,
  SLX_STATE_ABORTING = 2,
  SLX_STATE_ERROR = 3
};

/* DEBUG WINDOW */
#define SLX_DBG_CTRL          0x800u
#define SLX_DBG_STATUS        0x804u
#define SLX_DBG_SELECT        0x808u
#define SLX_DBG_DATA          0x80Cu

#define SLX_DBG_HALT          (1u << 0)
#define SLX_DBG_STEP          (1u << 1)
#define SLX_DBG_CORE(c)       (((c) & 0x3u) << 4)
#define SLX_DBG_HALTED        (1u << 0)
#define SLX_DBG_PERMITTED     (1u << 1)
#define SLX_DBG_READY         (1u << 2)
#define SLX_DBG_STATE(v)      (((v) >> 4) & 0xFu)
#define SLX_DBG_SELECT_VALUE(reg, word) (((reg) & 0xFu) | (((word) & 0xFFu) << 8))

enum slx_dbg_register {
  SLX_DBG_A = 0,
  SLX_DBG_B = 1,
  SLX_DBG_U = 2,
  SLX_DBG_Y = 3,
  SLX_DBG_M = 4,
  SLX_DBG_N = 5,
  SLX_DBG_DELTA = 6,
  SLX_DBG_COUNT = 7,
  SLX_DBG_JOB = 8
};

enum slx_dbg_state {
  SLX_SEQ_SWEEP = 0,
  SLX_SEQ_IDLE = 1,
  SLX_SEQ_DISPATCH = 2,
  SLX_SEQ_LOAD = 3,
  SLX_SEQ_INIT = 4,
  SLX_SEQ_ITER = 5,
  SLX_SEQ_POST = 6,
  SLX_SEQ_SLOT = 7,
  SLX_SEQ_PASS = 8,
  SLX_SEQ_FINISH = 9,
  SLX_SEQ_FAIL = 10,
  SLX_SEQ_ABORT = 11,
  SLX_SEQ_RESULT = 12,
  SLX_SEQ_OTHER = 15
};

/* DESCRIPTOR */
enum slx_opcode {
  SLX_OP_XGCD = 1,
  SLX_OP_INV = 2
};

#define SLX_DESC_CT           (1u << 4)
#define SLX_DESC_SECRET       (1u << 5)
#define SLX_DESC_IRQ          (1u << 6)
#define SLX_DESC_WIDTH(w)     (((uint32_t)(w) & 0xFFFu) << 16)

struct slx_desc {
  uint32_t control;
  uint32_t key_handle;
  uint64_t tag;
  uint64_t a_addr;
  uint32_t a_len;
  uint32_t b_len;
  uint64_t b_addr;
  uint64_t res_addr;
  uint32_t res_len;
  uint32_t reserved[3];
};

/* COMPLETION RECORD */
struct slx_record {
  uint64_t tag;
  uint16_t index;
  uint8_t status;
  uint8_t flags;
  uint32_t iterations;
};

#define SLX_RECORD_RERUN      (1u << 0)
#define SLX_RECORD_SECRET     (1u << 1)
#define SLX_RECORD_PHASE      (1u << 7)

/* STATUS CODES */
enum slx_status {
  SLX_ST_DONE = 0x00,
  SLX_ST_NOT_INVERTIBLE = 0x01,
  SLX_ST_ZERO_OPERAND = 0x02,
  SLX_ST_RANGE_ERROR = 0x03,
  SLX_ST_BAD_OPCODE = 0x10,
  SLX_ST_BAD_WIDTH = 0x11,
  SLX_ST_BAD_BUFFER = 0x12,
  SLX_ST_RESERVED_SET = 0x13,
  SLX_ST_DESC_ERROR = 0x20,
  SLX_ST_READ_ERROR = 0x21,
  SLX_ST_WRITE_ERROR = 0x22,
  SLX_ST_ABORTED = 0x30,
  SLX_ST_FAULT = 0x31,
  SLX_ST_KEY_ERROR = 0x32
};

/* SIZES */
#define SLX_OPERAND_BYTES(w)  (16u * (((w) + 127u) / 128u))
#define SLX_FIELD_BYTES(w)    (16u * (((w) + 2u + 127u) / 128u))
#define SLX_RESULT_BYTES(w, op) ((op) == SLX_OP_INV ? SLX_FIELD_BYTES(w) : 3u * SLX_FIELD_BYTES(w))

#endif
