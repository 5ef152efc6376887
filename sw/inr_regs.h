/* ==============================================================================
 * inr_regs.h : Coonoor-INR register map for software
 * ============================================================================== */

#ifndef INR_REGS_H
#define INR_REGS_H

/* ==============================================================================
 * Register offsets
 * ============================================================================== */

#define INR_REG_ID                     0x000u
#define INR_REG_CONFIG                 0x004u
#define INR_REG_STATUS                 0x008u
#define INR_REG_TIMEOUT                0x010u
#define INR_REG_RETRIES                0x014u
#define INR_REG_RETENTION              0x018u
#define INR_REG_IRQ_STATUS             0x020u
#define INR_REG_IRQ_ENABLE             0x024u
#define INR_REG_GRP_ID                 0x100u
#define INR_REG_GRP_CHILDREN_LO        0x104u
#define INR_REG_GRP_CHILDREN_HI        0x108u
#define INR_REG_GRP_CONFIG             0x10Cu
#define INR_REG_GRP_QUOTA              0x110u
#define INR_REG_GRP_CMD                0x114u
#define INR_REG_GRP_STATUS             0x118u
#define INR_REG_GRP_BASE               0x11Cu
#define INR_REG_FAULT_HEAD0            0x200u
#define INR_REG_FAULT_HEAD1            0x204u
#define INR_REG_FAULT_HEAD2            0x208u
#define INR_REG_FAULT_POP              0x20Cu
#define INR_REG_FAULT_LEVEL            0x210u
#define INR_REG_FAULT_OVERFLOW         0x214u
#define INR_REG_COUNTER_BASE           0x300u
#define INR_REG_COUNTER(index)         (INR_REG_COUNTER_BASE + 4u * (index))

/* ==============================================================================
 * Reset and constant values
 * ============================================================================== */

#define INR_RESET_ID                   0x494E5201u

/* CONFIG of the 512-slot build, since 15:0 reads the slot count of the build */
#define INR_RESET_CONFIG               0x04000200u

#define INR_RESET_TIMEOUT              4096u
#define INR_RESET_RETRIES              3u
#define INR_RESET_RETENTION            16384u
#define INR_RESET_IRQ_ENABLE           0u
#define INR_RESET_GRP_ID               0u
#define INR_RESET_GRP_CHILDREN_LO      0u
#define INR_RESET_GRP_CHILDREN_HI      0u
#define INR_RESET_GRP_CONFIG           0u
#define INR_RESET_GRP_QUOTA            0u
#define INR_RESET_GRP_BASE             0u

/* Lower limit of TIMEOUT and RETENTION, applied to a write before the rule below */
#define INR_MIN_TIME                   1024u

/* A write that leaves RETENTION below this many TIMEOUTs answers SLVERR */
#define INR_RETENTION_TIMEOUTS         4u

/* ==============================================================================
 * Fields
 * ============================================================================== */

/* CONFIG */
#define INR_CONFIG_SLOTS_SHIFT         0u
#define INR_CONFIG_SLOTS_MASK          0xFFFFu
#define INR_CONFIG_GROUPS_SHIFT        16u
#define INR_CONFIG_GROUPS_MASK         0xFFFFu

/* STATUS, IRQ_STATUS and IRQ_ENABLE */
#define INR_STATUS_INIT_DONE           0x1u
#define INR_IRQ_FAULT                  0x1u

/* RETRIES */
#define INR_RETRIES_MASK               0xFu

/* GRP_ID and GRP_QUOTA */
#define INR_GRP_ID_MASK                0x3FFu
#define INR_GRP_QUOTA_MASK             0x3FFu

/* GRP_CONFIG */
#define INR_GRP_CONFIG_PARENT_SHIFT    0u
#define INR_GRP_CONFIG_PARENT_MASK     0x3Fu
#define INR_GRP_CONFIG_RANK_SHIFT      8u
#define INR_GRP_CONFIG_RANK_MASK       0x3Fu
#define INR_GRP_CONFIG_ROOT_SHIFT      16u
#define INR_GRP_CONFIG_ROOT_MASK       0x1u
#define INR_GRP_CONFIG_TYPE_SHIFT      20u
#define INR_GRP_CONFIG_TYPE_MASK       0x7u
#define INR_GRP_CONFIG_OP_SHIFT        24u
#define INR_GRP_CONFIG_OP_MASK         0x3u

/* GRP_BASE */
#define INR_GRP_BASE_MASK              0xFFFFu

/* GRP_CMD */
#define INR_GRP_CMD_MASK               0x3u

