/* =============================================================================
 * bh_hnf_regs.h : HN-F slice register map for software
 * ============================================================================= */

#ifndef BH_HNF_REGS_H
#define BH_HNF_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */
#define BH_HNF_REG_ID                  0x000u
#define BH_HNF_REG_VERSION             0x004u
#define BH_HNF_REG_CONFIG0             0x008u
#define BH_HNF_REG_CONFIG1             0x00Cu
#define BH_HNF_REG_NODE_ID             0x010u
#define BH_HNF_REG_CTRL                0x020u
#define BH_HNF_REG_AGING               0x024u
#define BH_HNF_REG_STATUS              0x028u
#define BH_HNF_REG_ERR_INFO            0x030u
#define BH_HNF_REG_ERR_ADDR_LO         0x034u
#define BH_HNF_REG_ERR_ADDR_HI         0x038u
#define BH_HNF_REG_ERR_CLEAR           0x03Cu
#define BH_HNF_REG_IRQ_ENABLE          0x040u
#define BH_HNF_REG_IRQ_STATUS          0x044u
#define BH_HNF_REG_ERR_COUNT           0x048u

/* =============================================================================
 * Reset values
 * ============================================================================= */
#define BH_HNF_ID_VALUE                0x42484E46u
#define BH_HNF_VERSION_VALUE           0x00010101u
#define BH_HNF_CTRL_RESET              0x00000007u
#define BH_HNF_AGING_RESET             0x00000100u
#define BH_HNF_STATUS_RESET            0x00000000u
#define BH_HNF_ERR_INFO_RESET          0x00000000u
#define BH_HNF_ERR_ADDR_LO_RESET       0x00000000u
#define BH_HNF_ERR_ADDR_HI_RESET       0x00000000u
#define BH_HNF_IRQ_ENABLE_RESET        0x00000000u
#define BH_HNF_IRQ_STATUS_RESET        0x00000000u
#define BH_HNF_ERR_COUNT_RESET         0x00000000u

/* CONFIG0 and CONFIG1 at the two built sizes */
#define BH_HNF_CONFIG0_FULL            0x20186040u
#define BH_HNF_CONFIG1_FULL            0x04101000u
#define BH_HNF_CONFIG0_REDUCED         0x20041008u
#define BH_HNF_CONFIG1_REDUCED         0x01100040u

/* =============================================================================
 * Fields
 * ============================================================================= */

/* VERSION: release 1.1.1 */
#define BH_HNF_VERSION_PATCH_SHIFT       0u
#define BH_HNF_VERSION_PATCH_MASK        0x000000FFu
#define BH_HNF_VERSION_MINOR_SHIFT       8u
#define BH_HNF_VERSION_MINOR_MASK        0x0000FF00u
#define BH_HNF_VERSION_MAJOR_SHIFT       16u
#define BH_HNF_VERSION_MAJOR_MASK        0xFFFF0000u

/* CONFIG0 */
#define BH_HNF_CONFIG0_NUM_RNF_SHIFT     0u
#define BH_HNF_CONFIG0_NUM_RNF_MASK      0x000000FFu
#define BH_HNF_CONFIG0_TRACKERS_SHIFT    8u
#define BH_HNF_CONFIG0_TRACKERS_MASK     0x0000FF00u
#define BH_HNF_CONFIG0_BI_ENTRIES_SHIFT  16u
#define BH_HNF_CONFIG0_BI_ENTRIES_MASK   0x00FF0000u
#define BH_HNF_CONFIG0_DATA_LINES_SHIFT  24u
#define BH_HNF_CONFIG0_DATA_LINES_MASK   0xFF000000u

/* CONFIG1 */
#define BH_HNF_CONFIG1_SF_SETS_SHIFT     0u
#define BH_HNF_CONFIG1_SF_SETS_MASK      0x0000FFFFu
#define BH_HNF_CONFIG1_SF_WAYS_SHIFT     16u
#define BH_HNF_CONFIG1_SF_WAYS_MASK      0x00FF0000u
#define BH_HNF_CONFIG1_SF_BANKS_SHIFT    24u
#define BH_HNF_CONFIG1_SF_BANKS_MASK     0xFF000000u

/* NODE_ID */
#define BH_HNF_NODE_ID_NODE_ID_SHIFT     0u
#define BH_HNF_NODE_ID_NODE_ID_MASK      0x0000007Fu
#define BH_HNF_NODE_ID_SNF_NODE_ID_SHIFT 8u
#define BH_HNF_NODE_ID_SNF_NODE_ID_MASK  0x00007F00u

