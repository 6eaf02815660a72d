// Goby-FHE shared definitions
`ifndef GB_DEFS_VH
`define GB_DEFS_VH

// ---------------------------------------------------------------------------
// Arithmetic widths
`define GB_COEF_W 36
`define GB_MU_W 37
`define GB_PROD_W 72
`define GB_ACC_W 80
`define GB_MODMUL_LAT 8
`define GB_REF_W 4
`define GB_LOGN_W 5
`define GB_LOGN_MIN 12
`define GB_LOGN_MAX 16
`define GB_BASIS_W 6
`define GB_Q_MAX 48
`define GB_P_MAX 12
`define GB_BASIS_MAX 60
`define GB_ALPHA_MAX 12
`define GB_BCONV_SRC_MAX 13
`define GB_DNUM_MAX 6
`define GB_ROT_MAX 8
`define GB_KEYSETS 16

// Lines and the scratchpad
`define GB_LINE_COEFS 256
`define GB_LINE_W 9216
`define GB_SLOT_W 16
`define GB_SPAD_GROUPS 12
`define GB_SPAD_GROUP_BANKS 8
`define GB_BANK_COEFS 32
`define GB_BANK_W 1152
`define GB_SPAD_ROWS_FULL 4864
`define GB_SPAD_ROWS_PNR 304
`define GB_SPAD_RD_LAT 4
`define GB_SPAD_AGE_LIMIT 16
`define GB_REGION_GRAIN 256

// Scratchpad requesters, highest fixed priority first
`define GB_SPAD_NUM_REQ 13
`define GB_SREQ_NTT_RD 0
`define GB_SREQ_NTT_WR 1
`define GB_SREQ_BCONV_RD 2
`define GB_SREQ_BCONV_WR 3
`define GB_SREQ_KMAC_RD 4
`define GB_SREQ_KMAC_WR 5
`define GB_SREQ_MDOWN_RD 6
`define GB_SREQ_MDOWN_WR 7
`define GB_SREQ_DMA_WR 8
`define GB_SREQ_DMA_RD 9
`define GB_SREQ_KEXP_WR 10
`define GB_SREQ_AUTO_RD 11
`define GB_SREQ_AUTO_WR 12

// Unit command tags, opaque to every unit but gb_seq
`define GB_TAG_W 12

// ---------------------------------------------------------------------------
// AXI
`define GB_AXI_ADDR_W 64
`define GB_AXI_DATA_W 512
`define GB_AXI_STRB_W 64
`define GB_AXI_ID_W 5
`define GB_AXI_BURST_BEATS 16
`define GB_AXI_OUTSTANDING 32
`define GB_LITE_ADDR_W 12
`define GB_LITE_DATA_W 32

`define GB_RESP_OKAY 2'b00
`define GB_RESP_EXOKAY 2'b01
`define GB_RESP_SLVERR 2'b10
`define GB_RESP_DECERR 2'b11

// DMA ports
`define GB_PORT_CT 2'd0
`define GB_PORT_KEY0 2'd1
`define GB_PORT_KEY1 2'd2

