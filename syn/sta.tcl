# ============================================================================
# sta.tcl : slow-corner timing of a synthesized unit
# ============================================================================

# Called by make synth with ELH_UNIT, ELH_NETLIST, ELH_SDC, ELH_LIBS, ELH_STAT
# and ELH_REPORT in the environment. Prints one summary line, starting with
# SYNTH, and the failing paths, and exits 1 if any path fails or any timing
# endpoint is left unconstrained.

foreach name {ELH_UNIT ELH_NETLIST ELH_SDC ELH_LIBS ELH_STAT ELH_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "sta: $name is not set"
    exit 2
  }
}
set unit $::env(ELH_UNIT)

# ----------------------------------------------------------------------------
# Cells and area from the synthesis statistics
# ----------------------------------------------------------------------------
set cells ""
set area ""
set macros 0
set stat [open $::env(ELH_STAT) r]
while {[gets $stat line] >= 0} {
  if {$cells eq "" && [regexp {^\s+([0-9]+)\s+[0-9.eE+-]+\s+cells$} $line -> count]} {
    set cells $count
  } elseif {[regexp {Chip area for module '\\?([^']+)': ([0-9.eE+-]+)} $line -> module value]} {
    set area $value
  } elseif {[regexp {^\s+([0-9]+)\s+[0-9.eE+-]+\s+(fakeram\S+)$} $line -> count cell]} {
    incr macros $count
  }
}
close $stat
if {$cells eq "" || $area eq ""} {
  puts "sta: no cell count or area in $::env(ELH_STAT)"
  exit 2
}

# ----------------------------------------------------------------------------
# Design and constraints
# ----------------------------------------------------------------------------
# Liberty timing groups on output ports, which the ASAP7 libraries carry
suppress_msg 1212

foreach lib $::env(ELH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ELH_NETLIST)
link_design $unit
read_sdc $::env(ELH_SDC)

# Reset nets stay unbuffered until placement, so their recovery and removal
# checks are made in layout and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
set report $::env(ELH_REPORT)
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} \
  -digits 1 > $report
report_tns -digits 1 >> $report

set worst [sta::time_sta_ui [sta::worst_slack_cmd max]]
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1 -sort_by_slack]

puts [format "SYNTH %-14s cells %7d  macros %3d  area %10.1f um2  setup WNS %8.1f ps  failing %d" \
  $unit $cells $macros $area $worst [llength $failing]]

# An endpoint without a check, such as a flop on a clock the SDC does not
# create, would otherwise pass unseen. Asynchronous pins are not endpoints
# here, since recovery and removal are off.
set unconstrained {}
foreach error [sta::check_timing_cmd 0 0 0 1 1 0 0] {
  foreach object [lrange $error 1 end] {
    lappend unconstrained $object
  }
}

foreach path_end $failing {
  set start [get_full_name [[[$path_end path] start_path] pin]]
  set end [get_full_name [$path_end pin]]
  set slack [sta::time_sta_ui [$path_end slack]]
  puts [format "FAILPATH %s %s -> %s slack %.1f ps" $unit $start $end $slack]
}

foreach pin $unconstrained {
  puts "FAILPATH $unit unconstrained $pin"
}

if {[llength $failing] > 0 || [llength $unconstrained] > 0} {
  exit 1
}
exit 0
