// ============================================================================
// hv_regs.h : Harpswell-VDEC registers, descriptors and records
// ============================================================================

#ifndef HV_REGS_H
#define HV_REGS_H

#include <stdint.h>

// ============================================================================
// Global page
// ============================================================================

#define HV_ID_VALUE             0x48560100u

#define HV_REG_ID               0x0000u
#define HV_REG_CTRL             0x0004u
#define HV_REG_SWITCH_N         0x0008u
#define HV_REG_QUANTUM          0x000Cu
#define HV_REG_DRAM_MAP         0x0010u
#define HV_REG_IRQ_STATUS       0x0014u
#define HV_REG_IRQ_ENABLE       0x0018u
#define HV_REG_CTX_IDLE         0x001Cu
#define HV_REG_CYCLES_LO        0x0020u
#define HV_REG_CYCLES_HI        0x0024u

#define HV_CTRL_ENABLE_SHIFT    0
#define HV_CTRL_ENABLE_MASK     0x00000001u

#define HV_SWITCH_N_SHIFT       0
#define HV_SWITCH_N_MASK        0x000000FFu
#define HV_SWITCH_N_RESET       16u

#define HV_QUANTUM_SHIFT        0
#define HV_QUANTUM_MASK         0x000FFFFFu
#define HV_QUANTUM_RESET        2048u

#define HV_DRAM_BANK_LO_SHIFT   0
#define HV_DRAM_BANK_LO_MASK    0x0000001Fu
#define HV_DRAM_BANK_W_M1_SHIFT 8
#define HV_DRAM_BANK_W_M1_MASK  0x00000300u
#define HV_DRAM_ROW_LO_SHIFT    16
#define HV_DRAM_ROW_LO_MASK     0x001F0000u
#define HV_DRAM_MAP_RESET       0x0010020Du
#define HV_DRAM_BANK_LO_MIN     8u

// ============================================================================
// Context pages
// ============================================================================

#define HV_NUM_CTX              32u
#define HV_CTX_PAGE_BASE        0x0400u
#define HV_CTX_PAGE_SHIFT       8
#define HV_CTX_REG(ctx, reg)    (HV_CTX_PAGE_BASE + ((uint32_t)(ctx) << HV_CTX_PAGE_SHIFT) + (reg))

#define HV_CREG_CTRL            0x00u
#define HV_CREG_STATUS          0x04u
#define HV_CREG_ERROR           0x08u
#define HV_CREG_SCHED           0x0Cu
#define HV_CREG_DESC_PI         0x10u
#define HV_CREG_DESC_CI         0x14u
#define HV_CREG_COMP_PI         0x18u
#define HV_CREG_COMP_CI         0x1Cu
#define HV_CREG_RINGS           0x20u
#define HV_CREG_SLOTS           0x24u
#define HV_CREG_SLOT_STRIDE     0x28u
#define HV_CREG_SLOT_REL        0x2Cu
#define HV_CREG_SLOT_HELD       0x30u
#define HV_CREG_WIN_BASE(win)   (0x40u + 8u * (uint32_t)(win))
#define HV_CREG_WIN_SIZE(win)   (0x44u + 8u * (uint32_t)(win))
// Statistics clear on read and ignore writes. A read of STAT_CYC_LO latches
// bits 63:32 for the next read of STAT_CYC_HI.
#define HV_CREG_STAT_JOBS       0x80u
#define HV_CREG_STAT_MBS        0x84u
#define HV_CREG_STAT_CONCEAL    0x88u
#define HV_CREG_STAT_CYC_LO     0x8Cu
#define HV_CREG_STAT_CYC_HI     0x90u
#define HV_CREG_STAT_ERRORS     0x94u

// CTRL: a write of ENABLE 0 starts a drain, HALT always reads 0
#define HV_CCTRL_ENABLE_SHIFT   0
#define HV_CCTRL_ENABLE_MASK    0x00000001u
#define HV_CCTRL_HALT_SHIFT     1
#define HV_CCTRL_HALT_MASK      0x00000002u

#define HV_STATUS_STATE_SHIFT   0
#define HV_STATUS_STATE_MASK    0x00000003u
#define HV_STATUS_RUNNING_SHIFT 2
#define HV_STATUS_RUNNING_MASK  0x00000004u
#define HV_STATUS_BACKLOG_SHIFT 3
#define HV_STATUS_BACKLOG_MASK  0x00000008u
#define HV_STATUS_SLOTFREE_SHIFT 4
#define HV_STATUS_SLOTFREE_MASK 0x00000010u

#define HV_SCHED_CLASS_SHIFT    0
#define HV_SCHED_CLASS_MASK     0x00000001u
#define HV_SCHED_WEIGHT_SHIFT   4
#define HV_SCHED_WEIGHT_MASK    0x000000F0u
#define HV_SCHED_RESET          0x00000010u

#define HV_RINGS_DESC_SHIFT     0
#define HV_RINGS_DESC_MASK      0x0000000Fu
#define HV_RINGS_COMP_SHIFT     8
#define HV_RINGS_COMP_MASK      0x00000F00u

#define HV_SLOTS_COUNT_SHIFT    0
#define HV_SLOTS_COUNT_MASK     0x0000003Fu

#define HV_INDEX_MASK           0x0000FFFFu

#define HV_FIELD(value, name)   (((uint32_t)(value) << name##_SHIFT) & name##_MASK)
#define HV_GET(reg, name)       (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)

