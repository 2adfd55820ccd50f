/* =============================================================================
 * bh_dvm_regs.h : DVM node register map for software
 * ============================================================================= */

#ifndef BH_DVM_REGS_H
#define BH_DVM_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */
#define BH_DVM_REG_ID                  0x000u
#define BH_DVM_REG_VERSION             0x004u
#define BH_DVM_REG_CONFIG0             0x008u
#define BH_DVM_REG_NODE_ID             0x010u
#define BH_DVM_REG_CTRL                0x020u
#define BH_DVM_REG_AGING               0x024u
#define BH_DVM_REG_STATUS              0x028u
#define BH_DVM_REG_ERR_INFO            0x030u
#define BH_DVM_REG_ERR_ADDR_LO         0x034u
#define BH_DVM_REG_ERR_ADDR_HI         0x038u
#define BH_DVM_REG_ERR_CLEAR           0x03Cu
#define BH_DVM_REG_IRQ_ENABLE          0x040u
#define BH_DVM_REG_IRQ_STATUS          0x044u
#define BH_DVM_REG_ERR_COUNT           0x048u
#define BH_DVM_REG_ENABLE0             0x050u
#define BH_DVM_REG_ENABLE1             0x054u
#define BH_DVM_REG_ENABLE2             0x058u
#define BH_DVM_REG_ENABLE3             0x05Cu
#define BH_DVM_REG_MEMBER0             0x060u
#define BH_DVM_REG_MEMBER1             0x064u
#define BH_DVM_REG_MEMBER2             0x068u
#define BH_DVM_REG_MEMBER3             0x06Cu
#define BH_DVM_REG_OP_COUNT            0x070u
#define BH_DVM_REG_SYNC_COUNT          0x074u
#define BH_DVM_REG_SYNC_BCAST          0x078u

/* ENABLE and MEMBER register of NodeID n, and its bit there */
#define BH_DVM_REG_ENABLE(n)           (BH_DVM_REG_ENABLE0 + (((n) >> 5) << 2))
#define BH_DVM_REG_MEMBER(n)           (BH_DVM_REG_MEMBER0 + (((n) >> 5) << 2))
#define BH_DVM_NODE_BIT(n)             (1u << ((n) & 31u))
#define BH_DVM_NODES                   128u

/* =============================================================================
 * Reset values
 * ============================================================================= */
#define BH_DVM_ID_VALUE                0x4244564Du
#define BH_DVM_VERSION_VALUE           0x00010101u
#define BH_DVM_CTRL_RESET              0x00000000u
#define BH_DVM_AGING_RESET             0x00000100u
#define BH_DVM_STATUS_RESET            0x00000000u
#define BH_DVM_ERR_INFO_RESET          0x00000000u
#define BH_DVM_ERR_ADDR_LO_RESET       0x00000000u
#define BH_DVM_ERR_ADDR_HI_RESET       0x00000000u
#define BH_DVM_IRQ_ENABLE_RESET        0x00000000u
#define BH_DVM_IRQ_STATUS_RESET        0x00000000u
#define BH_DVM_ERR_COUNT_RESET         0x00000000u
#define BH_DVM_ENABLE_RESET            0xFFFFFFFFu
#define BH_DVM_MEMBER_RESET            0x00000000u
#define BH_DVM_COUNTER_RESET           0x00000000u

/* CONFIG0 at the two built sizes */
#define BH_DVM_CONFIG0_FULL            0x00008020u
#define BH_DVM_CONFIG0_REDUCED         0x00008008u

/* =============================================================================
 * Fields
 * ============================================================================= */

/* VERSION: release 1.1.1 */
#define BH_DVM_VERSION_PATCH_SHIFT       0u
#define BH_DVM_VERSION_PATCH_MASK        0x000000FFu
#define BH_DVM_VERSION_MINOR_SHIFT       8u
#define BH_DVM_VERSION_MINOR_MASK        0x0000FF00u
#define BH_DVM_VERSION_MAJOR_SHIFT       16u
#define BH_DVM_VERSION_MAJOR_MASK        0xFFFF0000u

/* CONFIG0 */
#define BH_DVM_CONFIG0_ENTRIES_SHIFT     0u
#define BH_DVM_CONFIG0_ENTRIES_MASK      0x000000FFu
#define BH_DVM_CONFIG0_NODES_SHIFT       8u
#define BH_DVM_CONFIG0_NODES_MASK        0x0000FF00u

