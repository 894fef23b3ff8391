# ============================================================================
# pnr_check.tcl : sign-off checks on a routed unit
# ============================================================================

# Run by make pnr through the flow's run target, so that the flow's variables
# are set. Prints one PNR line per figure and exits 1 on any failure.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set failures 0
proc fail {message} {
  global failures
  puts "PNR FAIL $message"
  incr failures
}

# ----------------------------------------------------------------------------
# Parasitics
# ----------------------------------------------------------------------------
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "PNR FAIL no extracted parasitics in $spef"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts [format "PNR cells %d (without fill and tap cells), area %.1f um2" $cells $area]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "PNR unrouted nets $unrouted"
if {$unrouted > 0} {
  fail "$unrouted nets are not routed"
}

set route_log $::env(LOG_DIR)/5_2_route.log
set violations ""
if {[file exists $route_log]} {
  set log [open $route_log r]
  while {[gets $log line] >= 0} {
    if {[regexp {Number of violations = ([0-9]+)} $line -> count]} {
      set violations $count
    }
  }
  close $log
}
if {$violations eq ""} {
  fail "no violation count in $route_log"
} else {
  puts "PNR router DRC violations $violations"
  if {$violations > 0} {
    fail "$violations router DRC violations"
  }
}

# ----------------------------------------------------------------------------
# Timing at both corners
# ----------------------------------------------------------------------------
# Every endpoint must be timed: a flop on a clock the SDC does not create, or
# an output on no clock, has no check and so no slack to fail on.
set unconstrained 0
foreach error [sta::check_timing_cmd 0 0 0 1 1 0 0] {
  set objects [lrange $error 1 end]
  incr unconstrained [llength $objects]
  foreach object [lrange $objects 0 9] {
    puts "PNR unconstrained $object"
  }
}
puts "PNR unconstrained endpoints and unclocked register pins $unconstrained"
if {$unconstrained > 0} {
  fail "$unconstrained unconstrained endpoints or unclocked register pins"
}

# The worst path of each corner, then the worst of each clock, which covers
# the paths it captures, including the bounded crossings into it.
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      fail "no constrained $check path at corner $corner"
      continue
    }
    set slack [sta::time_sta_ui [[lindex $paths 0] slack]]
    puts [format "PNR %s %s worst slack %.1f ps" $corner $check $slack]
    if {$slack < 0} {
      fail "negative $check slack at corner $corner"
    }
    foreach clock [all_clocks] {
      set name [get_name $clock]
      set paths [find_timing_paths -path_delay $delay -corner $corner -to $clock \
        -group_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} {
        fail "no constrained $check path to clock $name at corner $corner"
        continue
      }
      set slack [sta::time_sta_ui [[lindex $paths 0] slack]]
      puts [format "PNR %s %s clock %s worst slack %.1f ps" $corner $check $name $slack]
      if {$slack < 0} {
        fail "negative $check slack to clock $name at corner $corner"
      }
    }
  }
}

if {$failures > 0} {
  exit 1
}
puts "PNR PASS"
exit 0
