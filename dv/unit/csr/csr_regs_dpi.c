/* ============================================================================
 * csr_regs_dpi.c : register header values for the register file testbench
 * ============================================================================
 */

#include "../../../sw/elh_regs.h"

/* Identifiers follow setting_reg_e and setting_fld_e in tb_csr.sv */

#ifdef __cplusplus
extern "C" {
#endif

int regs_header_offset(int id)
{
  switch (id) {
    case 0:  return (int)ELH_ADAPT_OFFSET;
    case 1:  return (int)ELH_PWR_IDLE_OFFSET;
    case 2:  return (int)ELH_PWR_WINDOW_OFFSET;
    case 3:  return (int)ELH_PWR_SHED_OFFSET;
    case 4:  return (int)ELH_PWR_AWAKE_OFFSET;
    case 5:  return (int)ELH_ERR_BASE;
    case 6:  return (int)ELH_ERR_LAST;
    case 7:  return (int)ELH_COUNTER_OFFSET(0, 0);
    default: return -1;
  }
}

int regs_header_reset(int id)
{
  switch (id) {
    case 0:  return (int)ELH_ADAPT_RESET;
    case 1:  return (int)ELH_PWR_IDLE_RESET;
    case 2:  return (int)ELH_PWR_WINDOW_RESET;
    case 3:  return (int)ELH_PWR_SHED_RESET;
    case 4:  return (int)ELH_PWR_AWAKE_RESET;
    default: return 0;
  }
}

int regs_header_shift(int id)
{
  switch (id) {
    case 0:  return (int)ELH_ADAPT_HINT_WEIGHT_SHIFT;
    case 1:  return (int)ELH_ADAPT_DIVERT_SHIFT;
    case 2:  return (int)ELH_ADAPT_RETURN_SHIFT;
    case 3:  return (int)ELH_ADAPT_WAKE_COST_SHIFT;
    case 4:  return (int)ELH_PWR_IDLE_TIME_SHIFT;
    case 5:  return (int)ELH_PWR_WINDOW_CYCLES_SHIFT;
    case 6:  return (int)ELH_PWR_SHED_BELOW_SHIFT;
    case 7:  return (int)ELH_PWR_SHED_RESTORE_SHIFT;
    case 8:  return (int)ELH_PWR_AWAKE_GLOBAL_MIN_SHIFT;
    case 9:  return (int)ELH_PWR_AWAKE_BANK_MARGIN_SHIFT;
    default: return -1;
  }
}

int regs_header_mask(int id)
{
  switch (id) {
    case 0:  return (int)ELH_ADAPT_HINT_WEIGHT_MASK;
    case 1:  return (int)ELH_ADAPT_DIVERT_MASK;
    case 2:  return (int)ELH_ADAPT_RETURN_MASK;
    case 3:  return (int)ELH_ADAPT_WAKE_COST_MASK;
    case 4:  return (int)ELH_PWR_IDLE_TIME_MASK;
    case 5:  return (int)ELH_PWR_WINDOW_CYCLES_MASK;
    case 6:  return (int)ELH_PWR_SHED_BELOW_MASK;
    case 7:  return (int)ELH_PWR_SHED_RESTORE_MASK;
    case 8:  return (int)ELH_PWR_AWAKE_GLOBAL_MIN_MASK;
    case 9:  return (int)ELH_PWR_AWAKE_BANK_MARGIN_MASK;
    default: return 0;
  }
}

#ifdef __cplusplus
}
#endif
