/* kuressaare-mimo registers and memory structures */

#ifndef KUR_REGS_H
#define KUR_REGS_H

#include <stddef.h>
#include <stdint.h>

/* Register offsets */
#define KUR_ID 0x000u
#define KUR_VERSION 0x004u
#define KUR_CTRL 0x008u
#define KUR_STATUS 0x00Cu
#define KUR_ABORT 0x010u
#define KUR_ACTIVE_SEQ 0x014u
#define KUR_IRQ_STATUS 0x020u
#define KUR_IRQ_ENABLE 0x024u
#define KUR_DESC_BASE_LO 0x040u
#define KUR_DESC_BASE_HI 0x044u
#define KUR_DESC_SIZE 0x048u
#define KUR_DESC_HEAD 0x04Cu
#define KUR_DESC_TAIL 0x050u
#define KUR_CPL_BASE_LO 0x060u
#define KUR_CPL_BASE_HI 0x064u
#define KUR_CPL_SIZE 0x068u
#define KUR_CPL_HEAD 0x06Cu
#define KUR_CPL_TAIL 0x070u
#define KUR_JOBS_DONE 0x080u
#define KUR_JOBS_FAILED 0x084u
#define KUR_VECTORS_OUT 0x088u
#define KUR_NODES 0x08Cu
#define KUR_SATURATED 0x090u

/* Reset values of the identification registers */
#define KUR_ID_VALUE 0x4B55524Du
#define KUR_VERSION_VALUE 0x00010001u
#define KUR_VERSION_MAJOR(v) (((v) >> 16) & 0xFFFFu)
#define KUR_VERSION_MINOR(v) ((v) & 0xFFFFu)

/* CTRL */
#define KUR_CTRL_ENABLE (1u << 0)

/* STATUS */
#define KUR_STATUS_BUSY (1u << 0)
#define KUR_STATUS_FETCHED (1u << 1)
#define KUR_STATUS_CPL_FULL (1u << 2)

/* ABORT */
#define KUR_ABORT_SEQ_MASK 0xFFFFu
#define KUR_ABORT_REQUEST (1u << 31)

/* IRQ_STATUS and IRQ_ENABLE */
#define KUR_IRQ_DONE (1u << 0)
#define KUR_IRQ_FAILED (1u << 1)
#define KUR_IRQ_CPL_WR_ERR (1u << 2)

/* Ring registers */
#define KUR_DESC_BASE_LO_MASK 0xFFFFFFC0u
#define KUR_CPL_BASE_LO_MASK 0xFFFFFFE0u
#define KUR_RING_INDEX_MASK 0xFFFFu

/* Completion codes */
#define KUR_CODE_OK 0u
#define KUR_CODE_MALFORMED 1u
#define KUR_CODE_DESC_READ_ERROR 2u
#define KUR_CODE_CHAN_READ_ERROR 3u
#define KUR_CODE_PIVOT 4u
#define KUR_CODE_STREAM_TAG 5u
#define KUR_CODE_STREAM_SHORT 6u
#define KUR_CODE_STREAM_LONG 7u
#define KUR_CODE_ABORTED 8u
#define KUR_CODE_PRIOR_TAG 9u
#define KUR_CODE_PRIOR_SHORT 10u
#define KUR_CODE_PRIOR_LONG 11u

/* Descriptor flags */
#define KUR_DESC_FLAG_DOWNLINK (1u << 0)
#define KUR_DESC_FLAG_PRIOR (1u << 1)
#define KUR_DESC_FLAG_POSTERIOR (1u << 2)

/* Modulation of layer k in the mods field */
#define KUR_MOD_QPSK 0u
#define KUR_MOD_16QAM 1u
#define KUR_MOD_64QAM 2u
#define KUR_MOD_256QAM 3u
#define KUR_MODS(k, mod) ((uint16_t)((mod) << (2 * (k))))

/* Descriptor field limits */
#define KUR_MAX_LAYERS 8u
#define KUR_MIN_ANTENNAS 8u
#define KUR_MAX_ANTENNAS 32u
#define KUR_MAX_TUPLE 16u
#define KUR_MAX_VECTORS 0xFFFFFFu
#define KUR_MAX_LLR_CLIP 127u
#define KUR_ADDR_ALIGN 32u

/* Completion record flags */
#define KUR_CPL_FLAG_DOWNLINK (1u << 0)
#define KUR_CPL_FLAG_PRIOR (1u << 1)
#define KUR_CPL_FLAG_POSTERIOR (1u << 2)

/* Descriptor, 64 bytes, little endian */
struct kur_desc {
  uint16_t tag;
  uint8_t flags;
  uint8_t layers;
  uint8_t antennas;
  uint8_t tuple;
  uint16_t mods;
  uint32_t vectors;
  uint16_t group;
  uint16_t reserved_0e;
  uint64_t chan_base;
  uint32_t chan_stride;
  uint32_t n0;
  uint32_t rho;
  uint16_t llr_scale;
  uint8_t llr_clip;
  uint8_t reserved_27;
  uint16_t base_budget;
  uint16_t credit_limit;
  uint16_t beta;
  uint16_t pivot_threshold;
  uint8_t reserved_30[16];
};

/* Completion record, 32 bytes, little endian */
struct kur_cpl {
  uint32_t seq;
  uint16_t tag;
  uint8_t code;
  uint8_t flags;
  uint32_t fault;
  uint32_t emitted;
  uint32_t nodes;
  uint32_t saturated;
  uint8_t reserved_18[8];
};

/* Layout checks at compile time */
#ifdef __cplusplus
#define KUR_STATIC_ASSERT(condition, message) static_assert(condition, message)
#else
#define KUR_STATIC_ASSERT(condition, message) _Static_assert(condition, message)
#endif

/* Entry sizes and addresses in the rings */
#define KUR_DESC_BYTES 64u
#define KUR_CPL_BYTES 32u
#define KUR_DESC_ADDR(base, index) ((uint64_t)(base) + (uint64_t)(index) * KUR_DESC_BYTES)
#define KUR_CPL_ADDR(base, index) ((uint64_t)(base) + (uint64_t)(index) * KUR_CPL_BYTES)

KUR_STATIC_ASSERT(sizeof(struct kur_desc) == KUR_DESC_BYTES, "descriptor size");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, mods) == 0x06, "descriptor mods");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, vectors) == 0x08, "descriptor vectors");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, group) == 0x0C, "descriptor group");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, chan_base) == 0x10, "descriptor chan_base");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, chan_stride) == 0x18, "descriptor chan_stride");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, n0) == 0x1C, "descriptor n0");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, rho) == 0x20, "descriptor rho");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, llr_scale) == 0x24, "descriptor llr_scale");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, llr_clip) == 0x26, "descriptor llr_clip");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, base_budget) == 0x28, "descriptor base_budget");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, credit_limit) == 0x2A, "descriptor credit_limit");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, beta) == 0x2C, "descriptor beta");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, pivot_threshold) == 0x2E, "descriptor pivot_threshold");
KUR_STATIC_ASSERT(offsetof(struct kur_desc, reserved_30) == 0x30, "descriptor reserved");
KUR_STATIC_ASSERT(sizeof(struct kur_cpl) == KUR_CPL_BYTES, "completion record size");
KUR_STATIC_ASSERT(offsetof(struct kur_cpl, code) == 0x06, "completion code");
KUR_STATIC_ASSERT(offsetof(struct kur_cpl, fault) == 0x08, "completion fault");
KUR_STATIC_ASSERT(offsetof(struct kur_cpl, saturated) == 0x14, "completion saturated");

#endif
