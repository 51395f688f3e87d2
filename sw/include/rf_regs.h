#ifndef RF_REGS_H
#define RF_REGS_H

#include <stddef.h>
#include <stdint.h>

/* register offsets */
#define RF_REG_ID 0x0000u
#define RF_REG_BUILD 0x0004u
#define RF_REG_CTRL 0x0008u
#define RF_REG_STATUS 0x000Cu
#define RF_REG_CONST_VALID 0x0010u
#define RF_REG_RESTART_LIMIT 0x0014u
#define RF_REG_DMA_TIMEOUT 0x0018u
#define RF_REG_ABORT 0x001Cu
#define RF_REG_IRQ_STATUS 0x0020u
#define RF_REG_IRQ_ENABLE 0x0024u
#define RF_REG_WEIGHTS 0x0028u
#define RF_REG_FAULT 0x002Cu
#define RF_REG_FAULT_ADDR_LO 0x0030u
#define RF_REG_FAULT_ADDR_HI 0x0034u
#define RF_REG_KEYGEN_LIMIT 0x003Cu
#define RF_REG_CONST_PAGE 0x0048u

#define RF_REG_QUEUE_BASE 0x0100u
#define RF_REG_QUEUE_STRIDE 0x0020u
#define RF_REG_Q_BASE_LO 0x0000u
#define RF_REG_Q_BASE_HI 0x0004u
#define RF_REG_Q_HEAD 0x0008u
#define RF_REG_Q_TAIL 0x000Cu
#define RF_REG_Q_ENABLE 0x0010u
#define RF_REG_QUEUE(q, reg) (RF_REG_QUEUE_BASE + RF_REG_QUEUE_STRIDE * (uint32_t)(q) + (reg))

#define RF_REG_CPL_BASE_LO 0x0200u
#define RF_REG_CPL_BASE_HI 0x0204u
#define RF_REG_CPL_HEAD 0x0208u
#define RF_REG_CPL_TAIL 0x020Cu

#define RF_REG_CONST_WINDOW 0x8000u
#define RF_CONST_WORD(w) (RF_REG_CONST_WINDOW + 4u * (uint32_t)(w))
#define RF_CONST_PAGE_WORDS 8192u

/* reset values */
#define RF_ID_VALUE 0x52460101u
#define RF_RESTART_LIMIT_RESET 0xFFFFu
#define RF_KEYGEN_LIMIT_RESET 0x0400u
#define RF_DMA_TIMEOUT_RESET 0x00010000u
#define RF_WEIGHTS_RESET 0x01010101u

/* ID */
#define RF_ID_NAME(v) (((v) >> 16) & 0xFFFFu)
#define RF_ID_MAJOR(v) (((v) >> 8) & 0xFFu)
#define RF_ID_MINOR(v) ((v) & 0xFFu)
#define RF_ID_NAME_RF 0x5246u

/* BUILD */
#define RF_BUILD_LANES(v) ((v) & 0xFFu)
#define RF_BUILD_PIPES(v) (((v) >> 8) & 0xFFu)
#define RF_BUILD_SLOTS(v) (((v) >> 16) & 0xFFu)
#define RF_BUILD_MAX_LOGN(v) (((v) >> 24) & 0xFFu)

/* CTRL */
#define RF_CTRL_DISPATCH (1u << 0)
#define RF_CTRL_WEIGHTED (1u << 1)

/* STATUS */
#define RF_STATUS_IDLE (1u << 0)
#define RF_STATUS_WIPE_DONE (1u << 1)
#define RF_STATUS_FAULT (1u << 2)
#define RF_STATUS_CPL_ERROR (1u << 3)
#define RF_STATUS_ABORT_DROPPED (1u << 4)

/* CONST_VALID */
#define RF_CONST_VALID (1u << 0)

/* CONST_PAGE */
#define RF_CONST_PAGE_SIGN 0u
#define RF_CONST_PAGE_KEYGEN 1u

/* ABORT */
#define RF_ABORT_INDEX_SHIFT 0
#define RF_ABORT_INDEX_MASK 0x3Fu
#define RF_ABORT_QUEUE_SHIFT 8
#define RF_ABORT_QUEUE_MASK 0x3u
#define RF_ABORT(q, index) \
  ((((uint32_t)(q) & RF_ABORT_QUEUE_MASK) << RF_ABORT_QUEUE_SHIFT) | \
   (((uint32_t)(index) & RF_ABORT_INDEX_MASK) << RF_ABORT_INDEX_SHIFT))

