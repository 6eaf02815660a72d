/* Goby-FHE register map */
#ifndef GB_REGS_H
#define GB_REGS_H

#include <stdint.h>

#define GB_FIELD_MASK(shift, width) (((1ull << (width)) - 1ull) << (shift))

/* Global registers */
#define GB_REG_ID 0x000u
#define GB_REG_CONFIG 0x004u
#define GB_REG_IRQ_STATUS 0x010u
#define GB_REG_IRQ_ENABLE 0x014u
#define GB_REG_CYCLE_LO 0x020u
#define GB_REG_CYCLE_HI 0x024u
#define GB_REG_NTT_BUSY_LO 0x028u
#define GB_REG_NTT_BUSY_HI 0x02Cu
#define GB_REG_IDLE_LO 0x030u
#define GB_REG_IDLE_HI 0x034u
#define GB_REG_JOBS 0x038u

#define GB_ID_VALUE 0x534B4247u

#define GB_CONFIG_KSR_SHIFT 0
#define GB_CONFIG_KSR_MASK 0x00000001u
#define GB_CONFIG_SPAD_ROWS_SHIFT 16
#define GB_CONFIG_SPAD_ROWS_MASK 0xFFFF0000u

/* Interrupt causes, IRQ_STATUS and IRQ_ENABLE */
#define GB_IRQ_RECORD (1u << 0)
#define GB_IRQ_ERROR (1u << 1)
#define GB_IRQ_STOPPED (1u << 2)
#define GB_IRQ_RING_FULL (1u << 3)
#define GB_IRQ_ALL 0xFu

/* Queue registers */
#define GB_NUM_QUEUES 4
#define GB_REG_Q_BASE 0x100u
#define GB_REG_Q_STRIDE 0x020u
#define GB_REG_Q(q, reg) (GB_REG_Q_BASE + (uint32_t)(q)*GB_REG_Q_STRIDE + (reg))
#define GB_Q_BASE_LO 0x00u
#define GB_Q_BASE_HI 0x04u
#define GB_Q_SIZE 0x08u
#define GB_Q_PROD 0x0Cu
#define GB_Q_CONS 0x10u
#define GB_Q_CTRL 0x14u
#define GB_Q_STATUS 0x18u

#define GB_QCTRL_RUN (1u << 0)
#define GB_QCTRL_PAUSE (1u << 1)
#define GB_QCTRL_DRAIN (1u << 2)
#define GB_QCTRL_ABORT (1u << 3)

#define GB_QST_RUNNING (1u << 0)
#define GB_QST_PAUSED (1u << 1)
#define GB_QST_DRAINING (1u << 2)
#define GB_QST_ABORTING (1u << 3)
#define GB_QST_FETCH_ERROR (1u << 4)
#define GB_QST_STATE_MASK 0xFu

#define GB_RING_SIZE_MIN 1u
#define GB_RING_SIZE_MAX 16u
#define GB_RING_SIZE_MASK 0x1Fu
#define GB_RING_BASE_LO_MASK 0xFFFFFFC0u

/* Status ring registers */
#define GB_REG_S_BASE_LO 0x200u
#define GB_REG_S_BASE_HI 0x204u
#define GB_REG_S_SIZE 0x208u
#define GB_REG_S_PROD 0x20Cu
#define GB_REG_S_CONS 0x210u

/* Slot registers */
#define GB_NUM_SLOTS 8
#define GB_REG_P_BASE 0x300u
#define GB_REG_P_STRIDE 0x010u
#define GB_REG_P(s, reg) (GB_REG_P_BASE + (uint32_t)(s)*GB_REG_P_STRIDE + (reg))
#define GB_P_STATE 0x0u
#define GB_P_GEN 0x4u

#define GB_PSTATE_VALID (1u << 0)
#define GB_PSTATE_ACTIVE (1u << 1)
#define GB_PSTATE_LOADING (1u << 2)
#define GB_PSTATE_PARKED (1u << 3)
#define GB_PSTATE_REFS0_SHIFT 8
#define GB_PSTATE_REFS0_MASK 0x00000F00u
#define GB_PSTATE_REFS1_SHIFT 12
#define GB_PSTATE_REFS1_MASK 0x0000F000u

