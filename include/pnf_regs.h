#ifndef PNF_REGS_H
#define PNF_REGS_H

#include <stdint.h>

#define PNF_NUM_TAGS 256u
#define PNF_ID_VALUE 0x504E0100u

/* global registers */
#define PNF_ID 0x00000u
#define PNF_GEOMETRY 0x00004u
#define PNF_GLOBAL_STATUS 0x00008u
#define PNF_SQ_BASE_LO 0x00010u
#define PNF_SQ_BASE_HI 0x00014u
#define PNF_SQ_SIZE 0x00018u
#define PNF_SQ_TAIL 0x0001Cu
#define PNF_SQ_HEAD 0x00020u
#define PNF_CQ_BASE_LO 0x00030u
#define PNF_CQ_BASE_HI 0x00034u
#define PNF_CQ_SIZE 0x00038u
#define PNF_CQ_HEAD 0x0003Cu
#define PNF_CQ_TAIL 0x00040u
#define PNF_IRQ_CTRL 0x00050u
#define PNF_IRQ_TIMER 0x00054u
#define PNF_IRQ_STATUS 0x00058u

#define PNF_GEOMETRY_CHANNELS(v) ((v) & 0xFFu)
#define PNF_GEOMETRY_CES(v) (((v) >> 8) & 0xFFu)
#define PNF_GEOMETRY_LUNS_PER_CE(v) (((v) >> 16) & 0xFFu)

#define PNF_GLOBAL_STATUS_CFG_INIT_DONE (1u << 0)
#define PNF_GLOBAL_STATUS_SEQ_INIT_DONE (1u << 1)
#define PNF_GLOBAL_STATUS_SQ_ERROR (1u << 2)
#define PNF_GLOBAL_STATUS_CQ_ERROR (1u << 3)
#define PNF_GLOBAL_STATUS_TAGS_FREE(v) (((v) >> 16) & 0x1FFu)

#define PNF_SQ_BASE_ALIGN 64u
#define PNF_CQ_BASE_ALIGN 16u
#define PNF_RING_SIZE_MIN 2u
#define PNF_RING_SIZE_MAX 32768u
#define PNF_RING_PTR_MASK 0x7FFFu

#define PNF_IRQ_CTRL_ENABLE (1u << 0)
#define PNF_IRQ_CTRL_THRESHOLD(n) (((uint32_t)(n) & 0xFFu) << 8)
#define PNF_IRQ_TIMER_MASK 0xFFFFu
#define PNF_IRQ_STATUS_PENDING (1u << 0)

/* channel control, one 32-byte block per channel */
#define PNF_CH_BASE(ch) (0x01000u + (uint32_t)(ch) * 0x20u)
#define PNF_CH_CTRL(ch) (PNF_CH_BASE(ch) + 0x00u)
#define PNF_CH_ABORT(ch) (PNF_CH_BASE(ch) + 0x04u)
#define PNF_CH_STATUS(ch) (PNF_CH_BASE(ch) + 0x08u)
#define PNF_CH_COMMIT(ch) (PNF_CH_BASE(ch) + 0x0Cu)
#define PNF_CH_COPY(ch) (PNF_CH_BASE(ch) + 0x10u)

#define PNF_CH_CTRL_OFFLINE (1u << 0)
#define PNF_CH_CTRL_WP (1u << 1)
#define PNF_CH_CTRL_CE_ENABLE(mask) (((uint32_t)(mask) & 0xFFu) << 8)
#define PNF_CH_CTRL_RESET 0x0000FF00u
#define PNF_CH_ABORT_GO (1u << 0)
#define PNF_CH_COMMIT_GO (1u << 0)
#define PNF_CH_COPY_GO (1u << 0)

#define PNF_CH_STATUS_EPOCH(v) ((v) & 0xFFu)
#define PNF_CH_STATUS_OFFLINE (1u << 8)
#define PNF_CH_STATUS_SHADOW_BUSY (1u << 9)
#define PNF_CH_STATUS_ACTIVE_BUSY (1u << 10)
#define PNF_CH_STATUS_SWEEP_BUSY (1u << 11)
#define PNF_CH_STATUS_SEQ_INIT_DONE (1u << 12)

