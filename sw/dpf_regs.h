/* ============================================================================
 * dpf_regs.h : Downpour-PF register offsets and fields
 * ============================================================================ */

#ifndef DPF_REGS_H
#define DPF_REGS_H

/* ============================================================================
 * Global registers
 * ============================================================================ */

#define DPF_ID                      0x000u
#define DPF_BUILD                   0x004u
#define DPF_CTRL                    0x008u
#define DPF_TABLE_BASE_LO           0x010u
#define DPF_TABLE_BASE_HI           0x014u
#define DPF_TABLE_SIZE              0x018u
#define DPF_THROTTLE                0x020u
#define DPF_THR_LIMITS              0x024u
#define DPF_MAINT_CMD               0x030u
#define DPF_MAINT_ARG               0x034u
#define DPF_MAINT_STATUS            0x038u
#define DPF_ERR_STATUS              0x040u
#define DPF_ERR_ADDR_LO             0x044u
#define DPF_ERR_ADDR_HI             0x048u
#define DPF_IRQ_ENABLE              0x050u
#define DPF_IRQ_STATUS              0x054u

#define DPF_ID_VALUE                0x44504631u

/* BUILD */
#define DPF_BUILD_NUM_CORES_SHIFT   0u
#define DPF_BUILD_NUM_CORES_MASK    0x000000ffu
#define DPF_BUILD_NUM_STREAMS_SHIFT 8u
#define DPF_BUILD_NUM_STREAMS_MASK  0x0000ff00u
#define DPF_BUILD_PBUF_LINES_SHIFT  16u
#define DPF_BUILD_PBUF_LINES_MASK   0x00ff0000u
#define DPF_BUILD_INDEX_LOG2_SHIFT  24u
#define DPF_BUILD_INDEX_LOG2_MASK   0x1f000000u

/* CTRL */
#define DPF_CTRL_ENABLE             0x00000001u

/* TABLE_BASE_LO, TABLE_BASE_HI: base address bits [31:12] and [45:32] */
#define DPF_TABLE_BASE_LO_MASK      0xfffff000u
#define DPF_TABLE_BASE_HI_MASK      0x00003fffu

/* TABLE_SIZE: log2 of the bucket count */
#define DPF_TABLE_SIZE_LOG2_MASK    0x0000001fu
#define DPF_TABLE_SIZE_LOG2_MAX     24u

/* THROTTLE */
#define DPF_THROTTLE_PIN_LOOKAHEAD        0x00000001u
#define DPF_THROTTLE_LOOKAHEAD_SHIFT      4u
#define DPF_THROTTLE_LOOKAHEAD_MASK       0x000001f0u
#define DPF_THROTTLE_PIN_SAMPLE           0x00001000u
#define DPF_THROTTLE_SAMPLE_EXP_SHIFT     16u
#define DPF_THROTTLE_SAMPLE_EXP_MASK      0x00070000u
#define DPF_THROTTLE_KILL_THRESHOLD_SHIFT 24u
#define DPF_THROTTLE_KILL_THRESHOLD_MASK  0x0f000000u
#define DPF_THROTTLE_LOOKAHEAD_MIN        1u
#define DPF_THROTTLE_LOOKAHEAD_MAX        16u

/* THR_LIMITS */
#define DPF_THR_LIMITS_USED_HI_SHIFT      0u
#define DPF_THR_LIMITS_USED_HI_MASK       0x0000000fu
#define DPF_THR_LIMITS_USED_LO_SHIFT      8u
#define DPF_THR_LIMITS_USED_LO_MASK       0x00000f00u
#define DPF_THR_LIMITS_LATE_HI_SHIFT      16u
#define DPF_THR_LIMITS_LATE_HI_MASK       0x000f0000u

/* MAINT_CMD */
#define DPF_MAINT_CMD_OP_SHIFT      0u
#define DPF_MAINT_CMD_OP_MASK       0x00000007u
#define DPF_MAINT_CMD_CORE_SHIFT    8u
#define DPF_MAINT_CMD_CORE_MASK     0x00000f00u

enum dpf_maint_op {
  DPF_MAINT_NONE       = 0,
  DPF_MAINT_INV_ALL    = 1,
  DPF_MAINT_FLUSH_ASID = 2,
  DPF_MAINT_FLUSH_VMID = 3,
  DPF_MAINT_FLUSH_BOTH = 4,
  DPF_MAINT_DRAIN      = 5
};