/* Control port responses */
#define GB_RESP_OKAY 0u
#define GB_RESP_EXOKAY 1u
#define GB_RESP_SLVERR 2u
#define GB_RESP_DECERR 3u

/* DMA ports named in error details */
#define GB_PORT_CT 0u
#define GB_PORT_KEY0 1u
#define GB_PORT_KEY1 2u

/* Descriptor, 64 bytes, bit positions in the little-endian beat */
#define GB_DESC_BYTES 64
#define GB_DESC_OPCODE_SHIFT 0
#define GB_DESC_OPCODE_WIDTH 8
#define GB_DESC_SLOT_SHIFT 8
#define GB_DESC_SLOT_WIDTH 3
#define GB_DESC_KEYSET_SHIFT 16
#define GB_DESC_KEYSET_WIDTH 4
#define GB_DESC_ROTS_SHIFT 20
#define GB_DESC_ROTS_WIDTH 4
#define GB_DESC_LEVEL_SHIFT 24
#define GB_DESC_LEVEL_WIDTH 6
#define GB_DESC_RESCALE_BIT 32
#define GB_DESC_ADD_C1_BIT 33
#define GB_DESC_FENCE_BIT 34
#define GB_DESC_IRQ_BIT 35
#define GB_DESC_INPUT_OFFSET 8
#define GB_DESC_IMAGE_OFFSET 8
#define GB_DESC_C0_OFFSET 16
#define GB_DESC_C1_OFFSET 24
#define GB_DESC_DEST_OFFSET 32
#define GB_DESC_STRIDE_OFFSET 40
#define GB_DESC_HOST_TAG_OFFSET 48

/* Control word, the first 8 bytes of a descriptor */
#define GB_DESC_CTRL_OPCODE_MASK GB_FIELD_MASK(GB_DESC_OPCODE_SHIFT, GB_DESC_OPCODE_WIDTH)
#define GB_DESC_CTRL_SLOT_MASK GB_FIELD_MASK(GB_DESC_SLOT_SHIFT, GB_DESC_SLOT_WIDTH)
#define GB_DESC_CTRL_KEYSET_MASK GB_FIELD_MASK(GB_DESC_KEYSET_SHIFT, GB_DESC_KEYSET_WIDTH)
#define GB_DESC_CTRL_ROTS_MASK GB_FIELD_MASK(GB_DESC_ROTS_SHIFT, GB_DESC_ROTS_WIDTH)
#define GB_DESC_CTRL_LEVEL_MASK GB_FIELD_MASK(GB_DESC_LEVEL_SHIFT, GB_DESC_LEVEL_WIDTH)
#define GB_DESC_CTRL_RESCALE (1ull << GB_DESC_RESCALE_BIT)
#define GB_DESC_CTRL_ADD_C1 (1ull << GB_DESC_ADD_C1_BIT)
#define GB_DESC_CTRL_FENCE (1ull << GB_DESC_FENCE_BIT)
#define GB_DESC_CTRL_IRQ (1ull << GB_DESC_IRQ_BIT)

#define GB_OP_KS 0x01u
#define GB_OP_ROT 0x02u
#define GB_OP_PARAM_LOAD 0x03u

typedef struct {
  uint64_t ctrl;
  uint64_t input;
  uint64_t c0;
  uint64_t c1;
  uint64_t dest;
  uint64_t stride;
  uint32_t host_tag;
  uint32_t reserved0;
  uint64_t reserved1;
} gb_desc_t;