// Read limbs queued per gb_dma read engine, shared by the two job contexts
`define GB_DMA_RD_LIMBS 4
`define GB_SEQ_RD_OPEN (`GB_DMA_RD_LIMBS / 2)

// ---------------------------------------------------------------------------
// Job descriptor, 64 bytes, bit positions in the little-endian beat
`define GB_DESC_W 512
`define GB_DESC_OPCODE 7:0
`define GB_DESC_SLOT 10:8
`define GB_DESC_KEYSET 19:16
`define GB_DESC_ROTS 23:20
`define GB_DESC_LEVEL 29:24
`define GB_DESC_RESCALE 32
`define GB_DESC_ADD_C1 33
`define GB_DESC_FENCE 34
`define GB_DESC_IRQ 35
`define GB_DESC_INPUT 127:64
`define GB_DESC_IMAGE 127:64
`define GB_DESC_C0 191:128
`define GB_DESC_C1 255:192
`define GB_DESC_DEST 319:256
`define GB_DESC_STRIDE 383:320
`define GB_DESC_HOST_TAG 415:384

`define GB_OP_KS 8'h01
`define GB_OP_ROT 8'h02
`define GB_OP_PARAM_LOAD 8'h03

// Status record, 64 bytes
`define GB_REC_STATUS 7:0
`define GB_REC_QUEUE 9:8
`define GB_REC_SLOT 12:10
`define GB_REC_OPCODE 23:16
`define GB_REC_ROTS_DONE 27:24
`define GB_REC_PHASE 31
`define GB_REC_HOST_TAG 63:32
`define GB_REC_GEN 95:64
`define GB_REC_DETAIL 127:96
`define GB_REC_START 191:128
`define GB_REC_END 255:192
`define GB_REC_DESC_INDEX 287:256

// Status codes
`define GB_ST_W 8
`define GB_ST_OK 8'h00
`define GB_ST_ABORTED 8'h01
`define GB_ST_MEM_ERROR 8'h02
`define GB_ST_WRITE_ERROR 8'h03
`define GB_ST_BAD_OPCODE 8'h04
`define GB_ST_BAD_SLOT 8'h05
`define GB_ST_BAD_KEYSET 8'h06
`define GB_ST_BAD_LEVEL 8'h07
`define GB_ST_BAD_ROTS 8'h08
`define GB_ST_UNSUPPORTED 8'h09
`define GB_ST_TOO_LARGE 8'h0A
`define GB_ST_DESC_ERROR 8'h0B
`define GB_ST_PARAM_CRC 8'h0C
`define GB_ST_PARAM_ILLEGAL 8'h0D
`define GB_ST_PARAM_READ 8'h0E
`define GB_ST_BAD_PARTITION 8'h0F
`define GB_ST_OVERLAP 8'h10

// Detail word of MEM_ERROR and WRITE_ERROR records
`define GB_DET_RESP 1:0
`define GB_DET_PORT 3:2

// Detail word of PARAM_ILLEGAL records: first failing check
`define GB_ILL_MAGIC 8'h01
`define GB_ILL_LOGN 8'h02
`define GB_ILL_COUNTS 8'h03
`define GB_ILL_Q_RANGE 8'h04
`define GB_ILL_Q_MOD 8'h05
`define GB_ILL_BARRETT 8'h06
`define GB_ILL_PSI 8'h07
`define GB_ILL_PSI_INV 8'h08
`define GB_ILL_TABLE 8'h09
`define GB_ILL_KEYDIR 8'h0A

// ---------------------------------------------------------------------------
// Parameter image, 520 beats of 64 bytes
`define GB_IMG_BEATS 520
`define GB_IMG_BYTES 33280
`define GB_IMG_MAGIC 32'h53504247
`define GB_IMG_VERSION 8'h01
// header beat 0
`define GB_IMGH_MAGIC 31:0
`define GB_IMGH_VERSION 39:32
`define GB_IMGH_LOGN 47:40
`define GB_IMGH_NQ 55:48
`define GB_IMGH_NP 63:56
// prime records, beat 1 + m for basis index m (0..L Q primes, L+1..L+K P primes)
`define GB_IMG_PRIME_BEAT0 1
`define GB_IMGP_Q 63:0
`define GB_IMGP_MU 127:64
`define GB_IMGP_PSI 191:128
`define GB_IMGP_PSI_INV 255:192
`define GB_IMGP_SEED 511:256
// pairwise table, entry (k, t) = [q_k^-1] mod q_t as 8 bytes at entry k*60+t
`define GB_IMG_TABLE_BEAT0 61
`define GB_IMG_TABLE_BEATS 450
// key directory, 16 entries of 32 bytes, two per beat
`define GB_IMG_KEYDIR_BEAT0 511
`define GB_IMGK_DNUM 7:0
`define GB_IMGK_LMAX 15:8
`define GB_IMGK_GALOIS 63:32
`define GB_IMGK_BBASE 127:64
`define GB_IMGK_W 256
// the Galois element below 2N and the page bits of the key b base
`define GB_IMGK_GALOIS_LOW 48:32
`define GB_IMGK_BBASE_PAGE 127:76
// trailer beat 519, CRC-32 of every earlier byte in bytes 60..63
`define GB_IMG_TRAILER_BEAT 519
`define GB_IMGT_CRC 511:480

// ---------------------------------------------------------------------------
// gb_param constant read port
`define GB_PRD_KIND_W 4
`define GB_PRD_Q 4'd0
`define GB_PRD_MU 4'd1
`define GB_PRD_PSI 4'd2
`define GB_PRD_PSI_INV 4'd3
`define GB_PRD_SEED 4'd4
`define GB_PRD_TABLE 4'd5
`define GB_PRD_PINV 4'd6
`define GB_PRD_PMOD 4'd7
`define GB_PRD_HEADER 4'd8
`define GB_PRD_KEYDIR 4'd9
`define GB_PRD_DATA_W 256
`define GB_PRD_LAT 2
`define GB_GEN_W 32

// ---------------------------------------------------------------------------
// Unit commands from gb_seq, LSB first

// gb_ntt: one limb transform
`define GB_NTTC_W 159
`define GB_NTTC_TAG 11:0
`define GB_NTTC_DIR 12
`define GB_NTTC_LOGN 17:13
`define GB_NTTC_SRC 33:18
`define GB_NTTC_DST 49:34
`define GB_NTTC_Q 85:50
`define GB_NTTC_MU 122:86
`define GB_NTTC_ROOT 158:123
`define GB_DIR_NTT 1'b0
`define GB_DIR_INTT 1'b1

// gb_bconv: digit setup, y step, one target limb
`define GB_BCC_W 156
`define GB_BCC_OP 1:0
`define GB_BCC_TAG 13:2
`define GB_BCC_BANK 14
`define GB_BCC_LOGN 19:15
`define GB_BCC_PSLOT 22:20
`define GB_BCC_PIMAGE 23
`define GB_BCC_SRC_FIRST 29:24
`define GB_BCC_SRC_COUNT 33:30
`define GB_BCC_EXTRA_EN 34
`define GB_BCC_EXTRA_IDX 40:35
`define GB_BCC_POS 44:41
`define GB_BCC_TGT 50:45
`define GB_BCC_SRC_SLOT 66:51
`define GB_BCC_DST_SLOT 82:67
`define GB_BCC_Q 118:83
`define GB_BCC_MU 155:119
`define GB_BCOP_SETUP 2'd0
`define GB_BCOP_YSTEP 2'd1
`define GB_BCOP_TARGET 2'd2

// gb_kmac: one extended-digit limb against keys b and a
`define GB_KMC_W 171
`define GB_KMC_TAG 11:0
`define GB_KMC_FIRST 12
`define GB_KMC_LOGN 17:13
`define GB_KMC_Q 53:18
`define GB_KMC_MU 90:54
`define GB_KMC_X_SLOT 106:91
`define GB_KMC_KB_SLOT 122:107
`define GB_KMC_KA_SLOT 138:123
`define GB_KMC_ACC0_SLOT 154:139
`define GB_KMC_ACC1_SLOT 170:155

// gb_mdown: q_l pre-step or combine of one output limb
`define GB_MDC_W 229
`define GB_MDC_OP 0
`define GB_MDC_TAG 12:1
`define GB_MDC_LOGN 17:13
`define GB_MDC_FUSED 18
`define GB_MDC_USE_C 19
`define GB_MDC_Q 55:20
`define GB_MDC_MU 92:56
`define GB_MDC_ACC_SLOT 108:93
`define GB_MDC_CONV_SLOT 124:109
`define GB_MDC_C_SLOT 140:125
`define GB_MDC_DST_SLOT 156:141
`define GB_MDC_SCALE_A 192:157
`define GB_MDC_SCALE_B 228:193
`define GB_MDOP_PRE 1'b0
`define GB_MDOP_COMBINE 1'b1

// gb_kexp: one key-a limb
`define GB_KXC_W 341
`define GB_KXC_TAG 11:0
`define GB_KXC_LOGN 16:12
`define GB_KXC_Q 52:17
`define GB_KXC_KEYSET 60:53
`define GB_KXC_DIGIT 68:61
`define GB_KXC_DST_SLOT 84:69
`define GB_KXC_SEED 340:85

// gb_auto: one limb through the automorphism X -> X^k in the NTT domain
`define GB_AUC_W 66
`define GB_AUC_TAG 11:0
`define GB_AUC_LOGN 16:12
`define GB_AUC_GALOIS 33:17
`define GB_AUC_SRC_SLOT 49:34
`define GB_AUC_DST_SLOT 65:50
`define GB_GALOIS_W 17
// gb_seq's copy of a key set: Galois element, then key b base bits 63:12
`define GB_BBASE_PAGE_W 52

// gb_dma: one limb between memory and the scratchpad
`define GB_DMC_W 100
`define GB_DMC_OP 0
`define GB_DMC_PORT 2:1
`define GB_DMC_TAG 14:3
`define GB_DMC_LOGN 19:15
`define GB_DMC_SLOT 35:20
`define GB_DMC_ADDR 99:36
`define GB_DMOP_READ 1'b0
`define GB_DMOP_WRITE 1'b1

// ---------------------------------------------------------------------------
// CSR map of the AXI4-Lite slave
`define GB_CSR_ID 12'h000
`define GB_CSR_CONFIG 12'h004
`define GB_CSR_IRQ_STATUS 12'h010
`define GB_CSR_IRQ_ENABLE 12'h014
`define GB_CSR_CYCLE_LO 12'h020
`define GB_CSR_CYCLE_HI 12'h024
`define GB_CSR_NTT_BUSY_LO 12'h028
`define GB_CSR_NTT_BUSY_HI 12'h02C
`define GB_CSR_IDLE_LO 12'h030
`define GB_CSR_IDLE_HI 12'h034
`define GB_CSR_JOBS 12'h038
`define GB_CSR_Q_BASE 12'h100
`define GB_CSR_Q_STRIDE 12'h020
`define GB_CSRQ_BASE_LO 12'h000
`define GB_CSRQ_BASE_HI 12'h004
`define GB_CSRQ_SIZE 12'h008
`define GB_CSRQ_PROD 12'h00C
`define GB_CSRQ_CONS 12'h010
`define GB_CSRQ_CTRL 12'h014
`define GB_CSRQ_STATUS 12'h018
`define GB_CSR_S_BASE_LO 12'h200
`define GB_CSR_S_BASE_HI 12'h204
`define GB_CSR_S_SIZE 12'h208
`define GB_CSR_S_PROD 12'h20C
`define GB_CSR_S_CONS 12'h210
`define GB_CSR_P_BASE 12'h300
`define GB_CSR_P_STRIDE 12'h010
`define GB_CSRP_STATE 12'h000
`define GB_CSRP_GEN 12'h004

`define GB_ID_VALUE 32'h534B4247
`define GB_QCTRL_RUN 0
`define GB_QCTRL_PAUSE 1
`define GB_QCTRL_DRAIN 2
`define GB_QCTRL_ABORT 3
`define GB_QST_RUNNING 0
`define GB_QST_PAUSED 1
`define GB_QST_DRAINING 2
`define GB_QST_ABORTING 3
`define GB_QST_FETCH_ERROR 4
`define GB_IRQ_RECORD 0
`define GB_IRQ_ERROR 1
`define GB_IRQ_STOPPED 2
`define GB_IRQ_RING_FULL 3
`define GB_NUM_QUEUES 4
`define GB_NUM_SLOTS 8

`endif