/* IRQ_STATUS and IRQ_ENABLE */
#define RF_IRQ_CPL (1u << 0)
#define RF_IRQ_FAULT (1u << 1)
#define RF_IRQ_CPL_ERROR (1u << 2)
#define RF_IRQ_ABORT_DROPPED (1u << 3)

/* WEIGHTS */
#define RF_WEIGHT_SHIFT(q) (8u * (uint32_t)(q))
#define RF_WEIGHT_MASK 0xFFu

/* FAULT */
#define RF_FAULT_VALID (1u << 0)
#define RF_FAULT_CHANNEL(v) (((v) >> 4) & 0x7u)
#define RF_FAULT_QUEUE(v) (((v) >> 8) & 0x3u)
#define RF_FAULT_INDEX(v) (((v) >> 16) & 0x3Fu)

enum rf_axi_channel {
  RF_CH_AR = 0,
  RF_CH_R = 1,
  RF_CH_AW = 2,
  RF_CH_W = 3,
  RF_CH_B = 4
};

/* rings */
#define RF_QUEUES 4u
#define RF_RING_ENTRIES 64u
#define RF_RING_INDEX_MASK 0x3Fu
#define RF_CPL_ENTRIES 256u
#define RF_CPL_INDEX_MASK 0xFFu
#define RF_RING_ALIGN 64u
#define RF_CPL_ALIGN 16u
#define RF_BUFFER_ALIGN 16u

/* opcodes */
enum rf_opcode {
  RF_OP_NONE = 0x00,
  RF_OP_LOAD_KEY = 0x01,
  RF_OP_SIGN = 0x02,
  RF_OP_SIGN_DET = 0x03,
  RF_OP_VERIFY = 0x04,
  RF_OP_ZEROIZE = 0x05,
  RF_OP_KEYGEN = 0x06
};

/* completion status */
enum rf_status {
  RF_ST_OK = 0,
  RF_ST_VERIFY_FAIL = 1,
  RF_ST_DMA_ERROR = 2,
  RF_ST_ABORTED = 3,
  RF_ST_INVALID = 4,
  RF_ST_LIMIT = 5
};

/* The structs match the engine's little-endian memory layout only on a
   little-endian cpu. */
typedef struct {
  uint8_t opcode;
  uint8_t logn;
  uint8_t slot;
  uint8_t half;
  uint32_t tag;
  uint64_t msg_addr;
  uint64_t key_addr;
  uint64_t sig_addr;
  uint8_t flags;
  uint8_t reserved0[3];
  uint32_t msg_len;
  uint8_t reserved1[16];
  uint64_t export_addr;
} rf_desc_t;

/* KEYGEN flags */
#define RF_KG_FLAG_SEED_MEMORY (1u << 0)
#define RF_KG_FLAG_EXPORT (1u << 1)
#define RF_KG_SEED_BYTES 48u

typedef struct {
  uint8_t status;
  uint8_t queue_id;
  uint8_t index;
  uint8_t reserved0;
  uint16_t restarts;
  uint16_t reserved1;
  uint32_t cycles;
  uint32_t tag;
} rf_cpl_t;

#define RF_CPL_STATUS_MASK 0x0Fu

_Static_assert(sizeof(rf_desc_t) == 64, "descriptor is 64 bytes");
_Static_assert(offsetof(rf_desc_t, tag) == 4, "tag at byte 4");
_Static_assert(offsetof(rf_desc_t, msg_addr) == 8, "msg_addr at byte 8");
_Static_assert(offsetof(rf_desc_t, key_addr) == 16, "key_addr at byte 16");
_Static_assert(offsetof(rf_desc_t, sig_addr) == 24, "sig_addr at byte 24");
_Static_assert(offsetof(rf_desc_t, flags) == 32, "flags at byte 32");
_Static_assert(offsetof(rf_desc_t, msg_len) == 36, "msg_len at byte 36");
_Static_assert(offsetof(rf_desc_t, export_addr) == 56, "export_addr at byte 56");
_Static_assert(sizeof(rf_cpl_t) == 16, "completion entry is 16 bytes");
_Static_assert(offsetof(rf_cpl_t, restarts) == 4, "restarts at byte 4");
_Static_assert(offsetof(rf_cpl_t, cycles) == 8, "cycles at byte 8");
_Static_assert(offsetof(rf_cpl_t, tag) == 12, "tag at byte 12");

