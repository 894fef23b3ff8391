/* ============================================================================
 * elh_regs_dpi.c : register map of the C header for the testbench
 * ============================================================================
 */

#include "../../sw/elh_regs.h"

/* Identifiers follow reg_id_e and fld_id_e in elh_tb_pkg.sv */

#ifdef __cplusplus
extern "C" {
#endif

int elh_regs_offset(int id)
{
  switch (id) {
    case 0:  return (int)ELH_ID_OFFSET;
    case 1:  return (int)ELH_CONFIG_OFFSET;
    case 2:  return (int)ELH_BUILD_OFFSET;
    case 3:  return (int)ELH_OWN_OFFSET;
    case 4:  return (int)ELH_STATUS_OFFSET;
    case 5:  return (int)ELH_SWAP_OFFSET;
    case 6:  return (int)ELH_TBL_INDEX_OFFSET;
    case 7:  return (int)ELH_TBL_DATA_OFFSET;
    case 8:  return (int)ELH_PORT_CFG_OFFSET(0);
    case 9:  return (int)ELH_PORT_FAR_OFFSET(0);
    case 10: return (int)(ELH_PORT_CFG_OFFSET(1) - ELH_PORT_CFG_OFFSET(0));
    case 11: return (int)ELH_ERR_BASE;
    case 12: return (int)ELH_COUNTER_OFFSET(0, 0);
    case 13: return (int)ELH_ADAPT_OFFSET;
    case 14: return (int)ELH_PWR_IDLE_OFFSET;
    case 15: return (int)ELH_PWR_WINDOW_OFFSET;
    case 16: return (int)ELH_PWR_SHED_OFFSET;
    case 17: return (int)ELH_PWR_AWAKE_OFFSET;
    case 18: return (int)ELH_PWR_CLOCK_OFFSET;
    case 19: return (int)ELH_ADAPT_LIMIT_OFFSET;
    case 20: return (int)ELH_COMMIT_OFFSET(0);
    case 21: return (int)(ELH_COMMIT_OFFSET(1) - ELH_COMMIT_OFFSET(0));
    default: return -1;
  }
}

int elh_regs_field(int id)
{
  switch (id) {
    case 0:  return (int)ELH_OWN_GROUP_SHIFT;
    case 1:  return (int)ELH_OWN_ROUTER_SHIFT;
    case 2:  return (int)ELH_STATUS_SWEEP_BUSY_SHIFT;
    case 3:  return (int)ELH_STATUS_COPY_BUSY_SHIFT;
    case 4:  return (int)ELH_STATUS_ACTIVE_COPY_SHIFT;
    case 5:  return (int)ELH_TBL_INDEX_INDEX_SHIFT;
    case 6:  return (int)ELH_TBL_INDEX_TABLE_SHIFT;
    case 7:  return (int)ELH_TBL_INDEX_ACTIVE_SHIFT;
    case 8:  return (int)ELH_TBL_INDEX_PORT_SHIFT;
    case 9:  return (int)ELH_TBL_DATA_VALID_SHIFT;
    case 10: return (int)ELH_TBL_DATA_PORT_SHIFT;
    case 11: return (int)ELH_PORT_CFG_ROLE_SHIFT;
    case 12: return (int)ELH_PORT_CFG_ALLOWANCE_SHIFT;
    case 13: return (int)ELH_PORT_FAR_GROUP_SHIFT;
    case 14: return (int)ELH_CONFIG_NUM_PORTS_SHIFT;
    case 15: return (int)ELH_CONFIG_TILES_SHIFT;
    case 16: return (int)ELH_CONFIG_NUM_GROUPS_SHIFT;
    case 17: return (int)ELH_BUILD_NONMIN_SHIFT;
    case 18: return (int)ELH_BUILD_SLEEP_SHIFT;
    case 19: return (int)ELH_BUILD_COUNTERS_SHIFT;
    case 20: return (int)ELH_ADAPT_HINT_WEIGHT_SHIFT;
    case 21: return (int)ELH_ADAPT_DIVERT_SHIFT;
    case 22: return (int)ELH_ADAPT_RETURN_SHIFT;
    case 23: return (int)ELH_ADAPT_WAKE_COST_SHIFT;
    case 24: return (int)ELH_PWR_IDLE_TIME_SHIFT;
    case 25: return (int)ELH_PWR_WINDOW_CYCLES_SHIFT;
    case 26: return (int)ELH_PWR_SHED_BELOW_SHIFT;
    case 27: return (int)ELH_PWR_SHED_RESTORE_SHIFT;
    case 28: return (int)ELH_PWR_AWAKE_GLOBAL_MIN_SHIFT;
    case 29: return (int)ELH_PWR_AWAKE_BANK_MARGIN_SHIFT;
    case 30: return (int)ELH_PWR_CLOCK_FORCE_SHIFT;
    case 31: return (int)ELH_ADAPT_LIMIT_FLITS_SHIFT;
    case 32: return (int)ELH_COMMIT_COUNT_SHIFT;
    case 33: return (int)ELH_COMMIT_PEAK_SHIFT;
    default: return -1;
  }
}

int elh_regs_mask(int id)
{
  switch (id) {
    case 0:  return (int)ELH_OWN_GROUP_MASK;
    case 1:  return (int)ELH_OWN_ROUTER_MASK;
    case 2:  return (int)ELH_STATUS_SWEEP_BUSY_MASK;
    case 3:  return (int)ELH_STATUS_COPY_BUSY_MASK;
    case 4:  return (int)ELH_STATUS_ACTIVE_COPY_MASK;
    case 5:  return (int)ELH_TBL_INDEX_INDEX_MASK;
    case 6:  return (int)ELH_TBL_INDEX_TABLE_MASK;
    case 7:  return (int)ELH_TBL_INDEX_ACTIVE_MASK;
    case 8:  return (int)ELH_TBL_INDEX_PORT_MASK;
    case 9:  return (int)ELH_TBL_DATA_VALID_MASK;
    case 10: return (int)ELH_TBL_DATA_PORT_MASK;
    case 11: return (int)ELH_PORT_CFG_ROLE_MASK;
    case 12: return (int)ELH_PORT_CFG_ALLOWANCE_MASK;
    case 13: return (int)ELH_PORT_FAR_GROUP_MASK;
    case 14: return (int)ELH_CONFIG_NUM_PORTS_MASK;
    case 15: return (int)ELH_CONFIG_TILES_MASK;
    case 16: return (int)ELH_CONFIG_NUM_GROUPS_MASK;
    case 17: return (int)ELH_BUILD_NONMIN_MASK;
    case 18: return (int)ELH_BUILD_SLEEP_MASK;
    case 19: return (int)ELH_BUILD_COUNTERS_MASK;
    case 20: return (int)ELH_ADAPT_HINT_WEIGHT_MASK;
    case 21: return (int)ELH_ADAPT_DIVERT_MASK;
    case 22: return (int)ELH_ADAPT_RETURN_MASK;
    case 23: return (int)ELH_ADAPT_WAKE_COST_MASK;
    case 24: return (int)ELH_PWR_IDLE_TIME_MASK;
    case 25: return (int)ELH_PWR_WINDOW_CYCLES_MASK;
    case 26: return (int)ELH_PWR_SHED_BELOW_MASK;
    case 27: return (int)ELH_PWR_SHED_RESTORE_MASK;
    case 28: return (int)ELH_PWR_AWAKE_GLOBAL_MIN_MASK;
    case 29: return (int)ELH_PWR_AWAKE_BANK_MARGIN_MASK;
    case 30: return (int)ELH_PWR_CLOCK_FORCE_MASK;
    case 31: return (int)ELH_ADAPT_LIMIT_FLITS_MASK;
    case 32: return (int)ELH_COMMIT_COUNT_MASK;
    case 33: return (int)ELH_COMMIT_PEAK_MASK;
    default: return 0;
  }
}

/* ID value and the masks are compared as well */
int elh_regs_id_value(void)
{
  return (int)ELH_ID_VALUE;
}

int elh_regs_reset(int id)
{
  switch (id) {
    case 13: return (int)ELH_ADAPT_RESET;
    case 14: return (int)ELH_PWR_IDLE_RESET;
    case 15: return (int)ELH_PWR_WINDOW_RESET;
    case 16: return (int)ELH_PWR_SHED_RESET;
    case 17: return (int)ELH_PWR_AWAKE_RESET;
    case 18: return (int)ELH_PWR_CLOCK_RESET;
    default: return 0;
  }
}

/* Commit limit reset, which depends on the preset */
int elh_regs_limit_reset(int ports, int row_depth)
{
  return (int)ELH_ADAPT_LIMIT_RESET(ports, row_depth);
}

#ifdef __cplusplus
}
#endif
