# ============================================================================
# grt_hold.tcl : hold margin for the repair after global routing
# ============================================================================

# Sourced by the flow before global routing. The clock tree stage repairs hold
# to zero slack, and the routed wires then take a few picoseconds off the
# fast corner, so the repair on global-route parasitics aims higher.
set ::env(HOLD_SLACK_MARGIN) $::env(ELH_GRT_HOLD_MARGIN)
puts "Hold margin after global routing: $::env(HOLD_SLACK_MARGIN) ps"

source [file join [file dirname [info script]] buffer_limit.tcl]
