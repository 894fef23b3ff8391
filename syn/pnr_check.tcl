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

# ----------------------------------------------------------------------------
# Through paths
# ----------------------------------------------------------------------------
# The SDC counts every boundary delay from the clock at one flop of the unit
# (its reference pin), because the neighbours' flops sit on the same balanced
# tree at the top. A set_max_delay between ports, which bounds a path straight
# through the unit, adds that flop's clock latency to the input arrival but
# not to the output's required time, although the neighbour that captures
# the output is clocked as late as the one that launched the input. The slack
# of such a path is therefore given back the reference pin's clock latency of
# its clock at the same corner, as the hold check of the reference flop sees
# it.
set sdc_file [open $::env(RESULTS_DIR)/6_final.sdc r]
set sdc_text [read $sdc_file]
close $sdc_file

array set reference {}
foreach line [split $sdc_text "\n"] {
  if {[string match "set_input_delay *-reference_pin*" $line] &&
      [regexp {get_clocks \{([^\}]+)\}} $line -> clock_name] &&
      ![info exists reference($clock_name)] &&
      [regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $line -> pin_name]} {
    set reference($clock_name) $pin_name
  }
}

proc reference_latency {clock_name corner} {
  global reference
  if {![info exists reference($clock_name)]} {
    return 0.0
  }
  set data_pin [regsub {/[^/]+$} $reference($clock_name) /D]
  set paths [find_timing_paths -path_delay min -corner $corner -to [get_pins $data_pin] \
    -group_path_count 1]
  if {[llength $paths] == 0} {
    fail "no hold check at the reference flop $data_pin of clock $clock_name"
    return 0.0
  }
  return [sta::time_sta_ui [[lindex $paths 0] target_clk_delay]]
}

proc is_through {path_end} {
  set start [[[$path_end path] start_path] pin]
  return [expr {[$path_end is_path_delay] && [$start is_top_level_port] &&
    [[$path_end pin] is_top_level_port]}]
}

# Worst slack of the paths captured at one corner, optionally by one clock,
# with through paths given back the latency of their capturing clock (a list
# of clock names and latencies). Returns {} without a path. The path ends of
# a search are freed by the next one, so the latencies are found before.
proc worst_slack {delay corner clock_name latencies} {
  set options [list -path_delay $delay -corner $corner -sort_by_slack \
    -group_path_count 20000 -endpoint_path_count 2]
  if {$clock_name ne ""} {
    lappend options -to [get_clocks $clock_name]
  }
  set paths [find_timing_paths {*}$options]
  if {[llength $paths] == 0} {
    return {}
  }
  set worst ""
  array set latency $latencies
  foreach path_end $paths {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$delay eq "max" && [is_through $path_end]} {
      set capture [get_name [$path_end target_clk]]
      if {[info exists latency($capture)]} {
        set slack [expr {$slack + $latency($capture)}]
      }
    }
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# ----------------------------------------------------------------------------
# Worst slack
# ----------------------------------------------------------------------------
# The worst path of each corner, then the worst of each clock, which covers
# the paths it captures, including the bounded crossings into it.
foreach corner $::env(CORNERS) {
  set latencies {}
  foreach name [array names reference] {
    set latency [reference_latency $name $corner]
    lappend latencies $name $latency
    puts [format "PNR %s reference latency of clock %s %.1f ps" $corner $name $latency]
  }
  foreach {delay check} {max setup min hold} {
    set slack [worst_slack $delay $corner "" $latencies]
    if {$slack eq ""} {
      fail "no constrained $check path at corner $corner"
      continue
    }
    puts [format "PNR %s %s worst slack %.1f ps" $corner $check $slack]
    if {$slack < 0} {
      fail "negative $check slack at corner $corner"
    }
    foreach clock [all_clocks] {
      set name [get_name $clock]
      set slack [worst_slack $delay $corner $name $latencies]
      if {$slack eq ""} {
        fail "no constrained $check path to clock $name at corner $corner"
        continue
      }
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