#define DPF_MAINT_CMD_VALUE(op, core) \
  (((((unsigned)(op)) << DPF_MAINT_CMD_OP_SHIFT) & DPF_MAINT_CMD_OP_MASK) | \
   ((((unsigned)(core)) << DPF_MAINT_CMD_CORE_SHIFT) & DPF_MAINT_CMD_CORE_MASK))

/* MAINT_ARG */
#define DPF_MAINT_ARG_ASID_SHIFT    0u
#define DPF_MAINT_ARG_ASID_MASK     0x0000ffffu
#define DPF_MAINT_ARG_VMID_SHIFT    16u
#define DPF_MAINT_ARG_VMID_MASK     0xffff0000u

/* MAINT_STATUS */
#define DPF_MAINT_STATUS_BUSY          0x00000001u
#define DPF_MAINT_STATUS_DONE          0x00000002u
#define DPF_MAINT_STATUS_REJECTED      0x00000004u
#define DPF_MAINT_STATUS_INIT_DONE     0x00000008u
#define DPF_MAINT_STATUS_WALK_FAILED   0x00000010u
#define DPF_MAINT_STATUS_DRAINED_SHIFT 16u
#define DPF_MAINT_STATUS_DRAINED_MASK  0xffff0000u
#define DPF_MAINT_STATUS_DRAINED(core) (1u << (DPF_MAINT_STATUS_DRAINED_SHIFT + (unsigned)(core)))

/* ERR_STATUS */
#define DPF_ERR_STATUS_VALID        0x00000001u
#define DPF_ERR_STATUS_OVERFLOW     0x00000002u
#define DPF_ERR_STATUS_KIND_SHIFT   4u
#define DPF_ERR_STATUS_KIND_MASK    0x00000070u
#define DPF_ERR_STATUS_CORE_SHIFT   8u
#define DPF_ERR_STATUS_CORE_MASK    0x00000f00u
#define DPF_ERR_STATUS_SOURCE_SHIFT 12u
#define DPF_ERR_STATUS_SOURCE_MASK  0x00003000u
#define DPF_ERR_ADDR_HI_MASK        0x00003fffu

enum dpf_err_kind {
  DPF_ERR_HIST_READ_SLV  = 0,
  DPF_ERR_HIST_READ_DEC  = 1,
  DPF_ERR_HIST_WRITE_SLV = 2,
  DPF_ERR_HIST_WRITE_DEC = 3,
  DPF_ERR_IDX_READ_SLV   = 4,
  DPF_ERR_IDX_READ_DEC   = 5,
  DPF_ERR_IDX_WRITE_SLV  = 6,
  DPF_ERR_IDX_WRITE_DEC  = 7
};

enum dpf_err_source {
  DPF_ERR_SRC_HISTORY = 0,
  DPF_ERR_SRC_FILL    = 1,
  DPF_ERR_SRC_VICTIM  = 2,
  DPF_ERR_SRC_WALK    = 3
};

/* IRQ_ENABLE, IRQ_STATUS */
#define DPF_IRQ_ERROR               0x00000001u
#define DPF_IRQ_MAINT_DONE          0x00000002u

/* ============================================================================
 * Global counters
 * ============================================================================ */

#define DPF_GLOBAL_CNT_BASE         0x100u
#define DPF_GLOBAL_CNT(index)       (DPF_GLOBAL_CNT_BASE + 4u * (unsigned)(index))

enum dpf_global_cnt {
  DPF_CNT_UPD_SAMPLED     = 0,
  DPF_CNT_UPD_DROPPED     = 1,
  DPF_CNT_MERGES          = 2,
  DPF_CNT_FILLS           = 3,
  DPF_CNT_FILLS_DROPPED   = 4,
  DPF_CNT_VICTIMS_WRITTEN = 5,
  DPF_CNT_VICTIMS_DROPPED = 6,
  DPF_CNT_STRAY_OR_ERROR  = 7,
  DPF_CNT_MARKS_DROPPED   = 8,
  DPF_GLOBAL_CNT_COUNT    = 9
};

