# ============================================================================
# buffer_limit.tcl : hold buffer limit of the flow's timing repair
# ============================================================================

# Sourced before clock tree synthesis and before global routing. The flow's
# repair helper has no setting for the buffer limit, so it is wrapped once.
if {[info procs elh_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper elh_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    elh_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(ELH_BUFFER_PERCENT)
  }
}
puts "Hold buffer limit: $::env(ELH_BUFFER_PERCENT) % of instances"