static inline uint64_t gb_desc_ctrl(uint32_t opcode, uint32_t slot, uint32_t keyset, uint32_t rots,
                                    uint32_t level, int rescale, int add_c1, int fence, int irq) {
  return ((uint64_t)(opcode & 0xFFu) << GB_DESC_OPCODE_SHIFT) |
         ((uint64_t)(slot & 0x7u) << GB_DESC_SLOT_SHIFT) |
         ((uint64_t)(keyset & 0xFu) << GB_DESC_KEYSET_SHIFT) |
         ((uint64_t)(rots & 0xFu) << GB_DESC_ROTS_SHIFT) |
         ((uint64_t)(level & 0x3Fu) << GB_DESC_LEVEL_SHIFT) |
         (rescale ? GB_DESC_CTRL_RESCALE : 0u) | (add_c1 ? GB_DESC_CTRL_ADD_C1 : 0u) |
         (fence ? GB_DESC_CTRL_FENCE : 0u) | (irq ? GB_DESC_CTRL_IRQ : 0u);
}

/* Status record, 64 bytes */
#define GB_REC_BYTES 64
#define GB_REC_STATUS_SHIFT 0
#define GB_REC_STATUS_MASK 0x000000FFu
#define GB_REC_QUEUE_SHIFT 8
#define GB_REC_QUEUE_MASK 0x00000300u
#define GB_REC_SLOT_SHIFT 10
#define GB_REC_SLOT_MASK 0x00001C00u
#define GB_REC_OPCODE_SHIFT 16
#define GB_REC_OPCODE_MASK 0x00FF0000u
#define GB_REC_ROTS_DONE_SHIFT 24
#define GB_REC_ROTS_DONE_MASK 0x0F000000u
#define GB_REC_PHASE_SHIFT 31
#define GB_REC_PHASE_MASK 0x80000000u
#define GB_REC_HOST_TAG_OFFSET 4
#define GB_REC_GEN_OFFSET 8
#define GB_REC_DETAIL_OFFSET 12
#define GB_REC_START_OFFSET 16
#define GB_REC_END_OFFSET 24
#define GB_REC_DESC_INDEX_OFFSET 32

typedef struct {
  uint32_t info;
  uint32_t host_tag;
  uint32_t gen;
  uint32_t detail;
  uint64_t start;
  uint64_t end;
  uint32_t desc_index;
  uint32_t reserved[7];
} gb_record_t;

#define GB_REC_FIELD(info, name) (((info) & GB_REC_##name##_MASK) >> GB_REC_##name##_SHIFT)

/* Record PHASE of ring index i with S_SIZE log2 entries */
#define GB_REC_PHASE_OF(index, size) ((((uint32_t)(index) >> (size)) & 1u) ^ 1u)

/* Status codes */
#define GB_ST_OK 0x00u
#define GB_ST_ABORTED 0x01u
#define GB_ST_MEM_ERROR 0x02u
#define GB_ST_WRITE_ERROR 0x03u
#define GB_ST_BAD_OPCODE 0x04u
#define GB_ST_BAD_SLOT 0x05u
#define GB_ST_BAD_KEYSET 0x06u
#define GB_ST_BAD_LEVEL 0x07u
#define GB_ST_BAD_ROTS 0x08u
#define GB_ST_UNSUPPORTED 0x09u
#define GB_ST_TOO_LARGE 0x0Au
#define GB_ST_DESC_ERROR 0x0Bu
#define GB_ST_PARAM_CRC 0x0Cu
#define GB_ST_PARAM_ILLEGAL 0x0Du
#define GB_ST_PARAM_READ 0x0Eu
#define GB_ST_BAD_PARTITION 0x0Fu
#define GB_ST_OVERLAP 0x10u

/* Detail word of MEM_ERROR, WRITE_ERROR, DESC_ERROR and PARAM_READ */
#define GB_DET_RESP_SHIFT 0
#define GB_DET_RESP_MASK 0x3u
#define GB_DET_PORT_SHIFT 2
#define GB_DET_PORT_MASK 0xCu