/* per-LUN registers, LUN index {channel, ce, lun} */
#define PNF_LUN_INDEX(ch, ce, lun) (((uint32_t)(ch) << 4) | ((uint32_t)(ce) << 1) | (uint32_t)(lun))
#define PNF_LUN_BASE(glun) (0x04000u + (uint32_t)(glun) * 0x10u)
#define PNF_LUN_LIMITS(glun) (PNF_LUN_BASE(glun) + 0x0u)
#define PNF_LUN_STATUS(glun) (PNF_LUN_BASE(glun) + 0x4u)
#define PNF_LUN_CLEAR(glun) (PNF_LUN_BASE(glun) + 0x8u)
#define PNF_LUN_SOFT(glun) (PNF_LUN_BASE(glun) + 0xCu)

#define PNF_LUN_LIMITS_SUSPEND(n) ((uint32_t)(n) & 0x7u)
#define PNF_LUN_LIMITS_READS_PER_SUSPEND(n) (((uint32_t)(n) & 0x7u) << 4)
#define PNF_LUN_LIMITS_BYPASS(n) (((uint32_t)(n) & 0xFu) << 8)
#define PNF_LUN_LIMITS_RESET 0x00000423u
#define PNF_LUN_STATUS_ERR_COUNT(v) ((v) & 0xFFFFu)
#define PNF_LUN_STATUS_FAILED (1u << 16)
#define PNF_LUN_CLEAR_FAILED (1u << 0)
#define PNF_LUN_SOFT_COUNT(v) ((v) & 0xFFFFu)

/* banked configuration, shadow and active views of each channel */
#define PNF_BANK_SHADOW 0u
#define PNF_BANK_ACTIVE 1u
#define PNF_BANK_BASE(ch, view) (0x10000u + (uint32_t)(ch) * 0x2000u + (uint32_t)(view) * 0x1000u)
#define PNF_BANK_PHASE(ch, view, cyc, phase) \
  (PNF_BANK_BASE(ch, view) + ((uint32_t)(cyc) * 4u + (uint32_t)(phase)) * 4u)
#define PNF_BANK_T_WB(ch, view) (PNF_BANK_BASE(ch, view) + 0x050u)
#define PNF_BANK_T_WHR(ch, view) (PNF_BANK_BASE(ch, view) + 0x054u)
#define PNF_BANK_T_ADL(ch, view) (PNF_BANK_BASE(ch, view) + 0x058u)
#define PNF_BANK_T_CCS(ch, view) (PNF_BANK_BASE(ch, view) + 0x05Cu)
#define PNF_BANK_T_RR(ch, view) (PNF_BANK_BASE(ch, view) + 0x060u)
#define PNF_BANK_POLL_INTERVAL(ch, view) (PNF_BANK_BASE(ch, view) + 0x064u)
#define PNF_BANK_ADDR_FORMAT(ch, view) (PNF_BANK_BASE(ch, view) + 0x068u)
#define PNF_BANK_SUSP_BIT(ch, view) (PNF_BANK_BASE(ch, view) + 0x06Cu)
#define PNF_BANK_RETRY_LEN(ch, view) (PNF_BANK_BASE(ch, view) + 0x070u)
#define PNF_BANK_LDPC_CFG(ch, view) (PNF_BANK_BASE(ch, view) + 0x074u)
#define PNF_BANK_SOFT_MAG(ch, view) (PNF_BANK_BASE(ch, view) + 0x078u)
#define PNF_BANK_TIMEOUT(ch, view, cls) (PNF_BANK_BASE(ch, view) + 0x080u + (uint32_t)(cls) * 4u)
#define PNF_BANK_ENTRY(ch, view, ep) (PNF_BANK_BASE(ch, view) + 0x100u + (uint32_t)(ep) * 4u)
#define PNF_BANK_SEQ(ch, view, pc) (PNF_BANK_BASE(ch, view) + 0x200u + (uint32_t)(pc) * 4u)
#define PNF_BANK_RETRY(ch, view, lun, step) \
  (PNF_BANK_BASE(ch, view) + 0x800u + (uint32_t)(lun) * 0x40u + (uint32_t)(step) * 4u)
#define PNF_BANK_SOFT(ch, view, lun, k) \
  (PNF_BANK_BASE(ch, view) + 0xC00u + (uint32_t)(lun) * 0x20u + (uint32_t)(k) * 4u)

