# ============================================================================
# elh.sdc : core and APB clocks, unit boundary budgets, clock crossings
# ============================================================================

# ASAP7 libraries count time in picoseconds. The file is shared by every
# unit; the APB clock and its ports exist only in elh_csr.

set clock_period      3000
set pclk_period       750
set clock_uncertainty 50

# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------

# A boundary path between flops of two units gets one period less the
# uncertainty, P (2950 ps on clk, 700 ps on pclk). Each unit has an own
# sender side S (its flop to its output) and an own receiver side R (its
# input to its flop), in ps of P, and every connection of elh_top.sv from a
# unit u to a unit v keeps S(u) + R(v) <= P. The input max delay is P - R and
# the output max delay P - S. A path straight through a unit (input to
# output) is bounded apart to Th ps, and every chain of a sender, through
# paths and a receiver fits P (README 6.1, which lists the chains). A unit
# with Th 0 has no through path, and one that appears fails. The numbers
# come from the worst paths of the full preset, with margin (README 6.1).
# Units missing here (the whole-top netlist test) take the last row.
#                   S     R     Th  (clk)   S    R    Th  (pclk)
set elh_budgets {
  elh_in_port   {1600 1900    0}
  elh_sub       {1700 1500  300}
  elh_col       {1400 1200  700}
  elh_out_port  { 800  950  400}
  elh_row       { 700  600    0}
  elh_csr       {1000  800    0   310  360    0}
  elh_pwr       { 350 1300    0}
  elh_err       { 600  800    0}
  elh_status    {1000 1350    0}
  default       {1475 1475    0   350  350    0}
}

# Hold: a receiver assumes its inputs change no earlier than input_min after
# the edge. OpenSTA adds the hold uncertainty to an output hold check, so a
# sender guarantees uncertainty - output_min, and output_min is set for that
# to equal input_min. The receiver's own hold uncertainty covers the skew
# between the two units.
set input_min  100
set output_min [expr {$clock_uncertainty - $input_min}]

set unit [current_design]
if {[dict exists $elh_budgets $unit]} {
  set budget [dict get $elh_budgets $unit]
} else {
  set budget [dict get $elh_budgets default]
}

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# pclk is asynchronous to clk and rated up to four times its frequency.
set apb_clock [expr {[llength [get_ports -quiet pclk]] > 0}]
if {$apb_clock} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  set_clock_uncertainty $clock_uncertainty [get_clocks pclk]
}

# ----------------------------------------------------------------------------
# Boundary
# ----------------------------------------------------------------------------

# The boundary delays are counted from the clock at a flop of this unit that
# hangs directly on the clock port, not from the port. At the top level the
# neighbours' flops sit on the same balanced tree, so a neighbour launches
# when this unit's flops capture. Counted from the port, a layout with a
# tree of 400 ps (the pin-bound elh_row) needs a 400 ps hold chain on every
# input. Before clock tree synthesis the reference adds nothing.
proc elh_reference {clock_net} {
  foreach pin [all_registers -clock_pins] {
    if {[get_full_name [get_nets -of_objects $pin]] eq $clock_net} {
      return $pin
    }
  }
  error "elh.sdc: no flop clocked straight from $clock_net"
}

# The APB request and response and the APB reset, which the top synchronizes
# to pclk, belong to pclk. Every other port belongs to clk.
set apb_inputs  {}
set apb_outputs {}
if {$apb_clock} {
  set apb_inputs  [get_ports -quiet {apb_req_i* presetn}]
  set apb_outputs [get_ports -quiet {apb_rsp_o*}]
}
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $apb_inputs $port] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $apb_outputs $port] < 0} {
    lappend core_outputs $port
  }
}

set domains [list clk $clock_period [lrange $budget 0 2] $core_inputs $core_outputs]
if {[llength $apb_inputs] > 0 || [llength $apb_outputs] > 0} {
  lappend domains pclk $pclk_period [lrange $budget 3 5] $apb_inputs $apb_outputs
}
foreach {clock period sides inputs outputs} $domains {
  lassign $sides sender receiver through
  set usable     [expr {$period - $clock_uncertainty}]
  set input_max  [expr {$usable - $receiver}]
  set output_max [expr {$usable - $sender}]
  set reference  [elh_reference $clock]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max $input_max -reference_pin $reference $inputs
    set_input_delay -clock $clock -min $input_min -reference_pin $reference $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max $output_max -reference_pin $reference $outputs
    set_output_delay -clock $clock -min $output_min -reference_pin $reference $outputs
  }
  # Through paths get Th. OpenSTA adds the input delay to the arrival and
  # takes the uncertainty and the output delay off a set_max_delay between
  # ports, so the bound is Th plus all three. Without it the input and output
  # delays would leave a through path S + R - P, which no chain budgets.
  if {[llength $inputs] > 0 && [llength $outputs] > 0} {
    set_max_delay [expr {$through + $clock_uncertainty + $input_max + $output_max}] \
      -from $inputs -to $outputs
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# ----------------------------------------------------------------------------
# Clock crossings
# ----------------------------------------------------------------------------

if {$apb_clock} {
  # The request payload and level cross into clk, and the response data and
  # error and the ack, busy and alive levels into pclk, the levels through
  # two-flop synchronizers. Each path is bounded to one period of the
  # receiving clock, data path only: -ignore_clock_latency counts from the
  # launching clock pin to the capturing pin plus its setup time, without
  # clock latency or uncertainty, which mean nothing between unrelated
  # clocks. A false path or an asynchronous clock group would override these
  # bounds, so neither is used for setup.
  set_max_delay $clock_period -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay $pclk_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk]

  # The clocks have no phase relation, so a hold check between them means
  # nothing; the handshake holds payload and response while they are taken.
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]

  # The core reset enters pclk at the asynchronous pins of the bridge's reset
  # synchronizer and, through its output, of the core-lost flag. Only the
  # assertion takes that path. The release leaves the synchronizer's second
  # flop on pclk and is timed there.
  set_false_path -from [get_ports rst_n] -to [get_clocks pclk]
}
