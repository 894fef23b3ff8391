/* ============================================================================
 * elh_regs.h : Elpasolite-HRR register map
 * ============================================================================
 */

#ifndef ELH_REGS_H
#define ELH_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets
 * ----------------------------------------------------------------------------
 */
#define ELH_ID_OFFSET             0x0000u
#define ELH_CONFIG_OFFSET         0x0004u
#define ELH_BUILD_OFFSET          0x0008u
#define ELH_OWN_OFFSET            0x0010u
#define ELH_STATUS_OFFSET         0x0014u
#define ELH_SWAP_OFFSET           0x0018u
#define ELH_TBL_INDEX_OFFSET      0x0020u
#define ELH_TBL_DATA_OFFSET       0x0024u
#define ELH_ADAPT_OFFSET          0x0030u
#define ELH_PORT_CFG_OFFSET(p)    (0x0100u + 8u * (unsigned)(p))
#define ELH_PORT_FAR_OFFSET(p)    (0x0104u + 8u * (unsigned)(p))
#define ELH_PWR_IDLE_OFFSET       0x0800u
#define ELH_PWR_WINDOW_OFFSET     0x0804u
#define ELH_PWR_SHED_OFFSET       0x0808u
#define ELH_PWR_AWAKE_OFFSET      0x080Cu

/* Reserved in this release, every access answers with PSLVERR */
#define ELH_ERR_BASE              0x0A00u
#define ELH_ERR_LAST              0x0FFFu
#define ELH_COUNTER_OFFSET(p, k)  (0x1000u + 0x20u * (unsigned)(p) + 4u * (unsigned)(k))

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define ELH_ID_VALUE              0x454C4801u
#define ELH_OWN_RESET             0x00000000u
#define ELH_STATUS_RESET          0x00000000u
#define ELH_TBL_INDEX_RESET       0x00000000u
#define ELH_PORT_CFG_RESET        0x00000000u
#define ELH_PORT_FAR_RESET        0x00000000u
#define ELH_ADAPT_RESET           0x18010101u
#define ELH_PWR_IDLE_RESET        0x00000FA0u
#define ELH_PWR_WINDOW_RESET      0x00000400u
#define ELH_PWR_SHED_RESET        0x0A000600u
#define ELH_PWR_AWAKE_RESET       0x00001808u

/* ----------------------------------------------------------------------------
 * CONFIG
 * ----------------------------------------------------------------------------
 */
#define ELH_CONFIG_NUM_PORTS_SHIFT       0u
#define ELH_CONFIG_NUM_PORTS_MASK        0x0000007Fu
#define ELH_CONFIG_TILES_SHIFT           8u
#define ELH_CONFIG_TILES_MASK            0x00000F00u
#define ELH_CONFIG_NUM_GROUPS_SHIFT      16u
#define ELH_CONFIG_NUM_GROUPS_MASK       0xFFFF0000u

/* ----------------------------------------------------------------------------
 * BUILD
 * ----------------------------------------------------------------------------
 */
#define ELH_BUILD_NONMIN_SHIFT           0u
#define ELH_BUILD_NONMIN_MASK            0x00000001u
#define ELH_BUILD_SLEEP_SHIFT            1u
#define ELH_BUILD_SLEEP_MASK             0x00000002u
#define ELH_BUILD_COUNTERS_SHIFT         2u
#define ELH_BUILD_COUNTERS_MASK          0x00000004u

/* ----------------------------------------------------------------------------
 * OWN
 * ----------------------------------------------------------------------------
 */
#define ELH_OWN_GROUP_SHIFT              0u
#define ELH_OWN_GROUP_MASK               0x000003FFu
#define ELH_OWN_ROUTER_SHIFT             16u
#define ELH_OWN_ROUTER_MASK              0x001F0000u

/* ----------------------------------------------------------------------------
 * STATUS
 * ----------------------------------------------------------------------------
 */
#define ELH_STATUS_SWEEP_BUSY_SHIFT      0u
#define ELH_STATUS_SWEEP_BUSY_MASK       0x00000001u
#define ELH_STATUS_COPY_BUSY_SHIFT       1u
#define ELH_STATUS_COPY_BUSY_MASK        0x00000002u
#define ELH_STATUS_ACTIVE_COPY_SHIFT     2u
#define ELH_STATUS_ACTIVE_COPY_MASK      0x00000004u

/* ----------------------------------------------------------------------------
 * SWAP
 * ----------------------------------------------------------------------------
 */
#define ELH_SWAP_GO_SHIFT                0u
#define ELH_SWAP_GO_MASK                 0x00000001u