// ============================================================================
// Codes
// ============================================================================

enum hv_ctx_state {
  HV_CTX_IDLE     = 0,
  HV_CTX_ACTIVE   = 1,
  HV_CTX_DRAINING = 2,
  HV_CTX_HALTED   = 3
};

enum hv_class {
  HV_CLASS_NORMAL  = 0,
  HV_CLASS_LATENCY = 1
};

enum hv_win {
  HV_WIN_BITSTREAM = 0,
  HV_WIN_DESC      = 1,
  HV_WIN_COMP      = 2,
  HV_WIN_FRAME     = 3,
  HV_WIN_WORK      = 4,
  HV_WIN_OUTPUT    = 5
};

enum hv_job_status {
  HV_JOB_OK        = 0,
  HV_JOB_CONCEALED = 1,
  HV_JOB_TIMEOUT   = 2,
  HV_JOB_FAILED    = 3,
  HV_JOB_HALTED    = 4,
  HV_JOB_ABORTED   = 5
};

// Error bits of the ERROR register and of a job record
#define HV_ERR_TRUNCATED        (1u << 0)
#define HV_ERR_SYNTAX           (1u << 1)
#define HV_ERR_SKIP_RUN         (1u << 2)
#define HV_ERR_REF_IDX          (1u << 3)
#define HV_ERR_HEADER           (1u << 4)
#define HV_ERR_SLICE_ORDER      (1u << 5)
#define HV_ERR_SPS_LIMIT        (1u << 6)
#define HV_ERR_TIMEOUT          (1u << 7)
#define HV_ERR_WINDOW           (1u << 8)
#define HV_ERR_AXI              (1u << 9)
#define HV_ERR_CONFIG           (1u << 10)
#define HV_ERR_DPB_OVERFLOW     (1u << 11)
#define HV_ERR_MISSING_MB       (1u << 12)
#define HV_ERR_DESC             (1u << 13)

// ============================================================================
// Rings
// ============================================================================

#define HV_PAGE_SHIFT           12
#define HV_ENTRY_BYTES          32u
#define HV_MAX_OUT_PER_JOB      17u

// A job starts only with room for its job record and every output record
#define HV_COMP_ROOM_PER_JOB    (HV_MAX_OUT_PER_JOB + 1u)

#define HV_REC_TYPE_JOB         0x01u
#define HV_REC_TYPE_OUTPUT      0x02u

typedef struct {
  uint32_t addr_lo;
  uint32_t addr_hi;
  uint32_t length;
  uint32_t budget;
  uint32_t tag;
  uint32_t flags;
  uint32_t nv12_addr_lo;
  uint32_t nv12_ctl;
} hv_desc_t;

#define HV_DESC_EOS             (1u << 0)
#define HV_DESC_NV12_EN         (1u << 1)
#define HV_DESC_ADDR_HI_MASK    0x000000FFu
#define HV_NV12_ADDR_HI_SHIFT   0
#define HV_NV12_ADDR_HI_MASK    0x000000FFu
#define HV_NV12_STRIDE_SHIFT    16
#define HV_NV12_STRIDE_MASK     0xFFFF0000u

typedef struct {
  uint32_t head;
  uint32_t tag;
  uint32_t mbs_decoded;
  uint32_t mbs_concealed;
  uint32_t cycles_lo;
  uint32_t cycles_hi;
  uint32_t desc_index;
  uint32_t reserved;
} hv_job_rec_t;

typedef struct {
  uint32_t head;
  uint32_t poc;
  uint32_t crop_xy;
  uint32_t crop_wh;
  uint32_t tag;
  uint32_t reserved[3];
} hv_out_rec_t;

// Head word of either record
#define HV_REC_TYPE_SHIFT       0
#define HV_REC_TYPE_MASK        0x000000FFu
#define HV_JOB_STATUS_SHIFT     8
#define HV_JOB_STATUS_MASK      0x00000F00u
#define HV_JOB_ERRORS_SHIFT     16
#define HV_JOB_ERRORS_MASK      0xFFFF0000u
#define HV_OUT_SLOT_SHIFT       8
#define HV_OUT_SLOT_MASK        0x00001F00u
#define HV_OUT_DAMAGED_SHIFT    16
#define HV_OUT_DAMAGED_MASK     0x00010000u

#define HV_JOB_CYCLES_HI_MASK   0x0000FFFFu
#define HV_JOB_DESC_INDEX_MASK  0x0000FFFFu
#define HV_CROP_LO_SHIFT        0
#define HV_CROP_LO_MASK         0x0000FFFFu
#define HV_CROP_HI_SHIFT        16
#define HV_CROP_HI_MASK         0xFFFF0000u

#ifdef __cplusplus
#define HV_STATIC_ASSERT(cond, text) static_assert(cond, text)
#else
#define HV_STATIC_ASSERT(cond, text) _Static_assert(cond, text)
#endif

HV_STATIC_ASSERT(sizeof(hv_desc_t) == HV_ENTRY_BYTES, "descriptor is 32 bytes");
HV_STATIC_ASSERT(sizeof(hv_job_rec_t) == HV_ENTRY_BYTES, "job record is 32 bytes");
HV_STATIC_ASSERT(sizeof(hv_out_rec_t) == HV_ENTRY_BYTES, "output record is 32 bytes");

#endif
