/* ============================================================================
 * csr_regs_dpi.c : register header values for the register file testbench
 * ============================================================================
 */

#include "../../../sw/elh_regs.h"

/* A name missing from the header reads as -1, so that the header checks
 * fail on it and the other tests still build. */
#ifndef ELH_ADAPT_LIMIT_OFFSET
#define ELH_ADAPT_LIMIT_OFFSET -1
#endif
#ifndef ELH_ADAPT_LIMIT_FLITS_SHIFT
#define ELH_ADAPT_LIMIT_FLITS_SHIFT -1
#endif
#ifndef ELH_ADAPT_LIMIT_FLITS_MASK
#define ELH_ADAPT_LIMIT_FLITS_MASK 0
#endif
#ifndef ELH_ADAPT_LIMIT_RESET
#define ELH_ADAPT_LIMIT_RESET(ports, row_depth) (-1)
#endif
#ifndef ELH_COMMIT_OFFSET
#define ELH_COMMIT_OFFSET(p) (-1)
#endif
#ifndef ELH_COMMIT_COUNT_SHIFT
#define ELH_COMMIT_COUNT_SHIFT -1
#endif
#ifndef ELH_COMMIT_COUNT_MASK
#define ELH_COMMIT_COUNT_MASK 0
#endif
#ifndef ELH_COMMIT_PEAK_SHIFT
#define ELH_COMMIT_PEAK_SHIFT -1
#endif
#ifndef ELH_COMMIT_PEAK_MASK
#define ELH_COMMIT_PEAK_MASK 0
#endif

/* Identifiers follow setting_reg_e and setting_fld_e in tb_csr.sv */

