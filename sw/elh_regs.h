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
#define ELH_ADAPT_LIMIT_OFFSET    0x0034u
#define ELH_PORT_CFG_OFFSET(p)    (0x0100u + 8u * (unsigned)(p))
#define ELH_PORT_FAR_OFFSET(p)    (0x0104u + 8u * (unsigned)(p))
#define ELH_COMMIT_OFFSET(p)      (0x0300u + 4u * (unsigned)(p))
#define ELH_PWR_IDLE_OFFSET       0x0800u
#define ELH_PWR_WINDOW_OFFSET     0x0804u
#define ELH_PWR_SHED_OFFSET       0x0808u
#define ELH_PWR_AWAKE_OFFSET      0x080Cu
#define ELH_PWR_CLOCK_OFFSET      0x0810u
#define ELH_IRQ_STATUS_OFFSET     0x0A00u
#define ELH_IRQ_ENABLE_OFFSET     0x0A04u
#define ELH_WD_CFG_OFFSET         0x0A08u
#define ELH_ECC_CAPTURE_OFFSET    0x0A10u
#define ELH_DBE_CAPTURE_OFFSET    0x0A14u
#define ELH_ROUTE_CAPT_OFFSET     0x0A18u
#define ELH_ROUTE_DEST_OFFSET     0x0A1Cu
#define ELH_WD_CAPTURE_OFFSET     0x0A20u
#define ELH_MARK_K_OFFSET(r)      (0x0C00u + 8u * (unsigned)(r))
#define ELH_MARK_SLOPE_OFFSET(r)  (0x0C04u + 8u * (unsigned)(r))

/* Error block registers, and the reserved rest of their block */
#define ELH_ERR_BASE              0x0A00u
#define ELH_ERR_RESERVED_BASE     0x0A24u
#define ELH_ERR_LAST              0x0BFFu

/* Marking sets, one per port role, and the reserved rest of their block */
#define ELH_MARK_BASE             0x0C00u
#define ELH_MARK_RESERVED_BASE    0x0C18u
#define ELH_MARK_LAST             0x0FFFu

/* Counter k of port p, read as the low word first, then the high word */
#define ELH_COUNTER_PORT_STRIDE   0x80u
#define ELH_COUNTER_OFFSET(p, k)  (0x1000u + 0x80u * (unsigned)(p) + 8u * (unsigned)(k))
#define ELH_COUNTER_HIGH_OFFSET(p, k) (ELH_COUNTER_OFFSET(p, k) + 4u)
#define ELH_COUNTER_LAST          0x2FFFu

/* Committed counts of the output ports */
#define ELH_COMMIT_BASE           0x0300u
#define ELH_COMMIT_LAST           0x03FFu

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
#define ELH_ADAPT_RESET           0x06020102u
#define ELH_COMMIT_RESET          0x00000000u
#define ELH_PWR_IDLE_RESET        0x00000FA0u
#define ELH_PWR_WINDOW_RESET      0x00000400u
#define ELH_PWR_SHED_RESET        0x0A000600u
#define ELH_PWR_AWAKE_RESET       0x00001808u
#define ELH_PWR_CLOCK_RESET       0x00000000u
#define ELH_IRQ_STATUS_RESET      0x00000000u
#define ELH_IRQ_ENABLE_RESET      0x00000000u
#define ELH_WD_CFG_RESET          0x00000CFFu
#define ELH_CAPTURE_RESET         0x00000000u
#define ELH_COUNTER_RESET         0x00000000u
#define ELH_MARK_K_RESET          0x00000000u
#define ELH_MARK_SLOPE_RESET      0x00000000u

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
 * ADAPT_LIMIT and COMMIT
 * ----------------------------------------------------------------------------
 */
#define ELH_ADAPT_LIMIT_FLITS_SHIFT      0u
#define ELH_ADAPT_LIMIT_FLITS_MASK       0x0000FFFFu

/* Reset limit, a quarter of the row buffers of one tile column */
#define ELH_ADAPT_LIMIT_RESET(ports, row_depth) \
  ((unsigned)(ports) * (unsigned)(row_depth) / 4u)
#define ELH_ADAPT_LIMIT_RESET_FULL       0x00000100u
#define ELH_ADAPT_LIMIT_RESET_MID        0x00000040u
#define ELH_ADAPT_LIMIT_RESET_FORMAL     0x0000000Au

#define ELH_COMMIT_COUNT_SHIFT           0u
#define ELH_COMMIT_COUNT_MASK            0x0000FFFFu
#define ELH_COMMIT_PEAK_SHIFT            16u
#define ELH_COMMIT_PEAK_MASK             0xFFFF0000u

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
 * PWR_CLOCK
 * ----------------------------------------------------------------------------
 */
#define ELH_PWR_CLOCK_FORCE_SHIFT        0u
#define ELH_PWR_CLOCK_FORCE_MASK         0x00000001u

/* ----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------
 */
#define ELH_IRQ_ECC_CORRECTED_SHIFT      0u
#define ELH_IRQ_ECC_CORRECTED_MASK       0x00000001u
#define ELH_IRQ_ECC_UNCORRECTED_SHIFT    1u
#define ELH_IRQ_ECC_UNCORRECTED_MASK     0x00000002u
#define ELH_IRQ_ROUTE_DROP_SHIFT         2u
#define ELH_IRQ_ROUTE_DROP_MASK          0x00000004u
#define ELH_IRQ_INGRESS_DROP_SHIFT       3u
#define ELH_IRQ_INGRESS_DROP_MASK        0x00000008u
#define ELH_IRQ_WATCHDOG_SHIFT           4u
#define ELH_IRQ_WATCHDOG_MASK            0x00000010u
#define ELH_IRQ_CAUSES_MASK              0x0000001Fu

