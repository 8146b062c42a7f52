/* Feshie-EMB register map */

#ifndef FSH_REGS_H
#define FSH_REGS_H

#include <stdint.h>

/* Register offsets */
#define FSH_ID              0x000u
#define FSH_BUILD0          0x004u
#define FSH_BUILD1          0x008u
#define FSH_BUILD2          0x00Cu
#define FSH_CTRL            0x010u
#define FSH_STATUS          0x014u
#define FSH_BUILD3          0x018u
#define FSH_RING_BASE_LO    0x020u
#define FSH_RING_BASE_HI    0x024u
#define FSH_RING_SIZE       0x028u
#define FSH_RING_TAIL       0x02Cu
#define FSH_RING_HEAD       0x030u
#define FSH_CQ_COUNT        0x040u
#define FSH_CQ_TAG          0x044u
#define FSH_CQ_INFO         0x048u
#define FSH_CQ_ERR_SAMPLE   0x04Cu
#define FSH_CQ_POISONED     0x050u
#define FSH_CQ_START_LO     0x054u
#define FSH_CQ_START_HI     0x058u
#define FSH_CQ_END_LO       0x05Cu
#define FSH_CQ_END_HI       0x060u
#define FSH_CQ_POP          0x064u
#define FSH_ECC_INJECT      0x070u
#define FSH_ECC_CORRECTED   0x074u
#define FSH_ECC_UNCORRECTED 0x078u
#define FSH_CYCLE_LO        0x080u
#define FSH_CYCLE_HI        0x084u
#define FSH_HOT_LOOKUPS     0x090u
#define FSH_HOT_HITS        0x094u
#define FSH_HOT_ENTRIES     0x098u
#define FSH_HOT_FILL        0x09Cu
#define FSH_HOT_ECC_CORRECTED 0x0A0u
#define FSH_HOT_ECC_UNCORR  0x0A4u
#define FSH_HOT_TAG_PARITY  0x0A8u
#define FSH_HOT_INJECT      0x0ACu
#define FSH_GRAD_CONTRIB    0x0B0u
#define FSH_GRAD_MERGED     0x0B4u
#define FSH_GRAD_ROWS       0x0B8u
#define FSH_GRAD_GROUPS     0x0BCu
#define FSH_GRAD_ECC_CORR   0x0C0u
#define FSH_GRAD_ECC_UNCORR 0x0C4u
#define FSH_GRAD_STALLS     0x0C8u
#define FSH_GRAD_HOLDS      0x0CCu
#define FSH_GRAD_INJECT     0x0D0u
#define FSH_HOT_UPDATED     0x0D4u

#define FSH_ID_VALUE        0x46534801u

/* BUILD0 to BUILD3 fields */
#define FSH_BUILD0_NUM_RD_PORTS(v) ((v) & 0xFFu)
#define FSH_BUILD0_IDS_PER_PORT(v) (((v) >> 8) & 0xFFu)
#define FSH_BUILD0_ARRAY_N(v)      (((v) >> 16) & 0xFFu)
#define FSH_BUILD0_F_MAX(v)        (((v) >> 24) & 0xFFu)
#define FSH_BUILD1_D_MAX(v)        ((v) & 0xFFFFu)
#define FSH_BUILD1_CQ_DEPTH(v)     (((v) >> 16) & 0xFFu)
#define FSH_BUILD1_MAX_JOBS(v)     (((v) >> 24) & 0xFFu)
#define FSH_BUILD2_HOT_SETS(v)     ((v) & 0xFFFu)
#define FSH_BUILD2_HOT_WAYS(v)     (((v) >> 12) & 0xFu)
#define FSH_BUILD2_HOT_BEATS(v)    (((v) >> 16) & 0xFFFFu)
#define FSH_BUILD3_GRAD_WORDS(v)   ((v) & 0xFFFFu)
#define FSH_BUILD3_GRAD_SETS(v)    (((v) >> 16) & 0xFFu)
#define FSH_BUILD3_GRAD_WAYS(v)    (((v) >> 24) & 0xFu)

/* CTRL bits */
#define FSH_CTRL_ENABLE     (1u << 0)
#define FSH_CTRL_STOP       (1u << 1)
#define FSH_CTRL_IRQ_EN     (1u << 2)

/* STATUS bits */
#define FSH_STATUS_IDLE         (1u << 0)
#define FSH_STATUS_PROTO_ERR    (1u << 1)
#define FSH_STATUS_DOORBELL_ERR (1u << 2)
#define FSH_STATUS_CQ_FULL      (1u << 3)
#define FSH_STATUS_JOBS(v)      (((v) >> 4) & 0x7u)

/* CQ_INFO fields */
#define FSH_CQ_INFO_ERRORS(v)        ((v) & 0xFFu)
#define FSH_CQ_INFO_FIRST_CODE(v)    (((v) >> 8) & 0xFu)
#define FSH_CQ_INFO_FIRST_FEATURE(v) (((v) >> 16) & 0x3Fu)

