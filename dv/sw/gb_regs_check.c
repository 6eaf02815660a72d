/* Register header check */
#include <stddef.h>

#include "gb_regs.h"

#define CHECK(cond) _Static_assert(cond, #cond)

/* Global registers */
CHECK(GB_REG_ID == 0x000);
CHECK(GB_REG_CONFIG == 0x004);
CHECK(GB_REG_IRQ_STATUS == 0x010);
CHECK(GB_REG_IRQ_ENABLE == 0x014);
CHECK(GB_REG_CYCLE_LO == 0x020 && GB_REG_CYCLE_HI == 0x024);
CHECK(GB_REG_NTT_BUSY_LO == 0x028 && GB_REG_NTT_BUSY_HI == 0x02C);
CHECK(GB_REG_IDLE_LO == 0x030 && GB_REG_IDLE_HI == 0x034);
CHECK(GB_REG_JOBS == 0x038);
CHECK(GB_ID_VALUE == 0x534B4247u);
CHECK(GB_CONFIG_KSR_MASK == 0x1u && GB_CONFIG_SPAD_ROWS_MASK >> GB_CONFIG_SPAD_ROWS_SHIFT == 0xFFFFu);

/* Queue, status ring and slot registers */
CHECK(GB_REG_Q(0, GB_Q_BASE_LO) == 0x100);
CHECK(GB_REG_Q(1, GB_Q_BASE_HI) == 0x124);
CHECK(GB_REG_Q(2, GB_Q_SIZE) == 0x148);
CHECK(GB_REG_Q(3, GB_Q_PROD) == 0x16C);
CHECK(GB_REG_Q(3, GB_Q_CONS) == 0x170);
CHECK(GB_REG_Q(3, GB_Q_CTRL) == 0x174);
CHECK(GB_REG_Q(3, GB_Q_STATUS) == 0x178);
CHECK(GB_REG_S_BASE_LO == 0x200 && GB_REG_S_BASE_HI == 0x204);
CHECK(GB_REG_S_SIZE == 0x208 && GB_REG_S_PROD == 0x20C && GB_REG_S_CONS == 0x210);
CHECK(GB_REG_P(0, GB_P_STATE) == 0x300);
CHECK(GB_REG_P(7, GB_P_GEN) == 0x374);
CHECK(GB_NUM_QUEUES == 4 && GB_NUM_SLOTS == 8);

/* Register fields */
CHECK(GB_QCTRL_RUN == 0x1 && GB_QCTRL_PAUSE == 0x2 && GB_QCTRL_DRAIN == 0x4 && GB_QCTRL_ABORT == 0x8);
CHECK(GB_QST_RUNNING == 0x1 && GB_QST_PAUSED == 0x2 && GB_QST_DRAINING == 0x4);
CHECK(GB_QST_ABORTING == 0x8 && GB_QST_FETCH_ERROR == 0x10);
CHECK(GB_PSTATE_VALID == 0x1 && GB_PSTATE_ACTIVE == 0x2 && GB_PSTATE_LOADING == 0x4);
CHECK(GB_PSTATE_PARKED == 0x8 && GB_PSTATE_REFS0_MASK == 0xF00 && GB_PSTATE_REFS1_MASK == 0xF000);
CHECK(GB_IRQ_RECORD == 0x1 && GB_IRQ_ERROR == 0x2 && GB_IRQ_STOPPED == 0x4 && GB_IRQ_RING_FULL == 0x8);
CHECK(GB_RING_SIZE_MASK == 0x1F && GB_RING_SIZE_MIN == 1 && GB_RING_SIZE_MAX == 16);
CHECK(GB_RING_BASE_LO_MASK == 0xFFFFFFC0u);

/* Descriptor */
CHECK(GB_OP_KS == 0x01 && GB_OP_ROT == 0x02 && GB_OP_PARAM_LOAD == 0x03);
CHECK(GB_DESC_CTRL_OPCODE_MASK == 0xFFull && GB_DESC_CTRL_SLOT_MASK == 0x700ull);
CHECK(GB_DESC_CTRL_KEYSET_MASK == 0xF0000ull && GB_DESC_CTRL_ROTS_MASK == 0xF00000ull);
CHECK(GB_DESC_CTRL_LEVEL_MASK == 0x3F000000ull);
CHECK(GB_DESC_CTRL_RESCALE == 1ull << 32 && GB_DESC_CTRL_ADD_C1 == 1ull << 33);
CHECK(GB_DESC_CTRL_FENCE == 1ull << 34 && GB_DESC_CTRL_IRQ == 1ull << 35);
CHECK(sizeof(gb_desc_t) == 64);
CHECK(offsetof(gb_desc_t, input) == 8 && GB_DESC_INPUT_OFFSET == 8 && GB_DESC_IMAGE_OFFSET == 8);
CHECK(offsetof(gb_desc_t, c0) == 16 && GB_DESC_C0_OFFSET == 16);
CHECK(offsetof(gb_desc_t, c1) == 24 && GB_DESC_C1_OFFSET == 24);
CHECK(offsetof(gb_desc_t, dest) == 32 && GB_DESC_DEST_OFFSET == 32);
CHECK(offsetof(gb_desc_t, stride) == 40 && GB_DESC_STRIDE_OFFSET == 40);
CHECK(offsetof(gb_desc_t, host_tag) == 48 && GB_DESC_HOST_TAG_OFFSET == 48);

