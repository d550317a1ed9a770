/* Desert-BPU register map */

#ifndef DBP_REGS_H
#define DBP_REGS_H

/* Register offsets in bytes */
#define DBP_ID_OFFSET     0x000u
#define DBP_CTRL_OFFSET   0x004u
#define DBP_CMD_OFFSET    0x008u
#define DBP_STATUS_OFFSET 0x00Cu
#define DBP_ERR_OFFSET    0x010u

/* Counter n, low half first */
#define DBP_CNT_BASE      0x040u
#define DBP_CNT_STRIDE    0x008u
#define DBP_CNT_LO(n)     (DBP_CNT_BASE + DBP_CNT_STRIDE * (unsigned)(n))
#define DBP_CNT_HI(n)     (DBP_CNT_LO(n) + 0x004u)

/* Reset values */
#define DBP_ID_VALUE      0x44420102u
#define DBP_CTRL_RESET    0x0000003Fu
#define DBP_STATUS_RESET  0x00000001u

/* ID */
#define DBP_ID_MINOR_SHIFT 0u
#define DBP_ID_MINOR_MASK  (0xFFu << DBP_ID_MINOR_SHIFT)
#define DBP_ID_MAJOR_SHIFT 8u
#define DBP_ID_MAJOR_MASK  (0xFFu << DBP_ID_MAJOR_SHIFT)
#define DBP_ID_PART_SHIFT  16u
#define DBP_ID_PART_MASK   (0xFFFFu << DBP_ID_PART_SHIFT)

/* CTRL */
#define DBP_CTRL_UBTB_EN_SHIFT 0u
#define DBP_CTRL_UBTB_EN_MASK  (1u << DBP_CTRL_UBTB_EN_SHIFT)
#define DBP_CTRL_TAGE_EN_SHIFT 1u
#define DBP_CTRL_TAGE_EN_MASK  (1u << DBP_CTRL_TAGE_EN_SHIFT)
#define DBP_CTRL_LOOP_EN_SHIFT 2u
#define DBP_CTRL_LOOP_EN_MASK  (1u << DBP_CTRL_LOOP_EN_SHIFT)
#define DBP_CTRL_RAS_EN_SHIFT  3u
#define DBP_CTRL_RAS_EN_MASK   (1u << DBP_CTRL_RAS_EN_SHIFT)
#define DBP_CTRL_ITP_EN_SHIFT  4u
#define DBP_CTRL_ITP_EN_MASK   (1u << DBP_CTRL_ITP_EN_SHIFT)
#define DBP_CTRL_PF_EN_SHIFT   5u
#define DBP_CTRL_PF_EN_MASK    (1u << DBP_CTRL_PF_EN_SHIFT)
#define DBP_CTRL_FREEZE_SHIFT  8u
#define DBP_CTRL_FREEZE_MASK   (1u << DBP_CTRL_FREEZE_SHIFT)

/* CMD */
#define DBP_CMD_FLUSH_SHIFT 0u
#define DBP_CMD_FLUSH_MASK  (1u << DBP_CMD_FLUSH_SHIFT)
#define DBP_CMD_CLEAR_SHIFT 1u
#define DBP_CMD_CLEAR_MASK  (1u << DBP_CMD_CLEAR_SHIFT)

/* STATUS */
#define DBP_STATUS_BUSY_SHIFT    0u
#define DBP_STATUS_BUSY_MASK     (1u << DBP_STATUS_BUSY_SHIFT)
#define DBP_STATUS_RUNNING_SHIFT 1u
#define DBP_STATUS_RUNNING_MASK  (1u << DBP_STATUS_RUNNING_SHIFT)

/* ERR */
#define DBP_ERR_REDIRECT_SHIFT     0u
#define DBP_ERR_REDIRECT_MASK      (1u << DBP_ERR_REDIRECT_SHIFT)
#define DBP_ERR_COMMIT_SHIFT       1u
#define DBP_ERR_COMMIT_MASK        (1u << DBP_ERR_COMMIT_SHIFT)
#define DBP_ERR_FILL_SHIFT         2u
#define DBP_ERR_FILL_MASK          (1u << DBP_ERR_FILL_SHIFT)
#define DBP_ERR_REDIRECT_IDX_SHIFT 8u
#define DBP_ERR_REDIRECT_IDX_MASK  (0x3Fu << DBP_ERR_REDIRECT_IDX_SHIFT)
#define DBP_ERR_COMMIT_IDX_SHIFT   16u
#define DBP_ERR_COMMIT_IDX_MASK    (0x3Fu << DBP_ERR_COMMIT_IDX_SHIFT)
#define DBP_ERR_FILL_ID_SHIFT      24u
#define DBP_ERR_FILL_ID_MASK       (0xFu << DBP_ERR_FILL_ID_SHIFT)

/* Counter numbers */
#define DBP_CNT_BLOCKS               0u
#define DBP_CNT_OVERRIDES            1u
#define DBP_CNT_REDIRECTS(kind)      ((unsigned)(kind) == 7u ? 19u : 2u + (unsigned)(kind))
#define DBP_CNT_COMMITS              9u
#define DBP_CNT_BTB_ALLOCS           10u
#define DBP_CNT_TAGE_ALLOCS          11u
#define DBP_CNT_TAGE_ALLOC_FAILS     12u
#define DBP_CNT_USEFUL_RESETS        13u
#define DBP_CNT_LOOP_OVERRIDES       14u
#define DBP_CNT_LOOP_ALLOCS          15u
#define DBP_CNT_RAS_UNDERFLOWS       16u
#define DBP_CNT_REDIRECT_ERRORS      17u
#define DBP_CNT_COMMIT_ERRORS        18u
#define DBP_CNT_ITP_PROVIDED         20u
#define DBP_CNT_ITP_ALLOCS           21u
#define DBP_CNT_ITP_ALLOC_FAILS      22u
#define DBP_CNT_ITP_USEFUL_RESETS    23u
#define DBP_CNT_PF_PROBES            24u
#define DBP_CNT_PF_PRESENT           25u
#define DBP_CNT_PF_NO_XLATE          26u
#define DBP_CNT_PF_ISSUED            27u
#define DBP_CNT_PF_FLUSHED           28u
#define DBP_CNT_DEMAND_MISSES        29u
#define DBP_CNT_DEMAND_LATE          30u
#define DBP_CNT_FILL_ERRORS          31u
#define DBP_CNT_STALE_DROPS          32u
#define DBP_CNT_FILL_PROTOCOL_ERRORS 33u
#define DBP_CNT_COUNT                34u

/* Redirect kinds, as counted by DBP_CNT_REDIRECTS */
#define DBP_KIND_NONE     0u
#define DBP_KIND_COND     1u
#define DBP_KIND_JUMP     2u
#define DBP_KIND_IJUMP    3u
#define DBP_KIND_CALL     4u
#define DBP_KIND_RET      5u
#define DBP_KIND_POP_PUSH 6u
#define DBP_KIND_ICALL    7u

#endif /* DBP_REGS_H */