/* ECC_INJECT fields */
#define FSH_ECC_INJECT_BIT0(b) ((uint32_t)(b) & 0x7Fu)
#define FSH_ECC_INJECT_BIT1(b) (((uint32_t)(b) & 0x7Fu) << 8)
#define FSH_ECC_INJECT_ARM     (1u << 16)
#define FSH_ECC_INJECT_TWO     (1u << 17)

/* HOT_INJECT fields */
#define FSH_HOT_INJECT_BIT0(b)   ((uint32_t)(b) & 0x7Fu)
#define FSH_HOT_INJECT_BIT1(b)   (((uint32_t)(b) & 0x7Fu) << 8)
#define FSH_HOT_INJECT_ARM       (1u << 16)
#define FSH_HOT_INJECT_TWO       (1u << 17)
#define FSH_HOT_INJECT_TARGET(t) (((uint32_t)(t) & 0x3u) << 18)
#define FSH_HOT_INJECT_WORD(w)   (((uint32_t)(w) & 0x7u) << 20)

/* GRAD_INJECT fields */
#define FSH_GRAD_INJECT_BIT0(b)     ((uint32_t)(b) & 0x7Fu)
#define FSH_GRAD_INJECT_BIT1(b)     (((uint32_t)(b) & 0x7Fu) << 8)
#define FSH_GRAD_INJECT_ARM         (1u << 16)
#define FSH_GRAD_INJECT_TWO         (1u << 17)
#define FSH_GRAD_INJECT_CODEWORD(c) (((uint32_t)(c) & 0x1Fu) << 18)

enum fsh_hot_target {
  FSH_HOT_TARGET_DATA = 0,
  FSH_HOT_TARGET_SIDE = 1,
  FSH_HOT_TARGET_TAG = 2
};

/* Error codes */
enum fsh_error {
  FSH_ERR_NONE = 0,
  FSH_ERR_DESC = 1,
  FSH_ERR_DESC_INVALID = 2,
  FSH_ERR_OFFSET = 3,
  FSH_ERR_IDX_RANGE = 4,
  FSH_ERR_RD = 5,
  FSH_ERR_ECC_UE = 6,
  FSH_ERR_WR = 7,
  FSH_ERR_HOT_FULL = 8
};

/* Table formats and pooling modes */
enum fsh_format {
  FSH_FMT_FP32 = 0,
  FSH_FMT_FP16 = 1,
  FSH_FMT_BF16 = 2,
  FSH_FMT_INT8 = 3,
  FSH_FMT_INT4 = 4,
  FSH_FMT_FP8_E4M3 = 5,
  FSH_FMT_FP8_E5M2 = 6
};

enum fsh_mode {
  FSH_MODE_SUM = 0,
  FSH_MODE_MEAN = 1,
  FSH_MODE_WSUM = 2
};

/* Descriptor kinds */
enum fsh_kind {
  FSH_KIND_GATHER = 0,
  FSH_KIND_PIN = 1,
  FSH_KIND_UNPIN = 2,
  FSH_KIND_UNPIN_ALL = 3,
  FSH_KIND_BACKWARD = 4
};

/* Descriptor flags, bit 7 must be zero */
#define FSH_FLAG_MODE(m)      ((uint8_t)((m) & 0x3u))
#define FSH_FLAG_INDEX64      (1u << 2)
#define FSH_FLAG_OUT_BF16     (1u << 3)
#define FSH_FLAG_DENSE_FIRST  (1u << 4)
#define FSH_FLAG_DENSE_BF16   (1u << 5)
#define FSH_FLAG_HOT_LOOKUP   (1u << 6)

/* Job descriptor, 64 bytes, little-endian. A pin or unpin job uses tag, batch
   (list entries), kind and table_addr (list address) only. A backward job
   takes the gradient matrix in dense_addr, its format in FSH_FLAG_DENSE_BF16,
   and ignores out_addr, FSH_FLAG_OUT_BF16, FSH_FLAG_DENSE_FIRST and
   FSH_FLAG_HOT_LOOKUP. */
struct fsh_job_desc {
  uint32_t tag;
  uint16_t batch;
  uint8_t tables;
  uint8_t flags;
  uint16_t dim;
  uint8_t kind;
  uint8_t reserved0[5];
  uint64_t dense_addr;
  uint64_t out_addr;
  uint64_t table_addr;
  uint8_t reserved1[24];
};

/* Table entry, 64 bytes, little-endian */
struct fsh_table_entry {
  uint64_t base;
  uint32_t rows;
  uint8_t format;
  uint8_t reserved0;
  uint16_t dim;
  uint64_t index_addr;
  uint64_t offset_addr;
  uint64_t weight_addr;
  uint8_t reserved1[24];
};

/* Pin and unpin list entry, 16 bytes, little-endian */
struct fsh_hot_entry {
  uint64_t addr;
  uint8_t format;
  uint8_t reserved0;
  uint16_t dim;
  uint32_t reserved1;
};

_Static_assert(sizeof(struct fsh_job_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct fsh_table_entry) == 64, "table entry is 64 bytes");
_Static_assert(sizeof(struct fsh_hot_entry) == 16, "list entry is 16 bytes");

#endif