#define PNF_PHASE(vec, count) ((((uint32_t)(vec) & 0x3Fu) << 8) | ((uint32_t)(count) & 0xFFu))
#define PNF_ADDR_FORMAT(page_bits, block_bits) \
  (((uint32_t)(page_bits) & 0xFu) | (((uint32_t)(block_bits) & 0x1Fu) << 8))
#define PNF_ENTRY(valid, target_scope, pc) \
  (((uint32_t)(valid) << 31) | ((uint32_t)(target_scope) << 8) | ((uint32_t)(pc) & 0x7Fu))
#define PNF_TIMEOUT_MASK 0x00FFFFFFu
#define PNF_LDPC_CFG(hard_mag, hard_iter_limit, soft_iter_limit) \
  (((uint32_t)(hard_mag) & 0x7u) | (((uint32_t)(hard_iter_limit) & 0x3Fu) << 8) | \
   (((uint32_t)(soft_iter_limit) & 0x3Fu) << 16))
#define PNF_LDPC_CFG_HARD_MAG(v) ((v) & 0x7u)
#define PNF_LDPC_CFG_HARD_ITER_LIMIT(v) (((v) >> 8) & 0x3Fu)
#define PNF_LDPC_CFG_SOFT_ITER_LIMIT(v) (((v) >> 16) & 0x3Fu)
#define PNF_LDPC_CFG_RESET PNF_LDPC_CFG(4u, 10u, 40u)
#define PNF_LDPC_CFG_SOFT_LEN_FIELD(n) (((uint32_t)(n) & 0x7u) << 24)
#define PNF_LDPC_CFG_SOFT_LEN(v) (((v) >> 24) & 0x7u)
#define PNF_SOFT_LEN_MAX 6u
#define PNF_SOFT_ENTRIES 8u
#define PNF_SOFT_MAG(count, mag) (((uint32_t)(mag) & 0x7u) << (3u * (uint32_t)(count)))
#define PNF_SOFT_MAG_OF(v, count) (((v) >> (3u * (uint32_t)(count))) & 0x7u)
#define PNF_SOFT_MAG_RESET 0x00053977u

/* sequence table: words per bank, the free range of the reset contents, and the pair fields of CMD */
#define PNF_SEQ_DEPTH 128u
#define PNF_SEQ_FREE_FIRST 52u
#define PNF_SEQ_FREE_LAST 116u
#define PNF_MI(op, arg) ((((uint32_t)(op) & 0xFu) << 28) | ((uint32_t)(arg) & 0x0FFFFFFFu))
#define PNF_MI_CMD_PAIR(cmd, pair_cmd, pair_pc) \
  PNF_MI(1u, (1u << 23) | (((uint32_t)(pair_pc) & 0x7Fu) << 16) | \
                 (((uint32_t)(pair_cmd) & 0xFFu) << 8) | ((uint32_t)(cmd) & 0xFFu))

enum pnf_cyc_type {
  PNF_CYC_CMD = 0,
  PNF_CYC_ADDR = 1,
  PNF_CYC_DIN = 2,
  PNF_CYC_DOUT = 3,
  PNF_CYC_STAT = 4
};

enum pnf_timeout_class {
  PNF_TO_READ = 0,
  PNF_TO_PROGRAM = 1,
  PNF_TO_ERASE = 2,
  PNF_TO_RESET = 3,
  PNF_TO_FEATURE = 4,
  PNF_TO_SUSPEND = 5,
  PNF_TO_RESUME = 6,
  PNF_TO_STATUS = 7
};

enum pnf_entry_point {
  PNF_EP_READ = 0,
  PNF_EP_PROGRAM = 1,
  PNF_EP_ERASE = 2,
  PNF_EP_READ_ID = 3,
  PNF_EP_READ_STATUS = 4,
  PNF_EP_RESET = 5,
  PNF_EP_SUSPEND = 6,
  PNF_EP_RESUME = 7,
  PNF_EP_RETRY_READ = 8,
  PNF_EP_MP_FIRST = 9,
  PNF_EP_MP_SECOND = 10,
  PNF_EP_FEATURE = 11,
  PNF_EP_RESEL_DOUT = 12,
  PNF_EP_RESEL_DIN = 13,
  PNF_EP_RETRY_RESTORE = 14,
  PNF_EP_LUN_RESET = 15
};