/* Detail word of PARAM_ILLEGAL, lowest failing check in bits 7:0 */
#define GB_DET_CODE_SHIFT 0
#define GB_DET_CODE_MASK 0xFFu
#define GB_ILL_MAGIC 0x01u
#define GB_ILL_LOGN 0x02u
#define GB_ILL_COUNTS 0x03u
#define GB_ILL_Q_RANGE 0x04u
#define GB_ILL_Q_MOD 0x05u
#define GB_ILL_BARRETT 0x06u
#define GB_ILL_PSI 0x07u
#define GB_ILL_PSI_INV 0x08u
#define GB_ILL_TABLE 0x09u
#define GB_ILL_KEYDIR 0x0Au

/* Parameter image */
#define GB_IMG_BEATS 520
#define GB_IMG_BYTES 33280
#define GB_IMG_MAGIC 0x53504247u
#define GB_IMG_VERSION 0x01u
#define GB_IMG_LOGN_MIN 12
#define GB_IMG_LOGN_MAX 16
#define GB_IMG_Q_MAX 48
#define GB_IMG_P_MAX 12
#define GB_IMG_BASIS_MAX 60
#define GB_IMG_DNUM_MAX 6
#define GB_IMG_KEYSETS 16
#define GB_IMG_ROT_MAX 8

#define GB_IMGH_MAGIC_OFFSET 0
#define GB_IMGH_VERSION_OFFSET 4
#define GB_IMGH_LOGN_OFFSET 5
#define GB_IMGH_NQ_OFFSET 6
#define GB_IMGH_NP_OFFSET 7

#define GB_IMG_PRIME_BEAT0 1
#define GB_IMG_PRIME_OFFSET(m) (64u * (GB_IMG_PRIME_BEAT0 + (uint32_t)(m)))
#define GB_IMGP_Q_OFFSET 0
#define GB_IMGP_MU_OFFSET 8
#define GB_IMGP_PSI_OFFSET 16
#define GB_IMGP_PSI_INV_OFFSET 24
#define GB_IMGP_SEED_OFFSET 32
#define GB_IMGP_SEED_BYTES 32

#define GB_IMG_TABLE_BEAT0 61
#define GB_IMG_TABLE_BEATS 450
#define GB_IMG_TABLE_OFFSET(k, t) \
  (64u * GB_IMG_TABLE_BEAT0 + 8u * (60u * (uint32_t)(k) + (uint32_t)(t)))

#define GB_IMG_KEYDIR_BEAT0 511
#define GB_IMG_KEYDIR_OFFSET(e) (64u * GB_IMG_KEYDIR_BEAT0 + 32u * (uint32_t)(e))
#define GB_IMGK_DNUM_OFFSET 0
#define GB_IMGK_LMAX_OFFSET 1
#define GB_IMGK_GALOIS_OFFSET 4
#define GB_IMGK_BBASE_OFFSET 8
#define GB_IMGK_BYTES 32

#define GB_IMG_TRAILER_BEAT 519
#define GB_IMG_CRC_OFFSET (64u * GB_IMG_TRAILER_BEAT + 60u)

typedef struct {
  uint64_t q;
  uint64_t mu;
  uint64_t psi;
  uint64_t psi_inv;
  uint8_t seed[GB_IMGP_SEED_BYTES];
} gb_img_prime_t;

typedef struct {
  uint8_t dnum;
  uint8_t lmax;
  uint8_t reserved0[2];
  uint32_t galois;
  uint64_t bbase;
  uint8_t reserved1[16];
} gb_img_keyset_t;

/* Memory layout */
#define GB_ALIGN 4096u
#define GB_COEF_BITS 36
#define GB_LIMB_BYTES(n) ((uint64_t)(n) * 9u / 2u)
#define GB_KEY_LIMB_ADDR(bbase, j, m, nq, np, n) \
  ((uint64_t)(bbase) + ((uint64_t)(j) * ((uint64_t)(nq) + (np)) + (m)) * GB_LIMB_BYTES(n))

/* Footprint limit: F*N/GB_LINE_COEFS lines against GB_SPAD_GROUPS*SPAD_ROWS */
#define GB_SPAD_GROUPS 12u
#define GB_LINE_COEFS 256u

#endif