#ifdef __cplusplus
extern "C" {
#endif

int regs_header_offset(int id)
{
  switch (id) {
    case 0:  return (int)ELH_ADAPT_OFFSET;
    case 1:  return (int)ELH_ADAPT_LIMIT_OFFSET;
    case 2:  return (int)ELH_PWR_IDLE_OFFSET;
    case 3:  return (int)ELH_PWR_WINDOW_OFFSET;
    case 4:  return (int)ELH_PWR_SHED_OFFSET;
    case 5:  return (int)ELH_PWR_AWAKE_OFFSET;
    case 6:  return (int)ELH_PWR_CLOCK_OFFSET;
    case 7:  return (int)ELH_ERR_RESERVED_BASE;
    case 8:  return (int)ELH_ERR_LAST;
    case 9:  return (int)ELH_COUNTER_OFFSET(0, 0);
    default: return -1;
  }
}

int regs_header_reset(int id)
{
  switch (id) {
    case 0:  return (int)ELH_ADAPT_RESET;
    case 2:  return (int)ELH_PWR_IDLE_RESET;
    case 3:  return (int)ELH_PWR_WINDOW_RESET;
    case 4:  return (int)ELH_PWR_SHED_RESET;
    case 5:  return (int)ELH_PWR_AWAKE_RESET;
    case 6:  return (int)ELH_PWR_CLOCK_RESET;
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
    case 4:  return (int)ELH_ADAPT_LIMIT_FLITS_SHIFT;
    case 5:  return (int)ELH_PWR_IDLE_TIME_SHIFT;
    case 6:  return (int)ELH_PWR_WINDOW_CYCLES_SHIFT;
    case 7:  return (int)ELH_PWR_SHED_BELOW_SHIFT;
    case 8:  return (int)ELH_PWR_SHED_RESTORE_SHIFT;
    case 9:  return (int)ELH_PWR_AWAKE_GLOBAL_MIN_SHIFT;
    case 10: return (int)ELH_PWR_AWAKE_BANK_MARGIN_SHIFT;
    case 11: return (int)ELH_PWR_CLOCK_FORCE_SHIFT;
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
    case 4:  return (int)ELH_ADAPT_LIMIT_FLITS_MASK;
    case 5:  return (int)ELH_PWR_IDLE_TIME_MASK;
    case 6:  return (int)ELH_PWR_WINDOW_CYCLES_MASK;
    case 7:  return (int)ELH_PWR_SHED_BELOW_MASK;
    case 8:  return (int)ELH_PWR_SHED_RESTORE_MASK;
    case 9:  return (int)ELH_PWR_AWAKE_GLOBAL_MIN_MASK;
    case 10: return (int)ELH_PWR_AWAKE_BANK_MARGIN_MASK;
    case 11: return (int)ELH_PWR_CLOCK_FORCE_MASK;
    default: return 0;
  }
}

/* Identifiers follow err_reg_e and err_fld_e in tb_csr.sv */

int regs_err_offset(int id)
{
  switch (id) {
    case 0:  return (int)ELH_IRQ_STATUS_OFFSET;
    case 1:  return (int)ELH_IRQ_ENABLE_OFFSET;
    case 2:  return (int)ELH_WD_CFG_OFFSET;
    case 3:  return (int)ELH_ECC_CAPTURE_OFFSET;
    case 4:  return (int)ELH_DBE_CAPTURE_OFFSET;
    case 5:  return (int)ELH_ROUTE_CAPT_OFFSET;
    case 6:  return (int)ELH_ROUTE_DEST_OFFSET;
    case 7:  return (int)ELH_WD_CAPTURE_OFFSET;
    default: return -1;
  }
}

int regs_err_reset(int id)
{
  switch (id) {
    case 0:  return (int)ELH_IRQ_STATUS_RESET;
    case 1:  return (int)ELH_IRQ_ENABLE_RESET;
    case 2:  return (int)ELH_WD_CFG_RESET;
    case 3:
    case 4:
    case 5:
    case 6:
    case 7:  return (int)ELH_CAPTURE_RESET;
    default: return -1;
  }
}

int regs_err_shift(int id)
{
  switch (id) {
    case 0:  return (int)ELH_IRQ_ECC_CORRECTED_SHIFT;
    case 1:  return (int)ELH_IRQ_ECC_UNCORRECTED_SHIFT;
    case 2:  return (int)ELH_IRQ_ROUTE_DROP_SHIFT;
    case 3:  return (int)ELH_IRQ_INGRESS_DROP_SHIFT;
    case 4:  return (int)ELH_IRQ_WATCHDOG_SHIFT;
    case 5:  return (int)ELH_WD_CFG_LIMIT_SHIFT;
    case 6:  return (int)ELH_WD_CFG_SHIFT_SHIFT;
    case 7:  return (int)ELH_ECC_CAPTURE_VALID_SHIFT;
    case 8:  return (int)ELH_ECC_CAPTURE_PORT_SHIFT;
    case 9:  return (int)ELH_ECC_CAPTURE_BANK_SHIFT;
    case 10: return (int)ELH_ECC_CAPTURE_ADDR_SHIFT;
    case 11: return (int)ELH_ROUTE_CAPT_VALID_SHIFT;
    case 12: return (int)ELH_ROUTE_CAPT_LEVEL_SHIFT;
    case 13: return (int)ELH_ROUTE_CAPT_PORT_SHIFT;
    case 14: return (int)ELH_ROUTE_DEST_ENDPOINT_SHIFT;
    case 15: return (int)ELH_ROUTE_DEST_ROUTER_SHIFT;
    case 16: return (int)ELH_ROUTE_DEST_GROUP_SHIFT;
    case 17: return (int)ELH_WD_CAPTURE_VALID_SHIFT;
    case 18: return (int)ELH_WD_CAPTURE_PORT_SHIFT;
    case 19: return (int)ELH_WD_CAPTURE_VC_SHIFT;
    case 20: return (int)ELH_WD_CAPTURE_QUEUE_SHIFT;
    case 21: return (int)ELH_WD_CAPTURE_COLUMN_SHIFT;
    default: return -1;
  }
}

int regs_err_mask(int id)
{
  switch (id) {
    case 0:  return (int)ELH_IRQ_ECC_CORRECTED_MASK;
    case 1:  return (int)ELH_IRQ_ECC_UNCORRECTED_MASK;
    case 2:  return (int)ELH_IRQ_ROUTE_DROP_MASK;
    case 3:  return (int)ELH_IRQ_INGRESS_DROP_MASK;
    case 4:  return (int)ELH_IRQ_WATCHDOG_MASK;
    case 5:  return (int)ELH_WD_CFG_LIMIT_MASK;
    case 6:  return (int)ELH_WD_CFG_SHIFT_MASK;
    case 7:  return (int)ELH_ECC_CAPTURE_VALID_MASK;
    case 8:  return (int)ELH_ECC_CAPTURE_PORT_MASK;
    case 9:  return (int)ELH_ECC_CAPTURE_BANK_MASK;
    case 10: return (int)ELH_ECC_CAPTURE_ADDR_MASK;
    case 11: return (int)ELH_ROUTE_CAPT_VALID_MASK;
    case 12: return (int)ELH_ROUTE_CAPT_LEVEL_MASK;
    case 13: return (int)ELH_ROUTE_CAPT_PORT_MASK;
    case 14: return (int)ELH_ROUTE_DEST_ENDPOINT_MASK;
    case 15: return (int)ELH_ROUTE_DEST_ROUTER_MASK;
    case 16: return (int)ELH_ROUTE_DEST_GROUP_MASK;
    case 17: return (int)ELH_WD_CAPTURE_VALID_MASK;
    case 18: return (int)ELH_WD_CAPTURE_PORT_MASK;
    case 19: return (int)ELH_WD_CAPTURE_VC_MASK;
    case 20: return (int)ELH_WD_CAPTURE_QUEUE_MASK;
    case 21: return (int)ELH_WD_CAPTURE_COLUMN_MASK;
    default: return 0;
  }
}

int regs_counter_offset(int port, int counter, int high)
{
  return high ? (int)ELH_COUNTER_HIGH_OFFSET(port, counter) : (int)ELH_COUNTER_OFFSET(port, counter);
}

int regs_counter_total(void)
{
  return (int)ELH_NUM_COUNTERS;
}

int regs_adapt_limit_reset(int ports, int row_depth)
{
  return (int)ELH_ADAPT_LIMIT_RESET(ports, row_depth);
}

/* Identifiers: 0 count, 1 peak */

int regs_commit_offset(int port)
{
  return (int)ELH_COMMIT_OFFSET(port);
}

int regs_commit_shift(int id)
{
  switch (id) {
    case 0:  return (int)ELH_COMMIT_COUNT_SHIFT;
    case 1:  return (int)ELH_COMMIT_PEAK_SHIFT;
    default: return -1;
  }
}

int regs_commit_mask(int id)
{
  switch (id) {
    case 0:  return (int)ELH_COMMIT_COUNT_MASK;
    case 1:  return (int)ELH_COMMIT_PEAK_MASK;
    default: return 0;
  }
}

/* Identifiers follow mark_fld_e in tb_csr.sv. A range identifier is 0 for
 * the first set, 1 for the reserved rest of the block and 2 for its end. */

int regs_mark_offset(int set, int slope)
{
  return slope ? (int)ELH_MARK_SLOPE_OFFSET(set) : (int)ELH_MARK_K_OFFSET(set);
}

int regs_mark_reset(int slope)
{
  return slope ? (int)ELH_MARK_SLOPE_RESET : (int)ELH_MARK_K_RESET;
}

int regs_mark_shift(int id)
{
  switch (id) {
    case 0:  return (int)ELH_MARK_K_KMIN_SHIFT;
    case 1:  return (int)ELH_MARK_K_KMAX_SHIFT;
    case 2:  return (int)ELH_MARK_K_ENABLE_SHIFT;
    case 3:  return (int)ELH_MARK_SLOPE_SLOPE_SHIFT;
    default: return -1;
  }
}

int regs_mark_mask(int id)
{
  switch (id) {
    case 0:  return (int)ELH_MARK_K_KMIN_MASK;
    case 1:  return (int)ELH_MARK_K_KMAX_MASK;
    case 2:  return (int)ELH_MARK_K_ENABLE_MASK;
    case 3:  return (int)ELH_MARK_SLOPE_SLOPE_MASK;
    default: return 0;
  }
}

int regs_mark_range(int id)
{
  switch (id) {
    case 0:  return (int)ELH_MARK_BASE;
    case 1:  return (int)ELH_MARK_RESERVED_BASE;
    case 2:  return (int)ELH_MARK_LAST;
    default: return -1;
  }
}

int regs_counter_marked(void)
{
  return (int)ELH_COUNTER_MARKED;
}

#ifdef __cplusplus
}
#endif