/* GRP_STATUS */
#define INR_GRP_STATUS_BUSY            0x1u
#define INR_GRP_STATUS_STATUS_SHIFT    4u
#define INR_GRP_STATUS_STATUS_MASK     0xFu
#define INR_GRP_STATUS_STATE_SHIFT     8u
#define INR_GRP_STATUS_STATE_MASK      0x3u

/* FAULT_HEAD0 */
#define INR_FAULT_HEAD0_VALID          0x80000000u
#define INR_FAULT_HEAD0_KIND_SHIFT     24u
#define INR_FAULT_HEAD0_KIND_MASK      0x1Fu
#define INR_FAULT_HEAD0_GROUP_SHIFT    0u
#define INR_FAULT_HEAD0_GROUP_MASK     0x3FFu

/* FAULT_HEAD1 */
#define INR_FAULT_HEAD1_SEQ_SHIFT      0u
#define INR_FAULT_HEAD1_SEQ_MASK       0xFFFFu
#define INR_FAULT_HEAD1_SLOT_SHIFT     16u
#define INR_FAULT_HEAD1_SLOT_MASK      0x1FFu

/* FAULT_HEAD2 */
#define INR_FAULT_HEAD2_RANK_SHIFT     0u
#define INR_FAULT_HEAD2_RANK_MASK      0x3Fu

/* ==============================================================================
 * Group configuration codes
 * ============================================================================== */

#define INR_TYPE_FP32                  0u
#define INR_TYPE_BF16                  1u
#define INR_TYPE_FP16                  2u
#define INR_TYPE_E4M3                  3u
#define INR_TYPE_E5M2                  4u
#define INR_TYPE_INT32                 5u

#define INR_OP_SUM                     0u
#define INR_OP_MIN                     1u
#define INR_OP_MAX                     2u

/* ==============================================================================
 * Commands, status codes and group states
 * ============================================================================== */

#define INR_CMD_CREATE                 1u
#define INR_CMD_DESTROY                2u
#define INR_CMD_QUERY                  3u

#define INR_CMD_OK                     0u
#define INR_CMD_EXISTS                 1u
#define INR_CMD_CLOSING                2u
#define INR_CMD_NO_QUOTA               3u
#define INR_CMD_NOT_FOUND              4u
#define INR_CMD_BAD_CONFIG             5u

#define INR_GROUP_FREE                 0u
#define INR_GROUP_ACTIVE               1u
#define INR_GROUP_CLOSING              2u

/* ==============================================================================
 * Fault kinds
 * ============================================================================== */

#define INR_FAULT_HDR_CRC              1u
#define INR_FAULT_HDR_LENGTH           2u
#define INR_FAULT_HDR_OPCODE           3u
#define INR_FAULT_HDR_TYPE             4u
#define INR_FAULT_HDR_OPERATOR         5u
#define INR_FAULT_HDR_COUNT            6u
#define INR_FAULT_HDR_MEMBERSHIP       7u
#define INR_FAULT_COUNT_MISMATCH       8u
#define INR_FAULT_STALE                9u
#define INR_FAULT_TRUNCATED            10u
#define INR_FAULT_POISON               11u
#define INR_FAULT_ABORT_RECEIVED       12u
#define INR_FAULT_ABORT_TIMEOUT        13u
#define INR_FAULT_POISONED_RETAIN      14u

/* ==============================================================================
 * Counter indices
 * ============================================================================== */

#define INR_CNT_ECC_CORRECTED          0u
#define INR_CNT_ECC_UNCORRECTABLE      1u
#define INR_CNT_STALE_BEATS            2u
#define INR_CNT_HDR_CRC                3u
#define INR_CNT_HDR_LENGTH             4u
#define INR_CNT_HDR_OPCODE             5u
#define INR_CNT_HDR_TYPE               6u
#define INR_CNT_HDR_OPERATOR           7u
#define INR_CNT_HDR_COUNT              8u
#define INR_CNT_HDR_MEMBERSHIP         9u
#define INR_CNT_COUNT_MISMATCH         10u
#define INR_CNT_TRUNCATED              11u
#define INR_CNT_OVERLENGTH             12u
#define INR_CNT_NACK_NO_SLOT           13u
#define INR_CNT_NACK_WINDOW            14u
#define INR_CNT_NACK_STALE             15u
#define INR_CNT_DUPLICATES             16u
#define INR_CNT_CTRL_DROPPED           17u
#define INR_CNT_UNEXPECTED             18u
#define INR_CNT_REPLAYS                19u
#define INR_CNT_ABORTS                 20u
#define INR_CNT_RETX_REQUESTS          21u
#define INR_CNT_RESENDS                22u
#define INR_CNT_SEND_DROPPED           23u
#define INR_CNT_DISCARDS               24u

#define INR_COUNTERS                   25u

#endif /* INR_REGS_H */