/* CTRL */
#define BH_HNF_CTRL_DMT_EN_SHIFT         0u
#define BH_HNF_CTRL_DMT_EN_MASK          0x00000001u
#define BH_HNF_CTRL_DCT_EN_SHIFT         1u
#define BH_HNF_CTRL_DCT_EN_MASK          0x00000002u
#define BH_HNF_CTRL_RXRSP1_EN_SHIFT      2u
#define BH_HNF_CTRL_RXRSP1_EN_MASK       0x00000004u
#define BH_HNF_CTRL_REQ_TX_DEACT_SHIFT   4u
#define BH_HNF_CTRL_REQ_TX_DEACT_MASK    0x00000010u
#define BH_HNF_CTRL_MEM_TX_DEACT_SHIFT   5u
#define BH_HNF_CTRL_MEM_TX_DEACT_MASK    0x00000020u

/* AGING */
#define BH_HNF_AGING_THRESHOLD_SHIFT     0u
#define BH_HNF_AGING_THRESHOLD_MASK      0x0000FFFFu

/* STATUS */
#define BH_HNF_STATUS_SF_READY_SHIFT     0u
#define BH_HNF_STATUS_SF_READY_MASK      0x00000001u
#define BH_HNF_STATUS_REQ_TX_STATE_SHIFT 4u
#define BH_HNF_STATUS_REQ_TX_STATE_MASK  0x00000030u
#define BH_HNF_STATUS_REQ_RX_STATE_SHIFT 6u
#define BH_HNF_STATUS_REQ_RX_STATE_MASK  0x000000C0u
#define BH_HNF_STATUS_MEM_TX_STATE_SHIFT 8u
#define BH_HNF_STATUS_MEM_TX_STATE_MASK  0x00000300u
#define BH_HNF_STATUS_MEM_RX_STATE_SHIFT 10u
#define BH_HNF_STATUS_MEM_RX_STATE_MASK  0x00000C00u

/* Link states in STATUS */
#define BH_HNF_LINK_STOP                 0u
#define BH_HNF_LINK_ACTIVATE             1u
#define BH_HNF_LINK_RUN                  2u
#define BH_HNF_LINK_DEACTIVATE           3u

/* ERR_INFO */
#define BH_HNF_ERR_INFO_VALID_SHIFT      0u
#define BH_HNF_ERR_INFO_VALID_MASK       0x00000001u
#define BH_HNF_ERR_INFO_OVERFLOW_SHIFT   1u
#define BH_HNF_ERR_INFO_OVERFLOW_MASK    0x00000002u
#define BH_HNF_ERR_INFO_TYPE_SHIFT       4u
#define BH_HNF_ERR_INFO_TYPE_MASK        0x000000F0u
#define BH_HNF_ERR_INFO_SOURCE_SHIFT     8u
#define BH_HNF_ERR_INFO_SOURCE_MASK      0x00007F00u

/* ERR_ADDR_LO and ERR_ADDR_HI hold address bits [31:0] and [51:32] */
#define BH_HNF_ERR_ADDR_LO_MASK          0xFFFFFFFFu
#define BH_HNF_ERR_ADDR_HI_MASK          0x000FFFFFu

/* ERR_CLEAR */
#define BH_HNF_ERR_CLEAR_CLEAR_SHIFT     0u
#define BH_HNF_ERR_CLEAR_CLEAR_MASK      0x00000001u

/* IRQ_ENABLE and IRQ_STATUS, bit t for error type t */
#define BH_HNF_IRQ_MASK                  0x0000FFFFu

/* ERR_COUNT */
#define BH_HNF_ERR_COUNT_COUNT_SHIFT     0u
#define BH_HNF_ERR_COUNT_COUNT_MASK      0x0000FFFFu

/* =============================================================================
 * Error types
 * ============================================================================= */
#define BH_HNF_ERR_NONE                  0u
#define BH_HNF_ERR_BAD_REQUEST           1u
#define BH_HNF_ERR_NON_RNF_CACHING       2u
#define BH_HNF_ERR_NO_GRANT              3u
#define BH_HNF_ERR_STRAY_PCRD            4u
#define BH_HNF_ERR_UNKNOWN_DBID          5u
#define BH_HNF_ERR_REQ_DATA_CHECK        6u
#define BH_HNF_ERR_MEM_DATA_CHECK        7u
#define BH_HNF_ERR_MEM_WRITE             8u
#define BH_HNF_ERR_LINK_PROTOCOL         9u

#endif /* BH_HNF_REGS_H */
