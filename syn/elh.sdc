# ============================================================================
# elh.sdc : core clock and unit boundary delays
# ============================================================================

# ASAP7 libraries count time in picoseconds.

set clock_period   3000
set input_max      900
set input_min      100
set output_max     900
set output_min     0

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Boundary
# ----------------------------------------------------------------------------

# A unit sits between flops of its neighbours, so each side of a boundary
# gets 30% of the period. The minimum delays cover hold toward the neighbours.
#
# The boundary delays are counted from the clock at a flop of this unit that
# hangs directly on clk, not from the clock port. At the top level the
# neighbours' flops sit on the same balanced tree, so a neighbour launches
# when this unit's flops capture. Counted from the port, a layout with a
# tree of 400 ps (the pin-bound elh_row) needs a 400 ps hold chain on every
# input. Before clock tree synthesis the reference adds nothing.
set data_inputs [all_inputs -no_clocks]

set reference ""
foreach pin [all_registers -clock_pins] {
  if {[get_full_name [get_nets -of_objects $pin]] eq "clk"} {
    set reference $pin
    break
  }
}
if {$reference eq ""} {
  error "elh.sdc: no flop clocked straight from clk"
}

set_input_delay  -clock clk -max $input_max  -reference_pin $reference $data_inputs
set_input_delay  -clock clk -min $input_min  -reference_pin $reference $data_inputs
set_output_delay -clock clk -max $output_max -reference_pin $reference [all_outputs]
set_output_delay -clock clk -min $output_min -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
