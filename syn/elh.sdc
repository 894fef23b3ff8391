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
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