/* submission descriptor */
enum pnf_opcode {
  PNF_OPC_READ = 0x01,
  PNF_OPC_PROGRAM = 0x02,
  PNF_OPC_ERASE = 0x03,
  PNF_OPC_READ_ID = 0x04,
  PNF_OPC_READ_STATUS = 0x05,
  PNF_OPC_RESET_LUN = 0x06,
  PNF_OPC_SET_FEATURE = 0x07
};

#define PNF_FLAG_SG (1u << 0)
#define PNF_FLAG_SCRAMBLE (1u << 1)
#define PNF_FLAG_MULTI_PLANE (1u << 2)
#define PNF_T_LEVEL_MIN 1u
#define PNF_T_LEVEL_BCH_MAX 9u
#define PNF_T_LEVEL_LDPC 10u
#define PNF_T_LEVEL_MAX 10u
#define PNF_SG_COUNT_MAX 32u
#define PNF_DATA_ALIGN 32u

struct pnf_desc {
  uint32_t dw0;
  uint32_t cid;
  uint32_t dw2;
  uint32_t dw3;
  uint64_t data_ptr;
  uint32_t sg_count;
  uint32_t rsvd7;
  uint64_t meta_ptr;
  uint32_t feat_addr;
  uint32_t feat_param;
  uint32_t rsvd12[4];
};

#define PNF_DESC_DW0(opcode, flags, t_level) \
  (((uint32_t)(opcode) & 0xFFu) | (((uint32_t)(flags) & 0xFFu) << 8) | \
   (((uint32_t)(t_level) & 0xFu) << 16))
#define PNF_DESC_DW2(ch, ce, lun) \
  (((uint32_t)(ch) & 0x7u) | (((uint32_t)(ce) & 0x7u) << 3) | (((uint32_t)(lun) & 0x1u) << 6))
#define PNF_DESC_DW3(block, page) ((((uint32_t)(block) & 0xFFFFu) << 16) | ((uint32_t)(page) & 0xFFFFu))

struct pnf_sg_entry {
  uint64_t address;
  uint32_t length;
  uint32_t rsvd;
};

/* completion entry */
struct pnf_cqe {
  uint32_t dw0;
  uint32_t dw1;
  uint32_t info;
  uint32_t dw3;
};

#define PNF_CQE_CID(e) ((e)->dw0 & 0xFFFFu)
#define PNF_CQE_TAG(e) (((e)->dw0 >> 16) & 0xFFu)
#define PNF_CQE_STATUS(e) (((e)->dw0 >> 24) & 0xFu)
#define PNF_CQE_PHASE(e) (((e)->dw0 >> 31) & 0x1u)
#define PNF_CQE_RETRY_STEPS(e) ((e)->dw1 & 0xFFu)
#define PNF_CQE_MAX_CORRECTED(e) (((e)->dw1 >> 8) & 0xFFu)
#define PNF_CQE_FAIL_MAP(e) (((e)->dw1 >> 16) & 0xFFFFu)
#define PNF_CQE_SQ_HEAD(e) ((e)->dw3 & 0xFFFFu)
#define PNF_CQE_READ_T_LEVEL(e) ((e)->info & 0xFu)
#define PNF_CQE_READ_LDPC_ITERATIONS(e) (((e)->info >> 8) & 0x3Fu)
#define PNF_CQE_READ_SOFT(e) (((e)->info >> 16) & 0x1u)

enum pnf_status {
  PNF_ST_SUCCESS = 0,
  PNF_ST_PROGRAM_FAIL = 1,
  PNF_ST_ERASE_FAIL = 2,
  PNF_ST_TIMEOUT = 3,
  PNF_ST_UNCORRECTABLE = 4,
  PNF_ST_WRITE_PROTECTED = 5,
  PNF_ST_INVALID = 6,
  PNF_ST_ABORTED = 7,
  PNF_ST_OFFLINE = 8,
  PNF_ST_LUN_FAILED = 9,
  PNF_ST_ABORTED_BY_RESET = 10,
  PNF_ST_HOST_ERROR = 11,
  PNF_ST_DATA_REQUEST = 12
};

#endif