/* ============================================================================
 * Per-core registers
 * ============================================================================ */

#define DPF_CORE_BASE               0x1000u
#define DPF_CORE_STRIDE             0x100u
#define DPF_CORE_REG(core, offset)  (DPF_CORE_BASE + DPF_CORE_STRIDE * (unsigned)(core) + (offset))

#define DPF_CORE_CTRL_OFF           0x00u
#define DPF_RING_BASE_LO_OFF        0x04u
#define DPF_RING_BASE_HI_OFF        0x08u
#define DPF_RING_SIZE_OFF           0x0cu
#define DPF_CORE_STATUS_OFF         0x10u
#define DPF_CORE_CNT_OFF            0x40u

#define DPF_CORE_CTRL(core)         DPF_CORE_REG(core, DPF_CORE_CTRL_OFF)
#define DPF_RING_BASE_LO(core)      DPF_CORE_REG(core, DPF_RING_BASE_LO_OFF)
#define DPF_RING_BASE_HI(core)      DPF_CORE_REG(core, DPF_RING_BASE_HI_OFF)
#define DPF_RING_SIZE(core)         DPF_CORE_REG(core, DPF_RING_SIZE_OFF)
#define DPF_CORE_STATUS(core)       DPF_CORE_REG(core, DPF_CORE_STATUS_OFF)
#define DPF_CORE_CNT(core, index)   DPF_CORE_REG(core, DPF_CORE_CNT_OFF + 4u * (unsigned)(index))

/* CORE_CTRL */
#define DPF_CORE_CTRL_MODE_SHIFT    0u
#define DPF_CORE_CTRL_MODE_MASK     0x00000003u
#define DPF_CORE_CTRL_PF_ENABLE     0x00000010u
#define DPF_CORE_CTRL_REC_ENABLE    0x00000100u

enum dpf_rec_mode {
  DPF_REC_OFF    = 0,
  DPF_REC_ALWAYS = 1,
  DPF_REC_HINTED = 2
};

/* RING_BASE_LO, RING_BASE_HI: base address bits [31:12] and [45:32] */
#define DPF_RING_BASE_LO_MASK       0xfffff000u
#define DPF_RING_BASE_HI_MASK       0x00003fffu

/* RING_SIZE: log2 of the ring lines */
#define DPF_RING_SIZE_LOG2_MASK     0x0000001fu
#define DPF_RING_SIZE_LOG2_MIN      6u
#define DPF_RING_SIZE_LOG2_MAX      24u

/* CORE_STATUS */
#define DPF_CORE_STATUS_REC_ERROR        0x00000001u
#define DPF_CORE_STATUS_LOOKAHEAD_SHIFT  4u
#define DPF_CORE_STATUS_LOOKAHEAD_MASK   0x000001f0u
#define DPF_CORE_STATUS_SAMPLE_EXP_SHIFT 12u
#define DPF_CORE_STATUS_SAMPLE_EXP_MASK  0x00007000u
#define DPF_CORE_STATUS_DRAINED          0x00010000u

/* ============================================================================
 * Per-core counters
 * ============================================================================ */

enum dpf_core_cnt {
  DPF_CNT_RECORDS     = 0,
  DPF_CNT_REC_DROPPED = 1,
  DPF_CNT_DUPLICATES  = 2,
  DPF_CNT_GATED       = 3,
  DPF_CNT_TRIGGERS    = 4,
  DPF_CNT_REFUSED     = 5,
  DPF_CNT_INDEX_HITS  = 6,
  DPF_CNT_ISSUED      = 7,
  DPF_CNT_USED        = 8,
  DPF_CNT_LATE        = 9,
  DPF_CNT_EVICTED     = 10,
  DPF_CNT_SNOOPED     = 11,
  DPF_CNT_POISONED    = 12,
  DPF_CNT_STARTED     = 13,
  DPF_CNT_KILLED      = 14,
  DPF_CNT_FILT_INFLIGHT = 15,
  DPF_CNT_FILT_HELD     = 16,
  DPF_CNT_FILT_RECENT   = 17,
  DPF_CNT_FILT_DEMAND   = 18,
  DPF_CNT_HIST_STARVED  = 19,
  DPF_CORE_CNT_COUNT  = 20
};

#endif /* DPF_REGS_H */