/* ----------------------------------------------------------------------------
 * TBL_INDEX
 * ----------------------------------------------------------------------------
 */
#define ELH_TBL_INDEX_INDEX_SHIFT        0u
#define ELH_TBL_INDEX_INDEX_MASK         0x000003FFu
#define ELH_TBL_INDEX_TABLE_SHIFT        12u
#define ELH_TBL_INDEX_TABLE_MASK         0x00003000u
#define ELH_TBL_INDEX_ACTIVE_SHIFT       16u
#define ELH_TBL_INDEX_ACTIVE_MASK        0x00010000u
#define ELH_TBL_INDEX_PORT_SHIFT         24u
#define ELH_TBL_INDEX_PORT_MASK          0x3F000000u

#define ELH_TABLE_GROUP                  0u
#define ELH_TABLE_ROUTER                 1u
#define ELH_TABLE_ENDPOINT               2u

/* ----------------------------------------------------------------------------
 * TBL_DATA
 * ----------------------------------------------------------------------------
 */
#define ELH_TBL_DATA_PORT_SHIFT          0u
#define ELH_TBL_DATA_PORT_MASK           0x0000003Fu
#define ELH_TBL_DATA_VALID_SHIFT         7u
#define ELH_TBL_DATA_VALID_MASK          0x00000080u

/* ----------------------------------------------------------------------------
 * ADAPT
 * ----------------------------------------------------------------------------
 */
#define ELH_ADAPT_HINT_WEIGHT_SHIFT      0u
#define ELH_ADAPT_HINT_WEIGHT_MASK       0x0000000Fu
#define ELH_ADAPT_DIVERT_SHIFT           8u
#define ELH_ADAPT_DIVERT_MASK            0x0000FF00u
#define ELH_ADAPT_RETURN_SHIFT           16u
#define ELH_ADAPT_RETURN_MASK            0x00FF0000u
#define ELH_ADAPT_WAKE_COST_SHIFT        24u
#define ELH_ADAPT_WAKE_COST_MASK         0xFF000000u

/* ----------------------------------------------------------------------------
 * PORT_CFG and PORT_FAR
 * ----------------------------------------------------------------------------
 */
#define ELH_PORT_CFG_ROLE_SHIFT          0u
#define ELH_PORT_CFG_ROLE_MASK           0x00000003u
#define ELH_PORT_CFG_ALLOWANCE_SHIFT     16u
#define ELH_PORT_CFG_ALLOWANCE_MASK      0x01FF0000u

#define ELH_ROLE_UNUSED                  0u
#define ELH_ROLE_ENDPOINT                1u
#define ELH_ROLE_LOCAL                   2u
#define ELH_ROLE_GLOBAL                  3u

#define ELH_PORT_FAR_GROUP_SHIFT         0u
#define ELH_PORT_FAR_GROUP_MASK          0x000003FFu

/* ----------------------------------------------------------------------------
 * PWR_IDLE, PWR_WINDOW, PWR_SHED and PWR_AWAKE
 * ----------------------------------------------------------------------------
 */
#define ELH_PWR_IDLE_TIME_SHIFT          0u
#define ELH_PWR_IDLE_TIME_MASK           0x0000FFFFu

#define ELH_PWR_WINDOW_CYCLES_SHIFT      0u
#define ELH_PWR_WINDOW_CYCLES_MASK       0x0000FFFFu

#define ELH_PWR_SHED_BELOW_SHIFT         0u
#define ELH_PWR_SHED_BELOW_MASK          0x0000FFFFu
#define ELH_PWR_SHED_RESTORE_SHIFT       16u
#define ELH_PWR_SHED_RESTORE_MASK        0xFFFF0000u

#define ELH_PWR_AWAKE_GLOBAL_MIN_SHIFT   0u
#define ELH_PWR_AWAKE_GLOBAL_MIN_MASK    0x0000003Fu
#define ELH_PWR_AWAKE_BANK_MARGIN_SHIFT  8u
#define ELH_PWR_AWAKE_BANK_MARGIN_MASK   0x0000FF00u

/* ----------------------------------------------------------------------------
 * COUNTER index k
 * ----------------------------------------------------------------------------
 */
#define ELH_COUNTER_PACKETS_IN           0u
#define ELH_COUNTER_FLITS_IN             1u
#define ELH_COUNTER_PACKETS_OUT          2u
#define ELH_COUNTER_FLITS_OUT            3u
#define ELH_COUNTER_DROPS                4u
#define ELH_COUNTER_ECC_CORRECTED        5u
#define ELH_COUNTER_ECC_UNCORRECTED      6u
#define ELH_COUNTER_SLEEP_ENTRIES        7u

#endif /* ELH_REGS_H */