/* memory images */
#define RF_SALT_BYTES 40u
#define RF_KEY_SOURCE_BYTES(logn) (8u << (logn))
#define RF_PUBLIC_KEY_BYTES(logn) (2u << (logn))
#define RF_SIGNATURE_BYTES(logn) (RF_SALT_BYTES + (2u << (logn)))
#define RF_SIGNATURE_BUFFER_BYTES(logn) ((RF_SIGNATURE_BYTES(logn) + 15u) & ~15u)
#define RF_MIN_LOGN 2u

/* constant store word indices */
#define RF_CW_Q 0u
#define RF_CW_QINV 1u
#define RF_CW_R2 2u
#define RF_CW_BARRETT 3u
#define RF_CW_HASH_KQ 4u
#define RF_CW_SIGMA_MAX 6u
#define RF_CW_INV_2SIGMA2_MAX 8u
#define RF_CW_INV_LN2 10u
#define RF_CW_LN2 12u
#define RF_CW_INV_Q 14u
#define RF_CW_EXP_COEF 16u
#define RF_CW_EXP_COEFS 13u
#define RF_CW_CDT 48u
#define RF_CW_CDT_ENTRIES 18u
#define RF_CW_CDT_WORDS 3u
#define RF_CW_ROW 128u
#define RF_CW_ROW_STRIDE 16u
#define RF_CW_ROW_INV_SIGMA 0u
#define RF_CW_ROW_SIGMA_MIN 2u
#define RF_CW_ROW_BOUND 4u
#define RF_CW_ROW_NINV 5u
#define RF_CW_ROW_BASE(logn) (RF_CW_ROW + RF_CW_ROW_STRIDE * ((uint32_t)(logn) - RF_MIN_LOGN))
#define RF_CW_NTT_TW 512u
#define RF_CW_NTT_ITW 1536u
#define RF_CW_FFT_TW 4096u
#define RF_CW_FFT_TW_ENTRIES 1024u
#define RF_CW_FFT_TW_WORDS 4u

/* constant store word indices, page 1 */
#define RF_CW_KG_CDT 0u
#define RF_CW_KG_CDT_ENTRIES 26u
#define RF_CW_KG_CDT_WORDS 2u
#define RF_CW_KG_Q_SQUARED 64u
#define RF_CW_KG_K_LIMIT 66u
#define RF_CW_KG_ROW 128u
#define RF_CW_KG_ROW_STRIDE 8u
#define RF_CW_KG_ROW_FG_BITS 0u
#define RF_CW_KG_ROW_FG_BIG_BITS 1u
#define RF_CW_KG_ROW_NORM_BOUND 2u
#define RF_CW_KG_ROW_GS_BOUND 4u
#define RF_CW_KG_ROW_BASE(logn) (RF_CW_KG_ROW + RF_CW_KG_ROW_STRIDE * ((uint32_t)(logn) - RF_MIN_LOGN))
#define RF_CW_KG_SCHED 1024u
#define RF_CW_KG_SCHED_LOGN_STRIDE 128u
#define RF_CW_KG_SCHED_STRIDE 8u
#define RF_CW_KG_SCHED_WORDS 6u
#define RF_CW_KG_SCHED_BASE(logn, depth) \
  (RF_CW_KG_SCHED + RF_CW_KG_SCHED_LOGN_STRIDE * ((uint32_t)(logn) - RF_MIN_LOGN) + \
   RF_CW_KG_SCHED_STRIDE * (uint32_t)(depth))
#define RF_CW_KG_PRIME 4096u
#define RF_CW_KG_PRIME_STRIDE 8u
#define RF_CW_KG_PRIME_P 0u
#define RF_CW_KG_PRIME_P0I 1u
#define RF_CW_KG_PRIME_R2 2u
#define RF_CW_KG_PRIME_RADIX 3u
#define RF_CW_KG_PRIME_ROOT 4u
#define RF_CW_KG_PRIME_IROOT 5u
#define RF_CW_KG_PRIME_CRT 6u
#define RF_CW_KG_PRIME_HALF 7u
#define RF_CW_KG_PRIME_BASE(j) (RF_CW_KG_PRIME + RF_CW_KG_PRIME_STRIDE * (uint32_t)(j))
#define RF_CW_KG_PRIMES(max_logn) ((max_logn) >= 10u ? 314u : 159u)

#endif