/* NODE_ID */
#define BH_DVM_NODE_ID_NODE_ID_SHIFT     0u
#define BH_DVM_NODE_ID_NODE_ID_MASK      0x0000007Fu

/* CTRL */
#define BH_DVM_CTRL_EARLY_COMP_SHIFT     0u
#define BH_DVM_CTRL_EARLY_COMP_MASK      0x00000001u
#define BH_DVM_CTRL_TX_DEACT_SHIFT       4u
#define BH_DVM_CTRL_TX_DEACT_MASK        0x00000010u

/* AGING */
#define BH_DVM_AGING_THRESHOLD_SHIFT     0u
#define BH_DVM_AGING_THRESHOLD_MASK      0x0000FFFFu

/* STATUS */
#define BH_DVM_STATUS_BUSY_SHIFT         0u
#define BH_DVM_STATUS_BUSY_MASK          0x000000FFu
#define BH_DVM_STATUS_SYNC_OPEN_SHIFT    8u
#define BH_DVM_STATUS_SYNC_OPEN_MASK     0x00000100u
#define BH_DVM_STATUS_SYNC_BCAST_SHIFT   9u
#define BH_DVM_STATUS_SYNC_BCAST_MASK    0x00000200u
#define BH_DVM_STATUS_TX_RUN_SHIFT       12u
#define BH_DVM_STATUS_TX_RUN_MASK        0x00001000u
#define BH_DVM_STATUS_RX_RUN_SHIFT       13u
#define BH_DVM_STATUS_RX_RUN_MASK        0x00002000u

/* ERR_INFO */
#define BH_DVM_ERR_INFO_VALID_SHIFT      0u
#define BH_DVM_ERR_INFO_VALID_MASK       0x00000001u
#define BH_DVM_ERR_INFO_OVERFLOW_SHIFT   1u
#define BH_DVM_ERR_INFO_OVERFLOW_MASK    0x00000002u
#define BH_DVM_ERR_INFO_TYPE_SHIFT       4u
#define BH_DVM_ERR_INFO_TYPE_MASK        0x000000F0u
#define BH_DVM_ERR_INFO_SOURCE_SHIFT     8u
#define BH_DVM_ERR_INFO_SOURCE_MASK      0x00007F00u

/* ERR_ADDR_LO and ERR_ADDR_HI hold bits [31:0] and [51:32] */
#define BH_DVM_ERR_ADDR_LO_MASK          0xFFFFFFFFu
#define BH_DVM_ERR_ADDR_HI_MASK          0x000FFFFFu

/* ERR_CLEAR */
#define BH_DVM_ERR_CLEAR_CLEAR_SHIFT     0u
#define BH_DVM_ERR_CLEAR_CLEAR_MASK      0x00000001u

/* IRQ_ENABLE and IRQ_STATUS, bit t for error type t */
#define BH_DVM_IRQ_MASK                  0x0000FFFFu

/* ERR_COUNT */
#define BH_DVM_ERR_COUNT_COUNT_SHIFT     0u
#define BH_DVM_ERR_COUNT_COUNT_MASK      0x0000FFFFu

/* OP_COUNT, SYNC_COUNT and SYNC_BCAST wrap at 2^32 */
#define BH_DVM_COUNTER_MASK              0xFFFFFFFFu

/* =============================================================================
 * Error types
 * ============================================================================= */
#define BH_DVM_ERR_NONE                  0u
#define BH_DVM_ERR_BAD_REQUEST           1u
#define BH_DVM_ERR_NO_GRANT              3u
#define BH_DVM_ERR_STRAY_PCRD            4u
#define BH_DVM_ERR_UNKNOWN_DBID          5u
#define BH_DVM_ERR_REQ_DATA_CHECK        6u
#define BH_DVM_ERR_LINK_PROTOCOL         9u
#define BH_DVM_ERR_SNP_RESP_ERR          10u
#define BH_DVM_ERR_STRAY_SNP_RESP        11u

/* =============================================================================
 * DVM message, part 1
 * ============================================================================= */

/* ERR_ADDR of types 6 and 10 holds part 1 of the operation */
#define BH_DVM_P1_TYPE_SHIFT             0u
#define BH_DVM_P1_TYPE_MASK              0x7ull
#define BH_DVM_TYPE_TLBI                 0u
#define BH_DVM_TYPE_BPI                  1u
#define BH_DVM_TYPE_PICI                 2u
#define BH_DVM_TYPE_VICI                 3u
#define BH_DVM_TYPE_SYNC                 4u

#endif /* BH_DVM_REGS_H */