/* ----------------------------------------------------------------------------
 * WD_CFG
 * ----------------------------------------------------------------------------
 */
#define ELH_WD_CFG_LIMIT_SHIFT           0u
#define ELH_WD_CFG_LIMIT_MASK            0x000000FFu
#define ELH_WD_CFG_SHIFT_SHIFT           8u
#define ELH_WD_CFG_SHIFT_MASK            0x00001F00u

/* ----------------------------------------------------------------------------
 * ECC_CAPTURE and DBE_CAPTURE
 * ----------------------------------------------------------------------------
 */
#define ELH_ECC_CAPTURE_VALID_SHIFT      0u
#define ELH_ECC_CAPTURE_VALID_MASK       0x00000001u
#define ELH_ECC_CAPTURE_PORT_SHIFT       8u
#define ELH_ECC_CAPTURE_PORT_MASK        0x00003F00u
#define ELH_ECC_CAPTURE_BANK_SHIFT       16u
#define ELH_ECC_CAPTURE_BANK_MASK        0x00030000u
#define ELH_ECC_CAPTURE_ADDR_SHIFT       24u
#define ELH_ECC_CAPTURE_ADDR_MASK        0x7F000000u

/* ----------------------------------------------------------------------------
 * ROUTE_CAPT and ROUTE_DEST
 * ----------------------------------------------------------------------------
 */
#define ELH_ROUTE_CAPT_VALID_SHIFT       0u
#define ELH_ROUTE_CAPT_VALID_MASK        0x00000001u
#define ELH_ROUTE_CAPT_LEVEL_SHIFT       1u
#define ELH_ROUTE_CAPT_LEVEL_MASK        0x00000002u
#define ELH_ROUTE_CAPT_PORT_SHIFT        8u
#define ELH_ROUTE_CAPT_PORT_MASK         0x00003F00u

#define ELH_ROUTE_DEST_ENDPOINT_SHIFT    0u
#define ELH_ROUTE_DEST_ENDPOINT_MASK     0x0000000Fu
#define ELH_ROUTE_DEST_ROUTER_SHIFT      4u
#define ELH_ROUTE_DEST_ROUTER_MASK       0x000001F0u
#define ELH_ROUTE_DEST_GROUP_SHIFT       9u
#define ELH_ROUTE_DEST_GROUP_MASK        0x0007FE00u

/* ----------------------------------------------------------------------------
 * WD_CAPTURE
 * ----------------------------------------------------------------------------
 */
#define ELH_WD_CAPTURE_VALID_SHIFT       0u
#define ELH_WD_CAPTURE_VALID_MASK        0x00000001u
#define ELH_WD_CAPTURE_QUEUE_SHIFT       1u
#define ELH_WD_CAPTURE_QUEUE_MASK        0x00000002u
#define ELH_WD_CAPTURE_PORT_SHIFT        8u
#define ELH_WD_CAPTURE_PORT_MASK         0x00003F00u
#define ELH_WD_CAPTURE_VC_SHIFT          16u
#define ELH_WD_CAPTURE_VC_MASK           0x00070000u
#define ELH_WD_CAPTURE_COLUMN_SHIFT      24u
#define ELH_WD_CAPTURE_COLUMN_MASK       0x07000000u

/* ----------------------------------------------------------------------------
 * MARK_K and MARK_SLOPE
 * ----------------------------------------------------------------------------
 */
#define ELH_MARK_K_KMIN_SHIFT            0u
#define ELH_MARK_K_KMIN_MASK             0x000000FFu
#define ELH_MARK_K_KMAX_SHIFT            8u
#define ELH_MARK_K_KMAX_MASK             0x0000FF00u
#define ELH_MARK_K_ENABLE_SHIFT          31u
#define ELH_MARK_K_ENABLE_MASK           0x80000000u

#define ELH_MARK_SLOPE_SLOPE_SHIFT       0u
#define ELH_MARK_SLOPE_SLOPE_MASK        0x0000FFFFu

/* Set r serves the ports of role r + 1 */
#define ELH_MARK_ENDPOINT                0u
#define ELH_MARK_LOCAL                   1u
#define ELH_MARK_GLOBAL                  2u
#define ELH_NUM_MARK_SETS                3u

/* ----------------------------------------------------------------------------
 * Counter index k
 * ----------------------------------------------------------------------------
 */
#define ELH_COUNTER_PACKETS_IN           0u
#define ELH_COUNTER_FLITS_IN             1u
#define ELH_COUNTER_PACKETS_OUT          2u
#define ELH_COUNTER_FLITS_OUT            3u
#define ELH_COUNTER_DROP_MALFORMED       4u
#define ELH_COUNTER_DROP_HEADLESS        5u
#define ELH_COUNTER_DROP_OVERLONG        6u
#define ELH_COUNTER_DROP_NO_CREDIT       7u
#define ELH_COUNTER_ROUTE_MISS           8u
#define ELH_COUNTER_LEVEL_ERROR          9u
#define ELH_COUNTER_ECC_CORRECTED        10u
#define ELH_COUNTER_ECC_UNCORRECTED      11u
#define ELH_COUNTER_NONMIN               12u
#define ELH_COUNTER_SLEEP_ENTRIES        13u
#define ELH_COUNTER_CYCLES_ASLEEP        14u
#define ELH_COUNTER_MARKED               15u
#define ELH_NUM_COUNTERS                 16u

#endif /* ELH_REGS_H */