/* Status record */
CHECK(GB_REC_STATUS_MASK == 0xFF && GB_REC_QUEUE_MASK == 0x300 && GB_REC_SLOT_MASK == 0x1C00);
CHECK(GB_REC_OPCODE_MASK == 0xFF0000 && GB_REC_ROTS_DONE_MASK == 0xF000000);
CHECK(GB_REC_PHASE_MASK == 0x80000000u);
CHECK(sizeof(gb_record_t) == 64);
CHECK(offsetof(gb_record_t, host_tag) == 4 && GB_REC_HOST_TAG_OFFSET == 4);
CHECK(offsetof(gb_record_t, gen) == 8 && GB_REC_GEN_OFFSET == 8);
CHECK(offsetof(gb_record_t, detail) == 12 && GB_REC_DETAIL_OFFSET == 12);
CHECK(offsetof(gb_record_t, start) == 16 && GB_REC_START_OFFSET == 16);
CHECK(offsetof(gb_record_t, end) == 24 && GB_REC_END_OFFSET == 24);
CHECK(offsetof(gb_record_t, desc_index) == 32 && GB_REC_DESC_INDEX_OFFSET == 32);
CHECK(GB_REC_PHASE_OF(0, 4) == 1 && GB_REC_PHASE_OF(16, 4) == 0 && GB_REC_PHASE_OF(47, 4) == 1);

/* Status codes and details */
CHECK(GB_ST_OK == 0x00 && GB_ST_ABORTED == 0x01 && GB_ST_MEM_ERROR == 0x02);
CHECK(GB_ST_WRITE_ERROR == 0x03 && GB_ST_BAD_OPCODE == 0x04 && GB_ST_BAD_SLOT == 0x05);
CHECK(GB_ST_BAD_KEYSET == 0x06 && GB_ST_BAD_LEVEL == 0x07 && GB_ST_BAD_ROTS == 0x08);
CHECK(GB_ST_UNSUPPORTED == 0x09 && GB_ST_TOO_LARGE == 0x0A && GB_ST_DESC_ERROR == 0x0B);
CHECK(GB_ST_PARAM_CRC == 0x0C && GB_ST_PARAM_ILLEGAL == 0x0D && GB_ST_PARAM_READ == 0x0E);
CHECK(GB_ST_BAD_PARTITION == 0x0F && GB_ST_OVERLAP == 0x10);
CHECK(GB_DET_RESP_MASK == 0x3 && GB_DET_PORT_MASK == 0xC && GB_DET_CODE_MASK == 0xFF);
CHECK(GB_PORT_CT == 0 && GB_PORT_KEY0 == 1 && GB_PORT_KEY1 == 2);
CHECK(GB_RESP_OKAY == 0 && GB_RESP_SLVERR == 2 && GB_RESP_DECERR == 3);
CHECK(GB_ILL_MAGIC == 0x01 && GB_ILL_LOGN == 0x02 && GB_ILL_COUNTS == 0x03);
CHECK(GB_ILL_Q_RANGE == 0x04 && GB_ILL_Q_MOD == 0x05 && GB_ILL_BARRETT == 0x06);
CHECK(GB_ILL_PSI == 0x07 && GB_ILL_PSI_INV == 0x08 && GB_ILL_TABLE == 0x09);
CHECK(GB_ILL_KEYDIR == 0x0A);

/* Parameter image */
CHECK(GB_IMG_BEATS == 520 && GB_IMG_BYTES == 33280);
CHECK(GB_IMG_MAGIC == 0x53504247u && GB_IMG_VERSION == 0x01);
CHECK(GB_IMGH_VERSION_OFFSET == 4 && GB_IMGH_LOGN_OFFSET == 5);
CHECK(GB_IMGH_NQ_OFFSET == 6 && GB_IMGH_NP_OFFSET == 7);
CHECK(GB_IMG_PRIME_OFFSET(0) == 64 && GB_IMG_PRIME_OFFSET(59) == 3840);
CHECK(sizeof(gb_img_prime_t) == 64 && offsetof(gb_img_prime_t, seed) == 32);
CHECK(GB_IMGP_MU_OFFSET == 8 && GB_IMGP_PSI_OFFSET == 16 && GB_IMGP_PSI_INV_OFFSET == 24);
CHECK(GB_IMG_TABLE_OFFSET(0, 1) == 3912 && GB_IMG_TABLE_OFFSET(59, 58) == 32688);
CHECK(GB_IMG_KEYDIR_OFFSET(0) == 32704 && GB_IMG_KEYDIR_OFFSET(15) == 33184);
CHECK(sizeof(gb_img_keyset_t) == 32 && offsetof(gb_img_keyset_t, lmax) == 1);
CHECK(offsetof(gb_img_keyset_t, galois) == 4 && offsetof(gb_img_keyset_t, bbase) == 8);
CHECK(GB_IMG_CRC_OFFSET == 33276);
CHECK(GB_IMG_LOGN_MIN == 12 && GB_IMG_LOGN_MAX == 16);
CHECK(GB_IMG_Q_MAX == 48 && GB_IMG_P_MAX == 12 && GB_IMG_DNUM_MAX == 6);
CHECK(GB_IMG_KEYSETS == 16 && GB_IMG_ROT_MAX == 8);

/* Memory layout */
CHECK(GB_LIMB_BYTES(4096) == 18432);
CHECK(GB_KEY_LIMB_ADDR(0x10000, 1, 2, 4, 2, 4096) == 0x10000 + 8 * 18432);

/* Exercise the descriptor helper */
unsigned long long gb_regs_check_ctrl(void) {
  return gb_desc_ctrl(GB_OP_ROT, 7, 15, 8, 47, 1, 1, 1, 1);
}
